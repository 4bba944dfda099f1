// u of one path on the first stage of a stage pair
//
// We form uc = z[m] - sum off[k-1] * s(pair p-k) over the symbols the path
// decided on the rows below, with every product built by shift-add from the
// level's magnitude bits. The symbols are decoded in the input clock, the
// products need the R slice of the next clock, and the sum follows in the
// clock after that, so |Re uc|, its sign and Im uc leave three clocks after
// the inputs.
module ank_mcu_u
  import ank_pkg::*;
#(
    parameter int unsigned PAIR    = 1,
    parameter int unsigned QAM_MAX = 3
) (
    input  logic                                        i_clk,
    // Out of reset with a valid path in the sum's clock; only the range check
    // below reads it
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                        i_check,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [LAYERS_MAX-1:0][PAM_IDX_W-1:0] i_hist,
    input  qam_e        [   ANT_MAX-1:0]                i_qam_below,
    input  cplx_z_t                                     i_z,
    input  cplx16_t     [   ANT_MAX-2:0]                i_off,
    output logic        [       U_W-1:0]                o_mag,
    output logic                                        o_neg,
    output logic signed [       U_W-1:0]                o_im
);

  localparam int unsigned TERMS = (PAIR > 1) ? PAIR - 1 : 1;
  localparam int unsigned PROD_W = IQ_W + 5;
  // Level magnitudes go up to L - 1 of the build's largest constellation
  localparam int unsigned MAG_BITS = pam_idx_bits(QAM_MAX);

  // Level magnitude bits and sign of one decided symbol component
  typedef struct packed {
    logic [3:0] mag;
    logic       neg;
  } level_t;

  function automatic level_t decode_level(logic [PAM_IDX_W-1:0] idx, qam_e qam);
    logic signed [5:0] level;
    level = 6'sd2 * $signed({2'b00, idx}) - 6'($signed(pam_levels(qam) - 1));
    decode_level.neg = level[5];
    decode_level.mag = level[5] ? 4'(-level) : 4'(level);
  endfunction

  function automatic logic signed [PROD_W-1:0] times_level(logic signed [IQ_W-1:0] value,
                                                           level_t level);
    logic signed [PROD_W-1:0] sum;
    sum = '0;
    for (int bit_pos = 0; bit_pos < MAG_BITS; bit_pos++) begin
      if (level.mag[bit_pos]) begin
        sum = sum + (PROD_W'(value) <<< bit_pos);
      end
    end
    return level.neg ? -sum : sum;
  endfunction

  level_t                   sym_i_r  [TERMS];
  level_t                   sym_q_r  [TERMS];
  cplx_z_t                  z_r1;
  cplx_z_t                  z_r2;
  logic signed [PROD_W-1:0] re_by_i  [TERMS];
  logic signed [PROD_W-1:0] re_by_q  [TERMS];
  logic signed [PROD_W-1:0] im_by_i  [TERMS];
  logic signed [PROD_W-1:0] im_by_q  [TERMS];
  logic signed [PROD_W-1:0] prod_re_r[TERMS];
  logic signed [PROD_W-1:0] prod_im_r[TERMS];
  logic signed [   U_W-1:0] u_re;
  logic signed [   U_W-1:0] u_re_neg;
  logic signed [   U_W-1:0] u_im;

  // Decode the decided symbols of rows m+1 .. m+p-1
  always_ff @(posedge i_clk) begin
    for (int k = 1; k <= TERMS; k++) begin
      if (PAIR > 1) begin
        sym_i_r[k-1] <= decode_level(i_hist[2*(PAIR-k)-2], i_qam_below[k-1]);
        sym_q_r[k-1] <= decode_level(i_hist[2*(PAIR-k)-1], i_qam_below[k-1]);
      end else begin
        sym_i_r[k-1] <= '0;
        sym_q_r[k-1] <= '0;
      end
    end
    z_r1 <= i_z;
  end

  // Products off * s, real and imaginary
  always_comb begin
    for (int k = 0; k < TERMS; k++) begin
      re_by_i[k] = times_level(i_off[k].re, sym_i_r[k]);
      re_by_q[k] = times_level(i_off[k].re, sym_q_r[k]);
      im_by_i[k] = times_level(i_off[k].im, sym_i_r[k]);
      im_by_q[k] = times_level(i_off[k].im, sym_q_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TERMS; k++) begin
      prod_re_r[k] <= re_by_i[k] - im_by_q[k];
      prod_im_r[k] <= re_by_q[k] + im_by_i[k];
    end
    z_r2 <= z_r1;
  end

  // uc and its negation side by side, so |Re uc| needs only a select
  always_comb begin
    u_re     = U_W'(z_r2.re);
    u_re_neg = -U_W'(z_r2.re);
    u_im     = U_W'(z_r2.im);
    if (PAIR > 1) begin
      for (int k = 0; k < TERMS; k++) begin
        u_re     = u_re - U_W'(prod_re_r[k]);
        u_re_neg = u_re_neg + U_W'(prod_re_r[k]);
        u_im     = u_im - U_W'(prod_im_r[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_neg <= u_re[U_W-1];
    o_mag <= u_re[U_W-1] ? u_re_neg : u_re;
    o_im  <= u_im;
  end

`ifndef SYNTHESIS
  // uc fits U_W bits because every row of R is bounded by the Frobenius norm
  // of the normalized matrix. R slices drawn at random can break that bound.
  localparam int unsigned WIDE_W = U_W + 4;

  logic signed [WIDE_W-1:0] wide_re;
  logic signed [WIDE_W-1:0] wide_im;

  always_comb begin
    wide_re = WIDE_W'(z_r2.re);
    wide_im = WIDE_W'(z_r2.im);
    if (PAIR > 1) begin
      for (int k = 0; k < TERMS; k++) begin
        wide_re = wide_re - WIDE_W'(prod_re_r[k]);
        wide_im = wide_im - WIDE_W'(prod_im_r[k]);
      end
    end
  end

  // The registers of an invalid path hold whatever they held, so the bound is
  // checked on valid paths alone
  a_u_range :
  assert property (@(posedge i_clk) i_check |-> (wide_re == WIDE_W'(u_re)) && (wide_im == WIDE_W'(u_im)))
  else $error("ank_mcu_u: uc (%0d, %0d) beyond %0d bits", wide_re, wide_im, U_W);
`endif

endmodule
