# Split E of the eight-stream build, ingest side, with the shares of split A

set clock_period [get_property [get_clocks clk] period]

# Queue level, matrix and protocol error due at 30 % (split A)
set_output_delay -clock clk -max [expr {0.70 * $clock_period}] \
    [get_ports {o_ctx_level* o_qrd_valid o_qrd[*] o_ev_proto_err*}]

# y, prior and their valids due at 30 %
set_output_delay -clock clk -max [expr {0.70 * $clock_period}] \
    [get_ports {o_y_valid o_y[*] o_p_valid o_p[*]}]

# QRD's ready arrives at 44 %, the rotator's y and prior ready at 45 % (split A)
set_input_delay -clock clk -max [expr {0.44 * $clock_period}] [get_ports i_qrd_ready]
set_input_delay -clock clk -max [expr {0.45 * $clock_period}] [get_ports {i_y_ready i_p_ready}]
