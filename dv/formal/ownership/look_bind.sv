// Code look-ahead properties on every rotator
bind ank_rotate look_sva u_look_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_bank_state    (i_bank_state),
    .i_hold          (hold_r),
    .i_bank          (bank_r),
    .i_code_rd       (o_code_rd),
    .i_code_rd_symbol(look_symbol_r),
    .i_admit         (admit),
    .i_kauto         (kauto),
    .i_tone          (i_y.tone),
    .i_symbol        (i_y.symbol)
);
