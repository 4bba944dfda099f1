// Vector order from the rotator's admission to the LLR port, for simulation, bound into the core
module pipeline_order_sva
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16,
    // A prior FIFO entry: the kept bytes of every stream and the fault flag
    parameter int unsigned PRIOR_ENTRY_W = N_ANT * 2 * (QAM_MAX + 1) * LLR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_admit,
    input logic   i_take_bank,
    input y_vec_t i_admit_y,
    input logic   i_admit_prior_perr,
    // K of the admitted vector, fixed by its packet or chosen from its code
    input kmode_e i_admit_kmode,

    input logic                         i_y_packet_start,
    input logic                         i_prior_packet_pop,
    input logic                         i_prior_packet_start,
    input logic                         i_prior_framed,
    input logic     [       TONE_W-1:0] i_prior_tone,
    input logic     [     SYMBOL_W-1:0] i_prior_symbol,
    input logic                         i_prior_fault,
    input logic     [PRIOR_ENTRY_W-1:0] i_prior_entry,
    input logic     [PRIOR_ENTRY_W-1:0] i_prior_head,
    input logic                         i_prior_taken,
    input ctx_der_t [              1:0] i_bank_ctx,
    input meta_t                        i_meta_rdata,
    // Code at the head of the rotator's code queue, which an AUTO vector takes
    input logic     [      KCODE_W-1:0] i_held_code,

    input logic    [2*N_ANT:0] i_chain_valid,
    input logic    [2*N_ANT:0] i_chain_half,
    input vec_sb_t [2*N_ANT:0] i_chain_sb,

    input logic    i_llr_valid,
    input llr_sb_t i_llr_sb,

    input logic                 i_tvalid,
    input logic                 i_tready,
    input logic [O_TUSER_W-1:0] i_tuser,
    input logic                 i_tlast
);

  localparam int unsigned LAYERS = 2 * N_ANT;
  localparam int unsigned ROTATE_LAT = rot_lat(N_ANT);
  localparam int unsigned STAGE_LAT = layer_lat(KMAX);
  localparam int unsigned LLR_OUT_LAT = ROTATE_LAT + LAYERS * STAGE_LAT + LLR_LAT;
  // A K=16 vector leaves the LLR unit with its second half, one clock later
  localparam int unsigned HISTORY = LLR_OUT_LAT + 1;

  typedef logic [ANT_MAX-1:0][PILOT_CODE_W-1:0] codes_t;

  // Pilot codes in stream order up to the rotator, in detection order after it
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

  function automatic tag_t without_codes(tag_t tag);
    tag_t plain;
    plain       = tag;
    plain.codes = '0;
    plain.kmode = tag.kauto ? tag.kmode : KMODE_4;
    return plain;
  endfunction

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

  // Packets take banks alternately from bank 0 after reset
  logic packet_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_bank_r <= 1'b0;
    end else if (i_admit && i_admit_y.last) begin
      packet_bank_r <= !packet_bank_r;
    end
  end

  a_take_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_bank == packet_bank_r)
  else $error("pipeline_order: rotator on a bank out of packet order");

  // Admitted vectors by age, with their tags and K=16 marks
  tag_t               admit_tag;
  logic               admit_k16;
  logic [HISTORY-1:0] age_valid_r;
  logic [HISTORY-1:0] age_k16_r;
  tag_t               age_tag_r   [HISTORY];
  logic               admit_mark;
  logic [STREAMS_W-1:0] age_nstreams_r;

  assign admit_mark = i_bank_ctx[packet_bank_r].cfg.pilot && i_admit_y.pilot;

  // K of the admitted vector: the packet's, or in an AUTO packet the one that
  // the held code selects
  kmode_e admit_kmode;
  logic   admit_kauto;

  assign admit_kauto = i_bank_ctx[packet_bank_r].cfg.kmode == KMODE_AUTO;

  always_comb begin
    admit_kmode = i_bank_ctx[packet_bank_r].cfg.kmode;
    if (admit_kauto) begin
      if ({1'b0, i_held_code} < i_bank_ctx[packet_bank_r].cut) begin
        admit_kmode = KMODE_16;
      end else if ({1'b0, i_held_code} >= i_bank_ctx[packet_bank_r].cfg.t4) begin
        admit_kmode = KMODE_4;
      end else begin
        admit_kmode = KMODE_8;
      end
    end
    admit_kmode = kmode_limit(admit_kmode, KMAX);
  end

  assign admit_k16 = admit_kmode == KMODE_16;

  a_admit_kmode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit |-> (i_admit_kmode == admit_kmode))
  else $error("pipeline_order: vector admitted at K code %0d, its packet and code give %0d",
              i_admit_kmode, admit_kmode);

  always_comb begin
    admit_tag.bank   = packet_bank_r;
    admit_tag.tone   = i_admit_y.tone;
    admit_tag.symbol = i_admit_y.symbol;
    admit_tag.last   = i_admit_y.last;
    admit_tag.perr   = i_admit_y.perr || (i_admit_y.apriori && i_admit_prior_perr);
    admit_tag.mark   = admit_mark;
    admit_tag.codes  = admit_mark ? i_admit_y.codes : '0;
    admit_tag.kmode  = admit_kmode;
    admit_tag.kauto  = admit_kauto;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_valid_r <= '0;
    end else begin
      age_valid_r <= {age_valid_r[HISTORY-2:0], i_admit};
    end
    age_k16_r    <= {age_k16_r[HISTORY-2:0], admit_k16};
    age_tag_r[0]   <= admit_tag;
    age_nstreams_r <= STREAMS_W'(i_bank_ctx[packet_bank_r].cfg.nstreams[NSTREAMS_W-1:0]);
    age_tag_r[1]   <= age_tag_r[0];
    age_tag_r[1].codes <= detection_codes(age_tag_r[0].codes, i_meta_rdata, age_nstreams_r);
    for (int d = 2; d < HISTORY; d++) begin
      age_tag_r[d] <= age_tag_r[d-1];
    end
  end

  // Every chain position and the LLR output carry each admitted vector once,
  // at its fixed latency, a K=16 vector as half 0 and half 1 on consecutive
  // clocks in the chain and once with its second half out of the LLR unit
  for (genvar s = 0; s <= LAYERS; s++) begin : g_due
    localparam int unsigned AT = ROTATE_LAT + s * STAGE_LAT;

    a_chain_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chain_valid[s] == (age_valid_r[AT-1] || (age_valid_r[AT] && age_k16_r[AT])))
    else $error("pipeline_order: position %0d valid out of step with its admissions", s);

    a_chain_half :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chain_valid[s] |-> (i_chain_half[s] == !age_valid_r[AT-1]) &&
                           ((i_chain_sb[s].kmode == KMODE_16) == (i_chain_half[s] || age_k16_r[AT-1])))
    else $error("pipeline_order: position %0d half or K mode unlike its admission", s);

    a_chain_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chain_valid[s] |-> chain_tag(
        i_chain_sb[s]
    ) == age_tag_r[AT-1+32'(i_chain_half[s])])
    else $error("pipeline_order: position %0d carries a tag unlike its admission", s);
  end

  logic llr_due;
  tag_t llr_due_tag;

  assign llr_due = (age_valid_r[LLR_OUT_LAT-1] && !age_k16_r[LLR_OUT_LAT-1]) ||
                   (age_valid_r[LLR_OUT_LAT] && age_k16_r[LLR_OUT_LAT]);
  assign llr_due_tag = age_valid_r[LLR_OUT_LAT-1] ? age_tag_r[LLR_OUT_LAT-1] : age_tag_r[LLR_OUT_LAT];

  a_llr_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_valid == llr_due)
  else $error("pipeline_order: LLR valid out of step with its admissions");

  a_llr_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) llr_due |-> out_tag(
      i_llr_sb
  ) == without_codes(llr_due_tag))
  else $error("pipeline_order: LLR unit emits a tag unlike its admission");

  // Tags, link by link as the proof states them
  for (genvar s = 1; s <= LAYERS; s++) begin : g_link
    a_layer_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chain_valid[s-1] |-> ##STAGE_LAT chain_tag(
        i_chain_sb[s]
    ) == $past(
        chain_tag(i_chain_sb[s-1]), STAGE_LAT
    ))
    else $error("pipeline_order: layer %0d changed the tag of its vector", s);
  end

  a_llr_link_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chain_valid[LAYERS] && (i_chain_half[LAYERS] || (i_chain_sb[LAYERS].kmode != KMODE_16)) |->
        ##LLR_LAT out_tag(
      i_llr_sb
  ) == without_codes($past(
      chain_tag(i_chain_sb[LAYERS]), LLR_LAT
  )))
  else $error("pipeline_order: LLR unit changed the tag of its vector");

  // Port: beats leave in admission order, each once, with their place and tlast
  tag_t admitted   [$];
  logic head_match;

  always_comb begin
    head_match = 1'b0;
    if (admitted.size() > 0) begin
      head_match = (i_tuser[TONE_W+SYMBOL_W-1:0] == {admitted[0].symbol, admitted[0].tone}) &&
                   (i_tlast == admitted[0].last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admitted.delete();
    end else begin
      if (i_tvalid && i_tready && (admitted.size() > 0)) begin
        void'(admitted.pop_front());
      end
      if (i_admit) begin
        admitted.push_back(admit_tag);
      end
    end
  end

  a_port_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> admitted.size() > 0)
  else $error("pipeline_order: beat at the port with no vector admitted");

  a_port_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> head_match)
  else $error("pipeline_order: port beat is not the oldest vector admitted");

  // Packets in the order of the size pushes. y frames every packet, and the
  // prior framer starts the APRIORI ones and skips the others.
  int unsigned y_packets_r;
  int unsigned prior_pops_r;
  int unsigned prior_packet_r;
  int unsigned y_packet;
  int unsigned prior_place_packet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y_packets_r    <= 0;
      prior_pops_r   <= 0;
      prior_packet_r <= 0;
    end else begin
      y_packets_r  <= y_packets_r + int'(i_y_packet_start);
      prior_pops_r <= prior_pops_r + int'(i_prior_packet_pop);
      if (i_prior_packet_start) begin
        prior_packet_r <= prior_pops_r;
      end
    end
  end

  assign y_packet = y_packets_r - 1;
  assign prior_place_packet = i_prior_packet_start ? prior_pops_r : prior_packet_r;

  // Priors framed and waiting in ingest's FIFO, by place. A vector of an
  // APRIORI packet is admitted with the prior framed for its own packet, tone
  // and symbol, and the FIFO head holds exactly the entry framed there.
  localparam int unsigned PRIOR_SLOTS = 2;

  typedef struct packed {
    int unsigned              packet;
    logic [TONE_W-1:0]        tone;
    logic [SYMBOL_W-1:0]      symbol;
    logic                     fault;
    logic [PRIOR_ENTRY_W-1:0] entry;
  } place_t;

  place_t      prior_slot_r  [PRIOR_SLOTS];
  int unsigned prior_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_count_r <= 0;
    end else begin
      if (i_prior_taken) begin
        for (int k = 0; k < PRIOR_SLOTS - 1; k++) begin
          prior_slot_r[k] <= prior_slot_r[k+1];
        end
      end
      if (i_prior_framed) begin
        prior_slot_r[prior_count_r-int'(i_prior_taken)] <= '{
            packet: prior_place_packet,
            tone: i_prior_tone,
            symbol: i_prior_symbol,
            fault: i_prior_fault,
            entry: i_prior_entry
        };
      end
      prior_count_r <= prior_count_r + int'(i_prior_framed) - int'(i_prior_taken);
    end
  end

  a_prior_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (prior_count_r <= PRIOR_SLOTS) && (i_prior_taken -> (prior_count_r != 0)))
  else $error("pipeline_order: prior taken with none framed, or framed beyond the FIFO");

  a_prior_with_its_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit && i_admit_y.apriori |-> i_prior_taken && (prior_slot_r[0].packet == y_packet) &&
      (prior_slot_r[0].tone == i_admit_y.tone) && (prior_slot_r[0].symbol == i_admit_y.symbol) &&
      (prior_slot_r[0].fault == i_admit_prior_perr) && (prior_slot_r[0].entry == i_prior_head))
  else
    $error(
        "pipeline_order: vector of packet %0d tone %0d symbol %0d admitted with the prior of %0d %0d %0d or other data",
        y_packet,
        i_admit_y.tone,
        i_admit_y.symbol,
        prior_slot_r[0].packet,
        prior_slot_r[0].tone,
        prior_slot_r[0].symbol
    );

  a_prior_only_with_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prior_taken |-> i_admit && i_admit_y.apriori)
  else $error("pipeline_order: prior taken without a vector of an APRIORI packet");

endmodule
