// Least corrected metric per label bit and hypothesis, and their difference
//
// Every pair of list lanes is compared once, and the comparisons are shared
// by all bits. For each bit and hypothesis the winner is the eligible lane
// that is not beaten by any other eligible lane, with the lower lane winning
// a tie, so exactly one lane wins and its metric is picked by a one-hot
// select. This takes one compare and one select for any list length.
module ank_llr_min
  import ank_pkg::*;
#(
    parameter int unsigned LIST_LANES = 16,
    parameter int unsigned LLR_BITS   = 32
) (
    input  logic [LIST_LANES-1:0][  PEDC_W-1:0] i_pedc,
    input  logic [LIST_LANES-1:0]               i_lane_valid,
    input  logic [LIST_LANES-1:0][LLR_BITS-1:0] i_label,
    input  logic [  LLR_BITS-1:0]               i_bit_used,
    output logic [  LLR_BITS-1:0]               o_present0,
    output logic [  LLR_BITS-1:0]               o_present1,
    output logic [  LLR_BITS-1:0][    PEDC_W:0] o_diff
);

  localparam int unsigned DIFF_W = PEDC_W + 1;
  localparam int unsigned LOW_W = DIFF_W / 2 + 1;
  localparam int unsigned HIGH_W = DIFF_W - LOW_W;

  // Shared comparisons, not_above[a][b] for a < b
  logic [LIST_LANES-1:0][LIST_LANES-1:0] not_above;

  always_comb begin
    not_above = '0;
    for (int a = 0; a < LIST_LANES; a++) begin
      for (int b = a + 1; b < LIST_LANES; b++) begin
        not_above[a][b] = $signed(i_pedc[a]) <= $signed(i_pedc[b]);
      end
    end
  end

  function automatic logic [LIST_LANES-1:0] winner(logic [LIST_LANES-1:0] eligible,
                                                   logic [LIST_LANES-1:0][LIST_LANES-1:0] le);
    logic [LIST_LANES-1:0] wins;
    for (int a = 0; a < LIST_LANES; a++) begin
      wins[a] = eligible[a];
      for (int b = 0; b < LIST_LANES; b++) begin
        if (b > a) begin
          wins[a] = wins[a] && (!eligible[b] || le[a][b]);
        end else if (b < a) begin
          wins[a] = wins[a] && (!eligible[b] || !le[b][a]);
        end
      end
    end
    return wins;
  endfunction

  function automatic logic signed [PEDC_W-1:0] pick(logic [LIST_LANES-1:0] onehot,
                                                    logic [LIST_LANES-1:0][PEDC_W-1:0] pedc);
    logic [PEDC_W-1:0] value;
    value = '0;
    for (int lane = 0; lane < LIST_LANES; lane++) begin
      value = value | (pedc[lane] & {PEDC_W{onehot[lane]}});
    end
    return $signed(value);
  endfunction

  // M1 - M0 as a carry-select subtraction
  // The subtraction ends the longest path of the clock, and synthesis builds
  // it as one ripple adder. We form both upper halves, for a borrow and for
  // none, beside the lower half and pick one by its borrow.
  function automatic logic [DIFF_W-1:0] difference(logic signed [PEDC_W-1:0] least1,
                                                   logic signed [PEDC_W-1:0] least0);
    logic [DIFF_W-1:0] minuend;
    logic [DIFF_W-1:0] subtrahend;
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_borrow;
    logic [HIGH_W-1:0] high_clear;
    minuend     = DIFF_W'(least1);
    subtrahend  = ~DIFF_W'(least0);
    low         = {1'b0, minuend[LOW_W-1:0]} + {1'b0, subtrahend[LOW_W-1:0]} + 1'b1;
    high_borrow = minuend[DIFF_W-1:LOW_W] + subtrahend[DIFF_W-1:LOW_W];
    high_clear  = minuend[DIFF_W-1:LOW_W] + subtrahend[DIFF_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_clear : high_borrow, low[LOW_W-1:0]};
  endfunction

  // Per bit and hypothesis
  always_comb begin
    for (int k = 0; k < LLR_BITS; k++) begin
      logic [LIST_LANES-1:0] eligible0;
      logic [LIST_LANES-1:0] eligible1;
      logic signed [PEDC_W-1:0] least0;
      logic signed [PEDC_W-1:0] least1;
      for (int lane = 0; lane < LIST_LANES; lane++) begin
        eligible0[lane] = i_lane_valid[lane] && i_bit_used[k] && !i_label[lane][k];
        eligible1[lane] = i_lane_valid[lane] && i_bit_used[k] && i_label[lane][k];
      end
      least0        = pick(winner(eligible0, not_above), i_pedc);
      least1        = pick(winner(eligible1, not_above), i_pedc);
      o_present0[k] = |eligible0;
      o_present1[k] = |eligible1;
      o_diff[k]     = difference(least1, least0);
    end
  end

endmodule
