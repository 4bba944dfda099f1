// Unit testbench of ank_qrd at eight antennas against the bit-true model's
// store writes and the reference codes and cuts of per-tone K

module tb_qrd_eight;
  import ank_pkg::*;

  localparam int unsigned N_ANT = 8;
  localparam int unsigned WIDTH = 8;
  localparam int unsigned WATCHDOG_CYCLES = 30000;

  // Itemized latency from the last H beat into ingest to the last store write
  localparam int unsigned INGEST_LATENCY = 4;
  localparam int unsigned FIRST_PICK = 3;
  localparam int unsigned PASSES = 1 + $clog2(N_ANT + 1);
  localparam int unsigned PASS_CLOCKS = 8;
  localparam int unsigned DOWNDATE_CLOCKS = 4;
  localparam int unsigned LAST_WORDS = 3;
  localparam int unsigned STORE_WRITE = 1;
  localparam int unsigned SPEC_LATENCY = INGEST_LATENCY + FIRST_PICK +
      N_ANT * PASSES * PASS_CLOCKS + (N_ANT - 1) * DOWNDATE_CLOCKS + LAST_WORDS + STORE_WRITE;
  localparam int unsigned SPEC_LATENCY_MAX = 400;
  localparam int unsigned LATENCY = SPEC_LATENCY - INGEST_LATENCY;
  // Steps of per-tone K after the last store write: least R_mm, lg4 and
  // code, cumulative counts, comparison with LIMIT, count and minimum with T16
  localparam int unsigned CODE_STEPS = 2;
  localparam int unsigned READY_STEPS = CODE_STEPS + 3;

  // 1,024 tones READY within 4,500 clocks of the first H beat. The first
  // matrix is taken the tone's other H beats and ingest's clocks after that
  // beat.
  localparam int unsigned SPEED_TONES = 1024;
  localparam int unsigned SPEED_LIMIT = 4500;
  localparam int unsigned SPEED_MAX = SPEED_LIMIT - (h_beats(N_ANT) - 1) - INGEST_LATENCY;

  typedef struct {
    int first;
    int count;
    int bank;
    int release_delay;
    int refusal;
    int speed;
    int nstreams;
    int qam_word;
    longint n0;
    int sqrt_n0;
    int inv_mant;
    int inv_exp;
    int n0_zero;
    int rank_thresh;
    int tones_m1;
    int reset_after;
    int reset_wait;
    int t16;
    int t4;
    int share16;
    int l_n0;
    int limit;
    int cut;
  } packet_t;

  typedef struct {
    int gap;
    int tone;
    int e_t;
    int packet;
    int a[WIDTH][WIDTH][2];
    int x[WIDTH];
  } matrix_t;

  typedef struct {
    int qh[WIDTH][WIDTH][2];
    int rmm[WIDTH];
    int off[WIDTH][WIDTH-1][2];
    int perm[WIDTH];
    int rank_def;
    int code;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  qrd_in_t in_mat;
  bank_state_e [1:0] bank_state;
  logic claim;
  logic claim_bank;
  ctx_der_t claim_ctx;
  store_wr_t [ANT_MAX-1:0] qh_wr;
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] qh_wdata;
  store_wr_t [ANT_MAX-1:0] r_wr;
  r_slice_t [ANT_MAX-1:0] r_wdata;
  store_wr_t meta_wr;
  meta_t meta_wdata;
  store_wr_t code_wr;
  logic [KCODE_W-1:0] code_wdata;
  logic done;
  logic done_bank;
  logic [KSEL_W-1:0] done_cut;
  logic ev_rank_def;
  logic busy;

  packet_t packets[$];
  matrix_t matrices[$];
  expect_t expected[$];
  ctx_der_t packet_ctx[$];

  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  ank_qrd #(
      .N_ANT(N_ANT)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (in_valid),
      .o_ready      (in_ready),
      .i_mat        (in_mat),
      .i_bank_state (bank_state),
      .o_claim      (claim),
      .o_claim_bank (claim_bank),
      .o_claim_ctx  (claim_ctx),
      .o_qh_wr      (qh_wr),
      .o_qh_wdata   (qh_wdata),
      .o_r_wr       (r_wr),
      .o_r_wdata    (r_wdata),
      .o_meta_wr    (meta_wr),
      .o_meta_wdata (meta_wdata),
      .o_code_wr    (code_wr),
      .o_code_wdata (code_wdata),
      .o_done       (done),
      .o_done_bank  (done_bank),
      .o_done_cut   (done_cut),
      .o_ev_rank_def(ev_rank_def),
      .o_busy       (busy)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // Vector files
  function automatic void read_vectors(input string dir);
    int fd;
    int code;
    packet_t pkt;
    matrix_t mat;
    expect_t exp_rec;

    fd = $fopen({dir, "/packets.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/packets.txt", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          pkt.first,
          pkt.count,
          pkt.bank,
          pkt.release_delay,
          pkt.refusal,
          pkt.speed,
          pkt.nstreams,
          pkt.qam_word,
          pkt.n0,
          pkt.sqrt_n0,
          pkt.inv_mant,
          pkt.inv_exp,
          pkt.n0_zero,
          pkt.rank_thresh,
          pkt.tones_m1,
          pkt.reset_after,
          pkt.reset_wait,
          pkt.t16,
          pkt.t4,
          pkt.share16,
          pkt.l_n0,
          pkt.limit,
          pkt.cut
      );
      if (code == 23) packets.push_back(pkt);
    end
    $fclose(fd);

    fd = $fopen({dir, "/matrices.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/matrices.txt", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d", mat.gap, mat.tone, mat.e_t);
      if (code != 3) break;
      for (int r = 0; r < WIDTH; r++) begin
        for (int c = 0; c < WIDTH; c++) begin
          code = $fscanf(fd, "%d %d", mat.a[r][c][0], mat.a[r][c][1]);
        end
      end
      for (int j = 0; j < WIDTH; j++) begin
        code = $fscanf(fd, "%d", mat.x[j]);
      end
      matrices.push_back(mat);
    end
    $fclose(fd);

    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expected.txt", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d", exp_rec.qh[0][0][0]);
      if (code != 1) break;
      code = $fscanf(fd, "%d", exp_rec.qh[0][0][1]);
      for (int i = 0; i < WIDTH; i++) begin
        for (int r = 0; r < WIDTH; r++) begin
          if (i != 0 || r != 0) begin
            code = $fscanf(fd, "%d %d", exp_rec.qh[i][r][0], exp_rec.qh[i][r][1]);
          end
        end
      end
      for (int p = 0; p < WIDTH; p++) begin
        code = $fscanf(fd, "%d", exp_rec.rmm[p]);
        for (int k = 0; k < WIDTH - 1; k++) begin
          code = $fscanf(fd, "%d %d", exp_rec.off[p][k][0], exp_rec.off[p][k][1]);
        end
      end
      for (int m = 0; m < WIDTH; m++) begin
        code = $fscanf(fd, "%d", exp_rec.perm[m]);
      end
      code = $fscanf(fd, "%d", exp_rec.rank_def);
      code = $fscanf(fd, "%d", exp_rec.code);
      expected.push_back(exp_rec);
    end
    $fclose(fd);

    foreach (packets[p]) begin
      for (int t = 0; t < packets[p].count; t++) begin
        matrices[packets[p].first+t].packet = p;
      end
    end
  endfunction

  function automatic ctx_der_t make_ctx(input int p);
    ctx_der_t ctx;
    ctx = '0;
    ctx.cfg.nstreams = STREAMS_W'(packets[p].nstreams);
    ctx.cfg.qam = $bits(ctx.cfg.qam)'(packets[p].qam_word);
    ctx.cfg.kmode = kmode_e'(p % 4);
    ctx.cfg.n0 = 32'(packets[p].n0);
    ctx.cfg.tones_m1 = 10'(packets[p].tones_m1);
    ctx.cfg.symbols_m1 = 12'(p * 7 + 1);
    ctx.cfg.llr_std = llr_std_e'(p % 2);
    ctx.cfg.clip = 7'(20 + p);
    ctx.cfg.rank_thresh = 16'(packets[p].rank_thresh);
    ctx.cfg.t16 = KSEL_W'(packets[p].t16);
    ctx.cfg.t4 = KSEL_W'(packets[p].t4);
    ctx.cfg.share16 = KSEL_W'(packets[p].share16);
    ctx.sqrt_n0 = 16'(packets[p].sqrt_n0);
    ctx.inv_mant = 16'(packets[p].inv_mant);
    ctx.inv_exp = 6'(packets[p].inv_exp);
    ctx.n0_zero = packets[p].n0_zero[0];
    ctx.l_n0 = KCODE_W'(packets[p].l_n0);
    ctx.limit = KLIMIT_W'(packets[p].limit);
    return ctx;
  endfunction

  function automatic qrd_in_t make_matrix(input int index);
    qrd_in_t m;
    int p;
    p = matrices[index].packet;
    m = '0;
    for (int r = 0; r < WIDTH; r++) begin
      for (int c = 0; c < WIDTH; c++) begin
        m.h[r][c].re = 16'(matrices[index].a[r][c][0]);
        m.h[r][c].im = 16'(matrices[index].a[r][c][1]);
      end
    end
    for (int j = 0; j < WIDTH; j++) begin
      m.ext[j] = 16'(matrices[index].x[j]);
    end
    m.e_t   = 6'(matrices[index].e_t);
    m.tone  = 10'(matrices[index].tone);
    m.first = (index == packets[p].first);
    m.last  = (index == packets[p].first + packets[p].count - 1);
    m.bank  = packets[p].bank[0];
    m.ctx   = packet_ctx[p];
    return m;
  endfunction

  // Driver, with the clock of each matrix's last store write, the codes
  // written and the speed packet's READY
  int unsigned accept_at[];
  int unsigned write_at[];
  int unsigned codes_done = 0;
  int unsigned cuts_checked = 0;
  int unsigned overlap_claims = 0;
  int unsigned speed_last = 0;
  int unsigned accept_index = 0;
  int unsigned matrices_done = 0;
  int unsigned packets_done = 0;
  int unsigned resume_index = 0;
  int unsigned resume_packet = 0;
  int unsigned release_cycle = 0;
  bit driving_done = 1'b0;

  initial begin
    string dir;
    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "+vecdir=DIR is required");
    read_vectors(dir);
    if (packets.size() == 0 || matrices.size() == 0 || matrices.size() != expected.size()) begin
      $fatal(1, "vector files are empty or disagree (%0d matrices, %0d expected)", matrices.size(),
             expected.size());
    end
    foreach (packets[p]) packet_ctx.push_back(make_ctx(p));
    accept_at = new[matrices.size()];
    write_at  = new[matrices.size()];

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_mat = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    foreach (packets[p]) begin
      for (int t = (p == resume_packet && release_cycle != 0); t < packets[p].count; t++) begin
        int m;
        m = packets[p].first + t;

        // Reset with the array full, then the next packet in the first clock after it
        if (packets[p].reset_after != 0 && t == packets[p].reset_after) begin
          @(negedge clk);
          in_valid = 1'b0;
          repeat (packets[p].reset_wait) @(negedge clk);
          resume_packet = p + 1;
          resume_index = packets[p].first + packets[p].count;
          rst_n = 1'b0;
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
          release_cycle = cycle;
          if (resume_packet < packets.size()) begin
            in_valid = 1'b1;
            in_mat   = make_matrix(resume_index);
            do begin
              @(posedge clk);
            end while (!in_ready);
          end
          break;
        end

        repeat (matrices[m].gap) begin
          @(negedge clk);
          in_valid = 1'b0;
        end
        @(negedge clk);
        in_valid = 1'b1;
        in_mat   = make_matrix(m);
        do begin
          @(posedge clk);
        end while (!in_ready);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    driving_done = 1'b1;
  end

  // Store bank states, released after each packet's own delay
  int release_at[2];
  int unsigned refused_cycles[$];
  int unsigned claims = 0;

  initial begin
    bank_state = '{BANK_FREE, BANK_FREE};
    release_at = '{-1, -1};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_state <= '{BANK_FREE, BANK_FREE};
      packets_done = resume_packet;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_state[b] == BANK_READY && release_at[b] == int'(cycle)) begin
          bank_state[b] <= BANK_FREE;
        end
      end

      if (claim) begin
        int p;
        check(bank_state[claim_bank] == BANK_FREE, $sformatf(
              "claim of bank %0d in state %0d", claim_bank, bank_state[claim_bank]));
        if (accept_index == 0) begin
          check(1'b0, "claim before any matrix was taken");
        end else begin
          p = matrices[accept_index-1].packet;
          check(claim_bank == packets[p].bank[0] && claim_ctx == packet_ctx[p], $sformatf(
                "packet %0d: claim bank %0d or context differs", p, claim_bank));
          // The packet before still has codes to come in the other bank
          if (p > 0 && codes_done < packets[p-1].first + packets[p-1].count) overlap_claims++;
        end
        bank_state[claim_bank] <= BANK_FILLING;
        claims++;
      end

      if (done) begin
        int p;
        p = packets_done;
        if (p >= packets.size()) begin
          check(1'b0, $sformatf("done for bank %0d after the last packet", done_bank));
        end else begin
          check(
              bank_state[done_bank] == BANK_FILLING && done_bank == packets[p].bank[0] &&
                matrices_done >= packets[p].first + packets[p].count &&
                codes_done >= packets[p].first + packets[p].count,
              $sformatf("packet %0d: done for bank %0d after %0d tones and %0d codes", p,
                        done_bank, matrices_done, codes_done));
          check(done_cut == KSEL_W'(packets[p].cut), $sformatf(
                "packet %0d: cut %0d, expected %0d (LIMIT %0d, T16 %0d)",
                p,
                done_cut,
                packets[p].cut,
                packets[p].limit,
                packets[p].t16
                ));
          check(cycle == write_at[packets[p].first+packets[p].count-1] + READY_STEPS, $sformatf(
                "packet %0d: READY %0d clocks after its last store write, not %0d",
                p,
                cycle - write_at[packets[p].first+packets[p].count-1],
                READY_STEPS
                ));
          if (packets[p].speed != 0) speed_last = cycle;
          release_at[done_bank] = cycle + packets[p].release_delay;
          cuts_checked++;
        end
        bank_state[done_bank] <= BANK_READY;
        packets_done++;
      end
    end
  end

  // Acceptance and refusal
  int unsigned reset_resumed = 0;
  int unsigned reset_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!in_ready, "ready while the reset is asserted");
      if (reset_cycles > 0) check(!busy, "busy in the second clock of the reset");
      reset_cycles++;
      accept_index = resume_index;
    end else begin
      reset_cycles = 0;
    end

    if (rst_n && in_valid) begin
      if (in_mat.first && bank_state[in_mat.bank] != BANK_FREE) begin
        check(!in_ready, $sformatf(
              "ready for a first matrix while bank %0d is in state %0d",
              in_mat.bank,
              bank_state[in_mat.bank]
              ));
        refused_cycles.push_back(cycle);
      end
      if (in_ready) begin
        accept_at[accept_index] = cycle;
        if (release_cycle != 0 && accept_index == resume_index && in_mat.first) begin
          check(cycle == release_cycle, $sformatf(
                "first matrix after the reset taken at clock %0d, reset ended at %0d",
                cycle,
                release_cycle
                ));
          reset_resumed++;
        end
        accept_index++;
      end
    end
  end

  // Store writes against the model
  int unsigned qh_count[ANT_MAX];
  int unsigned r_count[ANT_MAX];
  int unsigned meta_count = 0;
  int unsigned rank_events = 0;
  int unsigned rank_expected = 0;
  int unsigned speed_first = 0;
  int unsigned latency_seen = 0;

  initial begin
    foreach (qh_count[i]) qh_count[i] = 0;
    foreach (r_count[i]) r_count[i] = 0;
  end

  function automatic bit addressed(input store_wr_t wr, input int index);
    return wr.bank == packets[matrices[index].packet].bank[0] &&
           wr.tone == 10'(matrices[index].tone);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (qh_count[i]) qh_count[i] = (i < N_ANT) ? resume_index : 0;
      foreach (r_count[i]) r_count[i] = (i < N_ANT) ? resume_index : 0;
      meta_count = resume_index;
      matrices_done = resume_index;
      codes_done = resume_index;
    end else begin
      for (int i = 0; i < ANT_MAX; i++) begin
        if (qh_wr[i].we) begin
          int index;
          bit ok;
          index = qh_count[i];
          ok = index < expected.size() && addressed(qh_wr[i], index);
          for (int r = 0; r < ANT_MAX && ok; r++) begin
            ok = qh_wdata[i][r].re == 16'(expected[index].qh[i][r][0]) &&
                 qh_wdata[i][r].im == 16'(expected[index].qh[i][r][1]);
          end
          check(ok, $sformatf(
                "matrix %0d (tone %0d): Q^H row %0d differs from the model", index, qh_wr[i].tone, i
                ));
          qh_count[i]++;
        end

        if (r_wr[i].we) begin
          int index;
          bit ok;
          index = r_count[i];
          ok = index < expected.size() && addressed(r_wr[i], index) &&
              r_wdata[i].rmm == 16'(expected[index].rmm[i]);
          for (int k = 0; k < ANT_MAX - 1 && ok; k++) begin
            ok = r_wdata[i].off[k].re == 16'(expected[index].off[i][k][0]) &&
                 r_wdata[i].off[k].im == 16'(expected[index].off[i][k][1]);
          end
          check(ok, $sformatf(
                "matrix %0d (tone %0d): R slice %0d differs from the model",
                index,
                r_wr[i].tone,
                i + 1
                ));
          r_count[i]++;
        end
      end

      if (meta_wr.we) begin
        int index;
        bit ok;
        index = meta_count;
        ok = index < expected.size() && addressed(meta_wr, index) && meta_wdata.e_t ==
            6'(matrices[index].e_t) && meta_wdata.rank_def == expected[index].rank_def[0];
        for (int m = 0; m < ANT_MAX && ok; m++) begin
          ok = meta_wdata.perm[m] == ANT_IDX_W'(expected[index].perm[m]);
        end
        check(ok, $sformatf(
              "matrix %0d (tone %0d): meta word differs from the model", index, meta_wr.tone));
        check(index < accept_index && cycle - accept_at[index] == LATENCY, $sformatf(
              "matrix %0d: last write %0d clocks after it was taken, not %0d",
              index,
              (index < accept_index) ? int'(cycle - accept_at[index]) : -1,
              LATENCY
              ));
        if (index < accept_index) latency_seen = cycle - accept_at[index];
        if (index < expected.size()) begin
          rank_expected += expected[index].rank_def;
          write_at[index] = cycle;
          if (packets[matrices[index].packet].speed != 0) begin
            if (index == packets[matrices[index].packet].first) speed_first = accept_at[index];
          end
        end
        meta_count++;
        matrices_done = meta_count;
      end

      // Codes against the reference, in tone order
      if (code_wr.we) begin
        int index;
        index = codes_done;
        check(index < meta_count && addressed(code_wr, index) &&
                  code_wdata == KCODE_W'(expected[index].code), $sformatf(
              "matrix %0d (tone %0d, bank %0d): code %0d, expected %0d",
              index,
              code_wr.tone,
              code_wr.bank,
              code_wdata,
              (index < expected.size()) ? expected[index].code : -1
              ));
        check(index < meta_count && cycle == write_at[index] + CODE_STEPS, $sformatf(
              "matrix %0d: code %0d clocks after its store write, not %0d",
              index,
              (index < meta_count) ? int'(cycle - write_at[index]) : -1,
              CODE_STEPS
              ));
        codes_done++;
      end

      if (ev_rank_def) rank_events++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d of %0d matrices written after %0d clocks", meta_count,
             matrices.size(), cycle);
    end
  end

  // End of test
  initial begin
    wait (driving_done);
    wait (meta_count == matrices.size() && packets_done == packets.size() &&
          codes_done == matrices.size());
    repeat (4) @(posedge clk);

    // Rows and slices beyond N_ANT are never written
    for (int i = 0; i < ANT_MAX; i++) begin
      int unsigned writes;
      writes = (i < N_ANT) ? matrices.size() : 0;
      check(qh_count[i] == writes && r_count[i] == writes, $sformatf(
            "port %0d: %0d Q^H and %0d R writes for %0d matrices at %0d antennas",
            i,
            qh_count[i],
            r_count[i],
            matrices.size(),
            N_ANT
            ));
    end
    check(claims == packets.size(), $sformatf("%0d claims for %0d packets", claims, packets.size()
          ));
    check(rank_events == rank_expected && rank_expected > 0, $sformatf(
          "%0d rank events, %0d rank-deficient tones", rank_events, rank_expected));
    check(refused_cycles.size() > 0, "no first matrix was ever refused for a taken bank");
    check(!busy, "busy after the last packet");
    check(overlap_claims > 0, "no packet claimed its bank while the one before was in the QRD");
    check(cuts_checked == packets.size() - 1, $sformatf(
          "%0d cuts checked for %0d packets, one cut short by the reset", cuts_checked,
          packets.size()));

    check(SPEC_LATENCY <= SPEC_LATENCY_MAX && latency_seen == LATENCY, $sformatf(
          "latency %0d clocks from the last H beat, limit %0d",
          latency_seen + INGEST_LATENCY,
          SPEC_LATENCY_MAX
          ));
    $display("QRD latency: %0d clocks from a matrix taken to its last store write", latency_seen);
    $display("QRD latency: %0d clocks from the last H beat, %0d to READY with the cut",
             latency_seen + INGEST_LATENCY, latency_seen + INGEST_LATENCY + READY_STEPS);

    foreach (packets[p]) begin
      if (packets[p].speed != 0) begin
        check(packets[p].count == SPEED_TONES && speed_last - speed_first <= SPEED_MAX, $sformatf(
              "QRD speed: %0d tones READY %0d clocks after the first matrix, limit %0d",
              packets[p].count,
              speed_last - speed_first,
              SPEED_MAX
              ));
        $display("QRD speed: %0d tones READY with cut %0d, %0d clocks after the first H beat",
                 packets[p].count, packets[p].cut,
                 speed_last - speed_first + h_beats(N_ANT) - 1 + INGEST_LATENCY);
      end
    end

    $display("%0d refused cycles, %0d rank-deficient tones, %0d claims beside the packet before",
             refused_cycles.size(), rank_expected, overlap_claims);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
