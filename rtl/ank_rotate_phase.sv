// Phase multiply of z by the stream phasors of a pilot table entry.
//
// Row m of z is turned by P_k of its stream k = perm[m], taken from the entry
// of the vector's parity. We register the selected phasors with z, multiply in
// the next clock and leave the rounded and saturated sum combinational, so the
// rotator registers it ROT_PILOT_LAT clocks after z would have left. A vector
// that is not tracked is turned by exactly (2^14, 0), which returns z unchanged.
module ank_rotate_phase
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                      i_valid,
    input cplx_z_t      [ANT_MAX-1:0]                i_z,
    input logic                                      i_zsat,
    input logic                                      i_tracked,
    input logic                                      i_parity,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [ANT_MAX-1:0][ANT_IDX_W-1:0] i_perm,
    input pilot_entry_t [        1:0]                i_table,
    /* verilator lint_on UNUSEDSIGNAL */

    output cplx_z_t [ANT_MAX-1:0] o_z,
    output logic                  o_zsat
);

  localparam int unsigned PROD_W = Z_W + PH_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam logic signed [SUM_W-1:0] Z_POS = SUM_W'({1'b0, {(Z_W - 1) {1'b1}}});
  localparam logic signed [SUM_W-1:0] Z_NEG = -(SUM_W'(1) <<< (Z_W - 1));
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (PH_FRAC - 1);

  typedef struct packed {
    logic signed [PROD_W-1:0] rr;
    logic signed [PROD_W-1:0] ii;
    logic signed [PROD_W-1:0] ri;
    logic signed [PROD_W-1:0] ir;
  } prod_t;

  // Phasor of each row
  phasor_t [ANT_MAX-1:0] phasor_nxt;

  always_comb begin
    phasor_nxt = '0;
    for (int m = 0; m < N_ANT; m++) begin
      phasor_nxt[m] = i_tracked ? i_table[i_parity].stream[i_perm[m]] : PHASOR_ONE;
    end
  end

  // Stage 1: z and the selected phasors
  logic                  valid1_r;
  cplx_z_t [ANT_MAX-1:0] z1_r;
  phasor_t [ANT_MAX-1:0] phasor1_r;
  logic                  zsat1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      z1_r      <= i_z;
      phasor1_r <= phasor_nxt;
      zsat1_r   <= i_zsat;
    end
  end

  // Stage 2: the products
  prod_t [ANT_MAX-1:0] prod2_r;
  logic                zsat2_r;

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      zsat2_r <= zsat1_r;
      prod2_r <= '0;
      for (int m = 0; m < N_ANT; m++) begin
        prod2_r[m].rr <= z1_r[m].re * phasor1_r[m].re;
        prod2_r[m].ii <= z1_r[m].im * phasor1_r[m].im;
        prod2_r[m].ri <= z1_r[m].re * phasor1_r[m].im;
        prod2_r[m].ir <= z1_r[m].im * phasor1_r[m].re;
      end
    end
  end

  // Sums, rounding and saturation
  function automatic logic signed [Z_W-1:0] turn(input logic signed [SUM_W-1:0] sum,
                                                 output logic saturated);
    logic signed [SUM_W-1:0] rounded;
    rounded   = (sum + HALF) >>> PH_FRAC;
    saturated = 1'b1;
    if (rounded > Z_POS) return Z_POS[Z_W-1:0];
    if (rounded < Z_NEG) return Z_NEG[Z_W-1:0];
    saturated = 1'b0;
    return rounded[Z_W-1:0];
  endfunction

  always_comb begin
    o_z    = '0;
    o_zsat = zsat2_r;
    for (int m = 0; m < N_ANT; m++) begin
      logic sat_re;
      logic sat_im;
      o_z[m].re = turn(SUM_W'(prod2_r[m].rr) - SUM_W'(prod2_r[m].ii), sat_re);
      o_z[m].im = turn(SUM_W'(prod2_r[m].ri) + SUM_W'(prod2_r[m].ir), sat_im);
      o_zsat |= sat_re || sat_im;
    end
  end

`ifndef SYNTHESIS
  logic tracked1_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tracked1_r <= i_tracked;
    end
  end

  a_untracked_phasor_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid1_r && !tracked1_r) |-> (phasor1_r[N_ANT-1:0] == {N_ANT{PHASOR_ONE}}))
  else $error("ank_rotate_phase: untracked vector with a phasor other than 1");

  a_untracked_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid1_r && !tracked1_r) |=> (o_z[N_ANT-1:0] == $past(
      z1_r[N_ANT-1:0]
  )) && (o_zsat == $past(
      zsat1_r
  )))
  else $error("ank_rotate_phase: untracked vector changed by the phase multiply");
`endif

endmodule
