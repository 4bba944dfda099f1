# Split E of the eight-stream build, rotator side, with the shares of split B

set clock_period [get_property [get_clocks clk] period]

# Store's bank state and context arrive at 15 % (split B)
set_input_delay -clock clk -max [expr {0.15 * $clock_period}] [get_ports {i_bank_state* i_bank_ctx*}]

# Phasor table and update count arrive at 15 %
set_input_delay -clock clk -max [expr {0.15 * $clock_period}] \
    [get_ports {i_pilot_table* i_pilot_updates*}]

# Store's Q^H and meta data arrive at 55 %
set_input_delay -clock clk -max [expr {0.55 * $clock_period}] [get_ports {i_qh_rdata* i_meta_rdata*}]

# y and prior ready due at 45 % (split B)
set_output_delay -clock clk -max [expr {0.55 * $clock_period}] [get_ports {o_y_ready o_p_ready}]
