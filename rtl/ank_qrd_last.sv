// Last stage of the sorted QRD, one word per matrix
//
// Only one matrix column is left here, so we join it with the N_ANT Q^H
// columns into one word of N_ANT + 1 columns. That way the last row of Q^H
// comes out in the same clock as the last row of R instead of one clock
// behind it. There is no pick, because the column left is the pivot.
module ank_qrd_last
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4,
    localparam int unsigned COL_W = meta_perm_bits(N_ANT),
    localparam int unsigned WORD_IDX_W = $clog2(qrd_ii(N_ANT))
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic     [WORD_IDX_W-1:0]            i_phase,
    input  logic                                 i_valid,
    input  logic     [WORD_IDX_W-1:0]            i_slot,
    input  cplx_w_t  [     N_ANT-1:0][N_ANT-1:0] i_word,
    input  logic                                 i_valid_b,
    input  logic     [WORD_IDX_W-1:0]            i_slot_b,
    input  cplx_w_t  [     N_ANT-1:0][N_ANT-1:0] i_word_b,
    input  qrd_tag_t                             i_tag,
    input  logic     [      IQ_W-1:0]            i_ext,
    input  logic     [     N_ANT-1:0][COL_W-1:0] i_col,
    input  cplx16_t  [     N_ANT-2:0][N_ANT-1:0] i_rrow,
    input  logic                                 i_sb_live,
    output logic                                 o_valid,
    output cplx16_t  [       N_ANT:0]            o_q16,
    output qrd_tag_t                             o_tag,
    output logic     [     N_ANT-1:0][COL_W-1:0] o_col,
    output cplx16_t  [     N_ANT-2:0][N_ANT-1:0] o_rrow
);

  localparam int unsigned STAGE = N_ANT - 1;
  localparam int unsigned ROWS = N_ANT + 1;
  localparam int unsigned COLS = N_ANT + 1;
  localparam int unsigned SHIFT_PHASE = (STAGE + 1) % 2;

  if (qrd_ii(N_ANT) != 2) begin : g_bad_size
    $error("the joined last stage takes two words a matrix, not %0d", qrd_ii(N_ANT));
  end

  typedef struct packed {
    qrd_tag_t                       tag;
    logic [N_ANT-1:0][COL_W-1:0]    col;
    cplx16_t [N_ANT-2:0][N_ANT-1:0] rrow;
  } side_t;

  logic head;

  assign head = i_valid && i_slot == '0;

  // Join the pivot column with the Q^H columns
  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_nxt;
  logic [ROWS-1:0] neg_nxt;
  side_t side_p0_nxt;

  always_comb begin
    word_p0_nxt = '0;
    for (int r = 0; r < N_ANT; r++) begin
      word_p0_nxt[r][0] = i_word[r][STAGE];
      for (int c = 0; c < N_ANT; c++) begin
        word_p0_nxt[r][c+1] = i_word_b[r][c];
      end
      neg_nxt[r]   = i_word[r][STAGE].re[QRD_W-1];
      vin_x_nxt[r] = neg_nxt[r] ? -i_word[r][STAGE].re : i_word[r][STAGE].re;
      vin_y_nxt[r] = neg_nxt[r] ? -i_word[r][STAGE].im : i_word[r][STAGE].im;
    end

    word_p0_nxt[ROWS-1][0].re = QRD_W'(i_ext) << QRD_GUARD;
    vin_x_nxt[ROWS-1] = QRD_W'(i_ext) << QRD_GUARD;
    vin_y_nxt[ROWS-1] = '0;
    neg_nxt[ROWS-1] = 1'b0;

    side_p0_nxt.tag = i_tag;
    side_p0_nxt.col = i_col;
    side_p0_nxt.rrow = i_rrow;
  end

  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_r;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_r;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_r;
  logic [ROWS-1:0] neg_r;
  side_t side_p0_r;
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
      side_p0_r <= side_p0_nxt;
    end
  end

  // Passes over whole words, and the sideband beside them
  side_t side_g;
  logic live_g;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the rounded row 0 is a result here
  logic [WORD_IDX_W-1:0] slot_g;
  cplx_w_t [ROWS-1:0][COLS-1:0] word_g;
  /* verilator lint_on UNUSEDSIGNAL */

  ank_qrd_chain #(
      .N_ANT(N_ANT),
      .COLS(COLS),
      .PIV(0),
      .FULL(1'b1),
      .SIDE_W($bits(side_t)),
      .SHIFT_PHASE(SHIFT_PHASE)
  ) u_chain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_head (head),
      .i_side (side_p0_r),
      .i_valid(valid_p0_r),
      .i_slot ('0),
      .i_word (word_p0_r),
      .i_vin_x(vin_x_r),
      .i_vin_y(vin_y_r),
      .i_neg  (neg_r),
      .o_valid(o_valid),
      .o_slot (slot_g),
      .o_word (word_g),
      .o_q16  (o_q16),
      .o_live (live_g),
      .o_side (side_g)
  );

  assign o_tag  = side_g.tag;
  assign o_col  = side_g.col;
  assign o_rrow = side_g.rrow;

`ifndef SYNTHESIS
  a_sideband_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> i_phase == WORD_IDX_W'(SHIFT_PHASE) && i_sb_live)
  else $error("last stage: matrix without its sideband");

  a_sideband_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase != WORD_IDX_W'(SHIFT_PHASE) |-> o_valid == live_g)
  else $error("last stage: sideband and matrix out of step");

  // The second half is taken one register earlier, in the same clock
  a_halves_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> i_valid_b && i_slot_b == 1'b1)
  else $error("last stage: Q^H half missing at the join");
`endif

endmodule
