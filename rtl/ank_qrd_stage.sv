// One multiplexed stage of the sorted QRD: pivot pick, passes, downdate
//
// The pick moves the chosen column to position STAGE of every row, so the
// passes are wired to a fixed pivot and the positions end in detection order.
// A matrix travels as two words on consecutive clocks (matrix columns, then
// the Q^H columns). The per-matrix sideband moves once every two clocks beside
// it, and each pick swaps the held R rows the same way as the working rows.
module ank_qrd_stage
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4,
    parameter int unsigned STAGE = 0,
    localparam int unsigned COL_W = meta_perm_bits(N_ANT)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_phase,
    input  logic                                 i_valid,
    input  logic                                 i_half,
    input  cplx_w_t  [ N_ANT-1:0][    N_ANT-1:0] i_word,
    input  qrd_tag_t                             i_tag,
    input  logic     [ N_ANT-1:0][     IQ_W-1:0] i_ext,
    input  logic     [ N_ANT-1:0][   NORM_W-1:0] i_norm,
    input  logic     [ N_ANT-1:0][COL_W-1:0] i_col,
    input  cplx16_t  [ N_ANT-2:0][    N_ANT-1:0] i_rrow,
    input  logic                                 i_sb_live,
    output logic                                 o_valid,
    output logic                                 o_half,
    output cplx_w_t  [ N_ANT-1:0][    N_ANT-1:0] o_word,
    output logic                                 o_valid_early,
    output logic                                 o_half_early,
    output cplx_w_t  [ N_ANT-1:0][    N_ANT-1:0] o_word_early,
    output qrd_tag_t                             o_tag,
    output logic     [ N_ANT-1:0][     IQ_W-1:0] o_ext,
    output logic     [ N_ANT-1:0][   NORM_W-1:0] o_norm,
    output logic     [ N_ANT-1:0][COL_W-1:0] o_col,
    output cplx16_t  [ N_ANT-2:0][    N_ANT-1:0] o_rrow,
    output logic                                 o_sb_live,
    output logic                                 o_g_valid,
    output logic                                 o_g_half,
    output cplx16_t  [ N_ANT-1:0]                o_g_q16,
    output logic                                 o_g_bank,
    output logic     [TONE_W-1:0]                o_g_tone
);

  localparam int unsigned ROWS = N_ANT + 1;
  localparam int unsigned COLS = N_ANT;
  // Matrices enter on even clocks and a stage lasts 3 clocks plus 8 a pass,
  // an odd number, so the pick of stage i sees the first half of a matrix on
  // clocks of parity i + 1
  localparam bit SHIFT_PHASE = 1'((STAGE + 1) % 2);
  localparam int unsigned KEY_W = 1 + NORM_W + COL_W;
  localparam int unsigned POS_W = $clog2(N_ANT);

  typedef struct packed {
    qrd_tag_t                        tag;
    logic [N_ANT-1:0][IQ_W-1:0]      ext;
    logic [N_ANT-1:0][NORM_W-1:0]    norm;
    logic [N_ANT-1:0][COL_W-1:0] col;
    cplx16_t [N_ANT-2:0][N_ANT-1:0]  rrow;
  } side_t;

  side_t side_in;

  assign side_in.tag  = i_tag;
  assign side_in.ext  = i_ext;
  assign side_in.norm = i_norm;
  assign side_in.col  = i_col;
  assign side_in.rrow = i_rrow;

  // Pivot pick among positions STAGE and up, absent streams last
  logic [N_ANT-1:0][KEY_W-1:0] key;
  logic [N_ANT-1:0] win;
  logic [POS_W-1:0] pick;

  always_comb begin
    for (int j = 0; j < N_ANT; j++) begin
      if (STREAMS_W'(i_col[j]) >= i_tag.nstreams) begin
        key[j] = {1'b1, {NORM_W{1'b0}}, i_col[j]};
      end else begin
        key[j] = {1'b0, i_norm[j], i_col[j]};
      end
    end

    for (int j = 0; j < N_ANT; j++) begin
      win[j] = 1'b0;
    end
    for (int j = STAGE; j < N_ANT; j++) begin
      win[j] = 1'b1;
      for (int k = STAGE; k < N_ANT; k++) begin
        if (k != j && key[k] < key[j]) win[j] = 1'b0;
      end
    end

    pick = POS_W'(STAGE);
    for (int j = STAGE; j < N_ANT; j++) begin
      if (win[j]) pick = POS_W'(j);
    end
  end

  // Swap of positions STAGE and pick
  function automatic logic [POS_W-1:0] source(int unsigned j, logic [POS_W-1:0] chosen);
    logic [POS_W-1:0] position;
    if (j == STAGE) begin
      position = chosen;
    end else if (POS_W'(j) == chosen) begin
      position = POS_W'(STAGE);
    end else begin
      position = POS_W'(j);
    end
    return position;
  endfunction

  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_nxt;
  logic [ROWS-1:0] neg_nxt;
  side_t side_p0_nxt;
  logic [N_ANT-1:0][N_ANT-1:0][QRD_W-1:0] cand_x;
  logic [N_ANT-1:0][N_ANT-1:0][QRD_W-1:0] cand_y;
  logic [N_ANT-1:0][N_ANT-1:0] cand_neg;

  always_comb begin
    // Pivot pairs of every candidate, flipped into the right half-plane
    for (int r = 0; r < N_ANT; r++) begin
      for (int j = 0; j < N_ANT; j++) begin
        cand_neg[r][j] = i_word[r][j].re[QRD_W-1];
        cand_x[r][j]   = cand_neg[r][j] ? -i_word[r][j].re : i_word[r][j].re;
        cand_y[r][j]   = cand_neg[r][j] ? -i_word[r][j].im : i_word[r][j].im;
      end
    end

    side_p0_nxt = side_in;
    for (int j = 0; j < N_ANT; j++) begin
      side_p0_nxt.ext[j]  = side_in.ext[source(j, pick)];
      side_p0_nxt.norm[j] = side_in.norm[source(j, pick)];
      side_p0_nxt.col[j]  = side_in.col[source(j, pick)];
      for (int m = 0; m < N_ANT - 1; m++) begin
        side_p0_nxt.rrow[m][j] = side_in.rrow[m][source(j, pick)];
      end
    end

    word_p0_nxt = '0;
    for (int r = 0; r < N_ANT; r++) begin
      for (int j = 0; j < COLS; j++) begin
        word_p0_nxt[r][j] = i_half ? i_word[r][j] : i_word[r][source(j, pick)];
      end
      vin_x_nxt[r] = cand_x[r][pick];
      vin_y_nxt[r] = cand_y[r][pick];
      neg_nxt[r]   = cand_neg[r][pick];
    end

    // The pivot's extension row enters with its one entry
    if (!i_half) begin
      word_p0_nxt[ROWS-1][STAGE].re = QRD_W'(i_ext[pick]) << QRD_GUARD;
    end
    vin_x_nxt[ROWS-1] = QRD_W'(i_ext[pick]) << QRD_GUARD;
    vin_y_nxt[ROWS-1] = '0;
    neg_nxt[ROWS-1]   = 1'b0;
  end

  // Pass 1 input
  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_r;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_r;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_r;
  logic [ROWS-1:0] neg_r;
  side_t side_p0_r;
  logic valid_p0_r;
  logic half_p0_r;
  logic head;

  assign head = i_valid && !i_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_p0_r <= 1'b0;
      half_p0_r  <= 1'b0;
    end else begin
      valid_p0_r <= i_valid;
      half_p0_r  <= i_half;
    end
  end

  always_ff @(posedge i_clk) begin
    word_p0_r <= word_p0_nxt;
    if (head) begin
      vin_x_r <= vin_x_nxt;
      vin_y_r <= vin_y_nxt;
      neg_r   <= neg_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head) begin
      side_p0_r <= side_p0_nxt;
    end
  end

  // Passes, and the sideband beside them
  cplx16_t [COLS-1:0] q16_g;
  logic valid_g;
  logic half_g;
  side_t side_g;
  logic live_g;
  /* verilator lint_off UNUSEDSIGNAL */
  // Row 0 leaves through the rounded result instead
  cplx_w_t [ROWS-1:0][COLS-1:0] word_g;
  /* verilator lint_on UNUSEDSIGNAL */

  ank_qrd_chain #(
      .N_ANT(N_ANT),
      .COLS(COLS),
      .PIV(STAGE),
      .FULL(1'b0),
      .SIDE_W($bits(side_t)),
      .SHIFT_PHASE(SHIFT_PHASE)
  ) u_chain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(i_phase),
      .i_head (head),
      .i_side (side_p0_r),
      .i_valid(valid_p0_r),
      .i_half (half_p0_r),
      .i_word (word_p0_r),
      .i_vin_x(vin_x_r),
      .i_vin_y(vin_y_r),
      .i_neg  (neg_r),
      .o_valid(valid_g),
      .o_half (half_g),
      .o_word (word_g),
      .o_q16  (q16_g),
      .o_live (live_g),
      .o_side (side_g)
  );

  // Downdate of the norms still to be picked
  logic signed [N_ANT-1:0][2*IQ_W-1:0] square_re;
  logic signed [N_ANT-1:0][2*IQ_W-1:0] square_im;
  logic [N_ANT-1:0][NORM_W:0] square_r;
  cplx16_t [N_ANT-1:0] rrow_r;
  side_t side_out_nxt;
  side_t side_out_r;
  logic live_out_r;

  always_comb begin
    for (int j = 0; j < N_ANT; j++) begin
      square_re[j] = q16_g[j].re * q16_g[j].re;
      square_im[j] = q16_g[j].im * q16_g[j].im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_g && !half_g) begin
      for (int j = 0; j < N_ANT; j++) begin
        square_r[j] <= {1'b0, square_re[j]} + {1'b0, square_im[j]};
      end
      rrow_r <= q16_g;
    end
  end

  always_comb begin
    side_out_nxt = side_g;
    for (int j = STAGE + 1; j < N_ANT; j++) begin
      if ((NORM_W + 1)'(side_g.norm[j]) > square_r[j]) begin
        side_out_nxt.norm[j] = NORM_W'((NORM_W + 1)'(side_g.norm[j]) - square_r[j]);
      end else begin
        side_out_nxt.norm[j] = '0;
      end
    end
    side_out_nxt.rrow[STAGE] = rrow_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_phase == SHIFT_PHASE) begin
      side_out_r <= side_out_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_out_r <= 1'b0;
    end else if (i_phase == SHIFT_PHASE) begin
      live_out_r <= live_g;
    end
  end

  // Rows 1 to N_ANT go on as the next stage's rows 0 to N_ANT - 1
  cplx_w_t [N_ANT-1:0][COLS-1:0] word_d1_r;
  cplx_w_t [N_ANT-1:0][COLS-1:0] word_d2_r;
  logic [1:0] valid_d_r;
  logic [1:0] half_d_r;

  always_ff @(posedge i_clk) begin
    word_d1_r <= word_g[ROWS-1:1];
    word_d2_r <= word_d1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d_r <= '0;
      half_d_r  <= '0;
    end else begin
      valid_d_r <= {valid_d_r[0], valid_g};
      half_d_r  <= {half_d_r[0], half_g};
    end
  end

  assign o_valid       = valid_d_r[1];
  assign o_half        = half_d_r[1];
  assign o_word        = word_d2_r;
  assign o_valid_early = valid_d_r[0];
  assign o_half_early  = half_d_r[0];
  assign o_word_early  = word_d1_r;
  assign o_tag         = side_out_r.tag;
  assign o_ext         = side_out_r.ext;
  assign o_norm        = side_out_r.norm;
  assign o_col         = side_out_r.col;
  assign o_rrow        = side_out_r.rrow;
  assign o_sb_live     = live_out_r;
  assign o_g_valid     = valid_g;
  assign o_g_half      = half_g;
  assign o_g_q16       = q16_g;
  assign o_g_bank      = side_g.tag.bank;
  assign o_g_tone      = side_g.tag.tone;

`ifndef SYNTHESIS
  // A matrix is two words on consecutive clocks
  a_halves_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |=> i_valid && i_half)
  else $error("stage %0d: first half without its second", STAGE);

  a_sideband_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> i_phase == SHIFT_PHASE && i_sb_live)
  else $error("stage %0d: matrix without its sideband", STAGE);

  a_sideband_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase != SHIFT_PHASE |-> (valid_g && !half_g) == live_g)
  else $error("stage %0d: sideband and matrix out of step", STAGE);

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> $onehot(win))
  else $error("stage %0d: pivot pick has no single winner", STAGE);
`endif

endmodule
