// LLR scaling of one label bit: D x INV_MANT, rounding shift, prior and clip
//
// The 41-bit product is built from two 8-bit slices of the mantissa in one
// clock and summed in the next, where the coarse part of the shift follows.
// The fine shift, the rounding, the subtraction of the prior and the clip to
// the packet's level run in the third clock, whose result the caller
// registers. A missing hypothesis or a zero N0 with a nonzero D replaces the
// result by the clip level with the right sign.
module ank_llr_scale
  import ank_pkg::*;
#(
    parameter int unsigned PRE_SHIFT = 9
) (
    input logic i_clk,

    // Clock 1
    input logic [      PEDC_W:0] i_diff,
    input logic                  i_present0,
    input logic                  i_present1,
    input logic                  i_used,
    input logic [INV_MANT_W-1:0] i_inv_mant,

    // Clock 2
    input logic [      2:0] i_coarse_shift,
    input logic [LLR_W-1:0] i_prior,

    // Clock 3
    input  logic [       2:0] i_fine_shift,
    input  logic [CLIP_W-1:0] i_clip,
    input  logic              i_n0_zero,
    output logic [ LLR_W-1:0] o_llr,
    output logic              o_clip
);

  localparam int unsigned DIFF_W = PEDC_W + 1;
  localparam int unsigned SLICE_W = INV_MANT_W / 2;
  localparam int unsigned PART_W = DIFF_W + SLICE_W;
  localparam int unsigned PROD_W = DIFF_W + INV_MANT_W;
  localparam int unsigned WIDE_W = PROD_W + PRE_SHIFT;
  localparam int unsigned RANGE_W = LLR_W + 2;
  localparam int unsigned KEEP_W = RANGE_W + 7;

  // Clock 1: partial products
  logic signed [PART_W-1:0] part_low_r;
  logic signed [PART_W-1:0] part_high_r;
  logic        [       1:0] present_r1;
  logic                     used_r1;
  logic                     diff_neg_r1;
  logic                     diff_zero_r1;

  always_ff @(posedge i_clk) begin
    part_low_r   <= $signed(i_diff) * $signed({1'b0, i_inv_mant[SLICE_W-1:0]});
    part_high_r  <= $signed(i_diff) * $signed({1'b0, i_inv_mant[INV_MANT_W-1:SLICE_W]});
    present_r1   <= {i_present1, i_present0};
    used_r1      <= i_used;
    diff_neg_r1  <= i_diff[DIFF_W-1];
    diff_zero_r1 <= (i_diff == '0);
  end

  // Clock 2: product and coarse shift
  logic signed [PROD_W-1:0] product;
  logic signed [WIDE_W-1:0] coarse;
  logic signed [KEEP_W-1:0] kept_r;
  logic                     uniform_r;
  logic                     sign_r;
  logic        [       1:0] present_r2;
  logic                     used_r2;
  logic                     diff_neg_r2;
  logic                     diff_zero_r2;
  logic signed [ RANGE_W:0] offset_r;

  always_comb begin
    product = PROD_W'(part_low_r) + (PROD_W'(part_high_r) <<< SLICE_W);
    coarse  = (WIDE_W'(product) <<< PRE_SHIFT) >>> {i_coarse_shift, 3'b000};
  end

  always_ff @(posedge i_clk) begin
    kept_r       <= coarse[KEEP_W-1:0];
    uniform_r    <= (&coarse[WIDE_W-1:KEEP_W-1]) || !(|coarse[WIDE_W-1:KEEP_W-1]);
    sign_r       <= coarse[WIDE_W-1];
    present_r2   <= present_r1;
    used_r2      <= used_r1;
    diff_neg_r2  <= diff_neg_r1;
    diff_zero_r2 <= diff_zero_r1;
    offset_r     <= (RANGE_W + 1)'(1) - ((RANGE_W + 1)'($signed(i_prior)) <<< 1);
  end

  // Clock 3: fine shift, rounding, prior and clip
  // rnd(x, 1) - a is (x + 1 - 2a) >>> 1, so the prior rides in the rounding
  // add. The range saturation of x keeps the clip exact, because |a| <= 128
  // and CLIP <= 127 leave any x beyond the range outside the clip level.
  logic signed [ KEEP_W-1:0] fine;
  logic                      fits;
  logic signed [RANGE_W-1:0] ranged;
  logic signed [  RANGE_W:0] rounded;
  logic signed [  RANGE_W:0] clip_pos;
  logic signed [  RANGE_W:0] clip_neg;

  always_comb begin
    fine = kept_r >>> i_fine_shift;
    fits = uniform_r && ((&fine[KEEP_W-1:RANGE_W-1]) || !(|fine[KEEP_W-1:RANGE_W-1]));
    ranged   = fits ? fine[RANGE_W-1:0] : (sign_r ? {1'b1, {(RANGE_W - 1) {1'b0}}} :
                                                    {1'b0, {(RANGE_W - 1) {1'b1}}});
    rounded = ((RANGE_W + 1)'(ranged) + offset_r) >>> 1;
    clip_pos = $signed((RANGE_W + 1)'(i_clip));
    clip_neg = -clip_pos;

    o_llr = '0;
    o_clip = 1'b0;
    if (!used_r2) begin
      o_llr = '0;
    end else if (!present_r2[1]) begin
      o_llr  = LLR_W'(clip_pos);
      o_clip = 1'b1;
    end else if (!present_r2[0]) begin
      o_llr  = LLR_W'(clip_neg);
      o_clip = 1'b1;
    end else if (i_n0_zero && !diff_zero_r2) begin
      o_llr  = LLR_W'(diff_neg_r2 ? clip_neg : clip_pos);
      o_clip = 1'b1;
    end else if (rounded >= clip_pos) begin
      o_llr  = LLR_W'(clip_pos);
      o_clip = 1'b1;
    end else if (rounded <= clip_neg) begin
      o_llr  = LLR_W'(clip_neg);
      o_clip = 1'b1;
    end else begin
      o_llr = LLR_W'(rounded);
    end
  end

endmodule
