# Split E of the eight-stream build, store side, with the shares of split B

set clock_period [get_property [get_clocks clk] period]

# Bank state and context due at 15 %, R read data at 40 % (split B)
set_output_delay -clock clk -max [expr {0.85 * $clock_period}] [get_ports {o_bank_state* o_bank_ctx*}]
set_output_delay -clock clk -max [expr {0.60 * $clock_period}] [get_ports o_r_rdata*]

# Q^H and meta data due at 55 %
set_output_delay -clock clk -max [expr {0.45 * $clock_period}] [get_ports {o_qh_rdata* o_meta_rdata*}]
