// Sequential derivation of SQRT_N0, INV_MANT, INV_EXP and N0_ZERO from N0.
//
// A start latches N0. We find the leading one in the first clock and normalize
// the mantissa in the second, then retire one bit of the square root and one
// bit of the quotient (2^31 - 1) / mantissa per clock for 16 clocks, both by
// restoring compare and subtract. Per-tone K takes LIMIT, the product of the
// tone count and SHARE16 over 64, in the first clock and L_N0, the lg4 of the
// root, from the result. The results hold from the done pulse until the next
// start.
module ank_noise_derive
  import ank_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic        [      N0_W-1:0] i_n0,
    input  logic        [    TONE_W-1:0] i_tones_m1,
    input  logic        [    KSEL_W-1:0] i_share16,
    output logic                         o_busy,
    output logic                         o_done,
    output logic        [ SQRT_N0_W-1:0] o_sqrt_n0,
    output logic        [INV_MANT_W-1:0] o_inv_mant,
    output logic signed [     EXP_W-1:0] o_inv_exp,
    output logic                         o_n0_zero,
    output logic        [   KCODE_W-1:0] o_l_n0,
    output logic        [  KLIMIT_W-1:0] o_limit
);

  localparam int unsigned LZ_W = $clog2(N0_W);
  localparam int unsigned BITS = INV_MANT_W;
  localparam int unsigned STEP_W = $clog2(BITS + 3);
  localparam int unsigned SQRT_REM_W = SQRT_N0_W + 2;
  localparam int unsigned SQRT_TRIAL_W = SQRT_REM_W + 2;
  localparam int unsigned DIV_REM_W = INV_MANT_W;
  localparam int unsigned DIV_TRIAL_W = DIV_REM_W + 1;
  localparam int signed MANT_TOP = 15;
  localparam logic [INV_MANT_W-1:0] ZERO_MANT = '1;
  localparam logic signed [EXP_W-1:0] ZERO_EXP = -6'sd16;
  localparam int unsigned SHARE_FRAC = 6;
  localparam int unsigned SHARE_PROD_W = KLIMIT_W + KSEL_W - 1;

  // The dividend 2^31 - 1 starts the remainder at its top 15 ones, and
  // every step shifts in one more.
  localparam logic [DIV_REM_W-1:0] DIV_REM_INIT = DIV_REM_W'(16'h7FFF);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LEAD,
    ST_NORM,
    ST_ITER
  } state_e;

  state_e                       state_r;
  logic        [    STEP_W-1:0] step_r;
  logic        [      N0_W-1:0] n0_r;
  logic        [      LZ_W-1:0] lead_r;
  logic        [INV_MANT_W-1:0] mant_r;
  logic        [SQRT_REM_W-1:0] sqrt_rem_r;
  logic        [ SQRT_N0_W-1:0] root_r;
  logic        [ DIV_REM_W-1:0] div_rem_r;
  logic        [INV_MANT_W-1:0] quot_r;
  logic signed [     EXP_W-1:0] inv_exp_r;
  logic                         done_r;
  logic        [  KLIMIT_W-1:0] tones_r;
  logic        [    KSEL_W-1:0] share16_r;
  logic        [  KLIMIT_W-1:0] limit_r;

  // Leading one
  function automatic logic [LZ_W-1:0] leading_one(input logic [N0_W-1:0] value);
    leading_one = '0;
    for (int i = 0; i < N0_W; i++) begin
      if (value[i]) begin
        leading_one = LZ_W'(i);
      end
    end
  endfunction

  // tones times SHARE16, with a SHARE16 above 64 taken as 64. Such a value is
  // legal only in a fixed-K packet, whose cut nothing reads.
  function automatic logic [SHARE_PROD_W-1:0] share_product(input logic [KLIMIT_W-1:0] tones,
                                                            input logic [KSEL_W-1:0] share);
    logic [KSEL_W-1:0] whole;
    whole = (share > KSEL_W'(KSEL_MAX)) ? KSEL_W'(KSEL_MAX) : share;
    return SHARE_PROD_W'(tones) * SHARE_PROD_W'(whole);
  endfunction

  // One restoring step of each recurrence
  logic [             3:0] bit_index;
  logic [             1:0] n0_pair;
  logic [SQRT_TRIAL_W-1:0] sqrt_trial_rem;
  logic [SQRT_TRIAL_W-1:0] sqrt_test;
  logic                    sqrt_take;
  logic [ DIV_TRIAL_W-1:0] div_trial_rem;
  logic                    div_take;

  assign bit_index = 4'(BITS - 1 - 32'(step_r));
  assign n0_pair = n0_r[2*bit_index+:2];
  assign sqrt_trial_rem = {sqrt_rem_r, n0_pair};
  assign sqrt_test = {2'b00, root_r, 2'b01};
  assign sqrt_take = (sqrt_trial_rem >= sqrt_test);
  assign div_trial_rem = {div_rem_r, 1'b1};
  assign div_take = (div_trial_rem >= {1'b0, mant_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r <= '0;
      n0_r <= '0;
      lead_r <= '0;
      mant_r <= '0;
      sqrt_rem_r <= '0;
      root_r <= '0;
      div_rem_r <= '0;
      quot_r <= '0;
      inv_exp_r <= '0;
      done_r <= 1'b0;
      tones_r <= '0;
      share16_r <= '0;
      limit_r <= '0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            n0_r <= i_n0;
            tones_r <= KLIMIT_W'(i_tones_m1) + 1'b1;
            share16_r <= i_share16;
            state_r <= ST_LEAD;
          end
        end
        ST_LEAD: begin
          lead_r  <= leading_one(n0_r);
          limit_r <= KLIMIT_W'(share_product(tones_r, share16_r) >> SHARE_FRAC);
          state_r <= ST_NORM;
        end
        ST_NORM: begin
          inv_exp_r <= EXP_W'($signed({1'b0, lead_r}) - MANT_TOP);
          if (32'(lead_r) >= MANT_TOP) begin
            mant_r <= INV_MANT_W'(n0_r >> (lead_r - LZ_W'(MANT_TOP)));
          end else begin
            mant_r <= INV_MANT_W'(n0_r << (LZ_W'(MANT_TOP) - lead_r));
          end
          sqrt_rem_r <= '0;
          root_r <= '0;
          div_rem_r <= DIV_REM_INIT;
          quot_r <= '0;
          step_r <= '0;
          state_r <= ST_ITER;
        end
        ST_ITER: begin
          sqrt_rem_r <= SQRT_REM_W'(sqrt_take ? (sqrt_trial_rem - sqrt_test) : sqrt_trial_rem);
          root_r <= {root_r[SQRT_N0_W-2:0], sqrt_take};
          div_rem_r <= DIV_REM_W'(div_take ? (div_trial_rem - {1'b0, mant_r}) : div_trial_rem);
          quot_r <= {quot_r[INV_MANT_W-2:0], div_take};
          step_r <= step_r + STEP_W'(1);
          if (32'(step_r) == BITS - 1) begin
            done_r  <= 1'b1;
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Zero forcing
  logic n0_zero;

  assign n0_zero = (n0_r == '0);
  assign o_busy = (state_r != ST_IDLE);
  assign o_done = done_r;
  assign o_sqrt_n0 = root_r;
  assign o_inv_mant = n0_zero ? ZERO_MANT : quot_r;
  assign o_inv_exp = n0_zero ? ZERO_EXP : inv_exp_r;
  assign o_n0_zero = n0_zero;
  assign o_limit = limit_r;

  // L_N0 is lg4(0) = 0 with N0 = 0, as with the smallest nonzero N0
  ank_lg4 u_lg4 (
      .i_value(root_r),
      .o_lg4  (o_l_n0)
  );

`ifndef SYNTHESIS
  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> !i_start);

  a_limit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_limit <= tones_r)
  else $error("LIMIT %0d above the %0d tones", o_limit, tones_r);

  a_mantissa_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_ITER) && !n0_zero |-> mant_r[INV_MANT_W-1]);
`endif

endmodule
