// Pilot admission properties on every rotator
bind ank_rotate pilot_admit_sva #(
    .N_ANT(N_ANT)
) u_pilot_admit_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_admit        (admit),
    .i_tracked      (tracked),
    .i_tone_first   (symbol_first),
    .i_tone_last    (symbol_last),
    .i_updates      (i_pilot_updates),
    .i_phase_valid  (u_phase.i_valid),
    .i_phase_tracked(u_phase.i_tracked),
    .i_phase_parity (u_phase.i_parity),
    .i_valid        (o_valid),
    .i_half         (o_half),
    .i_out_tracked  (o_sb.pilot.tracked),
    .i_out_parity   (o_sb.pilot.parity)
);
