// Rotator testbench of pilot tracking: sideband, phasor selection and the admission rule
module tb_rotate_pilot #(
    parameter int N_ANT = 4
);
  import ank_pkg::*;

  localparam int ROT_LATENCY = rot_lat(N_ANT);
  localparam int PKT_MAX = 40;
  localparam int TONE_MAX = 16;
  localparam int SYMBOLS_MAX = 64;
  localparam int G_MAX = 4096;
  localparam int UPDATE_DELAY_MAX = 48;
  localparam int CREDIT_DELAY = 6;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Rotator ports
  logic y_valid;
  logic y_ready;
  y_vec_t y;
  prior_beat_t p;
  bank_state_e [1:0] bank_state;
  ctx_der_t [1:0] bank_ctx;
  logic take;
  logic take_bank;
  store_rd_t qh_rd;
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] qh_rdata;
  meta_t meta_rdata;
  store_rd_t code_rd;
  logic [KCODE_W-1:0] code_rdata;

  // Fixed-K packets only, whose codes the rotator never reads
  assign code_rdata = '0;
  logic credit_return;
  pilot_entry_t [1:0] pilot_table;
  logic [PILOT_CNT_W-1:0] pilot_updates;
  vec_ahead_t ahead;
  logic rot_valid;
  logic rot_half;
  vec_sb_t rot_sb;
  prior_row_t [ANT_MAX-1:0] rot_rows;
  llr_vec_t rot_streams;
  logic ev_zsat;
  logic drained;

  assign p = '0;

  ank_rotate #(
      .N_ANT(N_ANT)
  ) u_rotate (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_y_valid      (y_valid),
      .o_y_ready      (y_ready),
      .i_y            (y),
      .i_p_valid      (1'b0),
      .o_p_ready      (),
      .i_p            (p),
      .i_bank_state   (bank_state),
      .i_bank_ctx     (bank_ctx),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_qh_rd        (qh_rd),
      .i_qh_rdata     (qh_rdata),
      .i_meta_rdata   (meta_rdata),
      .o_code_rd      (code_rd),
      .i_code_rdata   (code_rdata),
      .i_credit_return(credit_return),
      .i_pilot_table  (pilot_table),
      .i_pilot_updates(pilot_updates),
      .o_ahead        (ahead),
      .o_valid        (rot_valid),
      .o_half         (rot_half),
      .o_sb           (rot_sb),
      .o_prior_rows   (rot_rows),
      .o_prior_streams(rot_streams),
      .o_ev_zsat      (ev_zsat),
      .o_drained      (drained)
  );

  // Checks
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Packets
  typedef struct {
    int       tones;
    int       symbols;
    ctx_der_t ctx;
    int       perm[TONE_MAX][ANT_MAX];
  } packet_t;

  packet_t packets[PKT_MAX];
  int packet_count;

  // Q^H = 2^14 I at e_t = 0, so z equals y and the turn alone changes it
  always_comb begin
    qh_rdata = '0;
    for (int i = 0; i < N_ANT; i++) qh_rdata[i][i].re = IQ_W'(1 << QONE_LOG2);
  end

  // Quarter turns only, so every product is exact
  function automatic phasor_t quarter(input int q);
    case (q % 4)
      0: return PHASOR_ONE;
      1: return '{re: 16'sd0, im: 16'sd16384};
      2: return '{re: -16'sd16384, im: 16'sd0};
      default: return '{re: 16'sd0, im: -16'sd16384};
    endcase
  endfunction

  function automatic pilot_entry_t random_entry();
    pilot_entry_t entry;
    entry = pilot_entry_zero(N_ANT);
    for (int k = 0; k < N_ANT; k++) entry.stream[k] = quarter($urandom_range(3));
    return entry;
  endfunction

  function automatic cplx_z_t turn(input cplx16_t v, input phasor_t ph);
    cplx_z_t out;
    longint  re;
    longint  im;
    re = (longint'(v.re) * ph.re - longint'(v.im) * ph.im) >>> PH_FRAC;
    im = (longint'(v.re) * ph.im + longint'(v.im) * ph.re) >>> PH_FRAC;
    out.re = Z_W'(re);
    out.im = Z_W'(im);
    return out;
  endfunction

  // Stand-in of ank_pilot: updates in order of G, each after a random delay,
  // write the entry of their parity and count one clock later
  pilot_entry_t entry_of[G_MAX];
  int update_queue[$];
  int update_done;
  int update_wait;
  int update_written;
  int update_visible_at[G_MAX];

  always @(posedge clk) begin
    if (!rst_n) begin
      pilot_table <= {2{pilot_entry_zero(N_ANT)}};
      pilot_updates <= '0;
      update_done <= 0;
      update_wait <= -1;
      update_written <= -1;
      update_queue.delete();
    end else begin
      if (update_written >= 0) begin
        pilot_updates <= pilot_updates + 1'b1;
        update_visible_at[update_written] <= cycle + 1;
        update_done <= update_done + 1;
        update_written <= -1;
      end else if (update_queue.size() > 0) begin
        if (update_wait < 0) begin
          update_wait <= $urandom_range(UPDATE_DELAY_MAX);
        end else if (update_wait == 0) begin
          int g;
          pilot_entry_t entry;
          g = update_queue.pop_front();
          entry = random_entry();
          pilot_table[g%2] <= entry;
          entry_of[g+2] = entry;
          update_written <= g;
          update_wait <= -1;
        end else begin
          update_wait <= update_wait - 1;
        end
      end
    end
  end

  // Banks: packet n uses bank n mod 2, READY until taken, ACTIVE until its
  // last vector is admitted
  int bank_packet[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_packet[0] <= 0;
      bank_packet[1] <= 1;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (y_valid && y_ready && y.last && (u_rotate.bank_r == 1'(b))) begin
          bank_packet[b] <= bank_packet[b] + 2;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_ctx[b] = (bank_packet[b] < packet_count) ? packets[bank_packet[b]].ctx : '0;
      bank_state[b] = (bank_packet[b] >= packet_count) ? BANK_FREE :
          (u_rotate.hold_r && (u_rotate.bank_r == 1'(b))) ? BANK_ACTIVE : BANK_READY;
    end
  end

  // Source, with the tracked-symbol count of every admitted vector
  typedef struct {
    int     packet;
    int     g;
    y_vec_t y;
  } expect_t;

  expect_t expected[$];
  int n;
  int index;
  int g_count;
  int offered_at;
  int first_waits;
  int late_admissions;

  function automatic y_vec_t make_beat(input int pn, input int i);
    y_vec_t beat;
    beat        = '0;
    beat.tone   = TONE_W'(i % packets[pn].tones);
    beat.symbol = SYMBOL_W'(i / packets[pn].tones);
    beat.first  = (i == 0);
    beat.last   = (i == packets[pn].tones * packets[pn].symbols - 1);
    beat.pilot  = 1'($urandom_range(1));
    for (int r = 0; r < N_ANT; r++) begin
      beat.y[r].re  = IQ_W'($urandom);
      beat.y[r].im  = IQ_W'($urandom);
      beat.codes[r] = PILOT_CODE_W'($urandom);
    end
    return beat;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      y_valid <= 1'b0;
      n = 0;
      index = 0;
      g_count = 0;
      offered_at = -1;
    end else begin
      if (y_valid && y_ready) begin
        expect_t e;
        bit tracked;
        tracked = packets[n].ctx.cfg.pilot;
        e.packet = n;
        e.g = g_count;
        e.y = y;
        expected.push_back(e);

        // Store model: the meta word of the tone, one clock after its read
        meta_rdata <= '0;
        for (int m = 0; m < ant_w(N_ANT); m++) begin
          meta_rdata.perm[m] <= ANT_IDX_W'(packets[n].perm[int'(y.tone)][m]);
        end
        if (tracked && (y.tone == 0) && (g_count >= 2)) begin
          check(
              update_done >= g_count - 1, $sformatf(
              "first vector of tracked symbol %0d admitted after %0d updates", g_count, update_done
              ));
          if (cycle > offered_at) first_waits++;
          if (cycle > offered_at + 1 && cycle > update_visible_at[g_count-2] + 1) begin
            late_admissions++;
          end
        end
        if (tracked && (int'(y.tone) == packets[n].tones - 1)) g_count = g_count + 1;
        index++;
        if (index == packets[n].tones * packets[n].symbols) begin
          index = 0;
          n++;
        end
        y_valid <= 1'b0;
      end
      if ((!y_valid || (y_valid && y_ready)) && (n < packet_count)) begin
        y_valid <= 1'b1;
        y <= make_beat(n, index);
        offered_at = cycle + 1;
      end
    end
  end

  // Credits come back a few clocks after each vector leaves
  int credit_at[$];

  always @(posedge clk) begin
    credit_return <= 1'b0;
    if (!rst_n) begin
      credit_at.delete();
    end else begin
      if (rot_valid && !rot_half) credit_at.push_back(cycle + CREDIT_DELAY);
      if ((credit_at.size() > 0) && (credit_at[0] <= cycle)) begin
        void'(credit_at.pop_front());
        credit_return <= 1'b1;
      end
    end
  end

  // Output checks
  int tracked_checked;
  int marks_checked;
  int turned_checked;
  int untracked_checked;

  always @(posedge clk) begin
    if (rst_n && rot_valid && !rot_half) begin
      if (expected.size() == 0) begin
        check(1'b0, "vector out with none admitted");
      end else begin
        expect_t e;
        packet_t pk;
        pilot_sb_t want;
        cplx_z_t [ANT_MAX-1:0] z;
        int perm[ANT_MAX];
        e = expected.pop_front();
        pk = packets[e.packet];
        perm = pk.perm[int'(e.y.tone)];
        want = '0;
        z = '0;
        for (int m = 0; m < N_ANT; m++) begin
          z[m].re = Z_W'(e.y.y[m].re);
          z[m].im = Z_W'(e.y.y[m].im);
        end
        if (pk.ctx.cfg.pilot) begin
          pilot_entry_t entry;
          entry = (e.g < 2) ? pilot_entry_zero(N_ANT) : entry_of[e.g];
          want.tracked = 1'b1;
          want.parity = 1'(e.g);
          want.amp = pk.ctx.cfg.pilot_amp;
          want.gain = pk.ctx.cfg.pilot_gain;
          want.mark = e.y.pilot;
          want.symbol_last = int'(e.y.tone) == pk.tones - 1;
          want.symbol_ahead = int'(e.y.symbol) + 2 <= pk.symbols - 1;
          for (int m = 0; m < N_ANT; m++) begin
            if (e.y.pilot && (m < int'(pk.ctx.cfg.nstreams))) begin
              want.codes[m] = e.y.codes[perm[m]];
            end
            z[m] = turn(e.y.y[m], entry.stream[perm[m]]);
          end
          tracked_checked++;
          if (want.mark) marks_checked++;
          if (entry != pilot_entry_zero(N_ANT)) turned_checked++;
        end else begin
          untracked_checked++;
        end
        check(rot_sb.pilot == want, $sformatf(
              "packet %0d tone %0d symbol %0d G %0d: pilot fields %p, expected %p",
              e.packet,
              e.y.tone,
              e.y.symbol,
              e.g,
              rot_sb.pilot,
              want
              ));
        check(rot_sb.z[N_ANT-1:0] == z[N_ANT-1:0], $sformatf(
              "packet %0d tone %0d symbol %0d G %0d: z %p, expected %p",
              e.packet,
              e.y.tone,
              e.y.symbol,
              e.g,
              rot_sb.z[N_ANT-1:0],
              z[N_ANT-1:0]
              ));
        check(!rot_sb.zsat, "saturation on a quarter turn");
      end
    end
  end

  // Look-ahead, ROT_PILOT_LAT clocks before the vector or half it announces
  vec_ahead_t ahead_seen[ROT_PILOT_LAT];
  int aheads_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < ROT_PILOT_LAT; d++) ahead_seen[d] <= '0;
    end else begin
      vec_ahead_t early;
      early = ahead_seen[ROT_PILOT_LAT-1];
      check(early.valid == rot_valid, $sformatf(
            "look-ahead valid %0b, output valid %0b", early.valid, rot_valid));
      if (rot_valid && early.valid) begin
        bit same;
        same = (early.half == rot_half) && (early.bank == rot_sb.bank) &&
            (early.tone == rot_sb.tone) && (early.nstreams == rot_sb.nstreams) &&
            (early.tracked == rot_sb.pilot.tracked) && (early.parity == rot_sb.pilot.parity);
        for (int m = 0; m < N_ANT; m++) same &= early.perm[m] == rot_sb.meta.perm[m];
        check(same, $sformatf("look-ahead %p against tone %0d half %0b", early, rot_sb.tone,
                              rot_half));
        aheads_checked++;
      end
      ahead_seen[0] <= ahead;
      for (int d = 1; d < ROT_PILOT_LAT; d++) ahead_seen[d] <= ahead_seen[d-1];
    end
  end

  // Updates start once a tracked symbol's last vector has left
  int updates_requested;

  always @(posedge clk) begin
    if (!rst_n) begin
      updates_requested <= 0;
    end else if (rot_valid && !rot_half && rot_sb.pilot.symbol_last) begin
      update_queue.push_back(updates_requested);
      updates_requested <= updates_requested + 1;
    end
  end

  task automatic make_packet(input bit pilot, input int tones, input int symbols);
    packet_t pk;
    int order[$];
    pk.tones = tones;
    pk.symbols = symbols;
    pk.ctx = '0;
    pk.ctx.cfg.nstreams = STREAMS_W'($urandom_range(N_ANT, 1));
    pk.ctx.cfg.kmode = kmode_e'($urandom_range(2));
    pk.ctx.cfg.tones_m1 = TONE_W'(tones - 1);
    pk.ctx.cfg.symbols_m1 = SYMBOL_W'(symbols - 1);
    pk.ctx.cfg.pilot = pilot;
    pk.ctx.cfg.pilot_amp = 1'($urandom_range(1));
    pk.ctx.cfg.pilot_gain = PILOT_GAIN_W'($urandom_range(3));
    pk.ctx.inv_exp = EXP_W'(-16);
    for (int t = 0; t < TONE_MAX; t++) begin
      order.delete();
      for (int k = 0; k < N_ANT; k++) order.push_back(k);
      order.shuffle();
      for (int m = 0; m < ANT_MAX; m++) pk.perm[t][m] = (m < N_ANT) ? order[m] : 0;
    end
    packets[packet_count] = pk;
    packet_count++;
  endtask

  function automatic bit all_out();
    return (n == packet_count) && !y_valid && (expected.size() == 0) && drained &&
        (update_queue.size() == 0) && (update_written < 0);
  endfunction

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $fatal(1, "watchdog: no end after %0d cycles, packet %0d of %0d", WATCHDOG_CYCLES, n,
           packet_count);
  end

  initial begin
    void'($urandom(1));
    packet_count = 0;
    first_waits = 0;
    late_admissions = 0;
    tracked_checked = 0;
    marks_checked = 0;
    turned_checked = 0;
    untracked_checked = 0;
    aheads_checked = 0;

    // Tracked packets of short symbols, so most symbols wait for their entry,
    // between packets with tracking off
    for (int k = 0; k < 24; k++) begin
      make_packet(k % 3 != 1, $urandom_range(TONE_MAX, 1), $urandom_range(6, 1));
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (!all_out()) @(posedge clk);
    check(g_count > 8, $sformatf("only %0d tracked symbols", g_count));
    check(update_done == g_count, $sformatf(
          "%0d updates for %0d tracked symbols", update_done, g_count));

    // A reset in between starts the count afresh
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    packet_count = 0;
    for (int k = 0; k < 6; k++) make_packet(1'b1, $urandom_range(4, 1), $urandom_range(5, 2));
    rst_n <= 1'b1;
    while (!all_out()) @(posedge clk);
    repeat (4) @(posedge clk);

    check(first_waits > 0, "no first vector waited for its entry");
    check(late_admissions == 0, $sformatf(
          "%0d first vectors admitted later than a clock after their entry", late_admissions));
    check(turned_checked > 0, "no vector turned by a phasor other than 1");
    check(marks_checked > 0, "no pilot mark");
    check(untracked_checked > 0, "no untracked vector");
    check(aheads_checked > 0, "no look-ahead checked");
    $display("tracked vectors %0d (%0d pilots, %0d turned), untracked %0d, waits %0d",
             tracked_checked, marks_checked, turned_checked, untracked_checked, first_waits);
    $display("antennas %0d", N_ANT);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
