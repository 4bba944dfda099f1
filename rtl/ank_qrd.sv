// MMSE-extended sorted QR decomposition on a pipelined CORDIC array
//
// We take one normalized matrix every qrd_ii(N_ANT) clocks, on phase 0 of a
// free-running counter, form its column norms and run N_ANT stages of pivot
// pick and CORDIC passes. Q^H row i is written as soon as stage i ends. The R
// rows wait beside the array until the last stage and go out with the meta
// word, because slice p holds row N - p and every slice must be written at the
// same latency whatever the stream count. Store rows and slices from N_ANT up
// are driven with zero and never written. Every tone also gets the code of
// per-tone K from its R diagonal, and the bank turns READY only once the
// packet's cut is known (ank_qrd_kcode, ank_qrd_kcut).
module ank_qrd
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    output logic                                   o_ready,
    input  qrd_in_t                                i_mat,
    input  bank_state_e [        1:0]              i_bank_state,
    output logic                                   o_claim,
    output logic                                   o_claim_bank,
    output ctx_der_t                               o_claim_ctx,
    output store_wr_t   [ANT_MAX-1:0]              o_qh_wr,
    output cplx16_t     [ANT_MAX-1:0][ANT_MAX-1:0] o_qh_wdata,
    output store_wr_t   [ANT_MAX-1:0]              o_r_wr,
    output r_slice_t    [ANT_MAX-1:0]              o_r_wdata,
    output store_wr_t                              o_meta_wr,
    output meta_t                                  o_meta_wdata,
    output store_wr_t                              o_code_wr,
    output logic        [KCODE_W-1:0]              o_code_wdata,
    output logic                                   o_done,
    output logic                                   o_done_bank,
    output logic        [ KSEL_W-1:0]              o_done_cut,
    output logic                                   o_ev_rank_def,
    output logic                                   o_busy
);

  localparam int unsigned WORDS = qrd_ii(N_ANT);
  localparam int unsigned MWORDS = WORDS / 2;
  localparam int unsigned COLS = 2 * N_ANT / WORDS;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS);
  // With two words a matrix the last stage joins its one matrix column with
  // the Q^H columns (ank_qrd_last). At eight antennas it is a stage like the
  // others, and its Q^H row ends its last word.
  localparam bit JOIN = WORDS == 2;
  localparam int unsigned STAGES = JOIN ? N_ANT - 1 : N_ANT;
  localparam int unsigned TERMS = 2 * N_ANT + 1;
  localparam int unsigned PASSES = 1 + $clog2(N_ANT + 1);
  localparam int unsigned PASS_LAT = 2 + QRD_ITER / 2;
  // Clocks from a matrix taken to its last store write
  localparam int unsigned LATENCY = 3 + (N_ANT - 1) * (2 + MWORDS + PASSES * PASS_LAT) + 1 +
      PASSES * PASS_LAT + (JOIN ? 0 : WORDS - 1);
  localparam int unsigned INFLIGHT_W = 8;
  localparam int unsigned COL_W = meta_perm_bits(N_ANT);
  // Stream count bits carried, three as before up to four antennas
  localparam int unsigned NSTREAMS_BITS = (N_ANT > 4) ? STREAMS_W : 3;

  if (N_ANT < 2 || N_ANT > ANT_MAX) begin : g_bad_size
    $error("N_ANT %0d outside 2 to %0d", N_ANT, ANT_MAX);
  end

  // Input handshake on phase 0
  logic [WORD_IDX_W-1:0] phase_r;
  logic accept;
  logic bank_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  assign bank_ok = !i_mat.first || (i_bank_state[i_mat.bank] == BANK_FREE);
  assign o_ready = i_rst_n && phase_r == '0 && bank_ok;
  assign accept  = i_valid && o_ready;

  // Bank claim
  logic claim_r;
  logic claim_bank_r;
  ctx_der_t claim_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= 1'b0;
    end else begin
      claim_r <= accept && i_mat.first;
    end
  end

  // Stream fields past the build's port format are zero
  ctx_der_t claim_ctx_nxt;

  always_comb begin
    claim_ctx_nxt = i_mat.ctx;
    claim_ctx_nxt.cfg.nstreams = STREAMS_W'(i_mat.ctx.cfg.nstreams[NSTREAMS_BITS-1:0]);
    for (int j = ant_w(N_ANT); j < ANT_MAX; j++) begin
      claim_ctx_nxt.cfg.qam[j] = QAM4;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && i_mat.first) begin
      claim_bank_r <= i_mat.bank;
      claim_ctx_r  <= claim_ctx_nxt;
    end
  end

  assign o_claim      = claim_r;
  assign o_claim_bank = claim_bank_r;
  assign o_claim_ctx  = claim_ctx_r;

  // Input register
  cplx16_t [N_ANT-1:0][N_ANT-1:0] h_r;
  logic [N_ANT-1:0][IQ_W-1:0] ext_r;
  qrd_tag_t tag_in_r;
  logic [WORDS+1:0] acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= {acc_r[WORDS:0], accept};
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      for (int r = 0; r < N_ANT; r++) begin
        h_r[r] <= i_mat.h[r][N_ANT-1:0];
      end
      ext_r                <= i_mat.ext[N_ANT-1:0];
      tag_in_r.tone        <= i_mat.tone;
      tag_in_r.bank        <= i_mat.bank;
      tag_in_r.last        <= i_mat.last;
      tag_in_r.e_t         <= i_mat.e_t;
      tag_in_r.nstreams    <= STREAMS_W'(i_mat.ctx.cfg.nstreams[NSTREAMS_BITS-1:0]);
      tag_in_r.rank_thresh <= i_mat.ctx.cfg.rank_thresh;
      tag_in_r.zero_h      <= 1'b0;
    end
  end

  // Initial column norms, squares then sums
  logic [N_ANT-1:0][TERMS-1:0][NORM_W-1:0] square_nxt;
  logic [N_ANT-1:0][TERMS-1:0][NORM_W-1:0] square_r;
  logic [N_ANT-1:0][NORM_W-1:0] norm_nxt;

  function automatic logic [NORM_W-1:0] square(input logic signed [IQ_W-1:0] v);
    logic signed [2*IQ_W-1:0] p;
    p = v * v;
    return NORM_W'(p);
  endfunction

  function automatic logic [NORM_W-1:0] square_ext(input logic [IQ_W-1:0] v);
    logic [2*IQ_W-1:0] p;
    p = v * v;
    return NORM_W'(p);
  endfunction

  always_comb begin
    for (int j = 0; j < N_ANT; j++) begin
      for (int r = 0; r < N_ANT; r++) begin
        square_nxt[j][2*r]   = square(h_r[r][j].re);
        square_nxt[j][2*r+1] = square(h_r[r][j].im);
      end
      square_nxt[j][TERMS-1] = square_ext(ext_r[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_r[0]) begin
      square_r <= square_nxt;
    end
  end

  always_comb begin
    for (int j = 0; j < N_ANT; j++) begin
      norm_nxt[j] = '0;
      for (int k = 0; k < TERMS; k++) begin
        norm_nxt[j] = norm_nxt[j] + square_r[j][k];
      end
    end
  end

  // Stage 0 input: the matrix columns, then the appended identity
  qrd_tag_t tag_head_r;
  logic [N_ANT-1:0][IQ_W-1:0] ext_head_r;
  logic [N_ANT-1:0][NORM_W-1:0] norm_head_r;
  logic [N_ANT-1:0][COL_W-1:0] col_head;
  cplx_w_t [N_ANT-1:0][N_ANT-1:0] word_a_r;
  cplx_w_t [N_ANT-1:0][N_ANT-1:0] word_ident;
  cplx_w_t [N_ANT-1:0][COLS-1:0] word_head;
  cplx_w_t [N_ANT-1:0][COLS-1:0] word_head_next;
  logic [WORD_IDX_W-1:0] slot_head;

  // Matrix zero in every active column
  qrd_tag_t tag_head_nxt;

  always_comb begin
    tag_head_nxt = tag_in_r;
    tag_head_nxt.zero_h = 1'b1;
    for (int r = 0; r < N_ANT; r++) begin
      for (int c = 0; c < N_ANT; c++) begin
        if (STREAMS_W'(c) < tag_in_r.nstreams && h_r[r][c] != '0) tag_head_nxt.zero_h = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_r[1]) begin
      tag_head_r  <= tag_head_nxt;
      ext_head_r  <= ext_r;
      norm_head_r <= norm_nxt;
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = 0; c < N_ANT; c++) begin
          word_a_r[r][c].re <= QRD_W'(h_r[r][c].re) <<< QRD_GUARD;
          word_a_r[r][c].im <= QRD_W'(h_r[r][c].im) <<< QRD_GUARD;
        end
      end
    end
  end

  always_comb begin
    word_ident = '0;
    for (int r = 0; r < N_ANT; r++) begin
      word_ident[r][r].re = QRD_W'(1) << (QONE_LOG2 + QRD_GUARD);
    end
  end

  for (genvar j = 0; j < N_ANT; j++) begin : g_col_head
    assign col_head[j] = COL_W'(j);
  end

  // Matrix words, then the identity words
  if (JOIN) begin : g_head_two
    assign word_head      = acc_r[3] ? word_ident : word_a_r;
    assign word_head_next = word_ident;
    assign slot_head      = acc_r[3];
  end else begin : g_head_words
    always_comb begin
      slot_head = '0;
      for (int s = 1; s < WORDS; s++) begin
        if (acc_r[2+s]) slot_head = WORD_IDX_W'(s);
      end

      for (int r = 0; r < N_ANT; r++) begin
        for (int c = 0; c < COLS; c++) begin
          word_head[r][c]      = word_a_r[r][c];
          word_head_next[r][c] = word_a_r[r][COLS+c];
          for (int s = 1; s < WORDS; s++) begin
            if (slot_head == WORD_IDX_W'(s)) begin
              if (s < MWORDS) begin
                word_head[r][c] = word_a_r[r][s*COLS+c];
              end else begin
                word_head[r][c] = word_ident[r][(s-MWORDS)*COLS+c];
              end
            end
          end
        end
      end
    end
  end

  // Stages, each handing its rows and sideband to the next
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:0] st_sb_live;
  // The joined last stage takes the Q^H word of the stage before it early
  // and needs just the extension entry of its pivot. Without the join, the
  // last stage hands nothing on and only its pivot's R entry is read.
  logic [STAGES:0] st_valid;
  logic [STAGES:0][WORD_IDX_W-1:0] st_slot;
  cplx_w_t [STAGES:0][N_ANT-1:0][COLS-1:0] st_word;
  cplx_w_t [STAGES:0][N_ANT-1:0][COLS-1:0] st_word_next;
  qrd_tag_t [STAGES:0] st_tag;
  logic [STAGES:0][N_ANT-1:0][COL_W-1:0] st_col;
  cplx16_t [STAGES:0][N_ANT-2:0][N_ANT-1:0] st_rrow;
  logic [STAGES-1:0] st_valid_early;
  logic [STAGES-1:0][WORD_IDX_W-1:0] st_slot_early;
  logic [STAGES:0][N_ANT-1:0][IQ_W-1:0] st_ext;
  logic [STAGES:0][N_ANT-1:0][NORM_W-1:0] st_norm;
  cplx16_t [STAGES-1:0] g_diag;
  logic [STAGES-1:0][N_ANT-1:0][COL_W-1:0] g_col;
  cplx16_t [STAGES-1:0][N_ANT-2:0][N_ANT-1:0] g_rrow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGES-1:0] g_valid;
  cplx16_t [STAGES-1:0][N_ANT-1:0] g_q16;
  qrd_tag_t [STAGES-1:0] g_tag;

  assign st_valid[0]     = |acc_r[WORDS+1:2];
  assign st_slot[0]      = slot_head;
  assign st_word[0]      = word_head;
  assign st_word_next[0] = word_head_next;
  assign st_tag[0]       = tag_head_r;
  assign st_ext[0]       = ext_head_r;
  assign st_norm[0]      = norm_head_r;
  assign st_col[0]       = col_head;
  assign st_rrow[0]      = '0;
  assign st_sb_live[0]   = acc_r[2];

  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    ank_qrd_stage #(
        .N_ANT(N_ANT),
        .STAGE(i)
    ) u_stage (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_phase      (phase_r),
        .i_valid      (st_valid[i]),
        .i_slot       (st_slot[i]),
        .i_word       (st_word[i]),
        .i_word_next  (st_word_next[i]),
        .i_tag        (st_tag[i]),
        .i_ext        (st_ext[i]),
        .i_norm       (st_norm[i]),
        .i_col        (st_col[i]),
        .i_rrow       (st_rrow[i]),
        .i_sb_live    (st_sb_live[i]),
        .o_valid      (st_valid[i+1]),
        .o_slot       (st_slot[i+1]),
        .o_word       (st_word[i+1]),
        .o_valid_early(st_valid_early[i]),
        .o_slot_early (st_slot_early[i]),
        .o_word_early (st_word_next[i+1]),
        .o_tag        (st_tag[i+1]),
        .o_ext        (st_ext[i+1]),
        .o_norm       (st_norm[i+1]),
        .o_col        (st_col[i+1]),
        .o_rrow       (st_rrow[i+1]),
        .o_sb_live    (st_sb_live[i+1]),
        .o_g_valid    (g_valid[i]),
        .o_g_q16      (g_q16[i]),
        .o_g_diag     (g_diag[i]),
        .o_g_tag      (g_tag[i]),
        .o_g_col      (g_col[i]),
        .o_g_rrow     (g_rrow[i])
    );
  end

  // Last stage results
  logic last_valid;
  cplx16_t last_diag;
  qrd_tag_t last_tag;
  logic [N_ANT-1:0][COL_W-1:0] last_col;
  cplx16_t [N_ANT-2:0][N_ANT-1:0] last_rrow;
  logic [N_ANT-1:0] qh_valid;
  cplx16_t [N_ANT-1:0][N_ANT-1:0] qh_row;
  qrd_tag_t [N_ANT-1:0] qh_tag;

  for (genvar i = 0; i < STAGES; i++) begin : g_qh_stage
    assign qh_valid[i] = g_valid[i];
    assign qh_row[i]   = g_q16[i];
    assign qh_tag[i]   = g_tag[i];
  end

  if (JOIN) begin : g_join
    cplx16_t [N_ANT:0] last_q16;

    ank_qrd_last #(
        .N_ANT(N_ANT)
    ) u_last (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_phase  (phase_r),
        .i_valid  (st_valid[STAGES]),
        .i_slot   (st_slot[STAGES]),
        .i_word   (st_word[STAGES]),
        .i_valid_b(st_valid_early[STAGES-1]),
        .i_slot_b (st_slot_early[STAGES-1]),
        .i_word_b (st_word_next[STAGES]),
        .i_tag    (st_tag[STAGES]),
        .i_ext    (st_ext[STAGES][N_ANT-1]),
        .i_col    (st_col[STAGES]),
        .i_rrow   (st_rrow[STAGES]),
        .i_sb_live(st_sb_live[STAGES]),
        .o_valid  (last_valid),
        .o_q16    (last_q16),
        .o_tag    (last_tag),
        .o_col    (last_col),
        .o_rrow   (last_rrow)
    );

    assign last_diag         = last_q16[0];
    assign qh_valid[N_ANT-1] = last_valid;
    assign qh_row[N_ANT-1]   = last_q16[N_ANT:1];
    assign qh_tag[N_ANT-1]   = last_tag;
  end else begin : g_no_join
    assign last_valid = g_valid[STAGES-1];
    assign last_diag  = g_diag[STAGES-1];
    assign last_tag   = g_tag[STAGES-1];
    assign last_col   = g_col[STAGES-1];
    assign last_rrow  = g_rrow[STAGES-1];
  end

  // Q^H rows as each stage ends
  always_comb begin
    o_qh_wr    = '0;
    o_qh_wdata = '0;
    for (int i = 0; i < N_ANT; i++) begin
      o_qh_wr[i].we   = qh_valid[i];
      o_qh_wr[i].bank = qh_tag[i].bank;
      o_qh_wr[i].tone = qh_tag[i].tone;
      for (int r = 0; r < N_ANT; r++) begin
        o_qh_wdata[i][r] = qh_row[i][r];
      end
    end
  end

  // R rows by detection position
  cplx16_t [N_ANT-1:0][N_ANT-1:0] rrow;

  always_comb begin
    rrow = '0;
    for (int m = 0; m < N_ANT - 1; m++) begin
      rrow[m] = last_rrow[m];
    end
    rrow[N_ANT-1][N_ANT-1] = last_diag;
  end

  // Slice p holds row N - p and the entries to its right
  r_slice_t [ANT_MAX-1:0] slice;

  always_comb begin
    slice = '0;
    for (int p = 1; p <= N_ANT; p++) begin
      for (int n = p; n <= N_ANT; n++) begin
        if (last_tag.nstreams == STREAMS_W'(n)) begin
          slice[p-1].rmm = rrow[n-p][n-p].re;
          for (int k = 1; k < p; k++) begin
            slice[p-1].off[k-1] = rrow[n-p][n-p+k];
          end
        end
      end
    end
  end

  always_comb begin
    o_r_wr = '0;
    for (int p = 0; p < N_ANT; p++) begin
      o_r_wr[p].we   = last_valid;
      o_r_wr[p].bank = last_tag.bank;
      o_r_wr[p].tone = last_tag.tone;
    end
  end

  assign o_r_wdata = slice;

  // Meta word and rank flag. At eight antennas the flag compares 2 R_mm, so
  // RANK_THRESH keeps its four-antenna scale.
  function automatic logic rank_low(input logic signed [IQ_W-1:0] rmm, input logic [15:0] thresh);
    logic low;
    if (N_ANT > 4) begin
      low = {$unsigned(rmm), 1'b0} < {1'b0, thresh};
    end else begin
      low = $unsigned(rmm) < thresh;
    end
    return low;
  endfunction

  logic rank_def;
  logic [ANT_MAX-1:0][ANT_IDX_W-1:0] perm;

  always_comb begin
    rank_def = 1'b0;
    for (int m = 0; m < N_ANT; m++) begin
      if (STREAMS_W'(m) < last_tag.nstreams && rank_low(rrow[m][m].re, last_tag.rank_thresh)) begin
        rank_def = 1'b1;
      end
    end
  end

  always_comb begin
    perm = '0;
    for (int m = 0; m < N_ANT; m++) begin
      perm[m] = ANT_IDX_W'(last_col[m]);
    end
  end

  assign o_meta_wr.we          = last_valid;
  assign o_meta_wr.bank        = last_tag.bank;
  assign o_meta_wr.tone        = last_tag.tone;
  assign o_meta_wdata.perm     = perm;
  assign o_meta_wdata.e_t      = last_tag.e_t;
  assign o_meta_wdata.rank_def = rank_def;

  // Rank event
  //
  // At eight antennas the flag's compare tree and the event counter behind
  // this port would share one clock, so the event leaves from a register there.
  // The meta word still takes the flag in the clock of its write.
  if (N_ANT > 4) begin : g_rank_event_late
    logic ev_rank_def_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ev_rank_def_r <= 1'b0;
      end else begin
        ev_rank_def_r <= last_valid && rank_def;
      end
    end

    assign o_ev_rank_def = ev_rank_def_r;
  end else begin : g_rank_event
    assign o_ev_rank_def = last_valid && rank_def;
  end

  // Tone code
  logic [N_ANT-1:0][IQ_W-1:0] rmm;
  logic code_last;
  logic code_busy;

  always_comb begin
    for (int m = 0; m < N_ANT; m++) begin
      rmm[m] = rrow[m][m].re;
    end
  end

  ank_qrd_kcode #(
      .N_ANT(N_ANT)
  ) u_kcode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_claim     (claim_r),
      .i_claim_bank(claim_bank_r),
      .i_claim_l_n0(claim_ctx_r.l_n0),
      .i_valid     (last_valid),
      .i_rmm       (rmm),
      .i_tag       (last_tag),
      .i_rank_def  (rank_def),
      .o_code_wr   (o_code_wr),
      .o_code_wdata(o_code_wdata),
      .o_code_last (code_last),
      .o_busy      (code_busy)
  );

  // Counts and cut, then the packet's done
  logic cut_busy;

  ank_qrd_kcut u_kcut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_claim      (claim_r),
      .i_claim_bank (claim_bank_r),
      .i_claim_limit(claim_ctx_r.limit),
      .i_claim_t16  (claim_ctx_r.cfg.t16),
      .i_code_valid (o_code_wr.we),
      .i_code_bank  (o_code_wr.bank),
      .i_code       (o_code_wdata),
      .i_code_last  (code_last),
      .o_done       (o_done),
      .o_done_bank  (o_done_bank),
      .o_done_cut   (o_done_cut),
      .o_busy       (cut_busy)
  );

  // Matrices in flight and busy
  logic [INFLIGHT_W-1:0] inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(accept) - INFLIGHT_W'(last_valid);
    end
  end

  assign o_busy = (inflight_r != '0) || code_busy || cut_busy;

`ifndef SYNTHESIS
  // Banks this unit has claimed and not yet handed over
  logic [1:0] claimed_r;
  logic [ANT_MAX-1:0] qh_we;
  logic [ANT_MAX-1:0] qh_bank;
  logic [ANT_MAX-1:0] r_we;
  logic [ANT_MAX-1:0] r_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claimed_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (o_claim && o_claim_bank == 1'(b)) begin
          claimed_r[b] <= 1'b1;
        end else if (o_done && o_done_bank == 1'(b)) begin
          claimed_r[b] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ANT_MAX; i++) begin
      qh_we[i]   = o_qh_wr[i].we;
      qh_bank[i] = o_qh_wr[i].bank;
      r_we[i]    = o_r_wr[i].we;
      r_bank[i]  = o_r_wr[i].bank;
    end
  end

  // Input entries beyond N_ANT
  logic beyond_nonzero;

  always_comb begin
    beyond_nonzero = 1'b0;
    for (int r = 0; r < ANT_MAX; r++) begin
      for (int c = 0; c < ANT_MAX; c++) begin
        if ((r >= N_ANT || c >= N_ANT) && i_mat.h[r][c] != '0) beyond_nonzero = 1'b1;
      end
    end
    for (int j = N_ANT; j < ANT_MAX; j++) begin
      if (i_mat.ext[j] != '0) beyond_nonzero = 1'b1;
    end
  end

  for (genvar i = 0; i < ANT_MAX; i++) begin : g_assert_port
    a_qh_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        qh_we[i] |-> claimed_r[qh_bank[i]] && i_bank_state[qh_bank[i]] == BANK_FILLING)
    else $error("Q^H row %0d written to bank %0d, which is not claimed", i, qh_bank[i]);

    a_r_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        r_we[i] |-> claimed_r[r_bank[i]] && i_bank_state[r_bank[i]] == BANK_FILLING)
    else $error("R slice %0d written to bank %0d, which is not claimed", i + 1, r_bank[i]);

    a_qh_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) qh_we[i] |-> inflight_r != '0)
    else $error("Q^H row %0d written with no matrix in flight", i);

    a_r_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r_we[i] |-> inflight_r != '0)
    else $error("R slice %0d written with no matrix in flight", i + 1);
  end

  a_code_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_code_wr.we |-> claimed_r[o_code_wr.bank] && i_bank_state[o_code_wr.bank] == BANK_FILLING)
  else $error("code written to bank %0d, which is not claimed", o_code_wr.bank);

  a_meta_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meta_wr.we |-> claimed_r[o_meta_wr.bank] &&
                       i_bank_state[o_meta_wr.bank] == BANK_FILLING && inflight_r != '0)
  else $error("meta written to bank %0d, which is not claimed", o_meta_wr.bank);

  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_mat.first |-> i_bank_state[i_mat.bank] == BANK_FREE && !claimed_r[i_mat.bank])
  else $error("first matrix accepted for bank %0d, which is not free", i_mat.bank);

  a_one_per_ii :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> !o_ready [* WORDS - 1])
  else $error("two matrices accepted within %0d clocks", WORDS);

  a_streams_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_mat.ctx.cfg.nstreams >= STREAMS_W'(1) && i_mat.ctx.cfg.nstreams <= STREAMS_W'(N_ANT))
  else $error("stream count %0d outside 1 to %0d", i_mat.ctx.cfg.nstreams, N_ANT);

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_mat
  ))
  else $error("matrix withdrawn before it was taken");

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inflight_r <= INFLIGHT_W'((LATENCY + WORDS - 1) / WORDS))
  else $error("more matrices in flight than the array holds");

  // Ingest zeroes what lies beyond N_ANT, and nothing here reads it
  a_unused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !beyond_nonzero)
  else $error("matrix has nonzero entries beyond antenna %0d", N_ANT - 1);

  // Rows and slices beyond N_ANT are never written
  for (genvar i = N_ANT; i < ANT_MAX; i++) begin : g_assert_absent
    a_absent_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !qh_we[i] && !r_we[i])
    else $error("Q^H row or R slice %0d written in a %0d-antenna build", i, N_ANT);
  end
`endif

endmodule
