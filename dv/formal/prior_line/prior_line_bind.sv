// Delay properties on every prior line
bind ank_prior_line prior_line_sva #(
    .N_ANT  (N_ANT),
    .QAM_MAX(QAM_MAX),
    .KMAX   (KMAX)
) u_prior_line_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_rows   (i_rows),
    .i_streams(i_streams),
    .i_stage  (o_stage),
    .i_llr    (o_llr)
);
