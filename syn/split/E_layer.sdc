# Split E of the eight-stream build, first stage of a pair, with the shares of splits C and D

set clock_period [get_property [get_clocks clk] period]

# Stage priors and R slice arrive at 40 % (splits C and D)
set_input_delay -clock clk -max [expr {0.40 * $clock_period}] [get_ports {i_prior* i_r_rdata*}]

# Phasor table arrives at 15 %
set_input_delay -clock clk -max [expr {0.15 * $clock_period}] [get_ports i_pilot_table*]

# Tap record due at 20 %
set_output_delay -clock clk -max [expr {0.80 * $clock_period}] [get_ports o_tap*]
