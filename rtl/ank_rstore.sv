// Ping-pong store of Q^H, R and the meta word for every tone of a packet.
//
// Each bank has its own one-port RAM per Q^H row, per R slice and for the
// meta word, written only by the QRD and read by one fixed reader. The bank
// state (FREE, FILLING, READY, ACTIVE) keeps the writer and the readers on
// different banks, so a RAM never sees a read and a write in one clock. Every
// read returns its data in the clock after the request. RAM words are sized
// from N_ANT alone, so the meta word is packed from meta_t at its RAM. The
// per-tone K codes are packed four to a word, and a word is written once its
// fourth code arrives or, for the packet's last word, when the bank turns READY.
module ank_rstore
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bank events
    input logic     i_claim,
    input logic     i_claim_bank,
    input ctx_der_t i_claim_ctx,
    input logic     i_done,
    input logic     i_done_bank,
    input logic     i_take,
    input logic     i_take_bank,
    input logic     i_release,
    input logic     i_release_bank,

    // QRD writes
    // Rows, slices and perm bits beyond the build are unused in a smaller build
    /* verilator lint_off UNUSEDSIGNAL */
    input store_wr_t [ANT_MAX-1:0]              i_qh_wr,
    input cplx16_t   [ANT_MAX-1:0][ANT_MAX-1:0] i_qh_wdata,
    input store_wr_t [ANT_MAX-1:0]              i_r_wr,
    input r_slice_t  [ANT_MAX-1:0]              i_r_wdata,
    input meta_t                                i_meta_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input store_wr_t                            i_meta_wr,

    // Rotator reads of Q^H and meta
    input  store_rd_t                            i_qh_rd,
    output cplx16_t   [ANT_MAX-1:0][ANT_MAX-1:0] o_qh_rdata,
    output meta_t                                o_meta_rdata,

    // Layer reads of the R slices
    input  store_rd_t [ANT_MAX-1:0] i_r_rd,
    output r_slice_t  [ANT_MAX-1:0] o_r_rdata,

    // Per-tone K codes, written by the QRD and read ahead by the rotator
    input  store_wr_t               i_code_wr,
    input  logic      [KCODE_W-1:0] i_code_wdata,
    input  logic      [ KSEL_W-1:0] i_done_cut,
    input  store_rd_t               i_code_rd,
    output logic      [KCODE_W-1:0] o_code_rdata,

    output bank_state_e [1:0] o_bank_state,
    output ctx_der_t    [1:0] o_bank_ctx
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned CPLX_W = $bits(cplx16_t);
  localparam int unsigned QH_W = N_ANT * CPLX_W;

  // Meta word of the build: ant_w(N_ANT) perm entries, then e_t and the rank flag
  localparam int unsigned META_ENTRIES = ant_w(N_ANT);
  localparam int unsigned PERM_W = meta_perm_bits(N_ANT);
  localparam int unsigned META_WORD_W = meta_w(N_ANT);
  localparam int unsigned META_TAIL_W = EXP_W + 1;

  // Code words of four tones
  localparam int unsigned CODES_PER_WORD = 4;
  localparam int unsigned CODE_SEL_W = $clog2(CODES_PER_WORD);
  localparam int unsigned CODE_WORDS = TONES_MAX / CODES_PER_WORD;
  localparam int unsigned CODE_ADDR_W = $clog2(CODE_WORDS);
  localparam int unsigned CODE_WORD_W = CODES_PER_WORD * KCODE_W;

  // Streams of the build's context; the fields above are zero in a smaller build
  localparam int unsigned NSTREAMS_W = $clog2(META_ENTRIES + 1);

  function automatic ctx_der_t ctx_cut(ctx_der_t ctx);
    ctx_der_t cut;
    cut              = ctx;
    cut.cfg.nstreams = STREAMS_W'(ctx.cfg.nstreams[NSTREAMS_W-1:0]);
    for (int j = META_ENTRIES; j < ANT_MAX; j++) begin
      cut.cfg.qam[j] = QAM4;
    end
    return cut;
  endfunction

  function automatic logic [META_WORD_W-1:0] meta_pack(meta_t meta);
    logic [META_WORD_W-1:0] word;
    word = '0;
    word[META_TAIL_W-1:0] = {meta.e_t, meta.rank_def};
    for (int m = 0; m < META_ENTRIES; m++) begin
      word[META_TAIL_W+m*PERM_W+:PERM_W] = meta.perm[m][PERM_W-1:0];
    end
    return word;
  endfunction

  function automatic meta_t meta_unpack(logic [META_WORD_W-1:0] word);
    meta_t meta;
    meta          = '0;
    meta.rank_def = word[0];
    meta.e_t      = word[META_TAIL_W-1:1];
    for (int m = 0; m < META_ENTRIES; m++) begin
      meta.perm[m] = ANT_IDX_W'(word[META_TAIL_W+m*PERM_W+:PERM_W]);
    end
    return meta;
  endfunction

  // Bank states and contexts
  bank_state_e [BANKS-1:0] state_r;
  bank_state_e [BANKS-1:0] state_nxt;
  ctx_der_t [BANKS-1:0] ctx_r;

  always_comb begin
    state_nxt = state_r;
    for (int b = 0; b < BANKS; b++) begin
      if (i_claim && (i_claim_bank == 1'(b)) && (state_r[b] == BANK_FREE)) begin
        state_nxt[b] = BANK_FILLING;
      end
      if (i_done && (i_done_bank == 1'(b)) && (state_r[b] == BANK_FILLING)) begin
        state_nxt[b] = BANK_READY;
      end
      if (i_take && (i_take_bank == 1'(b)) && (state_r[b] == BANK_READY)) begin
        state_nxt[b] = BANK_ACTIVE;
      end
      if (i_release && (i_release_bank == 1'(b)) && (state_r[b] == BANK_ACTIVE)) begin
        state_nxt[b] = BANK_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {BANKS{BANK_FREE}};
      ctx_r   <= '0;
    end else begin
      state_r <= state_nxt;
      for (int b = 0; b < BANKS; b++) begin
        if (i_claim && (i_claim_bank == 1'(b)) && (state_r[b] == BANK_FREE)) begin
          ctx_r[b] <= ctx_cut(i_claim_ctx);
        end
        if (i_done && (i_done_bank == 1'(b)) && (state_r[b] == BANK_FILLING)) begin
          ctx_r[b].cut <= i_done_cut;
        end
      end
    end
  end

  assign o_bank_state = state_r;
  assign o_bank_ctx   = ctx_r;

  // Read bank of the data now on the RAM outputs
  logic qh_bank_r;
  logic [N_ANT-1:0] r_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qh_bank_r <= 1'b0;
      r_bank_r  <= '0;
    end else begin
      if (i_qh_rd.re) begin
        qh_bank_r <= i_qh_rd.bank;
      end
      for (int p = 0; p < N_ANT; p++) begin
        if (i_r_rd[p].re) begin
          r_bank_r[p] <= i_r_rd[p].bank;
        end
      end
    end
  end

  // Writes reach only a FILLING bank out of reset, and any other write is dropped
  logic [BANKS-1:0][ANT_MAX-1:0] qh_wr_hit;
  logic [BANKS-1:0][ANT_MAX-1:0] r_wr_hit;
  logic [BANKS-1:0] meta_wr_hit;
  logic [BANKS-1:0] qh_rd_hit;
  logic [BANKS-1:0][ANT_MAX-1:0] r_rd_hit;

  logic [BANKS-1:0] write_open;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      write_open[b] = i_rst_n && (state_r[b] == BANK_FILLING);
      for (int i = 0; i < ANT_MAX; i++) begin
        qh_wr_hit[b][i] = i_qh_wr[i].we && (i_qh_wr[i].bank == 1'(b)) && write_open[b];
        r_wr_hit[b][i]  = i_r_wr[i].we && (i_r_wr[i].bank == 1'(b)) && write_open[b];
        r_rd_hit[b][i]  = i_r_rd[i].re && (i_r_rd[i].bank == 1'(b));
      end
      meta_wr_hit[b] = i_meta_wr.we && (i_meta_wr.bank == 1'(b)) && write_open[b];
      qh_rd_hit[b]   = i_qh_rd.re && (i_qh_rd.bank == 1'(b));
    end
  end

  // RAMs
  logic [BANKS-1:0][N_ANT-1:0][QH_W-1:0] qh_rdata_bank;
  logic [BANKS-1:0][META_WORD_W-1:0] meta_rdata_bank;
  r_slice_t [BANKS-1:0][N_ANT-1:0] r_rdata_bank;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    // Q^H rows by receive antenna
    for (genvar i = 0; i < N_ANT; i++) begin : g_qh
      logic [QH_W-1:0] wdata;

      for (genvar r = 0; r < N_ANT; r++) begin : g_entry
        assign wdata[r*CPLX_W+:CPLX_W] = i_qh_wdata[i][r];
      end

      ank_ram_sp #(
          .DEPTH(TONES_MAX),
          .WIDTH(QH_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (qh_wr_hit[b][i] || qh_rd_hit[b]),
          .i_we   (qh_wr_hit[b][i]),
          .i_addr (qh_wr_hit[b][i] ? i_qh_wr[i].tone : i_qh_rd.tone),
          .i_wdata(wdata),
          .o_rdata(qh_rdata_bank[b][i])
      );
    end

    // Meta word
    ank_ram_sp #(
        .DEPTH(TONES_MAX),
        .WIDTH(META_WORD_W)
    ) u_meta_ram (
        .i_clk  (i_clk),
        .i_en   (meta_wr_hit[b] || qh_rd_hit[b]),
        .i_we   (meta_wr_hit[b]),
        .i_addr (meta_wr_hit[b] ? i_meta_wr.tone : i_qh_rd.tone),
        .i_wdata(meta_pack(i_meta_wdata)),
        .o_rdata(meta_rdata_bank[b])
    );

    // R slice p holds R_mm and p - 1 off-diagonal entries
    for (genvar p = 0; p < N_ANT; p++) begin : g_r
      localparam int unsigned SLICE_W = IQ_W + p * CPLX_W;
      logic [SLICE_W-1:0] wdata;
      logic [SLICE_W-1:0] rdata;

      assign wdata = SLICE_W'(i_r_wdata[p]);

      ank_ram_sp #(
          .DEPTH(TONES_MAX),
          .WIDTH(SLICE_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (r_wr_hit[b][p] || r_rd_hit[b][p]),
          .i_we   (r_wr_hit[b][p]),
          .i_addr (r_wr_hit[b][p] ? i_r_wr[p].tone : i_r_rd[p].tone),
          .i_wdata(wdata),
          .o_rdata(rdata)
      );

      assign r_rdata_bank[b][p] = R_SLICE_W'(rdata);
    end
  end

  // Code words. Each bank gathers the first three codes of a word and writes
  // the word with its fourth code. A packet whose tone count is no multiple of
  // four leaves a part word, which is written in the done clock, while the
  // bank is still FILLING.
  logic [BANKS-1:0] code_wr_hit;
  logic [BANKS-1:0] code_rd_hit;
  logic [BANKS-1:0] code_full;
  logic [BANKS-1:0] code_flush;
  logic [BANKS-1:0][CODES_PER_WORD-2:0][KCODE_W-1:0] code_gather_r;
  logic [BANKS-1:0][CODE_ADDR_W-1:0] code_gather_addr_r;
  logic [BANKS-1:0] code_part_r;
  logic [CODE_SEL_W-1:0] code_slot;
  logic [CODE_ADDR_W-1:0] code_addr;

  assign code_slot = CODE_SEL_W'(i_code_wr.tone);
  assign code_addr = CODE_ADDR_W'(i_code_wr.tone >> CODE_SEL_W);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      code_wr_hit[b] = i_code_wr.we && (i_code_wr.bank == 1'(b)) && write_open[b];
      code_full[b]   = code_wr_hit[b] && (code_slot == CODE_SEL_W'(CODES_PER_WORD - 1));
      code_flush[b]  = i_done && (i_done_bank == 1'(b)) && write_open[b] && code_part_r[b];
      code_rd_hit[b] = i_code_rd.re && (i_code_rd.bank == 1'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_part_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (code_wr_hit[b]) begin
          code_part_r[b] <= !code_full[b];
        end else if (code_flush[b]) begin
          code_part_r[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int slot = 0; slot < CODES_PER_WORD - 1; slot++) begin
        if (code_wr_hit[b] && (code_slot == CODE_SEL_W'(slot))) begin
          code_gather_r[b][slot] <= i_code_wdata;
        end
      end
      if (code_wr_hit[b] && !code_full[b]) begin
        code_gather_addr_r[b] <= code_addr;
      end
    end
  end

  logic [BANKS-1:0][CODE_WORD_W-1:0] code_rdata_bank;
  logic code_bank_r;
  logic [CODE_SEL_W-1:0] code_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_bank_r <= 1'b0;
      code_sel_r  <= '0;
    end else if (i_code_rd.re) begin
      code_bank_r <= i_code_rd.bank;
      code_sel_r  <= CODE_SEL_W'(i_code_rd.tone);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_code
    logic [CODE_WORD_W-1:0] wdata;
    logic [CODE_ADDR_W-1:0] addr;

    assign wdata = {i_code_wdata, code_gather_r[b]};

    always_comb begin
      if (code_full[b]) begin
        addr = code_addr;
      end else if (code_flush[b]) begin
        addr = code_gather_addr_r[b];
      end else begin
        addr = CODE_ADDR_W'(i_code_rd.tone >> CODE_SEL_W);
      end
    end

    ank_ram_sp #(
        .DEPTH(CODE_WORDS),
        .WIDTH(CODE_WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (code_full[b] || code_flush[b] || code_rd_hit[b]),
        .i_we   (code_full[b] || code_flush[b]),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(code_rdata_bank[b])
    );
  end

  always_comb begin
    o_code_rdata = '0;
    for (int slot = 0; slot < CODES_PER_WORD; slot++) begin
      if (code_sel_r == CODE_SEL_W'(slot)) begin
        o_code_rdata = code_rdata_bank[code_bank_r][slot*KCODE_W+:KCODE_W];
      end
    end
  end

  // Read data by the bank of the request
  always_comb begin
    o_qh_rdata = '0;
    o_r_rdata  = '0;
    for (int i = 0; i < N_ANT; i++) begin
      for (int r = 0; r < N_ANT; r++) begin
        o_qh_rdata[i][r] = qh_rdata_bank[qh_bank_r][i][r*CPLX_W+:CPLX_W];
      end
    end
    for (int p = 0; p < N_ANT; p++) begin
      o_r_rdata[p] = r_rdata_bank[r_bank_r[p]][p];
    end
  end

  assign o_meta_rdata = meta_unpack(meta_rdata_bank[qh_bank_r]);

`ifndef SYNTHESIS
  // Events only from their named states
  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_claim |-> (state_r[i_claim_bank] == BANK_FREE))
  else $error("ank_rstore: claim of bank %0d in state %0d", i_claim_bank, state_r[i_claim_bank]);

  a_done_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done |-> (state_r[i_done_bank] == BANK_FILLING))
  else $error("ank_rstore: done of bank %0d in state %0d", i_done_bank, state_r[i_done_bank]);

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> (state_r[i_take_bank] == BANK_READY))
  else $error("ank_rstore: take of bank %0d in state %0d", i_take_bank, state_r[i_take_bank]);

  a_release_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> (state_r[i_release_bank] == BANK_ACTIVE))
  else
    $error("ank_rstore: release of bank %0d in state %0d", i_release_bank, state_r[i_release_bank]);

  // Every state change is one of the four named transitions
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    a_transition :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_nxt[b] != state_r[b]) |->
        ((state_r[b] == BANK_FREE)    && (state_nxt[b] == BANK_FILLING)) ||
        ((state_r[b] == BANK_FILLING) && (state_nxt[b] == BANK_READY))   ||
        ((state_r[b] == BANK_READY)   && (state_nxt[b] == BANK_ACTIVE))  ||
        ((state_r[b] == BANK_ACTIVE)  && (state_nxt[b] == BANK_FREE)))
    else $error("ank_rstore: bank %0d from state %0d to %0d", b, state_r[b], state_nxt[b]);
  end

  // The QRD writes only a FILLING bank
  for (genvar i = 0; i < ANT_MAX; i++) begin : g_wr_check
    a_qh_write_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qh_wr[i].we |-> (state_r[i_qh_wr[i].bank] == BANK_FILLING))
    else
      $error(
          "ank_rstore: Q^H row %0d write to bank %0d in state %0d",
          i,
          i_qh_wr[i].bank,
          state_r[i_qh_wr[i].bank]
      );

    a_r_write_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_wr[i].we |-> (state_r[i_r_wr[i].bank] == BANK_FILLING))
    else
      $error(
          "ank_rstore: R slice %0d write to bank %0d in state %0d",
          i + 1,
          i_r_wr[i].bank,
          state_r[i_r_wr[i].bank]
      );

    // Layers read only an ACTIVE bank
    a_r_read_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_rd[i].re |-> (state_r[i_r_rd[i].bank] == BANK_ACTIVE))
    else
      $error(
          "ank_rstore: R slice %0d read of bank %0d in state %0d",
          i + 1,
          i_r_rd[i].bank,
          state_r[i_r_rd[i].bank]
      );
  end

  a_meta_write_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_meta_wr.we |-> (state_r[i_meta_wr.bank] == BANK_FILLING))
  else
    $error(
        "ank_rstore: meta write to bank %0d in state %0d", i_meta_wr.bank, state_r[i_meta_wr.bank]
    );

  // The rotator reads an ACTIVE bank, or a READY one in the clock it takes it
  a_qh_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_qh_rd.re |-> (state_r[i_qh_rd.bank] == BANK_ACTIVE) ||
                   ((state_r[i_qh_rd.bank] == BANK_READY) && i_take &&
                    (i_take_bank == i_qh_rd.bank)))
  else $error("ank_rstore: Q^H read of bank %0d in state %0d", i_qh_rd.bank, state_r[i_qh_rd.bank]);

  // Codes: the QRD writes only a FILLING bank, and the rotator's look-ahead
  // reads a READY bank or the ACTIVE bank that its packet took last, never an
  // earlier packet's bank that is still ACTIVE in the layers
  logic last_take_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_take_r <= 1'b0;
    end else if (i_take) begin
      last_take_r <= i_take_bank;
    end
  end

  a_code_write_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_code_wr.we |-> (state_r[i_code_wr.bank] == BANK_FILLING))
  else
    $error(
        "ank_rstore: code write to bank %0d in state %0d", i_code_wr.bank, state_r[i_code_wr.bank]
    );

  a_code_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_code_rd.re |-> (state_r[i_code_rd.bank] == BANK_READY) ||
                     ((state_r[i_code_rd.bank] == BANK_ACTIVE) && (last_take_r == i_code_rd.bank)))
  else
    $error(
        "ank_rstore: code read of bank %0d in state %0d", i_code_rd.bank, state_r[i_code_rd.bank]
    );

  a_cut_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> (i_done_cut <= KSEL_W'(KSEL_MAX)))
  else $error("ank_rstore: cut %0d above %0d", i_done_cut, KSEL_MAX);

  for (genvar b = 0; b < BANKS; b++) begin : g_code_check
    a_code_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((code_full[b] || code_flush[b]) && code_rd_hit[b]))
    else $error("ank_rstore: code word of bank %0d read and written in one clock", b);

    // The part word waits for done, and no code of its bank comes with done
    a_code_flush_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_done && (i_done_bank == 1'(b)) && i_code_wr.we && (i_code_wr.bank == 1'(b))))
    else $error("ank_rstore: code of bank %0d written in its done clock", b);
  end

  // Never a read and a write of one RAM in one clock
  for (genvar b = 0; b < BANKS; b++) begin : g_ram_check
    for (genvar i = 0; i < ANT_MAX; i++) begin : g_slot
      a_qh_one_access :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_qh_wr[i].we && (i_qh_wr[i].bank == 1'(b)) && qh_rd_hit[b]))
      else $error("ank_rstore: Q^H row %0d of bank %0d read and written in one clock", i, b);

      a_r_one_access :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_r_wr[i].we && (i_r_wr[i].bank == 1'(b)) && r_rd_hit[b][i]))
      else $error("ank_rstore: R slice %0d of bank %0d read and written in one clock", i + 1, b);
    end

    a_meta_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_meta_wr.we && (i_meta_wr.bank == 1'(b)) && qh_rd_hit[b]))
    else $error("ank_rstore: meta of bank %0d read and written in one clock", b);
  end

  // A bank is in use from its first Q^H read until its release, and the QRD
  // must not write it in that time
  logic [BANKS-1:0] in_use_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_release && (i_release_bank == 1'(b))) begin
          in_use_r[b] <= 1'b0;
        end else if (qh_rd_hit[b]) begin
          in_use_r[b] <= 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_use_check
    logic write_request;

    always_comb begin
      write_request = i_meta_wr.we && (i_meta_wr.bank == 1'(b));
      write_request |= i_code_wr.we && (i_code_wr.bank == 1'(b));
      for (int i = 0; i < ANT_MAX; i++) begin
        write_request |= i_qh_wr[i].we && (i_qh_wr[i].bank == 1'(b));
        write_request |= i_r_wr[i].we && (i_r_wr[i].bank == 1'(b));
      end
    end

    a_no_write_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use_r[b] |-> !write_request)
    else $error("ank_rstore: write to bank %0d while a vector uses it", b);
  end
`endif

endmodule
