// Proof harness of pilot table and slot ownership, rotator to ank_pilot
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs and free inputs outside the properties are left open
module fv_pilot_own
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT      = 2,
    parameter int unsigned QAM_MAX    = 1,
    parameter int unsigned KMAX       = 4,
    // Largest tone and symbol index of a packet
    parameter int unsigned TONES_MAX  = 3,
    parameter int unsigned SYMBOL_MAX = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_y_valid,
    input y_vec_t      i_y,
    input logic        i_p_valid,
    input prior_beat_t i_p,

    input ctx_der_t [            1:0]              i_bank_ctx,
    input cplx16_t  [    ANT_MAX-1:0][ANT_MAX-1:0] i_qh_rdata,
    input meta_t                                   i_meta_rdata,
    input logic [KCODE_W-1:0]                      i_code_rdata,
    input logic                                    i_credit_return
);

  localparam int unsigned ROTATE_LAT = rot_lat(N_ANT);
  localparam int unsigned STAGE_LAT = layer_lat(KMAX);
  localparam int unsigned PAIR_GAP = 2 * STAGE_LAT;
  // Rotator output to the last pair's first stage, and to its accumulator hit
  localparam int unsigned LAST_ENTRY = (N_ANT - 1) * PAIR_GAP;
  localparam int unsigned LAST_HIT = LAST_ENTRY + PILOT_TAP_LAT + 1;
  localparam int unsigned PHASORS = N_ANT + N_ANT * (N_ANT - 1) / 2;

  typedef logic [PILOT_CNT_W-1:0] count_t;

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

  // Rotator
  logic                     y_ready;
  logic                     p_ready;
  logic                     take;
  logic                     take_bank;
  store_rd_t                qh_rd;
  vec_ahead_t               rotate_ahead;
  logic                     rotate_valid;
  logic                     rotate_half;
  vec_sb_t                  rotate_sb;
  prior_row_t [ANT_MAX-1:0] prior_rows;
  llr_vec_t                 prior_streams;
  logic                     ev_zsat;
  logic                     drained;
  pilot_entry_t [1:0]       table_entries;
  count_t                   updates;

  store_rd_t code_rd;

  ank_rotate #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_rotate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_y_valid      (i_y_valid),
      .o_y_ready      (y_ready),
      .i_y            (i_y),
      .i_p_valid      (i_p_valid),
      .o_p_ready      (p_ready),
      .i_p            (i_p),
      .i_bank_state   ({BANK_READY, BANK_READY}),
      .i_bank_ctx     (i_bank_ctx),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_qh_rd        (qh_rd),
      .i_qh_rdata     (i_qh_rdata),
      .i_meta_rdata   (i_meta_rdata),
      .o_code_rd      (code_rd),
      .i_code_rdata   (i_code_rdata),
      .i_credit_return(i_credit_return),
      .i_pilot_table  (table_entries),
      .i_pilot_updates(updates),
      .o_ahead        (rotate_ahead),
      .o_valid        (rotate_valid),
      .o_half         (rotate_half),
      .o_sb           (rotate_sb),
      .o_prior_rows   (prior_rows),
      .o_prior_streams(prior_streams),
      .o_ev_zsat      (ev_zsat),
      .o_drained      (drained)
  );

  // Credits come back only for vectors held
  always_comb begin
    if (i_credit_return) begin
      assume (i_rst_n);
      assume (u_rotate.credits_r != credit_w(N_ANT)'(out_fifo_depth(N_ANT)));
    end
  end

  // Packets in order, as the y framer gives them: tones within symbols, every
  // counted place once, small sizes, no priors, and the context of the packet's
  // bank held from its first vector to its last
  logic                admit;
  logic                packet_bank_r;
  logic                hold_r;
  ctx_der_t            held_ctx_r;
  ctx_der_t            ctx;
  logic [TONE_W-1:0]   tone_r;
  logic [SYMBOL_W-1:0] symbol_r;
  logic                tone_last;
  logic                symbol_last;

  assign admit       = i_y_valid && y_ready;
  assign ctx         = i_bank_ctx[packet_bank_r];
  assign tone_last   = tone_r == ctx.cfg.tones_m1;
  assign symbol_last = symbol_r == ctx.cfg.symbols_m1;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      assume (i_bank_ctx[b].cfg.tones_m1 <= TONE_W'(TONES_MAX));
      assume (i_bank_ctx[b].cfg.symbols_m1 <= SYMBOL_W'(SYMBOL_MAX));
      assume (!i_bank_ctx[b].cfg.apriori);
      assume ((i_bank_ctx[b].cfg.nstreams >= STREAMS_W'(1)) &&
              (i_bank_ctx[b].cfg.nstreams <= STREAMS_W'(N_ANT)));
    end
    if (hold_r) begin
      assume (ctx == held_ctx_r);
    end
    assume (i_y.tone == tone_r);
    assume (i_y.symbol == symbol_r);
    assume (i_y.first == !hold_r);
    assume (i_y.last == (tone_last && symbol_last));
    assume (!i_y.apriori);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_bank_r <= 1'b0;
      hold_r        <= 1'b0;
      tone_r        <= '0;
      symbol_r      <= '0;
    end else if (admit) begin
      hold_r <= !i_y.last;
      if (i_y.last) begin
        packet_bank_r <= !packet_bank_r;
      end
      if (!tone_last) begin
        tone_r <= tone_r + 1'b1;
      end else begin
        tone_r   <= '0;
        symbol_r <= symbol_last ? '0 : symbol_r + 1'b1;
      end
    end
    if (admit && !hold_r) begin
      held_ctx_r <= ctx;
    end
  end

  // Tracked symbols admitted (G of the next tracked vector) and updates
  // finished, both as the harness counts them
  logic   tracked;
  count_t symbols_r;
  count_t done_r;
  logic   clear;
  logic   clear_slot;

  assign tracked    = ctx.cfg.pilot;
  assign clear      = u_pilot.u_acc.i_clear;
  assign clear_slot = u_pilot.u_acc.i_clear_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbols_r <= '0;
      done_r    <= '0;
    end else begin
      if (admit && tracked && tone_last) begin
        symbols_r <= symbols_r + 1'b1;
      end
      if (clear) begin
        done_r <= done_r + 1'b1;
      end
    end
  end

  // Admitted vectors through the rotator, then the rotator's output down the
  // fixed-latency chain of layer stages, with the harness's own G alongside
  typedef struct packed {
    logic   valid;
    logic   tracked;
    logic   last;
    count_t symbol;
  } age_t;

  typedef struct packed {
    logic   valid;
    logic   half;
    vec_sb_t sb;
    count_t symbol;
  } link_t;

  age_t  admit_age;
  age_t  age_r  [ROTATE_LAT];
  link_t out_link;
  link_t chain_r[LAST_HIT];

  always_comb begin
    admit_age.valid   = admit;
    admit_age.tracked = admit && tracked;
    admit_age.last    = admit && tracked && tone_last;
    admit_age.symbol  = symbols_r;
  end

  // Only the fields of the tap's control reach the chain. The data fields
  // are cut to zero, so the tap's arithmetic falls away.
  always_comb begin
    out_link        = '0;
    out_link.valid  = rotate_valid;
    out_link.half   = rotate_half;
    out_link.symbol = age_r[ROTATE_LAT-1].symbol;
    out_link.sb.nstreams = rotate_sb.nstreams;
    out_link.sb.meta.perm = rotate_sb.meta.perm;
    out_link.sb.pilot.tracked = rotate_sb.pilot.tracked;
    out_link.sb.pilot.parity = rotate_sb.pilot.parity;
    out_link.sb.pilot.gain = rotate_sb.pilot.gain;
    out_link.sb.pilot.mark = rotate_sb.pilot.mark;
    out_link.sb.pilot.symbol_last = rotate_sb.pilot.symbol_last;
    out_link.sb.pilot.symbol_ahead = rotate_sb.pilot.symbol_ahead;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < ROTATE_LAT; d++) begin
        age_r[d] <= '0;
      end
      for (int d = 0; d < LAST_HIT; d++) begin
        chain_r[d].valid <= 1'b0;
      end
    end else begin
      age_r[0] <= admit_age;
      for (int d = 1; d < ROTATE_LAT; d++) begin
        age_r[d] <= age_r[d-1];
      end
      chain_r[0] <= out_link;
      for (int d = 1; d < LAST_HIT; d++) begin
        chain_r[d] <= chain_r[d-1];
      end
    end
  end

  // Taps of every pair's first stage
  link_t      [ANT_MAX-1:0] pair_in;
  pilot_tap_t [ANT_MAX-1:0] taps;

  for (genvar p = 0; p < ANT_MAX; p++) begin : g_pair
    if (p < N_ANT) begin : g_tap
      if (p == 0) begin : g_first
        assign pair_in[p] = out_link;
      end else begin : g_later
        assign pair_in[p] = chain_r[p*PAIR_GAP-1];
      end

      ank_pilot_tap #(
          .PAIR (p + 1),
          .N_ANT(N_ANT)
      ) u_tap (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(pair_in[p].valid),
          .i_half (pair_in[p].half),
          .i_sb   (pair_in[p].sb),
          .i_off  ('0),
          .o_tap  (taps[p])
      );
    end else begin : g_none
      assign pair_in[p] = '0;
      assign taps[p]    = '0;
    end
  end

  ank_pilot #(
      .N_ANT(N_ANT)
  ) u_pilot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tap     (taps),
      .o_table   (table_entries),
      .o_updates (updates),
      .o_phase_wr(),
      .o_busy    ()
  );

  // Owner of a slot: the oldest tracked symbol of its parity not yet cleared
  function automatic count_t owner(logic slot, count_t done);
    return done + count_t'(slot != done[0]);
  endfunction

  // Vectors of a symbol from admission to a given chain position
  function automatic logic in_flight(count_t symbol, int unsigned upto, age_t now,
                                     age_t ages[ROTATE_LAT], link_t links[LAST_HIT]);
    logic found;
    found = now.tracked && (now.symbol == symbol);
    for (int d = 0; d < ROTATE_LAT; d++) begin
      found |= ages[d].tracked && (ages[d].symbol == symbol);
    end
    for (int d = 0; d < LAST_HIT; d++) begin
      if (d <= upto) begin
        found |= links[d].valid && links[d].sb.pilot.tracked && (links[d].symbol == symbol);
      end
    end
    return found;
  endfunction

  // Vectors of a parity from admission to the last pair's read of its phasors
  function automatic logic parity_in_use(logic parity, age_t now, age_t ages[ROTATE_LAT],
                                         link_t links[LAST_HIT], link_t out);
    logic found;
    found = now.tracked && (now.symbol[0] == parity);
    found |= out.valid && out.sb.pilot.tracked && (out.symbol[0] == parity);
    for (int d = 0; d < ROTATE_LAT; d++) begin
      found |= ages[d].tracked && (ages[d].symbol[0] == parity);
    end
    for (int d = 0; d < LAST_HIT; d++) begin
      if (d < LAST_ENTRY) begin
        found |= links[d].valid && links[d].sb.pilot.tracked && (links[d].symbol[0] == parity);
      end
    end
    return found;
  endfunction

  // Table writes of the running update
  logic                   table_write;
  logic                   table_entry;
  logic [$clog2(PHASORS+1)-1:0] writes_r;

  assign table_write = u_pilot.u_table.valid_r;
  assign table_entry = u_pilot.u_table.entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      writes_r <= '0;
    end else if (table_write) begin
      writes_r <= writes_r + 1'b1;
    end
  end

  logic sum_request;
  logic sum_slot;

  assign sum_request = u_pilot.u_acc.i_sum;
  assign sum_slot    = u_pilot.u_acc.i_sum_slot;

  always_comb begin
    if (started_r && i_rst_n) begin
      // The rotator carries the harness's tracked flag and parity, and its
      // phase multiply reads the entry of the vector's own symbol
      assert (rotate_valid == age_r[ROTATE_LAT-1].valid);
      if (rotate_valid) begin
        assert (rotate_sb.pilot.tracked == age_r[ROTATE_LAT-1].tracked);
        if (rotate_sb.pilot.tracked) begin
          assert (rotate_sb.pilot.parity == age_r[ROTATE_LAT-1].symbol[0]);
        end
      end
      if (u_rotate.u_phase.i_valid && u_rotate.u_phase.i_tracked) begin
        assert (u_rotate.u_phase.i_parity == age_r[ROTATE_LAT-ROT_PILOT_LAT-2].symbol[0]);
      end
      assert (updates == done_r);

      // (a) An entry is written only while no vector of its parity is between
      // admission and the last pair's read of its phasors
      if (table_write) begin
        assert (!parity_in_use(table_entry, admit_age, age_r, chain_r, out_link));
      end

      // (b) A tap lands in the slot of its own symbol, which that symbol
      // still owns, and a slot is cleared only once every tap of its symbol
      // has landed and the symbol's last vector has been admitted
      for (int p = 0; p < N_ANT; p++) begin
        for (int k = 0; k < N_ANT; k++) begin
          for (int s = 0; s < 2; s++) begin
            if (u_pilot.u_acc.hit_r[p][2*k+s]) begin
              assert (chain_r[p*PAIR_GAP+PILOT_TAP_LAT].valid);
              assert (chain_r[p*PAIR_GAP+PILOT_TAP_LAT].symbol == owner(1'(s), done_r));
            end
          end
        end
      end
      if (clear) begin
        assert (!in_flight(done_r, LAST_HIT - 1, admit_age, age_r, chain_r));
        assert (symbols_r != done_r);
        assert (writes_r + 1'(table_write) == PHASORS);
      end

      // (c) The first vector of tracked symbol G + 2 waits for the update of G
      if (admit && tracked && (tone_r == '0)) begin
        assert (count_t'(symbols_r - done_r) <= count_t'(1));
      end

      // (d) Updates run in order of G, each after the last tap of its symbol
      assert (count_t'(symbols_r - done_r) <= count_t'(2));
      if (clear) begin
        assert (clear_slot == done_r[0]);
      end
      if (table_write) begin
        assert (table_entry == done_r[0]);
      end
      if (sum_request) begin
        assert (sum_slot == done_r[0]);
        assert (!in_flight(done_r, LAST_HIT - 1, admit_age, age_r, chain_r));
        assert (symbols_r != done_r);
      end
    end
  end

  // Lemmas: the last vectors of tracked symbols still in flight, the request
  // and the updates waiting or running make up the symbols not yet cleared,
  // and every running step belongs to the update of the oldest one
  function automatic logic link_last(link_t link);
    return link.valid && !link.half && link.sb.pilot.tracked && link.sb.pilot.symbol_last;
  endfunction

  logic [7:0] lasts;

  always_comb begin
    lasts = '0;
    for (int d = 0; d < ROTATE_LAT; d++) begin
      lasts += 8'(age_r[d].last);
    end
    for (int d = 0; d < LAST_HIT; d++) begin
      lasts += 8'(link_last(chain_r[d]));
    end
  end

  // Lemmas: each tracked vector in flight belongs to the symbol counted
  // less the last vectors admitted after it, and the rotator's stages carry
  // the flags and parity of the vectors we admitted
  function automatic logic link_tracked(link_t link);
    return link.valid && link.sb.pilot.tracked;
  endfunction

  logic [7:0] later_lasts[ROTATE_LAT+LAST_HIT];

  always_comb begin
    later_lasts[0] = 8'(age_r[0].last);
    for (int d = 1; d < ROTATE_LAT; d++) begin
      later_lasts[d] = later_lasts[d-1] + 8'(age_r[d].last);
    end
    for (int d = 0; d < LAST_HIT; d++) begin
      later_lasts[ROTATE_LAT+d] = later_lasts[ROTATE_LAT+d-1] + 8'(link_last(chain_r[d]));
    end
  end

  vec_sb_t stage_sb   [ROTATE_LAT-1];
  logic    stage_valid[ROTATE_LAT-1];

  always_comb begin
    stage_sb[0] = u_rotate.sb1_r;
    stage_sb[1] = u_rotate.sb2_r;
    stage_sb[2] = u_rotate.sb3_r;
    stage_sb[3] = u_rotate.sb4_r;
    stage_sb[4] = u_rotate.sb5_r;
    stage_sb[5] = u_rotate.sb6_r;
    stage_sb[6] = u_rotate.sb7_r;
    stage_valid[0] = u_rotate.valid1_r;
    stage_valid[1] = u_rotate.valid2_r;
    stage_valid[2] = u_rotate.valid3_r;
    stage_valid[3] = u_rotate.valid4_r;
    stage_valid[4] = u_rotate.valid5_r;
    stage_valid[5] = u_rotate.valid6_r;
    stage_valid[6] = u_rotate.valid7_r;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      for (int d = 0; d < ROTATE_LAT; d++) begin
        if (age_r[d].tracked) begin
          assert (count_t'(age_r[d].symbol - done_r) <= count_t'(1));
          assert (age_r[d].symbol == symbols_r - count_t'(later_lasts[d]));
        end
        if (age_r[d].tracked || age_r[d].last) begin
          assert (age_r[d].valid);
        end
      end
      for (int d = 0; d < LAST_HIT; d++) begin
        if (link_tracked(chain_r[d])) begin
          assert (count_t'(chain_r[d].symbol - done_r) <= count_t'(1));
          assert (chain_r[d].symbol == symbols_r - count_t'(later_lasts[ROTATE_LAT+d]));
          assert (chain_r[d].sb.pilot.parity == chain_r[d].symbol[0]);
        end
      end
      for (int d = 0; d < ROTATE_LAT - 1; d++) begin
        assert (stage_valid[d] == age_r[d].valid);
        if (stage_valid[d]) begin
          assert (stage_sb[d].pilot.tracked == age_r[d].tracked);
          assert ((stage_sb[d].pilot.tracked && stage_sb[d].pilot.symbol_last) == age_r[d].last);
          if (age_r[d].tracked) begin
            assert (stage_sb[d].pilot.parity == age_r[d].symbol[0]);
          end
        end
      end
      if (!hold_r) begin
        assert ((tone_r == '0) && (symbol_r == '0));
      end else begin
        assert ((tone_r <= ctx.cfg.tones_m1) && (symbol_r <= ctx.cfg.symbols_m1));
      end
      if (hold_r && tracked && (tone_r != '0)) begin
        assert (count_t'(symbols_r - done_r) <= count_t'(1));
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (u_rotate.tracked_r == symbols_r);
      assert (u_rotate.bank_r == packet_bank_r);
      assert (u_rotate.hold_r == hold_r);
      assert (u_pilot.request_r == link_last(chain_r[LAST_HIT-1]));
      assert (lasts + 8'(u_pilot.pend_valid_r) + 8'(u_pilot.run_valid_r) ==
              8'(count_t'(symbols_r - done_r)));
      if (u_pilot.run_valid_r) begin
        assert (u_pilot.run_slot_r == done_r[0]);
      end
      if (u_pilot.pend_valid_r) begin
        assert (u_pilot.pend_slot_r == (done_r[0] ^ u_pilot.run_valid_r));
      end
      if (!u_pilot.run_valid_r) begin
        assert (!u_pilot.sum_more_r);
        assert (!u_pilot.u_acc.select_valid_r);
        assert (!u_pilot.u_acc.sum_valid_r);
        assert (!u_pilot.u_cordic.busy_r);
        assert (!u_pilot.u_table.busy_r);
        assert (!u_pilot.u_table.valid_r);
      end
      if (u_pilot.sum_more_r) begin
        assert (32'(u_pilot.sum_next_r) <= N_ANT - 1);
      end
      if (u_pilot.u_table.busy_r || u_pilot.u_table.valid_r) begin
        assert (!u_pilot.sum_more_r);
        assert (!u_pilot.u_acc.select_valid_r);
        assert (!u_pilot.u_acc.sum_valid_r);
        assert (!u_pilot.u_cordic.busy_r);
      end
      if (u_pilot.u_table.busy_r) begin
        assert ((u_pilot.u_table.left_r >= 1) && (u_pilot.u_table.left_r <= PHASORS));
        assert (32'(writes_r) == PHASORS - 32'(u_pilot.u_table.left_r) - 32'(table_write));
      end else begin
        assert (writes_r == (table_write ? PHASORS - 1 : 0));
        assert (u_pilot.u_table.last_r == table_write);
      end
      if (u_pilot.u_cordic.busy_r && (32'(u_pilot.loop_stream_r) == N_ANT - 1)) begin
        assert (!u_pilot.sum_more_r);
        assert (!u_pilot.u_acc.select_valid_r);
        assert (!u_pilot.u_acc.sum_valid_r);
      end
      if (u_pilot.u_table.busy_r || u_pilot.u_table.valid_r) begin
        assert (u_pilot.u_table.entry_r == done_r[0]);
      end
      for (int d = 0; d < ROTATE_LAT; d++) begin
        if (age_r[d].last) begin
          assert (age_r[d].tracked);
        end
      end
    end
  end

  // Cases that make the proof worth having
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (admit && tracked && (tone_r == '0) && (count_t'(symbols_r - done_r) == count_t'(1)));
      cover (clear && (symbols_r - done_r == count_t'(2)));
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
