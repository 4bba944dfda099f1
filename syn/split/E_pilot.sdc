# Split E of the eight-stream build, pilot unit side

set clock_period [get_property [get_clocks clk] period]

# Tap records of the pairs' first stages arrive at 20 %
set_input_delay -clock clk -max [expr {0.20 * $clock_period}] [get_ports i_tap*]

# Phasor table and update count due at 15 %
set_output_delay -clock clk -max [expr {0.85 * $clock_period}] [get_ports {o_table* o_updates*}]
