// Last stage of the sorted QRD, one word per matrix
//
// Only one matrix column is left here, so we join it with the four Q^H
// columns into one five-column word. That way the last row of Q^H comes out
// in the same clock as the last row of R instead of one clock behind it.
module ank_qrd_last
  import ank_pkg::*;
#(
    parameter int unsigned SB_W = 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_phase,
    input  logic                                            i_valid,
    input  logic                                            i_half,
    input  logic    [ANT_MAX-1:0][ANT_MAX-1:0][2*QRD_W-1:0] i_word,
    input  logic                                            i_valid_b,
    input  logic                                            i_half_b,
    input  logic    [ANT_MAX-1:0][ANT_MAX-1:0][2*QRD_W-1:0] i_word_b,
    input  logic    [   SB_W-1:0]                           i_sb,
    input  logic                                            i_sb_live,
    output logic                                            o_valid,
    output cplx16_t [  ANT_MAX:0]                           o_q16,
    output logic    [   SB_W-1:0]                           o_sb
);

  localparam int unsigned STAGE = ANT_MAX - 1;
  localparam int unsigned ROWS = ANT_MAX + 1;
  localparam int unsigned COLS = ANT_MAX + 1;
  localparam int unsigned PASS_LAT = 2 + QRD_ITER / 2;
  localparam int unsigned PASSES = 4;
  localparam bit SHIFT_PHASE = 1'((STAGE + 1) % 2);



  if ($bits(qrd_sb_t) != SB_W) begin : g_bad_width
    $error("sideband width %0d does not match %0d", $bits(qrd_sb_t), SB_W);
  end

  cplx_w_t [ANT_MAX-1:0][ANT_MAX-1:0] word_a;
  cplx_w_t [ANT_MAX-1:0][ANT_MAX-1:0] word_b;
  qrd_sb_t sb_in;
  logic head;

  assign word_a = i_word;
  assign word_b = i_word_b;
  assign sb_in  = i_sb;
  assign head   = i_valid && !i_half;

  // Join the pivot column with the Q^H columns
  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_nxt;
  logic [ROWS-1:0] neg_nxt;

  always_comb begin
    word_p0_nxt = '0;
    for (int r = 0; r < ANT_MAX; r++) begin
      word_p0_nxt[r][0] = word_a[r][STAGE];
      for (int c = 0; c < ANT_MAX; c++) begin
        word_p0_nxt[r][c+1] = word_b[r][c];
      end
      neg_nxt[r]   = word_a[r][STAGE].re[QRD_W-1];
      vin_x_nxt[r] = neg_nxt[r] ? -word_a[r][STAGE].re : word_a[r][STAGE].re;
      vin_y_nxt[r] = neg_nxt[r] ? -word_a[r][STAGE].im : word_a[r][STAGE].im;
    end

    word_p0_nxt[ROWS-1][0].re = QRD_W'(sb_in.ext[STAGE]) << QRD_GUARD;
    vin_x_nxt[ROWS-1] = QRD_W'(sb_in.ext[STAGE]) << QRD_GUARD;
    vin_y_nxt[ROWS-1] = '0;
    neg_nxt[ROWS-1] = 1'b0;
  end

  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_r;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_r;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_r;
  logic [ROWS-1:0] neg_r;
  qrd_sb_t sb_p0_r;
  logic valid_p0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_p0_r <= 1'b0;
    end else begin
      valid_p0_r <= head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head) begin
      word_p0_r <= word_p0_nxt;
      vin_x_r   <= vin_x_nxt;
      vin_y_r   <= vin_y_nxt;
      neg_r     <= neg_nxt;
      sb_p0_r   <= sb_in;
    end
  end

  // Slot marks beside the sideband
  logic [PASSES*PASS_LAT/2:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else if (i_phase == SHIFT_PHASE) begin
      live_r <= {live_r[PASSES*PASS_LAT/2-1:0], head};
    end
  end

  // Four passes
  logic [PASSES:0] pass_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every word here is whole, and only the last pass's row 0 is a result
  logic [PASSES:0] pass_half;
  cplx16_t [PASSES-1:0][COLS-1:0] pass_q16;
  logic [PASSES:0][ROWS-1:0][COLS-1:0][2*QRD_W-1:0] pass_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_valid[0] = valid_p0_r;
  assign pass_half[0]  = 1'b0;
  assign pass_word[0]  = word_p0_r;

  ank_qrd_pass #(
      .KIND(1),
      .COLS(COLS),
      .PIV (0),
      .FULL(1'b1),
      .NV  (ROWS)
  ) u_pass1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pass_valid[0]),
      .i_half (pass_half[0]),
      .i_word (pass_word[0]),
      .i_vin_x(vin_x_r),
      .i_vin_y(vin_y_r),
      .i_neg  (neg_r),
      .o_valid(pass_valid[1]),
      .o_half (pass_half[1]),
      .o_word (pass_word[1]),
      .o_q16  (pass_q16[0])
  );

  for (genvar k = 2; k <= PASSES; k++) begin : g_fold
    localparam int unsigned NV = (k == 2) ? 2 : 1;
    logic [NV-1:0][QRD_W-1:0] vin_x;
    logic [NV-1:0][QRD_W-1:0] vin_y;

    if (k == 2) begin : g_pairs
      assign vin_x = {pass_word[k-1][2][0][QRD_W-1:0], pass_word[k-1][0][0][QRD_W-1:0]};
      assign vin_y = {pass_word[k-1][3][0][QRD_W-1:0], pass_word[k-1][1][0][QRD_W-1:0]};
    end else if (k == 3) begin : g_pair
      assign vin_x = pass_word[k-1][0][0][QRD_W-1:0];
      assign vin_y = pass_word[k-1][2][0][QRD_W-1:0];
    end else begin : g_pair
      assign vin_x = pass_word[k-1][0][0][QRD_W-1:0];
      assign vin_y = pass_word[k-1][ROWS-1][0][QRD_W-1:0];
    end

    ank_qrd_pass #(
        .KIND(k),
        .COLS(COLS),
        .PIV (0),
        .FULL(1'b1),
        .NV  (NV)
    ) u_pass (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pass_valid[k-1]),
        .i_half (pass_half[k-1]),
        .i_word (pass_word[k-1]),
        .i_vin_x(vin_x),
        .i_vin_y(vin_y),
        .i_neg  ('0),
        .o_valid(pass_valid[k]),
        .o_half (pass_half[k]),
        .o_word (pass_word[k]),
        .o_q16  (pass_q16[k-1])
    );
  end

  // Sideband, one step every two clocks
  ank_qrd_delay #(
      .WIDTH(SB_W),
      .DEPTH(PASSES * PASS_LAT / 2)
  ) u_sb_delay (
      .i_clk (i_clk),
      .i_en  (i_phase == SHIFT_PHASE),
      .i_data(sb_p0_r),
      .o_data(o_sb)
  );

  assign o_valid = pass_valid[PASSES];
  assign o_q16   = pass_q16[PASSES-1];

`ifndef SYNTHESIS
  a_sideband_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> i_phase == SHIFT_PHASE && i_sb_live)
  else $error("last stage: matrix without its sideband");

  a_sideband_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase != SHIFT_PHASE |-> o_valid == live_r[PASSES*PASS_LAT/2])
  else $error("last stage: sideband and matrix out of step");

  // The second half is taken one register earlier, in the same clock
  a_halves_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> i_valid_b && i_half_b)
  else $error("last stage: Q^H half missing at the join");
`endif

endmodule
