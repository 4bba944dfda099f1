# Ankogel-MIMO timing constraints, in the ASAP7 units of ps and fF

set clock_period 2604
set clock_port [get_ports i_clk]
create_clock -name clk -period $clock_period $clock_port

# Port budgets
#
# Neighbours launch and capture on the same clock and spend up to 30% of the
# period outside the block. The minimum delays stand for the shortest flop to
# port path on either side and set the hold margin at the ports.
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.02 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Reset
#
# The reset has the same budgets as the other inputs, but its net reaches every
# register and gets its buffers only during placement, so it is left out of
# timing until then. The layout flow lifts this exception at the start of clock
# tree synthesis. Synthesis lifts it as well, because its estimate buffers the
# net as placement will, but keeps it for the netlist that goes to layout. The
# synthesis estimate and the routed design thus time the reset like any data
# input.
set reset_port [get_ports i_rst_n]
set_false_path -from $reset_port
