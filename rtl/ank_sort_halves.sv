// Halves node of the K-best sorter
//
// At K=16 the tree delivers the 16 best of ranks 0..7 and then of ranks 8..15 on
// consecutive clocks. We hold the first list for a clock, merge it with the
// second, send ranks 0..7 and keep ranks 8..15 for the next clock. A K=4 or K=8
// list is cut to K entries and merged with an empty list, which gives it the
// same latency. Only a build with K=16 has this node.
module ank_sort_halves
  import ank_pkg::*;
#(
    parameter int unsigned KEEP = 16,
    parameter int unsigned MERGE_LAT = 3
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic               i_half,
    input  kmode_e             i_kmode,
    input  cand_t  [ KEEP-1:0] i_list,
    output logic               o_valid,
    output logic               o_half,
    output cand_t  [LANES-1:0] o_cand
);


  if (KEEP <= LANES) begin : g_bad_keep
    $error("ank_sort_halves: only lists of two halves need the halves node");
  end

  // Cut to K
  cand_t [KEEP-1:0] cut;

  for (genvar r = 0; r < KEEP; r++) begin : g_cut
    assign cut[r] = (r < k_value(i_kmode)) ? i_list[r] : CAND_NONE;
  end

  logic                  second;
  logic                  hold_valid_r;
  logic                  hold_pair_r;
  cand_t [     KEEP-1:0] hold_r;
  cand_t [     KEEP-1:0] other;
  cand_t [     KEEP-1:0] merged;
  logic  [MERGE_LAT-1:0] slot_valid_r;
  logic  [MERGE_LAT-1:0] slot_pair_r;
  logic                  upper_pending_r;
  cand_t [    LANES-1:0] upper_r;

  assign second = i_valid && i_half && (i_kmode == KMODE_16);

  // Hold one clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_pair_r  <= 1'b0;
    end else begin
      hold_valid_r <= i_valid && !i_half;
      hold_pair_r  <= i_valid && !i_half && (i_kmode == KMODE_16);
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= cut;
  end

  assign other = second ? i_list : {KEEP{CAND_NONE}};

  ank_merge #(
      .NA (KEEP),
      .NB (KEEP),
      .NO (KEEP),
      .LAT(MERGE_LAT)
  ) u_merge (
      .i_clk (i_clk),
      .i_a   (hold_r),
      .i_b   (other),
      .o_list(merged)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r    <= '0;
      slot_pair_r     <= '0;
      upper_pending_r <= 1'b0;
    end else begin
      slot_valid_r    <= {slot_valid_r[MERGE_LAT-2:0], hold_valid_r};
      slot_pair_r     <= {slot_pair_r[MERGE_LAT-2:0], hold_pair_r};
      upper_pending_r <= slot_valid_r[MERGE_LAT-1] && slot_pair_r[MERGE_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    upper_r <= merged[KEEP-1:LANES];
  end

  // Ranks 0..7, then ranks 8..15 of a K=16 vector
  assign o_valid = slot_valid_r[MERGE_LAT-1] || upper_pending_r;
  assign o_half  = upper_pending_r;
  assign o_cand  = upper_pending_r ? upper_r : merged[LANES-1:0];

`ifndef SYNTHESIS
  // The slot after a K=16 first half always carries its second half
  a_upper_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(upper_pending_r && slot_valid_r[MERGE_LAT-1]));

  a_second_follows_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second |-> hold_pair_r);
`endif

endmodule
