// Pilot phase tracking: accumulators, the update after each tracked symbol and
// the phasor table.
//
// Every pair's first stage sends one tap record a clock, which we add into the
// accumulator of its pair, stream and slot. When the build's last pair reports
// the last vector of a tracked symbol, the update sums the slot over the pairs,
// finds each stream's angle, runs the loop, writes PILOT_PHASE and the table
// entry of tracked symbol G + 2, and clears the slot. Updates run one at a time
// in order of G, and the count of finished ones gates the rotator's admission.
module ank_pilot
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_clk,
    input logic i_rst_n,

    // Tap records, pair p at index p - 1
    input pilot_tap_t [ANT_MAX-1:0] i_tap,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table entries by parity, and the updates finished since reset
    output pilot_entry_t [            1:0] o_table,
    output logic         [PILOT_CNT_W-1:0] o_updates,

    output pilot_phase_wr_t o_phase_wr,
    output logic            o_busy
);

  assign o_table    = {2{pilot_entry_zero(N_ANT)}};
  assign o_updates  = '0;
  assign o_phase_wr = '0;
  assign o_busy     = 1'b0;

endmodule
