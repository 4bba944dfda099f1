// Distance and PED of one branch, three clocks from |u| and the level to the PED.
// The parent PED and the level's penalty come one clock after the other inputs.
module ank_mcu_branch
  import ank_pkg::*;
#(
    parameter  int unsigned MULT_W    = IQ_W + 4,
    parameter  int unsigned QAM_MAX   = 3,
    localparam int unsigned ODD_IDX_W = (QAM_MAX > 1) ? QAM_MAX : 1,
    localparam int unsigned LEVELS    = 2 << QAM_MAX,
    localparam int unsigned PENALTY_W = PED_W + 2
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  logic [      U_W-1:0]                i_mag_u,
    input  logic [   MULT_W-1:0]                i_mult_odd  [(1 << QAM_MAX)],
    input  logic [ODD_IDX_W-1:0]                i_mag,
    input  logic                                i_far,
    input  logic [PAM_IDX_W-1:0]                i_idx,
    input  logic [    PED_W-1:0]                i_parent_ped,
    input  logic [   LEVELS-1:0][PENALTY_W-1:0] i_penalty,
    output logic                                o_valid,
    output logic [    PED_W-1:0]                o_ped,
    output logic [PAM_IDX_W-1:0]                o_idx
);

  // Any |e| of 2^17 or more saturates the PED whatever the parent
  localparam int unsigned E_CLAMP_W = (PED_W + PED_SHIFT) / 2 + 1;
  localparam int signed E_LIMIT = 2 ** (E_CLAMP_W - 1) - 1;
  localparam int unsigned IDX_BITS = pam_idx_bits(QAM_MAX);

  logic signed [        E_W-1:0] e;
  logic signed [  E_CLAMP_W-1:0] e_r;
  logic                          e_sat_r;
  logic                          valid_r1;
  logic        [  PAM_IDX_W-1:0] idx_r1;
  // The PED shift drops the low bits, and a clamped e leaves the top ones zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [2*E_CLAMP_W-1:0] square;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      PED_W-1:0] incr_r;
  logic                          incr_sat_r;
  logic                          valid_r2;
  logic        [  PAM_IDX_W-1:0] idx_r2;
  logic        [    PENALTY_W:0] base_sum;
  logic        [        PED_W:0] base_r;
  logic        [      PED_W+1:0] ped_sum;
  logic        [     MULT_W-1:0] mult_odd;

  // |e| = ||u| - |R| t|, the sign of u and R taken out by the table
  assign mult_odd = i_mult_odd[i_mag];
  assign e = i_far ? E_W'(i_mag_u) + E_W'(mult_odd) : E_W'(i_mag_u) - E_W'(mult_odd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r1 <= 1'b0;
    end else begin
      valid_r1 <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    e_r     <= e[E_CLAMP_W-1:0];
    e_sat_r <= (e > E_W'(E_LIMIT)) || (e < -E_W'(E_LIMIT));
    idx_r1  <= i_idx;
  end

  assign square = e_r * e_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r2 <= 1'b0;
    end else begin
      valid_r2 <= valid_r1;
    end
  end

  // Parent and penalty, held at 2^20 once they reach it
  assign base_sum = (PENALTY_W + 1)'(i_parent_ped) +
      (PENALTY_W + 1)'(i_penalty[idx_r1[IDX_BITS-1:0]]);

  always_ff @(posedge i_clk) begin
    incr_r     <= square[PED_SHIFT+:PED_W];
    incr_sat_r <= e_sat_r;
    idx_r2     <= idx_r1;
    base_r     <= (base_sum[PENALTY_W:PED_W] != '0) ? {1'b1, PED_W'(0)} : base_sum[PED_W:0];
  end

  assign ped_sum = (PED_W + 2)'(base_r) + (PED_W + 2)'(incr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r2;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ped <= (incr_sat_r || (ped_sum[PED_W+1:PED_W] != '0)) ? PED_MAX : ped_sum[PED_W-1:0];
    o_idx <= idx_r2;
  end

endmodule
