// Proof harness of vector order from the y input through the LLR unit
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs and free inputs outside the properties are left open
module fv_pipeline_order
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT        = 2,
    parameter int unsigned QAM_MAX      = 1,
    parameter int unsigned KMAX         = 16,
    // Valid, half and K mode against the admission, the tags link by link, and
    // the priors through their FIFO and the join
    parameter bit          ORDER_CHECKS = 1'b1,
    parameter bit          TAG_CHECKS   = 1'b1,
    parameter bit          PRIOR_CHECKS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_y_tvalid,
    input logic [Y_TDATA_W-1:0] i_y_tdata,
    input logic [Y_TUSER_W-1:0] i_y_tuser,
    input logic                 i_y_tlast,

    input logic                 i_prior_tvalid,
    input logic [O_TDATA_W-1:0] i_prior_tdata,
    input logic [Y_TUSER_W-1:0] i_prior_tuser,
    input logic                 i_prior_tlast,

    input logic                i_size_push,
    input logic [  TONE_W-1:0] i_tones_m1,
    input logic [SYMBOL_W-1:0] i_symbols_m1,
    input logic                i_apriori,

    input bank_state_e [        1:0]              i_bank_state,
    input ctx_der_t    [        1:0]              i_bank_ctx,
    input cplx16_t     [ANT_MAX-1:0][ANT_MAX-1:0] i_qh_rdata,
    input meta_t                                  i_meta_rdata,
    input logic                                   i_credit_return,
    input r_slice_t    [ANT_MAX-1:0]              i_r_rdata,
    input list_t       [  2*N_ANT:0]              i_list
);

  localparam int unsigned LAYERS = 2 * N_ANT;
  localparam int unsigned ROTATE_LAT = rot_lat(N_ANT);
  localparam int unsigned STAGE_LAT = layer_lat(KMAX);
  localparam int unsigned CHAIN_LAT = ROTATE_LAT + LAYERS * STAGE_LAT;
  localparam int unsigned LLR_OUT_LAT = CHAIN_LAT + LLR_LAT;
  // A K=16 vector leaves the LLR unit with its second half, one clock later
  localparam int unsigned HISTORY = LLR_OUT_LAT + 1;

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Committed settings never hold the unused K code, and sizes are pushed
  // only with room in both queues, as the H side does
  logic size_room;
  logic y_size_room;
  logic p_size_room;

  assign size_room = y_size_room && p_size_room;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      assume (i_bank_ctx[b].cfg.kmode != 2'd3);
    end
    if (i_size_push) begin
      assume (size_room);
    end
  end

  // y intake
  logic   y_tready;
  logic   yv_valid;
  logic   yv_ready;
  y_vec_t yv;
  logic   proto_err;
  logic   y_busy;

  ank_ingest_y #(
      .N_ANT(N_ANT)
  ) u_ingest_y (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_y_tvalid  (i_y_tvalid),
      .o_y_tready  (y_tready),
      .i_y_tdata   (i_y_tdata),
      .i_y_tuser   (i_y_tuser),
      .i_y_tlast   (i_y_tlast),
      .i_size_push (i_size_push),
      .i_tones_m1  (i_tones_m1),
      .i_symbols_m1(i_symbols_m1),
      .i_apriori   (i_apriori),
      .o_size_room (y_size_room),
      .o_y_valid   (yv_valid),
      .i_y_ready   (yv_ready),
      .o_y         (yv),
      .o_proto_err (proto_err),
      .o_busy      (y_busy)
  );

  // Prior intake
  logic        prior_tready;
  logic        pv_valid;
  logic        pv_ready;
  prior_beat_t pv;
  logic        prior_proto_err;
  logic        prior_busy;

  ank_ingest_p #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX)
  ) u_ingest_p (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_prior_tvalid(i_prior_tvalid),
      .o_prior_tready(prior_tready),
      .i_prior_tdata (i_prior_tdata),
      .i_prior_tuser (i_prior_tuser),
      .i_prior_tlast (i_prior_tlast),
      .i_size_push   (i_size_push),
      .i_tones_m1    (i_tones_m1),
      .i_symbols_m1  (i_symbols_m1),
      .i_apriori     (i_apriori),
      .o_size_room   (p_size_room),
      .o_p_valid     (pv_valid),
      .i_p_ready     (pv_ready),
      .o_p           (pv),
      .o_proto_err   (prior_proto_err),
      .o_busy        (prior_busy)
  );

  // Rotator and detection chain
  logic                     take;
  logic                     take_bank;
  store_rd_t                qh_rd;
  logic                     ev_zsat;
  logic                     drained;
  logic       [   LAYERS:0] chain_valid;
  logic       [   LAYERS:0] chain_half;
  vec_sb_t    [   LAYERS:0] chain_sb;
  list_t      [   LAYERS:0] chain_list;
  list_t      [   LAYERS:0] free_list;
  store_rd_t  [ LAYERS-1:0] layer_r_rd;
  prior_row_t [ANT_MAX-1:0] prior_rows;
  llr_vec_t                 prior_streams;

  ank_rotate #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_rotate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_y_valid      (yv_valid),
      .o_y_ready      (yv_ready),
      .i_y            (yv),
      .i_p_valid      (pv_valid),
      .o_p_ready      (pv_ready),
      .i_p            (pv),
      .i_bank_state   (i_bank_state),
      .i_bank_ctx     (i_bank_ctx),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_qh_rd        (qh_rd),
      .i_qh_rdata     (i_qh_rdata),
      .i_meta_rdata   (i_meta_rdata),
      .i_credit_return(i_credit_return),
      .o_valid        (chain_valid[0]),
      .o_half         (chain_half[0]),
      .o_sb           (chain_sb[0]),
      .o_prior_rows   (prior_rows),
      .o_prior_streams(prior_streams),
      .o_ev_zsat      (ev_zsat),
      .o_drained      (drained)
  );

  assign chain_list[0] = '0;
  assign free_list[0]  = '0;

  // Paths are data, so every stage takes a free list and its own is left open
  for (genvar s = 1; s <= LAYERS; s++) begin : g_free_list
    assign free_list[s] = i_list[s];
  end

  for (genvar s = 0; s < LAYERS; s++) begin : g_layer
    ank_layer #(
        .STAGE  (s + 1),
        .N_ANT  (N_ANT),
        .QAM_MAX(QAM_MAX),
        .KMAX   (KMAX)
    ) u_layer (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (chain_valid[s]),
        .i_half   (chain_half[s]),
        .i_sb     (chain_sb[s]),
        .i_list   (free_list[s]),
        .i_prior  ('0),
        .o_r_rd   (layer_r_rd[s]),
        .i_r_rdata(i_r_rdata[s/2]),
        .o_valid  (chain_valid[s+1]),
        .o_half   (chain_half[s+1]),
        .o_sb     (chain_sb[s+1]),
        .o_list   (chain_list[s+1])
    );
  end

  logic     llr_valid;
  llr_vec_t llr;
  llr_sb_t  llr_sb;

  ank_llr #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_llr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (chain_valid[LAYERS]),
      .i_half    (chain_half[LAYERS]),
      .i_sb      (chain_sb[LAYERS]),
      .i_list    (free_list[LAYERS]),
      .i_bank_ctx(i_bank_ctx),
      .i_prior   ('0),
      .o_valid   (llr_valid),
      .o_llr     (llr),
      .o_sb      (llr_sb)
  );

  // Tag of a vector: its bank, counted place, last mark and padding flag
  typedef struct packed {
    logic                bank;
    logic [TONE_W-1:0]   tone;
    logic [SYMBOL_W-1:0] symbol;
    logic                last;
    logic                perr;
  } tag_t;

  // Framed vector waiting for admission
  logic framed;
  tag_t framed_tag;
  logic waiting_r;
  tag_t waiting_tag_r;
  logic admit;

  assign framed = u_ingest_y.advance && u_ingest_y.beat;
  assign admit  = yv_valid && yv_ready;

  always_comb begin
    framed_tag        = '0;
    framed_tag.tone   = u_ingest_y.tone;
    framed_tag.symbol = u_ingest_y.symbol;
    framed_tag.last   = u_ingest_y.last;
    framed_tag.perr   = u_ingest_y.pad || u_ingest_y.index_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
    end else if (framed) begin
      waiting_r <= 1'b1;
    end else if (admit) begin
      waiting_r <= 1'b0;
    end
    if (framed) begin
      waiting_tag_r <= framed_tag;
    end
  end

  // Packets take banks alternately from bank 0 after reset
  logic packet_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_bank_r <= 1'b0;
    end else if (admit && yv.last) begin
      packet_bank_r <= !packet_bank_r;
    end
  end

  // Admitted vectors by age, with their tags and K=16 marks
  tag_t               admit_tag;
  logic               admit_k16;
  logic [HISTORY-1:0] age_valid_r;
  logic [HISTORY-1:0] age_k16_r;
  tag_t               age_tag_r   [ROTATE_LAT+1];

  always_comb begin
    admit_tag        = '0;
    admit_tag.bank   = packet_bank_r;
    admit_tag.tone   = yv.tone;
    admit_tag.symbol = yv.symbol;
    admit_tag.last   = yv.last;
    admit_tag.perr   = yv.perr || (yv.apriori && pv.perr);
  end

  assign admit_k16 = kmode_limit(i_bank_ctx[packet_bank_r].cfg.kmode, KMAX) == KMODE_16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_valid_r <= '0;
    end else begin
      age_valid_r <= {age_valid_r[HISTORY-2:0], admit};
    end
    age_k16_r    <= {age_k16_r[HISTORY-2:0], admit_k16};
    age_tag_r[0] <= admit_tag;
    for (int d = 1; d <= ROTATE_LAT; d++) begin
      age_tag_r[d] <= age_tag_r[d-1];
    end
  end

  function automatic tag_t chain_tag(vec_sb_t sb);
    tag_t tag;
    tag.bank   = sb.bank;
    tag.tone   = sb.tone;
    tag.symbol = sb.symbol;
    tag.last   = sb.last;
    tag.perr   = sb.perr;
    return tag;
  endfunction

  function automatic tag_t out_tag(llr_sb_t sb);
    tag_t tag;
    tag.bank   = sb.bank;
    tag.tone   = sb.tone;
    tag.symbol = sb.symbol;
    tag.last   = sb.last;
    tag.perr   = sb.flags.perr;
    return tag;
  endfunction

  // The rotator takes the bank of the packet order
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (take_bank == packet_bank_r);
    end
  end

  // The rotator is offered exactly the framed vector, once
  always_comb begin
    if (ORDER_CHECKS && started_r && i_rst_n) begin
      assert (yv_valid == waiting_r);
      if (yv_valid) begin
        assert (yv.tone == waiting_tag_r.tone);
        assert (yv.symbol == waiting_tag_r.symbol);
        assert (yv.last == waiting_tag_r.last);
        assert (yv.perr == waiting_tag_r.perr);
      end
    end
  end

  // Every chain position and the LLR output carry each admitted vector once,
  // at its fixed latency, a K=16 vector as half 0 and half 1 on consecutive
  // clocks in the chain and once with its second half out of the LLR unit
  logic llr_due;

  assign llr_due = (age_valid_r[LLR_OUT_LAT-1] && !age_k16_r[LLR_OUT_LAT-1]) ||
                   (age_valid_r[LLR_OUT_LAT] && age_k16_r[LLR_OUT_LAT]);

  for (genvar s = 0; s <= LAYERS; s++) begin : g_due
    localparam int unsigned AT = ROTATE_LAT + s * STAGE_LAT;

    always_comb begin
      if (ORDER_CHECKS && started_r && i_rst_n) begin
        assert (chain_valid[s] == (age_valid_r[AT-1] || (age_valid_r[AT] && age_k16_r[AT])));
        if (chain_valid[s]) begin
          assert (chain_half[s] == !age_valid_r[AT-1]);
          assert ((chain_sb[s].kmode == KMODE_16) == (chain_half[s] || age_k16_r[AT-1]));
        end
      end
    end
  end

  always_comb begin
    if (ORDER_CHECKS && started_r && i_rst_n) begin
      assert (llr_valid == llr_due);
    end
  end

  // Tags, link by link. The rotator's output is checked against the
  // admission, every layer's against its input STAGE_LAT clocks before, and
  // the LLR unit's against the last half that entered it LLR_LAT clocks
  // before. Chained, the LLR unit emits each vector with the tag it was
  // admitted with.
  always_comb begin
    if (TAG_CHECKS && started_r && i_rst_n) begin
      if (age_valid_r[ROTATE_LAT-1]) begin
        assert (chain_tag(chain_sb[0]) == age_tag_r[ROTATE_LAT-1]);
      end
      if (age_valid_r[ROTATE_LAT] && age_k16_r[ROTATE_LAT]) begin
        assert (chain_tag(chain_sb[0]) == age_tag_r[ROTATE_LAT]);
      end
    end
  end

  for (genvar s = 1; s <= LAYERS; s++) begin : g_link
    logic [STAGE_LAT-1:0] in_valid_r;
    tag_t                 in_tag_r   [STAGE_LAT];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_valid_r <= '0;
      end else begin
        in_valid_r <= {in_valid_r[STAGE_LAT-2:0], chain_valid[s-1]};
      end
      in_tag_r[0] <= chain_tag(chain_sb[s-1]);
      for (int d = 1; d < STAGE_LAT; d++) begin
        in_tag_r[d] <= in_tag_r[d-1];
      end
    end

    always_comb begin
      if (TAG_CHECKS && started_r && i_rst_n && in_valid_r[STAGE_LAT-1]) begin
        assert (chain_tag(chain_sb[s]) == in_tag_r[STAGE_LAT-1]);
      end
    end
  end

  logic [LLR_LAT-1:0] llr_in_last_r;
  tag_t               llr_in_tag_r  [LLR_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_in_last_r <= '0;
    end else begin
      llr_in_last_r <= {
        llr_in_last_r[LLR_LAT-2:0],
        chain_valid[LAYERS] && (chain_half[LAYERS] || (chain_sb[LAYERS].kmode != KMODE_16))
      };
    end
    llr_in_tag_r[0] <= chain_tag(chain_sb[LAYERS]);
    for (int d = 1; d < LLR_LAT; d++) begin
      llr_in_tag_r[d] <= llr_in_tag_r[d-1];
    end
  end

  always_comb begin
    if (TAG_CHECKS && started_r && i_rst_n && llr_in_last_r[LLR_LAT-1]) begin
      assert (out_tag(llr_sb) == llr_in_tag_r[LLR_LAT-1]);
    end
  end

  // Priors framed and waiting in the prior FIFO, in a shadow of its two
  // entries. The FIFO offers the framed priors in order with their fault
  // flags, a vector of an APRIORI packet is admitted with the prior at the
  // head and a prior is taken with no other vector.
  typedef struct packed {
    logic [TONE_W-1:0]   tone;
    logic [SYMBOL_W-1:0] symbol;
    logic                fault;
  } place_t;

  logic prior_framed;
  logic prior_taken;
  place_t prior_place;
  place_t slot0_r;
  place_t slot1_r;
  logic [1:0] slots_r;

  assign prior_framed = u_ingest_p.fifo_push;
  assign prior_taken  = pv_valid && pv_ready;

  always_comb begin
    prior_place        = '0;
    prior_place.tone   = u_ingest_p.frame_tone;
    prior_place.symbol = u_ingest_p.frame_symbol;
    prior_place.fault  = u_ingest_p.fifo_in.perr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r <= '0;
    end else begin
      slots_r <= slots_r + 2'(prior_framed) - 2'(prior_taken);
    end
    if (prior_taken) begin
      slot0_r <= slot1_r;
    end
    if (prior_framed) begin
      if ((slots_r == 2'd0) || ((slots_r == 2'd1) && prior_taken)) begin
        slot0_r <= prior_place;
      end else begin
        slot1_r <= prior_place;
      end
    end
  end

  always_comb begin
    if (PRIOR_CHECKS && started_r && i_rst_n) begin
      assert (slots_r <= 2'd2);
      assert (pv_valid == (slots_r != 2'd0));
      if (pv_valid) begin
        assert (pv.perr == slot0_r.fault);
      end
      if (prior_taken) begin
        assert (admit && yv.apriori);
      end
      if (admit && yv.apriori) begin
        assert (prior_taken);
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
