// LIMIT of per-tone K on every rotator
bind ank_rotate klimit_sva u_klimit_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_admit     (admit),
    .i_kauto     (kauto),
    .i_kmode     (kmode),
    .i_tone_first(symbol_first),
    .i_limit     (ctx.limit)
);
