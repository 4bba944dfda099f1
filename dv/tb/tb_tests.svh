// Named top-level tests, included into tb_top

task automatic test_stream();
  run_packets(0, packets.size() - 1);
  finish_checks();
endtask

task automatic test_basic();
  run_packets(0, packets.size() - 1);
  check(overlaps > 0, $sformatf(
        "next packet's H accepted while the current packet's y streamed (%0d times)", overlaps));
  finish_checks();
endtask

task automatic test_singular();
  run_packets(0, packets.size() - 1);
  check(rank_tones.num() > 0, "the expected stream has rank-deficient tones");
  finish_checks();
endtask

task automatic test_proto();
  check(summary_proto_total() > 0, "the case carries protocol errors");
  run_packets(0, packets.size() - 1);
  finish_checks();
endtask

// Faults on the prior stream alone: neither H nor y has a faulty beat
task automatic test_prior_proto();
  check(prior_error_beat.num() > 0 && h_error_beat.num() == 0 && y_error_beat.num() == 0,
        $sformatf("faulty beats on the prior stream alone (%0d H, %0d y, %0d prior)",
                  h_error_beat.num(), y_error_beat.num(), prior_error_beat.num()));
  check(summary_proto_total() == prior_error_beat.num(), $sformatf(
        "the summary's protocol errors (%0d) are the faulty prior beats (%0d)",
        summary_proto_total(), prior_error_beat.num()));
  run_packets(0, packets.size() - 1);
  finish_checks();
endtask

