// One multiplexed stage of the sorted QRD: pivot pick, passes, downdate
//
// The pick moves the chosen column to position STAGE of every row, so the
// passes are wired to a fixed pivot and the positions end in detection order.
// A matrix travels as qrd_ii(N_ANT) words of COLS columns on consecutive
// clocks, the matrix columns first and then the Q^H columns. The per-matrix
// sideband moves once a matrix beside it, and each pick swaps the held R rows
// the same way as the working rows.
module ank_qrd_stage
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4,
    parameter int unsigned STAGE = 0,
    localparam int unsigned COL_W = meta_perm_bits(N_ANT),
    localparam int unsigned WORD_IDX_W = $clog2(qrd_ii(N_ANT)),
    localparam int unsigned COLS = 2 * N_ANT / qrd_ii(N_ANT)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic     [WORD_IDX_W-1:0]             i_phase,
    input  logic                                  i_valid,
    input  logic     [WORD_IDX_W-1:0]             i_slot,
    input  cplx_w_t  [     N_ANT-1:0][  COLS-1:0] i_word,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only where a pick can swap columns across words
    input  cplx_w_t  [     N_ANT-1:0][  COLS-1:0] i_word_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qrd_tag_t                              i_tag,
    input  logic     [     N_ANT-1:0][  IQ_W-1:0] i_ext,
    input  logic     [     N_ANT-1:0][NORM_W-1:0] i_norm,
    input  logic     [     N_ANT-1:0][ COL_W-1:0] i_col,
    input  cplx16_t  [     N_ANT-2:0][ N_ANT-1:0] i_rrow,
    input  logic                                  i_sb_live,
    output logic                                  o_valid,
    output logic     [WORD_IDX_W-1:0]             o_slot,
    output cplx_w_t  [     N_ANT-1:0][  COLS-1:0] o_word,
    output logic                                  o_valid_early,
    output logic     [WORD_IDX_W-1:0]             o_slot_early,
    output cplx_w_t  [     N_ANT-1:0][  COLS-1:0] o_word_early,
    output qrd_tag_t                              o_tag,
    output logic     [     N_ANT-1:0][  IQ_W-1:0] o_ext,
    output logic     [     N_ANT-1:0][NORM_W-1:0] o_norm,
    output logic     [     N_ANT-1:0][ COL_W-1:0] o_col,
    output cplx16_t  [     N_ANT-2:0][ N_ANT-1:0] o_rrow,
    output logic                                  o_sb_live,
    output logic                                  o_g_valid,
    output cplx16_t  [     N_ANT-1:0]             o_g_q16,
    output cplx16_t                               o_g_diag,
    output qrd_tag_t                              o_g_tag,
    output logic     [     N_ANT-1:0][ COL_W-1:0] o_g_col,
    output cplx16_t  [     N_ANT-2:0][ N_ANT-1:0] o_g_rrow
);

  localparam int unsigned WORDS = qrd_ii(N_ANT);
  localparam int unsigned MWORDS = WORDS / 2;
  localparam int unsigned ROWS = N_ANT + 1;
  localparam int unsigned VSLOT = STAGE / COLS;
  localparam int unsigned PIV = STAGE % COLS;
  localparam int unsigned PASSES = 1 + $clog2(N_ANT + 1);
  localparam int unsigned PASS_LAT = 2 + QRD_ITER / 2;
  // A stage lasts the pass 1 input register, the passes, the squares of each
  // matrix word and the downdate. Matrices enter on phase 0 and meet the
  // first pick 3 clocks later, so the pick of stage i sees the first word of
  // a matrix on the phase below.
  localparam int unsigned STAGE_LAT = 2 + MWORDS + PASSES * PASS_LAT;
  localparam int unsigned SHIFT_PHASE = (3 + STAGE * STAGE_LAT) % WORDS;
  localparam int unsigned HEAD_OUT_PHASE = (SHIFT_PHASE + 1) % WORDS;
  localparam int unsigned DOWNDATE_PHASE = (SHIFT_PHASE + 1 + MWORDS) % WORDS;
  localparam int unsigned DELAY = 1 + MWORDS;
  localparam int unsigned KEY_W = 1 + NORM_W + COL_W;
  localparam int unsigned POS_W = $clog2(N_ANT);

  typedef struct packed {
    qrd_tag_t                       tag;
    logic [N_ANT-1:0][IQ_W-1:0]     ext;
    logic [N_ANT-1:0][NORM_W-1:0]   norm;
    logic [N_ANT-1:0][COL_W-1:0]    col;
    cplx16_t [N_ANT-2:0][N_ANT-1:0] rrow;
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

  // Every matrix column as seen in the clock of one matrix word
  cplx_w_t [N_ANT-1:0][N_ANT-1:0] view;

  if (MWORDS == 1) begin : g_view_one
    assign view = i_word;
  end else begin : g_view_two
    // The pick can take the pivot from the high word into the low one. The
    // low word's column at position STAGE is held for the high word's clock,
    // where it takes the pick's place.
    cplx_w_t [N_ANT-1:0] held_r;

    always_ff @(posedge i_clk) begin
      if (i_valid && i_slot == '0) begin
        for (int r = 0; r < N_ANT; r++) begin
          held_r[r] <= i_word[r][PIV];
        end
      end
    end

    always_comb begin
      for (int r = 0; r < N_ANT; r++) begin
        for (int j = 0; j < N_ANT; j++) begin
          if (j < COLS) begin
            view[r][j] = (i_slot == '0) ? i_word[r][j%COLS] : held_r[r];
          end else begin
            view[r][j] = (i_slot == '0) ? i_word_next[r][j%COLS] : i_word[r][j%COLS];
          end
        end
      end
    end
  end

  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_nxt;
  logic [ROWS-1:0] neg_nxt;
  side_t side_p0_nxt;
  logic [N_ANT-1:0][N_ANT-1:0][QRD_W-1:0] cand_x;
  logic [N_ANT-1:0][N_ANT-1:0][QRD_W-1:0] cand_y;
  logic [N_ANT-1:0][N_ANT-1:0] cand_neg;
  logic vslot;

  assign vslot = i_slot == WORD_IDX_W'(VSLOT);

  always_comb begin
    // Pivot pairs of every candidate, flipped into the right half-plane
    for (int r = 0; r < N_ANT; r++) begin
      for (int j = 0; j < N_ANT; j++) begin
        cand_neg[r][j] = view[r][j].re[QRD_W-1];
        cand_x[r][j]   = cand_neg[r][j] ? -view[r][j].re : view[r][j].re;
        cand_y[r][j]   = cand_neg[r][j] ? -view[r][j].im : view[r][j].im;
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

    // Matrix words take the swap, Q^H words pass
    word_p0_nxt = '0;
    for (int r = 0; r < N_ANT; r++) begin
      for (int c = 0; c < COLS; c++) begin
        word_p0_nxt[r][c] = i_word[r][c];
        for (int s = 0; s < MWORDS; s++) begin
          if (i_slot == WORD_IDX_W'(s)) word_p0_nxt[r][c] = view[r][source(s*COLS+c, pick)];
        end
      end
      vin_x_nxt[r] = cand_x[r][pick];
      vin_y_nxt[r] = cand_y[r][pick];
      neg_nxt[r]   = cand_neg[r][pick];
    end

    // The pivot's extension row enters with its one entry
    if (vslot) begin
      word_p0_nxt[ROWS-1][PIV].re = QRD_W'(i_ext[pick]) << QRD_GUARD;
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
  logic [WORD_IDX_W-1:0] slot_p0_r;
  logic head;

  assign head = i_valid && i_slot == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_p0_r <= 1'b0;
      slot_p0_r  <= '0;
    end else begin
      valid_p0_r <= i_valid;
      slot_p0_r  <= i_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    word_p0_r <= word_p0_nxt;
    if (i_valid && vslot) begin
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
  logic [WORD_IDX_W-1:0] slot_g;
  side_t side_g;
  logic live_g;
  /* verilator lint_off UNUSEDSIGNAL */
  // Row 0 leaves through the rounded result instead
  cplx_w_t [ROWS-1:0][COLS-1:0] word_g;
  /* verilator lint_on UNUSEDSIGNAL */

  ank_qrd_chain #(
      .N_ANT(N_ANT),
      .COLS(COLS),
      .PIV(PIV),
      .VSLOT(VSLOT),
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
      .i_slot (slot_p0_r),
      .i_word (word_p0_r),
      .i_vin_x(vin_x_r),
      .i_vin_y(vin_y_r),
      .i_neg  (neg_r),
      .o_valid(valid_g),
      .o_slot (slot_g),
      .o_word (word_g),
      .o_q16  (q16_g),
      .o_live (live_g),
      .o_side (side_g)
  );

  // Downdate of the norms still to be picked
  logic signed [COLS-1:0][2*IQ_W-1:0] square_re;
  logic signed [COLS-1:0][2*IQ_W-1:0] square_im;
  logic [N_ANT-1:0][NORM_W:0] square_r;
  cplx16_t [N_ANT-1:0] rrow_r;
  side_t side_out_nxt;
  side_t side_out_r;
  logic live_out_r;

  // Only the norms of positions after STAGE are downdated, so a word column
  // that holds none of them gets no squarer. Synthesis would drop it, and the
  // equivalence proof needs a netlist module for every squarer of the text.
  function automatic bit column_downdated(int unsigned c);
    bit downdated;
    downdated = 1'b0;
    for (int unsigned j = STAGE + 1; j < N_ANT; j++) begin
      if (j % COLS == c) downdated = 1'b1;
    end
    return downdated;
  endfunction

  for (genvar c = 0; c < COLS; c++) begin : g_square
    if (column_downdated(c)) begin : g_used
      ank_qrd_square u_square_re (
          .i_value (q16_g[c].re),
          .o_square(square_re[c])
      );

      ank_qrd_square u_square_im (
          .i_value (q16_g[c].im),
          .o_square(square_im[c])
      );
    end else begin : g_unused
      assign square_re[c] = '0;
      assign square_im[c] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_ANT; j++) begin
      if (valid_g && slot_g == WORD_IDX_W'(j / COLS)) begin
        square_r[j] <= {1'b0, square_re[j%COLS]} + {1'b0, square_im[j%COLS]};
        rrow_r[j]   <= q16_g[j%COLS];
      end
    end
  end

  // The extension entries of picked columns are never read again, so they
  // leave as zero and synthesis drops their registers in the later stages
  always_comb begin
    side_out_nxt = side_g;
    for (int j = 0; j <= STAGE; j++) begin
      side_out_nxt.ext[j] = '0;
    end
    for (int j = STAGE + 1; j < N_ANT; j++) begin
      if ((NORM_W + 1)'(side_g.norm[j]) > square_r[j]) begin
        side_out_nxt.norm[j] = NORM_W'((NORM_W + 1)'(side_g.norm[j]) - square_r[j]);
      end else begin
        side_out_nxt.norm[j] = '0;
      end
    end
    for (int m = 0; m < N_ANT - 1; m++) begin
      if (m == STAGE) side_out_nxt.rrow[m] = rrow_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phase == WORD_IDX_W'(DOWNDATE_PHASE)) begin
      side_out_r <= side_out_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_out_r <= 1'b0;
    end else if (i_phase == WORD_IDX_W'(DOWNDATE_PHASE)) begin
      live_out_r <= live_g;
    end
  end

  // Rows 1 to N_ANT go on as the next stage's rows 0 to N_ANT - 1, one clock
  // behind the downdate
  cplx_w_t [DELAY-1:0][N_ANT-1:0][COLS-1:0] word_d_r;
  logic [DELAY-1:0] valid_d_r;
  logic [DELAY-1:0][WORD_IDX_W-1:0] slot_d_r;

  always_ff @(posedge i_clk) begin
    word_d_r[0] <= word_g[ROWS-1:1];
    for (int d = 1; d < DELAY; d++) begin
      word_d_r[d] <= word_d_r[d-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d_r <= '0;
      slot_d_r  <= '0;
    end else begin
      valid_d_r <= {valid_d_r[DELAY-2:0], valid_g};
      slot_d_r  <= {slot_d_r[DELAY-2:0], slot_g};
    end
  end

  // Q^H row once its last word is out
  cplx16_t [N_ANT-1:0] qh_row;

  if (MWORDS == 1) begin : g_qh_one
    assign qh_row = q16_g;
  end else begin : g_qh_two
    cplx16_t [COLS-1:0] qh_low_r;

    always_ff @(posedge i_clk) begin
      if (valid_g && slot_g == WORD_IDX_W'(WORDS - 2)) begin
        qh_low_r <= q16_g;
      end
    end

    assign qh_row = {q16_g, qh_low_r};
  end

  assign o_valid       = valid_d_r[DELAY-1];
  assign o_slot        = slot_d_r[DELAY-1];
  assign o_word        = word_d_r[DELAY-1];
  assign o_valid_early = valid_d_r[DELAY-2];
  assign o_slot_early  = slot_d_r[DELAY-2];
  assign o_word_early  = word_d_r[DELAY-2];
  assign o_tag         = side_out_r.tag;
  assign o_ext         = side_out_r.ext;
  assign o_norm        = side_out_r.norm;
  assign o_col         = side_out_r.col;
  assign o_rrow        = side_out_r.rrow;
  assign o_sb_live     = live_out_r;
  assign o_g_valid     = valid_g && slot_g == WORD_IDX_W'(WORDS - 1);
  assign o_g_q16       = qh_row;
  assign o_g_diag      = rrow_r[STAGE];
  assign o_g_tag       = side_g.tag;
  assign o_g_col       = side_g.col;
  assign o_g_rrow      = side_g.rrow;

`ifndef SYNTHESIS
  // A matrix is its words on consecutive clocks
  a_words_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_slot != WORD_IDX_W'(WORDS - 1) |=> i_valid && i_slot == $past(
      i_slot
  ) + 1'b1)
  else $error("stage %0d: matrix word without the one after it", STAGE);

  a_sideband_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head |-> i_phase == WORD_IDX_W'(SHIFT_PHASE) && i_sb_live)
  else $error("stage %0d: matrix without its sideband", STAGE);

  a_sideband_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase == WORD_IDX_W'(HEAD_OUT_PHASE) |-> (valid_g && slot_g == '0) == live_g)
  else $error("stage %0d: sideband and matrix out of step", STAGE);

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> $onehot(win))
  else $error("stage %0d: pivot pick has no single winner", STAGE);

  // Columns picked earlier are exactly zero in every working row, so a
  // stage whose pivot lies in a later word rotates the earlier words with
  // the previous matrix's direction bits and leaves them zero
  if (VSLOT > 0) begin : g_assert_done
    a_done_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_slot < WORD_IDX_W'(VSLOT) |-> i_word == '0)
    else $error("stage %0d: a picked column is not zero", STAGE);
  end
`endif

endmodule
