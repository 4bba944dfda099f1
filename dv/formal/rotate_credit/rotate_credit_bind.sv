// Credit properties on every rotator
bind ank_rotate rotate_credit_sva #(
    .N_ANT(N_ANT)
) u_rotate_credit_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_admit        (admit),
    .i_y_ready      (o_y_ready),
    .i_credit_return(i_credit_return),
    .i_credits      (credits_r),
    .i_drained      (o_drained)
);
