// Ownership properties on every store instance
bind ank_rstore ownership_sva #(
    .N_ANT(N_ANT)
) u_ownership_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_state      (state_r),
    .i_take       (i_take),
    .i_take_bank  (i_take_bank),
    .i_qh_wr_hit  (qh_wr_hit),
    .i_r_wr_hit   (r_wr_hit),
    .i_meta_wr_hit(meta_wr_hit),
    .i_qh_rd_hit  (qh_rd_hit),
    .i_r_rd_hit   (r_rd_hit),
    .i_qh_wr      (i_qh_wr),
    .i_qh_wdata   (i_qh_wdata),
    .i_r_wr       (i_r_wr),
    .i_r_wdata    (i_r_wdata),
    .i_meta_wr    (i_meta_wr),
    .i_meta_wdata (i_meta_wdata),
    .i_qh_rd      (i_qh_rd),
    .i_r_rd       (i_r_rd),
    .i_qh_rdata   (o_qh_rdata),
    .i_meta_rdata (o_meta_rdata),
    .i_r_rdata    (o_r_rdata)
);
