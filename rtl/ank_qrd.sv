// MMSE-extended sorted QR decomposition on a pipelined CORDIC array
//
// We take one normalized matrix every two clocks, on the even phase of a
// free-running toggle, form its column norms and run N_ANT stages of pivot
// pick and CORDIC passes. Q^H row i is written as soon as stage i ends. The R
// rows wait beside the array until the last stage and go out with the meta
// word, because slice p holds row N - p and every slice must be written at the
// same latency whatever the stream count. Store rows and slices from N_ANT up
// are driven with zero and never written.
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
    output logic                                   o_done,
    output logic                                   o_done_bank,
    output logic                                   o_ev_rank_def,
    output logic                                   o_busy
);

  localparam int unsigned STAGES = N_ANT - 1;
  localparam int unsigned TERMS = 2 * N_ANT + 1;
  localparam int unsigned PASSES = 1 + $clog2(N_ANT + 1);
  // Clocks from a matrix taken to its last store write
  localparam int unsigned LATENCY = 4 + 8 * N_ANT * PASSES + 3 * (N_ANT - 1);
  localparam int unsigned INFLIGHT_W = 8;
  localparam int unsigned COL_W = meta_perm_bits(N_ANT);
  // Stream count bits carried, three as before up to four antennas
  localparam int unsigned NSTREAMS_BITS = (N_ANT > 4) ? STREAMS_W : 3;

  if (N_ANT < 2 || N_ANT > ANT_MAX) begin : g_bad_size
    $error("N_ANT %0d outside 2 to %0d", N_ANT, ANT_MAX);
  end

  // Input handshake on the even phase
  logic phase_r;
  logic accept;
  logic bank_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  assign bank_ok = !i_mat.first || (i_bank_state[i_mat.bank] == BANK_FREE);
  assign o_ready = i_rst_n && !phase_r && bank_ok;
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

  always_ff @(posedge i_clk) begin
    if (accept && i_mat.first) begin
      claim_bank_r <= i_mat.bank;
      claim_ctx_r  <= i_mat.ctx;
    end
  end

  assign o_claim      = claim_r;
  assign o_claim_bank = claim_bank_r;
  assign o_claim_ctx  = claim_ctx_r;

  // Input register
  cplx16_t [N_ANT-1:0][N_ANT-1:0] h_r;
  logic [N_ANT-1:0][IQ_W-1:0] ext_r;
  qrd_tag_t tag_in_r;
  logic [3:0] acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= {acc_r[2:0], accept};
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
  cplx_w_t [N_ANT-1:0][N_ANT-1:0] word_head;

  always_ff @(posedge i_clk) begin
    if (acc_r[1]) begin
      tag_head_r  <= tag_in_r;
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

  assign word_head = acc_r[3] ? word_ident : word_a_r;

  // Stages, each handing its rows and sideband to the next
  logic [STAGES:0] st_valid;
  logic [STAGES:0] st_half;
  cplx_w_t [STAGES:0][N_ANT-1:0][N_ANT-1:0] st_word;
  qrd_tag_t [STAGES:0] st_tag;
  logic [STAGES:0][N_ANT-1:0][COL_W-1:0] st_col;
  cplx16_t [STAGES:0][N_ANT-2:0][N_ANT-1:0] st_rrow;
  logic [STAGES:0] st_sb_live;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the stage before the last hands over its Q^H half early, and the
  // last stage needs just the extension entry of its pivot
  logic [STAGES-1:0] st_valid_early;
  logic [STAGES-1:0] st_half_early;
  cplx_w_t [STAGES-1:0][N_ANT-1:0][N_ANT-1:0] st_word_early;
  logic [STAGES:0][N_ANT-1:0][IQ_W-1:0] st_ext;
  logic [STAGES:0][N_ANT-1:0][NORM_W-1:0] st_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGES-1:0] g_valid;
  logic [STAGES-1:0] g_half;
  cplx16_t [STAGES-1:0][N_ANT-1:0] g_q16;
  logic [STAGES-1:0] g_bank;
  logic [STAGES-1:0][TONE_W-1:0] g_tone;

  assign st_valid[0]   = acc_r[2] || acc_r[3];
  assign st_half[0]    = acc_r[3];
  assign st_word[0]    = word_head;
  assign st_tag[0]     = tag_head_r;
  assign st_ext[0]     = ext_head_r;
  assign st_norm[0]    = norm_head_r;
  assign st_col[0]     = col_head;
  assign st_rrow[0]    = '0;
  assign st_sb_live[0] = acc_r[2];

  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    ank_qrd_stage #(
        .N_ANT(N_ANT),
        .STAGE(i)
    ) u_stage (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_phase      (phase_r),
        .i_valid      (st_valid[i]),
        .i_half       (st_half[i]),
        .i_word       (st_word[i]),
        .i_tag        (st_tag[i]),
        .i_ext        (st_ext[i]),
        .i_norm       (st_norm[i]),
        .i_col        (st_col[i]),
        .i_rrow       (st_rrow[i]),
        .i_sb_live    (st_sb_live[i]),
        .o_valid      (st_valid[i+1]),
        .o_half       (st_half[i+1]),
        .o_word       (st_word[i+1]),
        .o_valid_early(st_valid_early[i]),
        .o_half_early (st_half_early[i]),
        .o_word_early (st_word_early[i]),
        .o_tag        (st_tag[i+1]),
        .o_ext        (st_ext[i+1]),
        .o_norm       (st_norm[i+1]),
        .o_col        (st_col[i+1]),
        .o_rrow       (st_rrow[i+1]),
        .o_sb_live    (st_sb_live[i+1]),
        .o_g_valid    (g_valid[i]),
        .o_g_half     (g_half[i]),
        .o_g_q16      (g_q16[i]),
        .o_g_bank     (g_bank[i]),
        .o_g_tone     (g_tone[i])
    );
  end

  logic last_valid;
  cplx16_t [N_ANT:0] last_q16;
  qrd_tag_t last_tag;
  logic [N_ANT-1:0][COL_W-1:0] last_col;
  cplx16_t [N_ANT-2:0][N_ANT-1:0] last_rrow;

  ank_qrd_last #(
      .N_ANT(N_ANT)
  ) u_last (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_phase  (phase_r),
      .i_valid  (st_valid[STAGES]),
      .i_half   (st_half[STAGES]),
      .i_word   (st_word[STAGES]),
      .i_valid_b(st_valid_early[STAGES-1]),
      .i_half_b (st_half_early[STAGES-1]),
      .i_word_b (st_word_early[STAGES-1]),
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

  // Q^H rows as each stage ends
  always_comb begin
    o_qh_wr    = '0;
    o_qh_wdata = '0;
    for (int i = 0; i < STAGES; i++) begin
      o_qh_wr[i].we   = g_valid[i] && g_half[i];
      o_qh_wr[i].bank = g_bank[i];
      o_qh_wr[i].tone = g_tone[i];
      for (int r = 0; r < N_ANT; r++) begin
        o_qh_wdata[i][r] = g_q16[i][r];
      end
    end

    o_qh_wr[STAGES].we   = last_valid;
    o_qh_wr[STAGES].bank = last_tag.bank;
    o_qh_wr[STAGES].tone = last_tag.tone;
    for (int r = 0; r < N_ANT; r++) begin
      o_qh_wdata[STAGES][r] = last_q16[r+1];
    end
  end

  // R rows by detection position
  cplx16_t [N_ANT-1:0][N_ANT-1:0] rrow;

  always_comb begin
    rrow = '0;
    for (int m = 0; m < STAGES; m++) begin
      rrow[m] = last_rrow[m];
    end
    rrow[STAGES][STAGES] = last_q16[0];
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

  // Meta word and rank flag
  logic rank_def;
  logic [ANT_MAX-1:0][ANT_IDX_W-1:0] perm;

  always_comb begin
    rank_def = 1'b0;
    for (int m = 0; m < N_ANT; m++) begin
      if (STREAMS_W'(m) < last_tag.nstreams && $unsigned(rrow[m][m].re) < last_tag.rank_thresh) begin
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
  assign o_ev_rank_def         = last_valid && rank_def;

  // Packet done and busy
  logic done_r;
  logic done_bank_r;
  logic [INFLIGHT_W-1:0] inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r      <= 1'b0;
      done_bank_r <= 1'b0;
      inflight_r  <= '0;
    end else begin
      done_r <= last_valid && last_tag.last;
      if (last_valid) begin
        done_bank_r <= last_tag.bank;
      end
      inflight_r <= inflight_r + INFLIGHT_W'(accept) - INFLIGHT_W'(last_valid);
    end
  end

  assign o_done      = done_r;
  assign o_done_bank = done_bank_r;
  assign o_busy      = (inflight_r != '0) || done_r;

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

  a_meta_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meta_wr.we |-> claimed_r[o_meta_wr.bank] &&
                       i_bank_state[o_meta_wr.bank] == BANK_FILLING && inflight_r != '0)
  else $error("meta written to bank %0d, which is not claimed", o_meta_wr.bank);

  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_mat.first |-> i_bank_state[i_mat.bank] == BANK_FREE && !claimed_r[i_mat.bank])
  else $error("first matrix accepted for bank %0d, which is not free", i_mat.bank);

  a_one_per_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> !o_ready)
  else $error("two matrices accepted on consecutive clocks");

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
      inflight_r <= INFLIGHT_W'((LATENCY + 1) / 2))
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
