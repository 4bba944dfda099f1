// Pilot ownership properties on every core
bind ank_core pilot_own_sva #(
    .N_ANT(N_ANT),
    .KMAX (KMAX)
) u_pilot_own_sva (
    .i_clk          (i_clk),
    .i_rst_n        (dp_rst_n),
    .i_admit        (u_rotate.admit),
    .i_tracked      (u_rotate.tracked),
    .i_tone_first   (u_rotate.symbol_first),
    .i_tone_last    (u_rotate.symbol_last),
    .i_k16          (u_rotate.kmode == ank_pkg::KMODE_16),
    .i_rotate_valid (u_rotate.o_valid),
    .i_rotate_half  (u_rotate.o_half),
    .i_rotate_tracked(u_rotate.o_sb.pilot.tracked),
    .i_rotate_parity(u_rotate.o_sb.pilot.parity),
    .i_phase_valid  (u_rotate.u_phase.i_valid),
    .i_phase_tracked(u_rotate.u_phase.i_tracked),
    .i_phase_parity (u_rotate.u_phase.i_parity),
    .i_table_write  (u_pilot.u_table.valid_r),
    .i_table_entry  (u_pilot.u_table.entry_r),
    .i_hit          (u_pilot.u_acc.hit_r),
    .i_sum          (u_pilot.u_acc.i_sum),
    .i_sum_slot     (u_pilot.u_acc.i_sum_slot),
    .i_clear        (u_pilot.u_acc.i_clear),
    .i_clear_slot   (u_pilot.u_acc.i_clear_slot),
    .i_updates      (u_pilot.o_updates)
);
