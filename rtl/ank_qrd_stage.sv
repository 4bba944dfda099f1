// One multiplexed stage of the sorted QRD: pivot pick, four passes, downdate
//
// The pick moves the chosen column to position STAGE of every row, so the
// passes are wired to a fixed pivot and the positions end in detection order.
// A matrix travels as two words on consecutive clocks (matrix columns, then
// the Q^H columns). The per-matrix sideband moves once every two clocks beside
// it, and each pick swaps the held R rows the same way as the working rows.
module ank_qrd_stage
  import ank_pkg::*;
#(
    parameter int unsigned STAGE = 0,
    parameter int unsigned SB_W  = 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_phase,
    input  logic                                            i_valid,
    input  logic                                            i_half,
    input  logic    [ANT_MAX-1:0][ANT_MAX-1:0][2*QRD_W-1:0] i_word,
    input  logic    [   SB_W-1:0]                           i_sb,
    input  logic                                            i_sb_live,
    output logic                                            o_valid,
    output logic                                            o_half,
    output logic    [ANT_MAX-1:0][ANT_MAX-1:0][2*QRD_W-1:0] o_word,
    output logic                                            o_valid_early,
    output logic                                            o_half_early,
    output logic    [ANT_MAX-1:0][ANT_MAX-1:0][2*QRD_W-1:0] o_word_early,
    output logic    [   SB_W-1:0]                           o_sb,
    output logic                                            o_sb_live,
    output logic                                            o_g_valid,
    output logic                                            o_g_half,
    output cplx16_t [ANT_MAX-1:0]                           o_g_q16,
    output logic                                            o_g_bank,
    output logic    [ TONE_W-1:0]                           o_g_tone
);

  localparam int unsigned ROWS = ANT_MAX + 1;
  localparam int unsigned COLS = ANT_MAX;
  localparam int unsigned PASS_LAT = 2 + QRD_ITER / 2;
  localparam int unsigned PASSES = 4;
  // Matrices enter on even clocks and a stage lasts 35, so the pick of stage i
  // sees the first half of a matrix on clocks of parity i + 1
  localparam bit SHIFT_PHASE = 1'((STAGE + 1) % 2);
  localparam int unsigned KEY_W = 1 + NORM_W + 2;



  if ($bits(qrd_sb_t) != SB_W) begin : g_bad_width
    $error("sideband width %0d does not match %0d", $bits(qrd_sb_t), SB_W);
  end

  cplx_w_t [ANT_MAX-1:0][COLS-1:0] word_in;
  qrd_sb_t sb_in;

  assign word_in = i_word;
  assign sb_in   = i_sb;

  // Pivot pick among positions STAGE and up, absent streams last
  logic [ANT_MAX-1:0][KEY_W-1:0] key;
  logic [ANT_MAX-1:0] win;
  logic [1:0] pick;

  always_comb begin
    for (int j = 0; j < ANT_MAX; j++) begin
      if ({1'b0, sb_in.col[j]} >= sb_in.nstreams) begin
        key[j] = {1'b1, {NORM_W{1'b0}}, sb_in.col[j]};
      end else begin
        key[j] = {1'b0, sb_in.norm[j], sb_in.col[j]};
      end
    end

    for (int j = 0; j < ANT_MAX; j++) begin
      win[j] = 1'b0;
    end
    for (int j = STAGE; j < ANT_MAX; j++) begin
      win[j] = 1'b1;
      for (int k = STAGE; k < ANT_MAX; k++) begin
        if (k != j && key[k] < key[j]) win[j] = 1'b0;
      end
    end

    pick = 2'(STAGE);
    for (int j = STAGE; j < ANT_MAX; j++) begin
      if (win[j]) pick = 2'(j);
    end
  end

  // Swap of positions STAGE and pick
  function automatic logic [1:0] source(int unsigned j, logic [1:0] chosen);
    if (j == STAGE) return chosen;
    if (2'(j) == chosen) return 2'(STAGE);
    return 2'(j);
  endfunction

  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_nxt;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_nxt;
  logic [ROWS-1:0] neg_nxt;
  qrd_sb_t sb_p0_nxt;
  logic [ANT_MAX-1:0][ANT_MAX-1:0][QRD_W-1:0] cand_x;
  logic [ANT_MAX-1:0][ANT_MAX-1:0][QRD_W-1:0] cand_y;
  logic [ANT_MAX-1:0][ANT_MAX-1:0] cand_neg;

  always_comb begin
    // Pivot pairs of every candidate, flipped into the right half-plane
    for (int r = 0; r < ANT_MAX; r++) begin
      for (int j = 0; j < ANT_MAX; j++) begin
        cand_neg[r][j] = word_in[r][j].re[QRD_W-1];
        cand_x[r][j]   = cand_neg[r][j] ? -word_in[r][j].re : word_in[r][j].re;
        cand_y[r][j]   = cand_neg[r][j] ? -word_in[r][j].im : word_in[r][j].im;
      end
    end

    sb_p0_nxt = sb_in;
    for (int j = 0; j < ANT_MAX; j++) begin
      sb_p0_nxt.ext[j]  = sb_in.ext[source(j, pick)];
      sb_p0_nxt.norm[j] = sb_in.norm[source(j, pick)];
      sb_p0_nxt.col[j]  = sb_in.col[source(j, pick)];
      for (int m = 0; m < ANT_MAX - 1; m++) begin
        sb_p0_nxt.rrow[m][j] = sb_in.rrow[m][source(j, pick)];
      end
    end

    word_p0_nxt = '0;
    for (int r = 0; r < ANT_MAX; r++) begin
      for (int j = 0; j < COLS; j++) begin
        word_p0_nxt[r][j] = i_half ? word_in[r][j] : word_in[r][source(j, pick)];
      end
      vin_x_nxt[r] = cand_x[r][pick];
      vin_y_nxt[r] = cand_y[r][pick];
      neg_nxt[r]   = cand_neg[r][pick];
    end

    // The pivot's extension row enters with its one entry
    if (!i_half) begin
      word_p0_nxt[ROWS-1][STAGE].re = QRD_W'(sb_in.ext[pick]) << QRD_GUARD;
    end
    vin_x_nxt[ROWS-1] = QRD_W'(sb_in.ext[pick]) << QRD_GUARD;
    vin_y_nxt[ROWS-1] = '0;
    neg_nxt[ROWS-1]   = 1'b0;
  end

  // Pass 1 input
  cplx_w_t [ROWS-1:0][COLS-1:0] word_p0_r;
  logic [ROWS-1:0][QRD_W-1:0] vin_x_r;
  logic [ROWS-1:0][QRD_W-1:0] vin_y_r;
  logic [ROWS-1:0] neg_r;
  qrd_sb_t sb_p0_r;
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
      sb_p0_r <= sb_p0_nxt;
    end
  end

  // Four passes
  logic [PASSES:0] pass_valid;
  logic [PASSES:0] pass_half;
  logic [PASSES:0][ROWS-1:0][COLS-1:0][2*QRD_W-1:0] pass_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the last pass's rounded row 0 is a result
  cplx16_t [PASSES-1:0][COLS-1:0] pass_q16;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_valid[0] = valid_p0_r;
  assign pass_half[0]  = half_p0_r;
  assign pass_word[0]  = word_p0_r;

  ank_qrd_pass #(
      .KIND(1),
      .COLS(COLS),
      .PIV (STAGE),
      .FULL(1'b0),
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
      assign vin_x = {pass_word[k-1][2][STAGE][QRD_W-1:0], pass_word[k-1][0][STAGE][QRD_W-1:0]};
      assign vin_y = {pass_word[k-1][3][STAGE][QRD_W-1:0], pass_word[k-1][1][STAGE][QRD_W-1:0]};
    end else if (k == 3) begin : g_pair
      assign vin_x = pass_word[k-1][0][STAGE][QRD_W-1:0];
      assign vin_y = pass_word[k-1][2][STAGE][QRD_W-1:0];
    end else begin : g_pair
      assign vin_x = pass_word[k-1][0][STAGE][QRD_W-1:0];
      assign vin_y = pass_word[k-1][ROWS-1][STAGE][QRD_W-1:0];
    end

    ank_qrd_pass #(
        .KIND(k),
        .COLS(COLS),
        .PIV (STAGE),
        .FULL(1'b0),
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
  qrd_sb_t sb_g;

  ank_qrd_delay #(
      .WIDTH(SB_W),
      .DEPTH(PASSES * PASS_LAT / 2)
  ) u_sb_delay (
      .i_clk (i_clk),
      .i_en  (i_phase == SHIFT_PHASE),
      .i_data(sb_p0_r),
      .o_data(sb_g)
  );

  // A reset line of slot marks beside the sideband, so alignment can be checked
  logic [PASSES*PASS_LAT/2:0] live_r;
  logic live_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      live_out_r <= 1'b0;
    end else if (i_phase == SHIFT_PHASE) begin
      live_r     <= {live_r[PASSES*PASS_LAT/2-1:0], head};
      live_out_r <= live_r[PASSES*PASS_LAT/2];
    end
  end

  cplx16_t [COLS-1:0] q16_g;
  logic valid_g;
  logic half_g;

  assign q16_g   = pass_q16[PASSES-1];
  assign valid_g = pass_valid[PASSES];
  assign half_g  = pass_half[PASSES];

  // Downdate of the norms still to be picked
  logic signed [ANT_MAX-1:0][2*IQ_W-1:0] square_re;
  logic signed [ANT_MAX-1:0][2*IQ_W-1:0] square_im;
  logic [ANT_MAX-1:0][NORM_W:0] square_r;
  cplx16_t [ANT_MAX-1:0] rrow_r;
  qrd_sb_t sb_out_nxt;
  qrd_sb_t sb_out_r;

  always_comb begin
    for (int j = 0; j < ANT_MAX; j++) begin
      square_re[j] = q16_g[j].re * q16_g[j].re;
      square_im[j] = q16_g[j].im * q16_g[j].im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_g && !half_g) begin
      for (int j = 0; j < ANT_MAX; j++) begin
        square_r[j] <= {1'b0, square_re[j]} + {1'b0, square_im[j]};
      end
      rrow_r <= q16_g;
    end
  end

  always_comb begin
    sb_out_nxt = sb_g;
    for (int j = STAGE + 1; j < ANT_MAX; j++) begin
      if ((NORM_W + 1)'(sb_g.norm[j]) > square_r[j]) begin
        sb_out_nxt.norm[j] = NORM_W'((NORM_W + 1)'(sb_g.norm[j]) - square_r[j]);
      end else begin
        sb_out_nxt.norm[j] = '0;
      end
    end
    sb_out_nxt.rrow[STAGE] = rrow_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_phase == SHIFT_PHASE) begin
      sb_out_r <= sb_out_nxt;
    end
  end

  // Rows 1 to 4 go on as the next stage's rows 0 to 3
  cplx_w_t [ANT_MAX-1:0][COLS-1:0] word_d1_r;
  cplx_w_t [ANT_MAX-1:0][COLS-1:0] word_d2_r;
  logic [1:0] valid_d_r;
  logic [1:0] half_d_r;

  always_ff @(posedge i_clk) begin
    word_d1_r <= pass_word[PASSES][ROWS-1:1];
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
  assign o_sb          = sb_out_r;
  assign o_sb_live     = live_out_r;
  assign o_g_valid     = valid_g;
  assign o_g_half      = half_g;
  assign o_g_q16       = q16_g;
  assign o_g_bank      = sb_g.bank;
  assign o_g_tone      = sb_g.tone;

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
      i_phase != SHIFT_PHASE |-> (valid_g && !half_g) == live_r[PASSES*PASS_LAT/2])
  else $error("stage %0d: sideband and matrix out of step", STAGE);

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head |-> $onehot(win))
  else $error("stage %0d: pivot pick has no single winner", STAGE);
`endif

endmodule
