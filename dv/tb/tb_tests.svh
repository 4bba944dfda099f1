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
  check(summary_total("h_proto_err") + summary_total("y_proto_err") > 0,
        "the case carries protocol errors");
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
  last_commit_cycle = apb_done_cycle;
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

// i_rst_n in mid-traffic, then a soft reset in mid-traffic
task automatic hard_reset_into(int packet);
  @(negedge clk);
  h_flush = 1'b1;
  y_flush = 1'b1;
  sink_low = 1'b1;
  out_rules_off = 1'b1;
  rst_n = 1'b0;
  repeat (4) @(negedge clk);

  // Sources present the new packet in the first clock out of reset
  aim_sources(packet, packet);
  h_flush = 1'b0;
  y_flush = 1'b0;
  h_now = 1'b1;
  y_now = 1'b1;
  sink_low = 1'b0;
  out_rules_off = 1'b0;
  h_accepted = 0;
  seen_done = 1'b0;
  seen_ctx = 1'b0;
  seen_refused = 1'b0;
  clear_counter_totals();
  reset_shadow();
  @(posedge clk);
  rst_n <= 1'b1;
endtask

task automatic soft_reset_into(int packet);
  logic [31:0] during;
  logic [31:0] after;

  @(negedge clk);
  h_flush = 1'b1;
  y_flush = 1'b1;
  sink_low = 1'b1;
  in_rules_off = 1'b1;
  out_rules_off = 1'b1;
  @(posedge clk);
  apb_write(REG_CTRL, 32'h1);

  // The write lands at clock t, and the soft reset shows in STATUS at t+1 to t+4
  fork
    begin
      apb_write(REG_COMMIT, 32'h1);
      apb_read(REG_STATUS, during);
      apb_read(REG_STATUS, after);
    end
    begin
      @(negedge clk);
      expect_quiet = 1'b1;
      @(negedge clk);
      @(negedge clk);
      @(negedge clk);
      aim_sources(packet, packet);
      h_flush = 1'b0;
      y_flush = 1'b0;
      h_now   = 1'b1;
      y_now   = 1'b1;
      @(negedge clk);
      expect_quiet = 1'b0;
      sink_low = 1'b0;
      in_rules_off = 1'b0;
      out_rules_off = 1'b0;
    end
  join
  refused++;
  seen_refused = 1'b1;

  check(during[STATUS_SOFT_RESET_BIT] === 1'b1, $sformatf(
        "STATUS.SOFT_RESET high during the soft reset, STATUS 0x%08h", during));
  check(int'(during[STATUS_RESULT_LSB+:2]) == RESULT_SOFT_RESET, $sformatf(
        "commit during the soft reset refused with result 3, STATUS 0x%08h", during));
  check_value(after & 32'h3FF, (RESULT_SOFT_RESET << STATUS_RESULT_LSB) | STATUS_RESET,
              "STATUS in the first clock after the soft reset");
  read_check(REG_CFG_MODE, cfg_shadow[0], "CFG_MODE kept through the soft reset");
endtask

task automatic test_reset();
  logic [31:0] value;

  if (packets.size() < 6) $fatal(1, "top_reset needs six packets");

  aim_sources(0, 1);
  commit(0);
  commit(1);
  while (expect_index < packets[0].out_first + packets[0].out_count / 2) @(posedge clk);
  $display("i_rst_n asserted at clock %0d after %0d beats", cycle, expect_index);
  hard_reset_into(2);

  // First clock after i_rst_n: an APB access and the new packet's H and y
  read_check(REG_STATUS, STATUS_RESET, "STATUS in the first clock after i_rst_n");
  read_check(REG_CFG_MODE, CFG_MODE_RESET, "CFG_MODE back to its reset value");
  read_check(REG_INT_STATUS, 32'h0, "INT_STATUS cleared by i_rst_n");
  read_check(REG_CNT_VECTORS, 32'h0, "CNT_VECTORS cleared by i_rst_n");
  check(h_accepted == 0, "no H beat taken before the commit after i_rst_n");
  commit(2);
  wait_outputs(expect_end);

  aim_sources(3, 4);
  commit(3);
  commit(4);
  while (expect_index < packets[3].out_first + packets[3].out_count / 2) @(posedge clk);
  $display("soft reset written at clock %0d after %0d beats", cycle, expect_index);
  soft_reset_into(5);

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
  logic [31:0] illegal_mode[4] = '{32'h007F_0010, 32'h007F_0015, 32'h007F_0034, 32'h0000_0014};

  if (packets.size() < 2) $fatal(1, "top_regs needs two packets");

  // Reset values
  read_check(REG_ID, ID_VALUE, "ID");
  read_check(REG_BUILD, 32'h0000_1034, "BUILD");
  read_check(REG_CTRL, 32'h0, "CTRL reset");
  read_check(REG_STATUS, STATUS_RESET, "STATUS reset");
  read_check(REG_INT_STATUS, 32'h0, "INT_STATUS reset");
  read_check(REG_INT_ENABLE, 32'h0, "INT_ENABLE reset");
  read_check(REG_CFG_MODE, CFG_MODE_RESET, "CFG_MODE reset");
  read_check(REG_CFG_QAM, CFG_QAM_RESET, "CFG_QAM reset");
  read_check(REG_CFG_N0, 32'h0, "CFG_N0 reset");
  read_check(REG_CFG_SIZE, CFG_SIZE_RESET, "CFG_SIZE reset");
  read_check(REG_CFG_RANK_THRESH, 32'h0, "CFG_RANK_THRESH reset");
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
  read_check(REG_BUILD, 32'h0000_1034, "BUILD after a write");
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

  // Counters ignore writes
  apb_write(REG_CNT_VECTORS, 32'h5);
  read_check(REG_CNT_VECTORS, 32'h0, "CNT_VECTORS after a write");

  // Illegal fields
  write_settings(0);
  foreach (illegal_mode[i]) begin
    apb_write(REG_CFG_MODE, illegal_mode[i]);
    cfg_shadow[0] = illegal_mode[i];
    commit_expect(RESULT_ILLEGAL, $sformatf("commit with CFG_MODE 0x%08h", illegal_mode[i]));
  end
  apb_read(REG_STATUS, value);
  check(value[STATUS_QUEUE_LSB+:2] == 2'd0, "no context queued by illegal commits");
  read_counter(REG_CNT_REFUSED);
  check(counter_sum[int'(REG_CNT_REFUSED)] == 4, "CNT_REFUSED counts four illegal commits");
  read_check(REG_CNT_REFUSED, 32'h0, "CNT_REFUSED cleared by its read");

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
      last_commit_cycle = apb_done_cycle;
    end
    begin
      @(negedge clk);
      h_hold = 1'b0;
      y_hold = 1'b0;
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
