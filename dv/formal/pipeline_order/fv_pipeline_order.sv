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
    parameter bit          PRIOR_CHECKS = 1'b1,
    // The place of the prior at the FIFO head against the admitted vector
    parameter bit          PLACE_CHECKS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_y_tvalid,
    input logic [Y_TDATA_W-1:0] i_y_tdata,
    input logic [y_tuser_w(N_ANT)-1:0] i_y_tuser,
    input logic                 i_y_tlast,

    input logic                 i_prior_tvalid,
    input logic [O_TDATA_W-1:0] i_prior_tdata,
    input logic [Y_TUSER_W-1:0] i_prior_tuser,
    input logic                 i_prior_tlast,

    input logic                i_size_push,
    input logic [  TONE_W-1:0] i_tones_m1,
    input logic [SYMBOL_W-1:0] i_symbols_m1,
    input logic                i_apriori,
    input logic                i_pilot,

    input bank_state_e  [            1:0]              i_bank_state,
    input ctx_der_t     [            1:0]              i_bank_ctx,
    input cplx16_t      [    ANT_MAX-1:0][ANT_MAX-1:0] i_qh_rdata,
    input meta_t                                       i_meta_rdata,
    input logic [KCODE_W-1:0]                          i_code_rdata,
    input logic                                        i_credit_return,
    input r_slice_t     [    ANT_MAX-1:0]              i_r_rdata,
    input list_t        [      2*N_ANT:0]              i_list,
    input pilot_entry_t [            1:0]              i_pilot_table,
    input logic         [PILOT_CNT_W-1:0]              i_pilot_updates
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

  // Sizes are pushed only with room in both queues, as the H side does. The
  // contexts hold any K code, AUTO included, and an AUTO vector's code is free.
  logic size_room;
  logic y_size_room;
  logic p_size_room;

  assign size_room = y_size_room && p_size_room;

  always_comb begin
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
      .i_pilot     (i_pilot),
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

  vec_ahead_t [LAYERS:0]    chain_ahead;
  pilot_tap_t [LAYERS-1:0]  layer_tap;

  store_rd_t code_rd;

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
      .o_code_rd      (code_rd),
      .i_code_rdata   (i_code_rdata),
      .i_credit_return(i_credit_return),
      .i_pilot_table  (i_pilot_table),
      .i_pilot_updates(i_pilot_updates),
      .o_ahead        (chain_ahead[0]),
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
        .o_list   (chain_list[s+1]),
        .i_ahead  (chain_ahead[s]),
        .i_pilot_table(i_pilot_table),
        .o_ahead  (chain_ahead[s+1]),
        .o_tap    (layer_tap[s])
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

  // Tag of a vector: its bank, counted place, last mark, padding flag and
  // pilot mark and codes, in stream order up to the rotator and in detection
  // order after it
  typedef logic [ANT_MAX-1:0][PILOT_CODE_W-1:0] codes_t;

  typedef struct packed {
    logic                bank;
    logic [TONE_W-1:0]   tone;
    logic [SYMBOL_W-1:0] symbol;
    logic                last;
    logic                perr;
    logic                mark;
    codes_t              codes;
    kmode_e              kmode;
    logic                kauto;
  } tag_t;

  localparam int unsigned PERM_W = meta_perm_bits(N_ANT);
  localparam int unsigned NSTREAMS_W = $clog2(ant_w(N_ANT) + 1);

  // Codes of the streams in the rows of a detection order
  function automatic codes_t detection_codes(codes_t codes, meta_t meta,
                                             logic [STREAMS_W-1:0] nstreams);
    codes_t rows;
    rows = '0;
    for (int m = 0; m < N_ANT; m++) begin
      if (32'(m) < 32'(nstreams)) begin
        rows[m] = codes[ANT_IDX_W'(meta.perm[m][PERM_W-1:0])];
      end
    end
    return rows;
  endfunction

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
    framed_tag.mark   = u_ingest_y.pilot && !u_ingest_y.pad && i_y_tuser[PILOT_MARK_BIT];
    for (int r = 0; r < N_ANT; r++) begin
      if (framed_tag.mark) begin
        framed_tag.codes[r] = i_y_tuser[PILOT_CODE_BASE+PILOT_CODE_W*r+:PILOT_CODE_W];
      end
    end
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

  // Admitted vectors by age, with their tags and K=16 marks. A vector of a
  // PILOT context keeps its mark and codes, and the codes go into detection
  // order with the permutation that the rotator reads in the next clock.
  tag_t               admit_tag;
  kmode_e             admit_kmode;
  kmode_e             age_kmode_r [ROTATE_LAT+1];
  logic               admit_kauto;
  logic [KCODE_W-1:0] held_code;
  logic               admit_k16;
  logic               admit_tracked;
  logic [STREAMS_W-1:0] admit_nstreams;
  logic [STREAMS_W-1:0] age_nstreams_r;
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
    admit_tag.mark   = admit_tracked && yv.pilot;
    admit_tag.codes  = admit_tag.mark ? yv.codes : '0;
    admit_tag.kmode  = admit_kmode;
    admit_tag.kauto  = admit_kauto;
  end

  assign admit_tracked  = i_bank_ctx[packet_bank_r].cfg.pilot;
  assign admit_nstreams = STREAMS_W'(i_bank_ctx[packet_bank_r].cfg.nstreams[NSTREAMS_W-1:0]);

  // K of the admitted vector: the packet's, or in an AUTO packet the one that
  // the code held at the head of the rotator's code queue selects

  assign held_code   = u_rotate.code_queue_r[0];
  assign admit_kauto = i_bank_ctx[packet_bank_r].cfg.kmode == KMODE_AUTO;

  always_comb begin
    admit_kmode = i_bank_ctx[packet_bank_r].cfg.kmode;
    if (admit_kauto) begin
      if ({1'b0, held_code} < i_bank_ctx[packet_bank_r].cut) begin
        admit_kmode = KMODE_16;
      end else if ({1'b0, held_code} >= i_bank_ctx[packet_bank_r].cfg.t4) begin
        admit_kmode = KMODE_4;
      end else begin
        admit_kmode = KMODE_8;
      end
    end
    admit_kmode = kmode_limit(admit_kmode, KMAX);
  end

  assign admit_k16 = admit_kmode == KMODE_16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_valid_r <= '0;
    end else begin
      age_valid_r <= {age_valid_r[HISTORY-2:0], admit};
    end
    age_k16_r    <= {age_k16_r[HISTORY-2:0], admit_k16};
    age_kmode_r[0] <= admit_kmode;
    for (int d = 1; d <= ROTATE_LAT; d++) begin
      age_kmode_r[d] <= age_kmode_r[d-1];
    end
    age_tag_r[0]   <= admit_tag;
    age_nstreams_r <= admit_nstreams;
    age_tag_r[1]   <= age_tag_r[0];
    age_tag_r[1].codes <= detection_codes(age_tag_r[0].codes, i_meta_rdata, age_nstreams_r);
    for (int d = 2; d <= ROTATE_LAT; d++) begin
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
    tag.mark   = sb.pilot.mark;
    tag.codes  = sb.pilot.codes;
    tag.kmode  = sb.kmode;
    tag.kauto  = sb.kauto;
    return tag;
  endfunction

  // The LLR unit passes the pilot mark alone, as the LLR pilot flag, and the
  // K code only for an AUTO vector, as the tuser K field
  function automatic tag_t without_codes(tag_t tag);
    tag_t plain;
    plain       = tag;
    plain.codes = '0;
    plain.kmode = tag.kauto ? tag.kmode : KMODE_4;
    return plain;
  endfunction

  function automatic tag_t out_tag(llr_sb_t sb);
    tag_t tag;
    tag.bank   = sb.bank;
    tag.tone   = sb.tone;
    tag.symbol = sb.symbol;
    tag.last   = sb.last;
    tag.perr   = sb.flags.perr;
    tag.mark   = sb.pilot;
    tag.codes  = '0;
    tag.kmode  = kmode_e'(sb.kfield);
    tag.kauto  = sb.kauto;
    return tag;
  endfunction

  // The rotator takes the bank of the packet order. The place checks leave
  // it to the other tasks, so their induction need not cover the banks.
  always_comb begin
    if ((ORDER_CHECKS || TAG_CHECKS || PRIOR_CHECKS) && started_r && i_rst_n) begin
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
        assert (yv.pilot == waiting_tag_r.mark);
        assert (yv.codes == waiting_tag_r.codes);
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
      if (chain_valid[0]) begin
        assert (chain_sb[0].kmode == age_kmode_r[ROTATE_LAT-1+32'(chain_half[0])]);
      end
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
      assert (out_tag(llr_sb) == without_codes(llr_in_tag_r[LLR_LAT-1]));
    end
  end

  // Packet numbers of the size pushes. Eight numbers cover every packet that
  // can be in flight: four queued, the one y frames and the ones whose
  // priors wait in the prior FIFO or are framed ahead of y.
  localparam int unsigned PACKET_W = 3;
  localparam int unsigned PACKETS = 1 << PACKET_W;
  localparam int unsigned SIZE_DEPTH = 4;

  logic [PACKET_W-1:0] push_packet_r;
  logic [PACKET_W-1:0] y_pop_packet_r;
  logic [PACKET_W-1:0] p_pop_packet_r;
  logic [PACKET_W-1:0] p_packet_r;
  logic [PACKET_W-1:0] y_packet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_packet_r  <= '0;
      y_pop_packet_r <= '0;
      p_pop_packet_r <= '0;
      p_packet_r     <= '0;
    end else begin
      push_packet_r  <= push_packet_r + PACKET_W'(i_size_push);
      y_pop_packet_r <= y_pop_packet_r + PACKET_W'(u_ingest_y.size_pop);
      p_pop_packet_r <= p_pop_packet_r + PACKET_W'(u_ingest_p.size_pop);
      if (u_ingest_p.size_start) begin
        p_packet_r <= p_pop_packet_r;
      end
    end
  end

  // y pops every packet it frames, so y's vectors are of the last one popped
  assign y_packet = y_pop_packet_r - PACKET_W'(1);

  // Priors framed and waiting in the prior FIFO, in a shadow of its two
  // entries. The FIFO offers the framed priors in order with their fault
  // flags, a vector of an APRIORI packet is admitted with the prior at the
  // head and a prior is taken with no other vector.
  typedef struct packed {
    logic [PACKET_W-1:0] packet;
    logic [TONE_W-1:0]   tone;
    logic [SYMBOL_W-1:0] symbol;
    logic                fault;
    logic                padded;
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
    prior_place.packet = u_ingest_p.size_start ? p_pop_packet_r : p_packet_r;
    prior_place.tone   = u_ingest_p.frame_tone;
    prior_place.symbol = u_ingest_p.frame_symbol;
    prior_place.fault  = u_ingest_p.fifo_in.perr;
    prior_place.padded = u_ingest_p.pad;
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

  // Places of the priors against the places of the y vectors. We keep each
  // pushed packet's sizes and APRIORI bit by packet number. A position is a
  // counted place of an APRIORI packet, or the first place of the next
  // APRIORI packet when none is pushed yet. Starting at the position of the
  // next APRIORI vector to be admitted, the prior FIFO holds the following
  // positions in order and the prior framer stands at the one after them.
  typedef struct packed {
    logic [TONE_W-1:0]   tones_m1;
    logic [SYMBOL_W-1:0] symbols_m1;
    logic                apriori;
  } packet_t;

  typedef struct packed {
    logic                unpushed;
    logic [PACKET_W-1:0] packet;
    logic [TONE_W-1:0]   tone;
    logic [SYMBOL_W-1:0] symbol;
  } position_t;

  localparam position_t UNPUSHED = '{unpushed: 1'b1, default: '0};

  packet_t [PACKETS-1:0] packets_r;
  logic    [PACKETS-1:0] pilots_r;

  always_ff @(posedge i_clk) begin
    if (i_size_push) begin
      pilots_r[push_packet_r] <= i_pilot;
      packets_r[push_packet_r] <= '{
          tones_m1: i_tones_m1,
          symbols_m1: i_symbols_m1,
          apriori: i_apriori
      };
    end
  end

  // First place of the first APRIORI packet pushed at or after a number
  function automatic position_t first_apriori(
      packet_t [PACKETS-1:0] packets, logic [PACKET_W-1:0] pushed, logic [PACKET_W-1:0] from);
    position_t                position;
    logic      [PACKET_W-1:0] span;
    logic      [PACKET_W-1:0] number;
    position = UNPUSHED;
    span = pushed - from;
    for (int d = PACKETS - 1; d >= 0; d--) begin
      number = from + PACKET_W'(d);
      if ((d < int'(span)) && packets[number].apriori) begin
        position = '{unpushed: 1'b0, packet: number, tone: '0, symbol: '0};
      end
    end
    return position;
  endfunction

  // Next place in the order of the APRIORI packets, tones inside symbols
  function automatic position_t next_place(packet_t [PACKETS-1:0] packets,
                                           logic [PACKET_W-1:0] pushed, position_t position);
    packet_t   sizes;
    position_t next;
    sizes = packets[position.packet];
    next  = position;
    if (position.unpushed) begin
      next = UNPUSHED;
    end else if (position.tone != sizes.tones_m1) begin
      next.tone = position.tone + TONE_W'(1);
    end else if (position.symbol != sizes.symbols_m1) begin
      next.tone   = '0;
      next.symbol = position.symbol + SYMBOL_W'(1);
    end else begin
      next = first_apriori(packets, pushed, position.packet + PACKET_W'(1));
    end
    return next;
  endfunction

  function automatic position_t slot_position(place_t place);
    return '{unpushed: 1'b0, packet: place.packet, tone: place.tone, symbol: place.symbol};
  endfunction

  // The prior data carries its own place. The source writes the packet
  // number, symbol and tone of the counted place into the low bits of every
  // beat that the prior framer uses, and a padded place enters the FIFO as
  // zeros. Ingest never looks at the data, so this removes no behaviour of
  // the framer or the FIFO, and the tag at the FIFO head is that of the
  // entry which the FIFO really holds there.
  localparam int unsigned PRIOR_TAG_W = PACKET_W + SYMBOL_W + TONE_W;

  typedef logic [PRIOR_TAG_W-1:0] prior_tag_t;

  function automatic prior_tag_t place_tag(logic [PACKET_W-1:0] packet, logic [TONE_W-1:0] tone,
                                           logic [SYMBOL_W-1:0] symbol);
    return {packet, symbol, tone};
  endfunction

  function automatic prior_tag_t slot_tag(place_t place);
    return place.padded ? '0 : place_tag(place.packet, place.tone, place.symbol);
  endfunction

  always_comb begin
    if (PLACE_CHECKS && u_ingest_p.fifo_push && !u_ingest_p.pad) begin
      assume (i_prior_tdata[PRIOR_TAG_W-1:0] ==
              place_tag(prior_place.packet, prior_place.tone, prior_place.symbol));
    end
  end

  // Framer and queue state of both sides
  logic                   y_busy_frame;
  logic                   p_busy_frame;
  packet_t                y_sizes;
  packet_t                p_sizes;
  packet_t                y_out_sizes;
  logic    [PACKET_W-1:0] y_level;
  logic    [PACKET_W-1:0] p_level;
  logic    [PACKET_W-1:0] p_behind;

  assign y_busy_frame = u_ingest_y.frame_busy;
  assign p_busy_frame = u_ingest_p.frame_busy;
  assign y_sizes = '{
          tones_m1: u_ingest_y.u_frame.tones_m1_r,
          symbols_m1: u_ingest_y.u_frame.symbols_m1_r,
          apriori: u_ingest_y.apriori_r
      };
  assign p_sizes = '{
          tones_m1: u_ingest_p.u_frame.tones_m1_r,
          symbols_m1: u_ingest_p.u_frame.symbols_m1_r,
          apriori: 1'b1
      };
  assign y_out_sizes = packets_r[y_packet];
  assign y_level = PACKET_W'(u_ingest_y.size_level_r);
  assign p_level = PACKET_W'(u_ingest_p.size_level_r);
  assign p_behind = p_pop_packet_r - p_packet_r;

  // Positions: y's next APRIORI vector to frame and to admit, the place
  // after each FIFO entry and the prior framer's next place
  position_t y_frame_at;
  position_t admit_at;
  position_t admit_next;
  position_t slot0_next;
  position_t slot1_next;
  position_t prior_frame_at;
  position_t prior_due;
  logic      y_out_apriori;

  assign y_out_apriori = u_ingest_y.out_valid_r && u_ingest_y.out_apriori_r;

  always_comb begin
    if (y_busy_frame && u_ingest_y.apriori_r) begin
      y_frame_at = '{
          unpushed: 1'b0,
          packet: y_packet,
          tone: u_ingest_y.u_frame.tone_r,
          symbol: u_ingest_y.u_frame.symbol_r
      };
    end else begin
      y_frame_at = first_apriori(packets_r, push_packet_r, y_pop_packet_r);
    end
    if (y_out_apriori) begin
      admit_at = '{
          unpushed: 1'b0,
          packet: y_packet,
          tone: u_ingest_y.out_tone_r,
          symbol: u_ingest_y.out_symbol_r
      };
    end else begin
      admit_at = y_frame_at;
    end
    admit_next = next_place(packets_r, push_packet_r, admit_at);
    slot0_next = next_place(packets_r, push_packet_r, slot_position(slot0_r));
    slot1_next = next_place(packets_r, push_packet_r, slot_position(slot1_r));
    if (p_busy_frame) begin
      prior_frame_at = '{
          unpushed: 1'b0,
          packet: p_packet_r,
          tone: u_ingest_p.u_frame.tone_r,
          symbol: u_ingest_p.u_frame.symbol_r
      };
    end else begin
      prior_frame_at = first_apriori(packets_r, push_packet_r, p_pop_packet_r);
    end
    unique case (slots_r)
      2'd0: prior_due = admit_at;
      2'd1: prior_due = slot0_next;
      default: prior_due = slot1_next;
    endcase
  end

  // A vector of an APRIORI packet is admitted with the prior framed for its
  // own packet, tone and symbol
  always_comb begin
    if (PLACE_CHECKS && started_r && i_rst_n && admit && yv.apriori) begin
      assert (prior_taken);
      assert (slot0_r.packet == y_packet);
      assert (slot0_r.tone == yv.tone);
      assert (slot0_r.symbol == yv.symbol);
      assert (pv.perr == slot0_r.fault);
      if (!slot0_r.padded) begin
        assert (prior_tag_t'(pv.bytes[0]) == place_tag(y_packet, yv.tone, yv.symbol));
      end
    end
  end

  // The cases that make the place proof worth having: a used prior beat past
  // the first tone and symbol, the next packet's first prior waiting behind a
  // packet's last one, and an ordinary packet's vector admitted while the
  // priors of a later APRIORI packet wait
  always_comb begin
    if (PLACE_CHECKS && started_r && i_rst_n) begin
      cover (admit && yv.apriori && !slot0_r.padded && (yv.tone == TONE_W'(1)) &&
             (yv.symbol == SYMBOL_W'(1)));
      cover (admit && yv.apriori && yv.last && (slots_r == 2'd2) &&
             (slot1_r.packet != slot0_r.packet));
      cover (admit && !yv.apriori && (slots_r != 2'd0));
    end
  end

  // Lemmas: both size queues hold the pushed packets in order
  always_comb begin
    if (PLACE_CHECKS && started_r && i_rst_n) begin
      assert (u_ingest_y.size_level_r <= 3'(SIZE_DEPTH));
      assert (u_ingest_p.size_level_r <= 3'(SIZE_DEPTH));
      assert (y_level == push_packet_r - y_pop_packet_r);
      assert (p_level == push_packet_r - p_pop_packet_r);
      assert (u_ingest_y.size_head_r == 2'(y_pop_packet_r));
      assert (u_ingest_p.size_head_r == 2'(p_pop_packet_r));
      for (int n = 0; n < PACKETS; n++) begin
        if (PACKET_W'(n) - y_pop_packet_r < y_level) begin
          assert (u_ingest_y.size_r[n%SIZE_DEPTH] == {packets_r[n], pilots_r[n]});
        end
        if (PACKET_W'(n) - p_pop_packet_r < p_level) begin
          assert (u_ingest_p.size_r[n%SIZE_DEPTH] == packets_r[n]);
        end
      end
    end
  end

  // Lemmas: each framer counts within its own packet's sizes
  always_comb begin
    if (PLACE_CHECKS && started_r && i_rst_n) begin
      assert (u_ingest_y.u_frame.sub_r == '0);
      assert (u_ingest_p.u_frame.sub_r == '0);
      if (y_busy_frame) begin
        assert (y_sizes == packets_r[y_packet]);
        assert (u_ingest_y.u_frame.tone_r <= y_sizes.tones_m1);
        assert (u_ingest_y.u_frame.symbol_r <= y_sizes.symbols_m1);
      end
      if (u_ingest_y.out_valid_r) begin
        assert (u_ingest_y.out_apriori_r == y_out_sizes.apriori);
        assert (u_ingest_y.out_tone_r <= y_out_sizes.tones_m1);
        assert (u_ingest_y.out_symbol_r <= y_out_sizes.symbols_m1);
      end
      if (p_busy_frame) begin
        assert (p_sizes == packets_r[p_packet_r]);
        assert (u_ingest_p.u_frame.tone_r <= p_sizes.tones_m1);
        assert (u_ingest_p.u_frame.symbol_r <= p_sizes.symbols_m1);
        // The prior framer's packet is out of its queue, and the packets
        // popped after it were skipped for want of APRIORI
        assert (p_behind != '0);
        assert (4'(p_level) + 4'(p_behind) <= 4'(y_level) + 4'd1);
        for (int d = 1; d < PACKETS; d++) begin
          if (d < int'(p_behind)) begin
            assert (!packets_r[PACKET_W'(p_packet_r+PACKET_W'(d))].apriori);
          end
        end
      end
    end
  end

  // Lemmas: the prior FIFO and the prior framer run ahead of admission along
  // the same positions, and y's framer stands one after its waiting vector
  logic       head_entry;
  prior_tag_t head_tag;
  prior_tag_t next_tag;

  assign head_entry = u_ingest_p.fifo_head_r;
  assign head_tag   = prior_tag_t'(u_ingest_p.fifo_r[head_entry].bytes[0]);
  assign next_tag   = prior_tag_t'(u_ingest_p.fifo_r[!head_entry].bytes[0]);

  always_comb begin
    if (PLACE_CHECKS && started_r && i_rst_n) begin
      assert (slots_r <= 2'd2);
      assert (slots_r == u_ingest_p.fifo_level_r);
      assert (u_ingest_p.fifo_tail_r == (head_entry ^ slots_r[0]));
      if (slots_r >= 2'd1) begin
        assert (u_ingest_p.fifo_r[head_entry].perr == slot0_r.fault);
        assert (head_tag == slot_tag(slot0_r));
        assert (slot_position(slot0_r) == admit_at);
      end
      if (slots_r >= 2'd2) begin
        assert (u_ingest_p.fifo_r[!head_entry].perr == slot1_r.fault);
        assert (next_tag == slot_tag(slot1_r));
        assert (slot_position(slot1_r) == slot0_next);
      end
      assert (prior_frame_at == prior_due);
      if (y_out_apriori) begin
        assert (y_frame_at == admit_next);
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
