// Ordering and release properties on every output unit
bind ank_out out_order_sva #(
    .DEPTH  (FIFO_DEPTH),
    .TDATA_W(TDATA_W),
    .TKEEP_W(TKEEP_W)
) u_out_order_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (i_valid),
    .i_sb           (i_sb),
    .i_tdata_in     (beat_in.tdata),
    .i_tkeep_in     (beat_in.tkeep),
    .i_tvalid       (o_llr_tvalid),
    .i_tready       (i_llr_tready),
    .i_tdata        (o_llr_tdata),
    .i_tkeep        (o_llr_tkeep),
    .i_tuser        (o_llr_tuser),
    .i_tlast        (o_llr_tlast),
    .i_credit_return(o_credit_return),
    .i_release      (o_release),
    .i_release_bank (o_release_bank)
);