// Commit while H beat 0 waits, then two commits on consecutive accesses
task automatic test_dr1();
  logic [31:0] status;
  longint delay;

  wait_clocks(30);
  write_settings(0);
  check(h_valid === 1'b1 && h_accepted == 0, "H beat 0 waits while no context is committed");
  apb_write(REG_COMMIT, 32'h1);
  last_commit_cycle = u_apb.access_cycle;
  while (h_accepted == 0) @(posedge clk);
  // Derivation may take 40 clocks, and we allow four more for the hand-over
  // from the queue to the waiting beat
  delay = h_first_accept_cycle - last_commit_cycle;
  $display("first H beat taken %0d clocks after the commit", delay);
  check(delay <= 44, $sformatf("H beat 0 taken %0d clocks after its commit, limit 44", delay));

  if (packets.size() < 3) $fatal(1, "top_dr1 needs at least three packets");
  for (int i = 0; i < 5; i++)
    check(cfg_value(1, i) === cfg_value(2, i), "packets 1 and 2 share their settings");
  while (!(h_valid && h_index == packets[1].h_first)) @(posedge clk);
  wait_clocks(10);
  wait_queue_below(1);
  write_settings(1);
  apb_write(REG_COMMIT, 32'h1);
  apb_write(REG_COMMIT, 32'h1);
  apb_read(REG_STATUS, status);
  check(int'(status[STATUS_RESULT_LSB+:2]) == RESULT_TAKEN, $sformatf(
        "second of two back-to-back commits taken, COMMIT_RESULT %0d", status[STATUS_RESULT_LSB+:2]
        ));

  for (int n = 3; n < packets.size(); n++) commit(n);
  wait_outputs(expect_end);
  finish_checks();
endtask

// i_rst_n in mid-traffic, then a soft reset in mid-traffic. The sources then
// run packets packet to last, or packet alone.
longint reset_first_clock = -1;

// The access just made was set up in the first clock after the reset
function automatic void check_first_clock(string what);
  check(u_apb.setup_cycle == reset_first_clock, $sformatf(
        "%s set up at clock %0d, the first clock after the reset is %0d", what, u_apb.setup_cycle,
        reset_first_clock));
endfunction

task automatic hard_reset_into(int packet, int last = -1, int clocks = 4);
  @(negedge clk);
  h_flush = 1'b1;
  y_flush = 1'b1;
  prior_flush = 1'b1;
  sink_low = 1'b1;
  out_rules_off = 1'b1;
  rst_n = 1'b0;
  phase_hard_reset();
  repeat (clocks) @(negedge clk);

  // Sources present the new packet in the first clock out of reset
  aim_sources(packet, last < 0 ? packet : last);
  h_flush = 1'b0;
  y_flush = 1'b0;
  prior_flush = 1'b0;
  h_now = 1'b1;
  y_now = 1'b1;
  prior_now = 1'b1;
  sink_low = 1'b0;
  out_rules_off = 1'b0;
  h_accepted = 0;
  seen_done = 1'b0;
  seen_ctx = 1'b0;
  seen_refused = 1'b0;
  int_proto_lo = 0;
  int_proto_hi = 0;
  clear_counter_totals();
  reset_shadow();
  @(posedge clk);
  rst_n <= 1'b1;
  reset_first_clock = cycle + 1;
endtask

// With keep_sink the output stays ready as before until the soft reset drops
// valid, so beats leave up to the clock of the CTRL write. With twice a second
// CTRL write two clocks later restarts the soft reset.
task automatic soft_reset_into(int packet, int last = -1, bit keep_sink = 1'b0, bit twice = 1'b0);
  logic [31:0] during;
  logic [31:0] after;

  @(negedge clk);
  h_flush = 1'b1;
  y_flush = 1'b1;
  prior_flush = 1'b1;
  sink_low = !keep_sink;
  in_rules_off = 1'b1;
  out_rules_off = 1'b1;
  @(posedge clk);
  apb_write(REG_CTRL, 32'h1);
  phase_soft_reset(u_apb.access_cycle);

  // The write lands at clock t, and the soft reset shows in STATUS at t+1 to
  // t+4. A second write at t+2 makes it last to t+6.
  reset_first_clock = u_apb.access_cycle + SOFT_RESET_CYCLES + 1 + (twice ? 2 : 0);
  fork
    begin
      if (twice) apb_write(REG_CTRL, 32'h1);
      apb_write(REG_COMMIT, 32'h1);
      apb_read(REG_STATUS, during);
      apb_read(REG_STATUS, after);
      check_first_clock("STATUS read after the soft reset");
    end
    begin
      @(negedge clk);
      expect_quiet = 1'b1;
      @(negedge clk);
      @(negedge clk);
      @(negedge clk);
      if (twice) repeat (2) @(negedge clk);
      aim_sources(packet, last < 0 ? packet : last);
      h_flush = 1'b0;
      y_flush = 1'b0;
      prior_flush = 1'b0;
      h_now   = 1'b1;
      y_now   = 1'b1;
      prior_now = 1'b1;
      @(negedge clk);
      expect_quiet = 1'b0;
      sink_low = 1'b0;
      in_rules_off = 1'b0;
      out_rules_off = 1'b0;
    end
  join
  if (!commit_check) begin
    refused++;
    seen_refused = 1'b1;
  end

  check(during[STATUS_SOFT_RESET_BIT] === 1'b1, $sformatf(
        "STATUS.SOFT_RESET high during the soft reset, STATUS 0x%08h", during));
  check(int'(during[STATUS_RESULT_LSB+:2]) == RESULT_SOFT_RESET, $sformatf(
        "commit during the soft reset refused with result 3, STATUS 0x%08h", during));
  check_value(after & 32'h3FF, (RESULT_SOFT_RESET << STATUS_RESULT_LSB) | STATUS_RESET,
              "STATUS in the first clock after the soft reset");
  read_check(REG_CFG_MODE, cfg_shadow[0], "CFG_MODE kept through the soft reset");
  if (kauto_case) read_check(REG_CFG_KSEL, cfg_shadow[5], "CFG_KSEL kept through the soft reset");
endtask

// Where the y and prior sources stand, for the log of a reset
function automatic string source_position();
  string text;
  text = $sformatf("y beat %0d of %0d", y_index, y_beats.size());
  if (y_index < y_beat_packet.size())
    text = {text, $sformatf(" (packet %0d)", y_beat_packet[y_index])};
  text = {text, $sformatf(", prior beat %0d of %0d", prior_index, prior_beats.size())};
  if (prior_index < prior_beat_packet.size())
    text = {text, $sformatf(" (packet %0d)", prior_beat_packet[prior_index])};
  return text;
endfunction

// With +reset_cut=prior a reset comes once half of an APRIORI packet's prior
// beats are in, in place of halfway through a packet's output. y cannot run
// ahead of the priors, so both streams are inside the packet then.
task automatic wait_prior_inside(int packet);
  int half;
  if (!mode_apriori(packets[packet].mode) || packets[packet].prior_count < 2)
    $fatal(1, "+reset_cut=prior needs packet %0d with APRIORI and two prior beats or more", packet);
  half = packets[packet].prior_count / 2;
  while (count_of(prior_taken, packet) < half ||
         count_of(prior_taken, packet) >= packets[packet].prior_count)
    @(posedge clk);
  $display("reset with %0d of %0d prior beats of packet %0d taken", count_of(prior_taken, packet),
           packets[packet].prior_count, packet);
endtask

task automatic test_reset();
  logic [31:0] value;

  if (packets.size() < 6) $fatal(1, "top_reset needs six packets");

  aim_sources(0, 1);
  commit(0);
  commit(1);
  if (reset_cut == "prior") wait_prior_inside(1);
  else while (expect_index < packets[0].out_first + packets[0].out_count / 2) @(posedge clk);
  $display("i_rst_n asserted at clock %0d after %0d beats, %s", cycle, expect_index,
           source_position());
  if (kauto_case && (packet_auto(0) || packet_auto(1))) cover_hit("auto_reset");
  hard_reset_into(2);

  // First clock after i_rst_n: an APB access and the new packet's H and y
  read_check(REG_STATUS, STATUS_RESET, "STATUS in the first clock after i_rst_n");
  check_first_clock("STATUS read after i_rst_n");
  read_check(REG_CFG_MODE, CFG_MODE_RESET, "CFG_MODE back to its reset value");
  if (kauto_case) read_check(REG_CFG_KSEL, CFG_KSEL_RESET, "CFG_KSEL back to its reset value");
  read_check(REG_INT_STATUS, 32'h0, "INT_STATUS cleared by i_rst_n");
  read_check(REG_CNT_VECTORS, 32'h0, "CNT_VECTORS cleared by i_rst_n");
  check(h_accepted == 0, "no H beat taken before the commit after i_rst_n");
  commit(2);
  wait_outputs(expect_end);

  aim_sources(3, 4);
  commit(3);
  commit(4);
  if (reset_cut == "prior") wait_prior_inside(3);
  else while (expect_index < packets[3].out_first + packets[3].out_count / 2) @(posedge clk);
  $display("soft reset written at clock %0d after %0d beats, %s", cycle, expect_index,
           source_position());
  if (kauto_case && (packet_auto(3) || packet_auto(4))) cover_hit("auto_reset");
  soft_reset_into(5);
  if (pilot_files) phase_check("after the soft reset");

  commit(5);
  wait_outputs(expect_end);
  apb_read(REG_CNT_REFUSED, value);
  check_value(value, 32'h1, "CNT_REFUSED counts the commit during the soft reset");
  finish_checks();
endtask

// Register map, access types, interrupts and counters
task automatic test_regs();
  logic [31:0] value;
  logic err;
  logic [APB_ADDR_W-1:0] unmapped[8] = '{
      12'h018,
      12'h01C,
      12'h038,
      12'h03C,
      12'h064,
      12'h100,
      12'h800,
      12'hFFC
  };
  logic [31:0] illegal_mode[4] = '{
      32'h007F_0010,
      (N_ANT > 4) ? 32'h007F_0019 : 32'h007F_0015,
      32'h007F_0034,
      32'h0000_0014
  };

  if (packets.size() < 2) $fatal(1, "top_regs needs two packets");

  // Reset values
  read_check(REG_ID, ID_VALUE, "ID");
  read_check(REG_BUILD, BUILD_VALUE, "BUILD");
  read_check(REG_CTRL, 32'h0, "CTRL reset");
  read_check(REG_STATUS, STATUS_RESET, "STATUS reset");
  read_check(REG_INT_STATUS, 32'h0, "INT_STATUS reset");
  read_check(REG_INT_ENABLE, 32'h0, "INT_ENABLE reset");
  read_check(REG_CFG_MODE, CFG_MODE_RESET, "CFG_MODE reset");
  read_check(REG_CFG_QAM, QAM_RESET, "CFG_QAM reset");
  read_check(REG_CFG_N0, 32'h0, "CFG_N0 reset");
  read_check(REG_CFG_SIZE, CFG_SIZE_RESET, "CFG_SIZE reset");
  read_check(REG_CFG_RANK_THRESH, 32'h0, "CFG_RANK_THRESH reset");
  read_check(REG_CFG_KSEL, CFG_KSEL_RESET, "CFG_KSEL reset");
  read_check(REG_COMMIT, 32'h0, "COMMIT reads zero");
  for (int a = int'(REG_CNT_VECTORS); a <= int'(REG_CNT_STALL); a += 4)
    read_check(a[APB_ADDR_W-1:0], 32'h0, $sformatf("counter 0x%03h reset", a));

  // Unmapped addresses
  check_pslverr = 1'b0;
  foreach (unmapped[i]) begin
    apb_access(1'b0, unmapped[i], 32'h0, value, err);
    check(err === 1'b1, $sformatf("PSLVERR on a read of 0x%03h", unmapped[i]));
    check_value(value, 32'h0, $sformatf("read of unmapped 0x%03h", unmapped[i]));
    apb_access(1'b1, unmapped[i], 32'hFFFF_FFFF, value, err);
    check(err === 1'b1, $sformatf("PSLVERR on a write of 0x%03h", unmapped[i]));
  end
  check_pslverr = 1'b1;
  read_check(REG_CFG_MODE, CFG_MODE_RESET, "CFG_MODE after unmapped writes");
  read_check(REG_CFG_N0, 32'h0, "CFG_N0 after unmapped writes");
  read_check(REG_INT_ENABLE, 32'h0, "INT_ENABLE after unmapped writes");

  // Read-only registers ignore writes
  apb_write(REG_ID, 32'h0);
  read_check(REG_ID, ID_VALUE, "ID after a write");
  apb_write(REG_BUILD, 32'hFFFF_FFFF);
  read_check(REG_BUILD, BUILD_VALUE, "BUILD after a write");
  apb_write(REG_STATUS, 32'hFFFF_FFFF);
  read_check(REG_STATUS, STATUS_RESET, "STATUS after a write");

  // Read-write registers
  apb_write(REG_INT_ENABLE, 32'hF);
  read_check(REG_INT_ENABLE, 32'hF, "INT_ENABLE write");
  apb_write(REG_INT_ENABLE, 32'h0);
  apb_write(REG_CFG_MODE, 32'h0005_0123);
  read_check(REG_CFG_MODE, 32'h0005_0123, "CFG_MODE write");
  apb_write(REG_CFG_QAM, 32'h0000_1302);
  read_check(REG_CFG_QAM, 32'h0000_1302, "CFG_QAM write");
  apb_write(REG_CFG_N0, 32'hDEAD_BEEF);
  read_check(REG_CFG_N0, 32'hDEAD_BEEF, "CFG_N0 write");
  apb_write(REG_CFG_SIZE, 32'h0AAA_0155);
  read_check(REG_CFG_SIZE, 32'h0AAA_0155, "CFG_SIZE write");
  apb_write(REG_CFG_RANK_THRESH, 32'h0000_A5A5);
  read_check(REG_CFG_RANK_THRESH, 32'h0000_A5A5, "CFG_RANK_THRESH write");
  cfg_shadow[0] = 32'h0005_0123;
  cfg_shadow[1] = 32'h0000_1302;
  cfg_shadow[2] = 32'hDEAD_BEEF;
  cfg_shadow[3] = 32'h0AAA_0155;
  cfg_shadow[4] = 32'h0000_A5A5;

  // Stream count bit 3 and the QAM codes of streams 4 to 7 hold only at eight
  // antennas, and smaller builds read them as zero
  apb_write(REG_CFG_MODE, 32'h0005_012B);
  read_check(REG_CFG_MODE, (N_ANT > 4) ? 32'h0005_012B : 32'h0005_0123, "CFG_MODE bit 3");
  apb_write(REG_CFG_QAM, 32'h3120_1302);
  read_check(REG_CFG_QAM, (N_ANT > 4) ? 32'h3120_1302 : 32'h0000_1302, "CFG_QAM streams 4 to 7");
  apb_write(REG_CFG_QAM, 32'hFFFF_FFFF);
  read_check(REG_CFG_QAM, (N_ANT > 4) ? 32'h3333_3333 : 32'h0000_3333, "CFG_QAM fields");
  apb_write(REG_CFG_MODE, 32'h0005_0123);
  apb_write(REG_CFG_QAM, 32'h0000_1302);

  // Counters ignore writes
  apb_write(REG_CNT_VECTORS, 32'h5);
  read_check(REG_CNT_VECTORS, 32'h0, "CNT_VECTORS after a write");

  // Illegal fields
  write_settings(0);
  // K code 3 is AUTO, which CFG_KSEL above 64 makes illegal
  foreach (illegal_mode[i]) begin
    apb_write(REG_CFG_KSEL, (illegal_mode[i][5:4] == 2'd3) ? CFG_KSEL_ILLEGAL : CFG_KSEL_RESET);
    apb_write(REG_CFG_MODE, illegal_mode[i]);
    cfg_shadow[0] = illegal_mode[i];
    commit_expect(RESULT_ILLEGAL, $sformatf("commit with CFG_MODE 0x%08h", illegal_mode[i]));
  end
  apb_write(REG_CFG_KSEL, CFG_KSEL_RESET);
  apb_read(REG_STATUS, value);
  check(value[STATUS_QUEUE_LSB+:2] == 2'd0, "no context queued by illegal commits");
  read_counter(REG_CNT_REFUSED);
  check(counter_sum[int'(REG_CNT_REFUSED)] == 4, "CNT_REFUSED counts four illegal commits");
  read_check(REG_CNT_REFUSED, 32'h0, "CNT_REFUSED cleared by its read");

  // Fields beyond this build
  if (N_ANT < ANT_MAX) begin
    apb_write(REG_CFG_MODE, 32'h007F_0000 | (N_ANT + 1));
    cfg_shadow[0] = 32'h007F_0000 | (N_ANT + 1);
    commit_expect(RESULT_ILLEGAL, $sformatf("commit of %0d streams", N_ANT + 1));
  end
  if (KMAX < 16) begin
    apb_write(REG_CFG_MODE, 32'h007F_0001 | (($clog2(KMAX / 4) + 1) << 4));
    cfg_shadow[0] = 32'h007F_0001 | (($clog2(KMAX / 4) + 1) << 4);
    commit_expect(RESULT_ILLEGAL, $sformatf("commit of K=%0d", 2 * KMAX));
  end
  if (QAM_MAX < 3) begin
    apb_write(REG_CFG_MODE, 32'h007F_0001);
    apb_write(REG_CFG_QAM, QAM_MAX + 1);
    cfg_shadow[0] = 32'h007F_0001;
    cfg_shadow[1] = QAM_MAX + 1;
    commit_expect(RESULT_ILLEGAL, $sformatf("commit of QAM code %0d", QAM_MAX + 1));
  end
  if (N_ANT > 4) begin
    apb_write(REG_CFG_MODE, 32'h007F_0000 | (N_ANT + 1));
    cfg_shadow[0] = 32'h007F_0000 | (N_ANT + 1);
    commit_expect(RESULT_ILLEGAL, $sformatf("commit of %0d streams", N_ANT + 1));
  end
  apb_read(REG_STATUS, value);
  check(value[STATUS_QUEUE_LSB+:2] == 2'd0, "no context queued by commits beyond the build");

  // Write-one-to-clear
  read_check(REG_INT_STATUS, 32'h1 << INT_COMMIT_REFUSED, "INT_STATUS after refused commits");
  apb_write(REG_INT_STATUS, 32'h0);
  read_check(REG_INT_STATUS, 32'h1 << INT_COMMIT_REFUSED, "INT_STATUS after writing 0");
  apb_write(REG_INT_STATUS, 32'h1 << INT_COMMIT_REFUSED);
  read_check(REG_INT_STATUS, 32'h0, "INT_STATUS after writing 1");
  seen_refused = 1'b0;

  // Full queue, with H held back
  write_settings(0);
  commit_expect(RESULT_TAKEN, "first commit into an empty queue");
  write_settings(1);
  commit_expect(RESULT_TAKEN, "second commit");
  commit_expect(RESULT_FULL, "third commit into a full queue");
  apb_read(REG_STATUS, value);
  check(value[STATUS_QUEUE_LSB+:2] == 2'd2, $sformatf("STATUS.QUEUE 2, STATUS 0x%08h", value));
  check(value[STATUS_IDLE_BIT] == 1'b0, "STATUS.IDLE low with contexts queued");

  // Packet-done interrupt
  apb_write(REG_INT_STATUS, 32'hF);
  seen_refused = 1'b0;
  apb_write(REG_INT_ENABLE, 32'h1 << INT_PACKET_DONE);
  wait_clocks(2);
  check(irq === 1'b0, "o_irq low with INT_STATUS clear");
  irq_watch = 1'b1;

  // A commit into the full queue in the clock that H beat 0 takes a context.
  // The beat is presented one clock after the commit's setup phase, so both
  // land on the same clock when H is ready at once.
  write_settings(2);
  fork
    begin
      apb_write(REG_COMMIT, 32'h1);
      last_commit_cycle = u_apb.access_cycle;
    end
    begin
      @(negedge clk);
      h_hold = 1'b0;
      y_hold = 1'b0;
      prior_hold = 1'b0;
      h_now  = 1'b1;
    end
  join
  while (!h_take_cycle.exists(0)) @(posedge clk);
  apb_read(REG_STATUS, value);
  $display("commit at clock %0d, H beat 0 taken at clock %0d", last_commit_cycle, h_take_cycle[0]);
  if (last_commit_cycle <= h_take_cycle[0]) begin
    check(int'(value[STATUS_RESULT_LSB+:2]) == RESULT_FULL, $sformatf(
          "commit into a full queue at or before the context was taken, COMMIT_RESULT %0d",
          value[STATUS_RESULT_LSB+:2]
          ));
  end else if (last_commit_cycle >= h_take_cycle[0] + 2) begin
    check(int'(value[STATUS_RESULT_LSB+:2]) == RESULT_TAKEN, $sformatf(
          "commit after the context was taken, COMMIT_RESULT %0d", value[STATUS_RESULT_LSB+:2]));
  end
  if (int'(value[STATUS_RESULT_LSB+:2]) == RESULT_TAKEN) begin
    for (int n = 3; n < packets.size(); n++) commit(n);
  end else begin
    refused++;
    seen_refused = 1'b1;
    for (int n = 2; n < packets.size(); n++) commit(n);
  end
  wait_outputs(expect_end);
  wait_clocks(4);
  irq_watch = 1'b0;
  check(irq === 1'b1, "o_irq high after the packets are done");
  apb_write(REG_INT_STATUS, 32'h1 << INT_PACKET_DONE);
  seen_done = 1'b0;
  wait_clocks(2);
  check(irq === 1'b0, "o_irq low after PACKET_DONE is cleared");
  read_check(REG_INT_STATUS, (32'h1 << INT_CTX_TAKEN) | (32'(seen_refused) << INT_COMMIT_REFUSED),
             "INT_STATUS keeps CTX_TAKEN");
  apb_write(REG_INT_ENABLE, 32'h1 << INT_CTX_TAKEN);
  wait_clocks(2);
  check(irq === 1'b1, "o_irq follows INT_ENABLE");
  apb_write(REG_INT_STATUS, 32'h1 << INT_CTX_TAKEN);
  seen_ctx = 1'b0;
  wait_clocks(2);
  check(irq === 1'b0, "o_irq low after CTX_TAKEN is cleared");

  finish_checks();
endtask

// Constrained-random run. The model's schedule gives the segments, their knobs,
// each packet's commit mode and the point where a reset cuts a segment.
segment_t    segments     [$];
string       commit_mode  [int];
logic [31:0] commit_value [int];
logic [31:0] commit_ksel  [int];
bit          illegal_done [int];
tb_random    choice_random;

function automatic int to_int(string word);
  int value;
  if ($sscanf(word, "%d", value) != 1) $fatal(1, "schedule.txt: %s is not a number", word);
  return value;
endfunction

task automatic load_schedule();
  int fd;
  string line;
  string words[$];
  segment_t segment;

  fd = $fopen({vecdir, "/schedule.txt"}, "r");
  if (fd == 0) $fatal(1, "cannot open %s/schedule.txt", vecdir);
  forever begin
    if ($fgets(line, fd) == 0) break;
    split_words(line, words);
    if (words.size() == 0) continue;
    if (words[0] == "segment" && words.size() == 15) begin
      segment.first          = to_int(words[1]);
      segment.last           = to_int(words[2]);
      segment.finish         = words[3];
      segment.at             = words[4];
      segment.trigger_packet = to_int(words[5]);
      segment.trigger_beat   = to_int(words[6]);
      segment.h_gap          = to_int(words[7]);
      segment.y_gap          = to_int(words[8]);
      segment.ready          = to_int(words[9]);
      segment.poll           = to_int(words[10]);
      segment.stall_at       = to_int(words[11]);
      segment.stall_len      = to_int(words[12]);
      segment.stall_every    = to_int(words[13]);
      segment.release_len    = to_int(words[14]);
      segments.push_back(segment);
    end else if (words[0] == "commit" && (words.size() == 4 || words.size() == 5)) begin
      commit_mode[to_int(words[1])] = words[2];
      commit_value[to_int(words[1])] = words[3].atohex();
      if (words.size() == 5) commit_ksel[to_int(words[1])] = words[4].atohex();
    end else begin
      $fatal(1, "schedule.txt: cannot read the line %s", line);
    end
  end
  $fclose(fd);
  if (segments.size() == 0) $fatal(1, "schedule.txt holds no segment");
  if (segments[$].last != packets.size() - 1) $fatal(1, "schedule.txt does not cover every packet");
endtask

// STATUS after a commit: the result, the queue and the soft reset bit as the
// interface gives them
task automatic check_status(logic [31:0] status, string what);
  check(int'(status[STATUS_RESULT_LSB+:2]) == commit_predicted, $sformatf(
        "%s: COMMIT_RESULT %0d, expected %0d", what, status[STATUS_RESULT_LSB+:2], commit_predicted));
  check(int'(status[STATUS_QUEUE_LSB+:2]) == status_queue_expected, $sformatf(
        "%s: STATUS.QUEUE %0d, expected %0d", what, status[STATUS_QUEUE_LSB+:2],
        status_queue_expected));
  check(status[STATUS_SOFT_RESET_BIT] == status_soft_expected, $sformatf(
        "%s: STATUS.SOFT_RESET %0d, expected %0d", what, status[STATUS_SOFT_RESET_BIT],
        status_soft_expected));
endtask

// One commit attempt for packet n in its mode. A normal commit waits for room
// in the queue, a racing one is written at once and repeated until taken, a
// burst repeats it on every other clock, and an illegal one is written once
// with a bad CFG_MODE before the packet's own.
task automatic random_commit(int n, output bit taken);
  logic [31:0] status;
  string mode;
  bit predicted_taken;
  int count;

  taken = 1'b0;
  mode  = commit_mode.exists(n) ? commit_mode[n] : "normal";
  write_settings(n);

  if (mode == "illegal" && !illegal_done.exists(n)) begin
    illegal_done[n] = 1'b1;
    apb_write(REG_CFG_MODE, commit_value[n]);
    cfg_shadow[0] = commit_value[n];
    // K code 3 is legal with T16, T4 and SHARE16 of at most 64, so an illegal
    // CFG_MODE that names K code 3 without its own CFG_KSEL goes with a field above 64
    if (!commit_ksel.exists(n) && int'(commit_value[n][5:4]) == K_CODE_AUTO)
      commit_ksel[n] = CFG_KSEL_ILLEGAL;
    if (commit_ksel.exists(n)) begin
      apb_write(REG_CFG_KSEL, commit_ksel[n]);
      cfg_shadow[5] = commit_ksel[n];
      if (!ksel_legal(commit_ksel[n])) cover_hit("commit_illegal_ksel");
    end
    apb_write(REG_COMMIT, 32'h1);
    apb_read(REG_STATUS, status);
    check_status(status, $sformatf("commit with CFG_MODE 0x%08h before packet %0d", commit_value[n], n
                 ));
    if (int'(status[STATUS_RESULT_LSB+:2]) == RESULT_TAKEN)
      $fatal(1, "an illegal context was queued, the run cannot go on");
    write_settings(n);
    return;
  end

  if (mode == "normal") begin
    apb_read(REG_STATUS, status);
    check(int'(status[STATUS_QUEUE_LSB+:2]) == status_queue_expected, $sformatf(
          "STATUS.QUEUE %0d, expected %0d", status[STATUS_QUEUE_LSB+:2], status_queue_expected));
    if (int'(status[STATUS_QUEUE_LSB+:2]) >= 2) begin
      wait_clocks(1 + choice_random.below(8));
      return;
    end
  end

  // A burst writes COMMIT on every other clock until the model takes one,
  // and only the last result is read back
  if (mode == "burst") begin
    for (int i = 0; i < 64; i++) begin
      count = commits_modelled;
      apb_write(REG_COMMIT, 32'h1);
      wait (commits_modelled != count);
      if (commit_predicted == RESULT_TAKEN) break;
    end
  end else begin
    apb_write(REG_COMMIT, 32'h1);
  end
  predicted_taken = commit_predicted == RESULT_TAKEN;
  apb_read(REG_STATUS, status);
  check_status(status, $sformatf("commit of packet %0d at clock %0d", n, u_apb.access_cycle));
  taken = int'(status[STATUS_RESULT_LSB+:2]) == RESULT_TAKEN;

  // Follow the block after a wrong result, so that one fault is reported once
  if (taken && !predicted_taken) queue_model++;
  if (!taken && predicted_taken && queue_model > 0) queue_model--;
  if (!taken) wait_clocks(choice_random.below(4));
endtask

task automatic idle_step(int poll);
  logic [APB_ADDR_W-1:0] addr;
  if (poll > 0 && choice_random.chance(poll)) begin
    // CNT_K4 and CNT_K16 follow CNT_STALL after a gap of one word
    addr = REG_CNT_VECTORS + APB_ADDR_W'(4 * choice_random.below(kauto_case ? 11 : 9));
    if (addr > REG_CNT_STALL) addr += 4;
    read_counter(addr);
  end else begin
    wait_clocks(1 + choice_random.below(4));
  end
endtask

function automatic bit trigger_reached(segment_t segment, int next);
  int p = segment.trigger_packet;
  case (segment.at)
    "out": return expect_index > packets[p].out_first + segment.trigger_beat;
    "h": return h_taken.exists(p) && h_taken[p] > segment.trigger_beat;
    "y": return y_taken.exists(p) && y_taken[p] > segment.trigger_beat;
    "commit": return next > p;
    default: $fatal(1, "schedule.txt: unknown reset point %s", segment.at);
  endcase
  return 1'b0;
endfunction

// Counts a cut packet may or may not have made before the reset
task automatic account_cut(segment_t segment);
  int seen_rank;
  int admitted;
  int from;

  for (int p = segment.first; p <= segment.last; p++) begin
    if (expect_index >= packets[p].out_first + packets[p].out_count) continue;
    cut_packet[p] = 1'b1;
    if (!h_taken.exists(p) && !y_taken.exists(p)) continue;
    if (kauto_case && packet_auto(p)) cover_hit("auto_reset");
    seen_rank = 0;
    foreach (rank_tones[key]) if (key / TONES_MAX == p) seen_rank++;
    expect_rank_lo += seen_rank;
    expect_rank_hi += (h_taken.exists(p) && p < summary.size()) ? summary[p]["rank_def_tones"] :
        seen_rank;
    expect_proto_hi += summary_proto(p);
    int_proto_hi += summary_proto(p);

    admitted = y_taken.exists(p) ? y_taken[p] : 0;
    if (admitted > packets[p].out_count) admitted = packets[p].out_count;
    from = expect_index > packets[p].out_first ? expect_index : packets[p].out_first;
    for (int i = from; i < packets[p].out_first + admitted; i++) begin
      if (llr_expected[i].user[TUSER_PEDSAT]) slack_ped_sat++;
      if (llr_expected[i].user[TUSER_CLIP]) slack_clip++;
      if (llr_expected[i].user[TUSER_ZSAT]) slack_zsat++;
    end
  end
endtask

task automatic run_segment(int s);
  segment_t segment;
  int next;
  bit taken;
  bit keep_sink;
  bit twice;
  int clocks;

  segment = segments[s];
  h_gap = segment.h_gap;
  y_gap = segment.y_gap;
  ready_pct = segment.ready;
  stall_len = segment.stall_len;
  stall_every = segment.stall_every;
  release_len = segment.release_len;
  stall_next = (segment.stall_len > 0 && segment.stall_at >= 0) ? out_beats + segment.stall_at : -1;
  if (s == 0 || segments[s-1].finish == "drain") aim_sources(segment.first, segment.last);
  $display("segment %0d at clock %0d: packets %0d to %0d, gaps %0d%% %0d%%, ready %0d%%, then %s",
           s, cycle, segment.first, segment.last, segment.h_gap, segment.y_gap, segment.ready,
           segment.finish);

  next = segment.first;
  forever begin
    if (segment.finish != "drain" && trigger_reached(segment, next)) break;
    if (segment.finish == "drain" && next > segment.last && expect_index >= expect_end) break;
    if (next <= segment.last) begin
      random_commit(next, taken);
      if (taken) next++;
    end else begin
      idle_step(segment.poll);
    end
  end
  if (segment.finish == "drain") return;

  if (s + 1 >= segments.size()) $fatal(1, "schedule.txt: a cut segment is the last");
  $display("segment %0d cut by %s reset at clock %0d (%s %0d beat %0d), %0d of %0d beats out", s,
           segment.finish, cycle, segment.at, segment.trigger_packet, segment.trigger_beat,
           expect_index - packets[segment.first].out_first,
           expect_end - packets[segment.first].out_first);
  account_cut(segment);
  keep_sink = choice_random.chance(50);
  twice = choice_random.chance(30);
  clocks = 1 + choice_random.below(6);
  if (segment.finish == "hard") $display("i_rst_n low for %0d clocks", clocks);
  else $display("soft reset, output %s, CTRL written %s", keep_sink ? "ready as before" : "held",
                twice ? "twice" : "once");
  if (segment.finish == "hard") begin
    cover_hit("hard_reset_cut");
    hard_reset_into(segments[s+1].first, segments[s+1].last, clocks);
    read_check(REG_STATUS, STATUS_RESET, "STATUS in the first clock after i_rst_n");
    check_first_clock("STATUS read after i_rst_n");
    read_check(REG_INT_STATUS, 32'h0, "INT_STATUS cleared by i_rst_n");
    check(h_accepted == 0, "no H beat taken before the commit after i_rst_n");
  end else begin
    cover_hit("soft_reset_cut");
    soft_reset_into(segments[s+1].first, segments[s+1].last, keep_sink, twice);
    if (pilot_files) phase_check("after the soft reset");

    // Counters are kept, and the flushed block makes no event until the next commit
    check_all_counters();
    clear_counter_totals();
  end
endtask

task automatic test_random();
  logic [31:0] value;

  choice_random = new(seed, 4);
  load_schedule();
  commit_check = 1'b1;
  check_counters = 1'b1;
  foreach (segments[s]) run_segment(s);
  finish_checks();

  // o_irq is the OR of INT_STATUS & INT_ENABLE
  apb_read(REG_INT_STATUS, value);
  apb_write(REG_INT_ENABLE, 32'hF);
  wait_clocks(2);
  check(irq === (value[3:0] != 0), $sformatf("o_irq %b with INT_STATUS 0x%0h enabled", irq, value));
  apb_write(REG_INT_ENABLE, 32'h0);
endtask

// Faulty beats on H and y in the same clocks. CNT_PROTO_ERR is read all
// along and must add up exactly, and INT_STATUS.PROTO_ERR and o_irq must
// follow the faulty beats clock by clock, through W1C writes that meet them.
task automatic test_proto_both();
  logic [31:0] value;
  int next;
  int clears;
  int clears_set;
  bit taken;
  longint next_clear;
  string both;

  // Faulty y and prior beats together when the case has prior faults, else H and y
  both = prior_error_beat.num() > 0 ? "proto_y_prior" : "proto_both";
  if (both == "proto_y_prior")
    check(y_error_beat.num() > 0, "the case has faulty beats on y and on the prior stream");
  else
    check(h_error_beat.num() > 0 && y_error_beat.num() > 0,
          "the case has faulty beats on both streams");
  choice_random = new(seed, 4);
  commit_check = 1'b1;
  check_counters = 1'b1;
  irq_exact = 1'b1;
  apb_write(REG_INT_ENABLE, 32'h1 << INT_PROTO_ERR);

  next = 0;
  clears = 0;
  clears_set = 0;
  next_clear = 0;
  while (next < packets.size() || expect_index < expect_end) begin
    if (next < packets.size()) begin
      random_commit(next, taken);
      if (taken) next++;
    end else if (cover_count[both] >= 16 && clears < 24 && cycle >= next_clear) begin
      apb_write(REG_INT_STATUS, 32'h1 << INT_PROTO_ERR);
      apb_read(REG_INT_STATUS, value);
      check(value[INT_PROTO_ERR] == proto_bit_at_read, $sformatf(
            "INT_STATUS.PROTO_ERR %0d after a clear at clock %0d, expected %0d", value[INT_PROTO_ERR],
            cycle, proto_bit_at_read));
      clears++;
      if (value[INT_PROTO_ERR]) clears_set++;
      next_clear = cycle + 10 + choice_random.below(100);
    end else begin
      read_counter(REG_CNT_PROTO_ERR);
    end
  end
  $display("%0d clocks with a faulty beat on both streams, %0d clears of PROTO_ERR, %0d set again",
           cover_count[both], clears, clears_set);
  check(clears > clears_set && clears_set > 0, "clears of PROTO_ERR met faulty beats and quiet clocks");
  finish_checks();
endtask

// Whole-pipeline latency with ready high. Each packet runs alone, so its first
// vector meets an empty pipeline and an empty FIFO.
function automatic longint pipeline_latency(bit k16);
  longint to_fifo;

  // Admission to the FIFO write, from the pipeline table of the specification
  if (N_ANT == 4 && KMAX == 16) to_fifo = 201;
  else if (N_ANT == 2 && KMAX == 4) to_fifo = 77;
  else if (N_ANT == 8 && KMAX == 16) to_fifo = 386;
  else $fatal(1, "no pipeline latency given for %0d antennas and KMAX %0d", N_ANT, KMAX);

  // The write is the last of those clocks, and a beat written into an empty
  // FIFO is presented on tvalid 3 clocks after its write clock
  return to_fifo - 1 + longint'(k16) + 3;
endfunction

task automatic test_latency();
  int first_admit;
  int first_out;
  bit k16;
  longint expected;
  longint latency;
  longint least;
  longint most;

  if (ready_pct != 100) $fatal(1, "top_latency needs +ready_pct=100");
  for (int n = 0; n < packets.size(); n++) begin
    first_admit = admit_cycle.size();
    first_out = out_cycle.size();
    aim_sources(n, n);
    commit(n);
    wait_outputs(expect_end);
    wait_clocks(8);

    k16 = packets[n].mode[5:4] == 2'd2;
    expected = pipeline_latency(k16);
    check(admit_cycle.size() - first_admit == packets[n].out_count, $sformatf(
          "packet %0d: %0d admissions for %0d vectors", n, admit_cycle.size() - first_admit,
          packets[n].out_count));
    if (admit_cycle.size() - first_admit < packets[n].out_count) continue;

    latency = out_cycle[first_out] - admit_cycle[first_admit];
    least = latency;
    most = latency;
    for (int i = 1; i < packets[n].out_count; i++) begin
      latency = out_cycle[first_out+i] - admit_cycle[first_admit+i];
      if (latency < least) least = latency;
      if (latency > most) most = latency;
    end
    latency = out_cycle[first_out] - admit_cycle[first_admit];
    $display(
        "STAT %s: packet %0d, K=%0d, first vector admitted at clock %0d, its beat out at %0d, latency %0d (expected %0d), %0d to %0d over the packet",
        test_name, n, 4 << packets[n].mode[5:4], admit_cycle[first_admit], out_cycle[first_out],
        latency, expected, least, most);
    check(latency == expected, $sformatf(
          "packet %0d: first LLR beat %0d clocks after its admission, expected %0d", n, latency,
          expected));
    check(least >= expected, $sformatf(
          "packet %0d: a beat left %0d clocks after its admission, the pipeline takes %0d", n, least,
          expected));
  end
  finish_checks();
endtask

// Pilot tracking

// Short tracked packets at full rate, with the admission of every tracked
// symbol checked against its update and bank (check_update_stall). Each packet
// is committed once the queue has room, and STATUS is read back to back
// throughout, so that its bank states bracket every READY.
task automatic test_pilot_short();
  logic [31:0] status;
  int next;

  if (ready_pct != 100 || y_gap != 0) $fatal(1, "top_pilot_short needs +ready_pct=100 and +y_gap=0");
  next = 0;
  status_log = 1'b1;
  while (expect_index < expect_end) begin
    apb_read(REG_STATUS, status);
    if (next < packets.size() && int'(status[STATUS_QUEUE_LSB+:2]) < 2) begin
      commit(next);
      next++;
    end
  end
  status_log = 1'b0;
  if (upd_check) check_update_stall();
  finish_checks();
endtask

// Each packet alone, with PILOT_PHASE read at the clock the update table has
// its last update written, PILOT_UPD_LAT after the admission of its last vector,
// or after STATUS.IDLE is seen, in turn
task automatic test_pilot_each();
  for (int n = 0; n < packets.size(); n++) begin
    aim_sources(n, n);
    commit(n);
    wait_outputs(expect_end);
    if (n % 2) phase_check_idle($sformatf("after packet %0d and IDLE", n));
    else phase_check_at_update(n);
  end
  finish_checks();
endtask

// CFG_MODE's pilot fields and PILOT_PHASE0 to 7: reset, read-only, kept by a
// soft reset and cleared by i_rst_n, each read in the first clock after it
task automatic test_pilot_regs();
  logic [31:0] writable;
  logic [31:0] value;
  logic [31:0] held[8];
  logic err;
  logic [APB_ADDR_W-1:0] neighbours[2] = '{12'h0BC, 12'h0E0};
  int last;
  bit nonzero;

  writable = (N_ANT > 4) ? 32'h007F_3F3F : 32'h007F_3F37;
  for (int k = 0; k < 8; k++)
    read_check(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), 32'h0, $sformatf("PILOT_PHASE%0d reset", k));
  for (int k = 0; k < 8; k++) begin
    apb_write(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), 32'hFFFF_FFFF);
    read_check(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), 32'h0, $sformatf("PILOT_PHASE%0d after a write", k));
  end
  check_pslverr = 1'b0;
  foreach (neighbours[i]) begin
    apb_access(1'b0, neighbours[i], 32'h0, value, err);
    check(err === 1'b1 && value === 32'h0, $sformatf(
          "read of unmapped 0x%03h: PSLVERR %b, data 0x%08h", neighbours[i], err, value));
  end
  check_pslverr = 1'b1;
  apb_write(REG_CFG_MODE, 32'hFFFF_FFFF);
  read_check(REG_CFG_MODE, writable, "CFG_MODE writable bits with the pilot fields");
  apb_write(REG_CFG_MODE, CFG_MODE_RESET | MODE_PILOT_FIELDS);
  read_check(REG_CFG_MODE, CFG_MODE_RESET | MODE_PILOT_FIELDS, "CFG_MODE with every pilot field set");
  apb_write(REG_CFG_MODE, CFG_MODE_RESET);
  cfg_shadow[0] = CFG_MODE_RESET;

  // Every packet alone, PILOT_PHASE read once its last update is written
  for (int n = 0; n < packets.size(); n++) begin
    aim_sources(n, n);
    commit(n);
    wait_outputs(expect_end);
    phase_check_at_update(n);
  end

  // Soft reset, then the last packet again
  last = packets.size() - 1;
  nonzero = 1'b0;
  for (int k = 0; k < 8; k++) begin
    apb_read(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), held[k]);
    nonzero |= held[k] != 0;
  end
  check(nonzero, "the case leaves a PILOT_PHASE register other than zero");
  soft_reset_into(last);
  for (int k = 0; k < 8; k++) begin
    apb_read(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), value);
    check_value(value, held[k], $sformatf("PILOT_PHASE%0d kept by the soft reset", k));
  end
  commit(last);
  wait_outputs(expect_end);
  phase_check_at_update(last);

  // i_rst_n, then the last packet again
  hard_reset_into(last);
  read_check(REG_PILOT_PHASE0, 32'h0, "PILOT_PHASE0 in the first clock after i_rst_n");
  check_first_clock("PILOT_PHASE0 read after i_rst_n");
  for (int k = 1; k < 8; k++)
    read_check(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), 32'h0, $sformatf("PILOT_PHASE%0d cleared by i_rst_n", k));
  commit(last);
  wait_outputs(expect_end);
  finish_checks();
endtask
