// Pilot unit testbench, tap records of random tracked symbols against the model's updates
module tb_pilot #(
    parameter int N_ANT = 4
);
  import ank_pkg::*;

  localparam int PAIRS = N_ANT * (N_ANT - 1) / 2;
  localparam int PHASORS = N_ANT + PAIRS;
  // An update starts two clocks after its symbol's last record, or in the clock
  // that shows the update before it counted, and is counted RUN_LAT clocks
  // later. A lone update thus shows 5 + 20 N + phasors clocks after the record,
  // which leaves the rotator one clock of the update latency to admit.
  localparam int START_LAT = 2;
  localparam int RUN_LAT = 3 + 20 * N_ANT + PHASORS;
  localparam int PAIR_GAP = 2;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int SYMBOL = 0;
  localparam int RESET = 1;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   period = 0;

  always #5 clk = !clk;

  pilot_tap_t      [    ANT_MAX-1:0] tap;
  pilot_entry_t    [            1:0] table_out;
  logic            [PILOT_CNT_W-1:0] updates;
  pilot_phase_wr_t                   phase_wr;
  logic                              busy;

  ank_pilot #(
      .N_ANT(N_ANT)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_tap     (tap),
      .o_table   (table_out),
      .o_updates (updates),
      .o_phase_wr(phase_wr),
      .o_busy    (busy)
  );

  // Checks
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("period %0d: %s", period, what);
    end
  endtask

  // Items of the vector file
  class item_c;
    int kind;
    int gain;
    int ahead;
    int delay;
    int spacing[$];
    pilot_tap_t records[$];
    int write_stream[$];
    int write_theta[$];
    pilot_entry_t entry;
    int reset_len;
  endclass

  item_c items[$];

  function automatic bit load_items(input string path);
    int fd;
    int count;
    int word;
    int vectors;
    int writes;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    void'($fscanf(fd, "%d", count));
    for (int n = 0; n < count; n++) begin
      item_c item = new();
      void'($fscanf(fd, "%d", item.kind));
      if (item.kind == RESET) begin
        void'($fscanf(fd, "%d %d", item.delay, item.reset_len));
      end else begin
        void'($fscanf(fd, "%d %d %d %d", item.gain, item.ahead, item.delay, vectors));
        for (int v = 0; v < vectors; v++) begin
          void'($fscanf(fd, "%d", word));
          item.spacing.push_back(word);
          for (int p = 0; p < N_ANT; p++) begin
            pilot_tap_t record;
            int valid, stream, t_re, t_im;
            void'($fscanf(fd, "%d %d %d %d", valid, stream, t_re, t_im));
            record        = '0;
            record.valid  = 1'(valid);
            record.stream = ANT_IDX_W'(stream);
            record.t_re   = PILOT_TAP_W'(t_re);
            record.t_im   = PILOT_TAP_W'(t_im);
            item.records.push_back(record);
          end
        end
        void'($fscanf(fd, "%d", writes));
        for (int w = 0; w < writes; w++) begin
          int stream, theta;
          void'($fscanf(fd, "%d %d", stream, theta));
          item.write_stream.push_back(stream);
          item.write_theta.push_back(theta);
        end
        item.entry = '0;
        for (int k = 0; k < N_ANT; k++) begin
          int re, im;
          void'($fscanf(fd, "%d %d", re, im));
          item.entry.stream[k] = '{re: PH_W'(re), im: PH_W'(im)};
        end
        for (int a = 0; a < N_ANT; a++) begin
          for (int b = a + 1; b < N_ANT; b++) begin
            int re, im;
            void'($fscanf(fd, "%d %d", re, im));
            item.entry.pair[pilot_pair(a, b)] = '{re: PH_W'(re), im: PH_W'(im)};
          end
        end
      end
      items.push_back(item);
    end
    $fclose(fd);
    return (count > 0) && (items.size() == count);
  endfunction

  // Records waiting for their clock, one queue a pair
  typedef struct {
    int         due;
    pilot_tap_t record;
  } timed_t;

  timed_t pair_q[N_ANT][$];

  // Updates requested and not yet counted, oldest first
  typedef struct {
    int    count;
    int    last_period;
    int    writes_seen;
    item_c item;
  } pending_t;

  pending_t pending[$];
  pilot_entry_t expect_table[2];
  int tracked = 0;
  int done = 0;
  int last_count_period = -1000000;
  logic [PILOT_CNT_W-1:0] seen_updates = '0;
  int updates_checked = 0;
  int writes_checked = 0;
  int queued_updates = 0;

  // Admission of the next item, in order
  int next_item = 0;
  int wait_until = -1;
  int next_admit = 0;
  int reset_left = 0;
  int last_record_period = -1;

  task automatic schedule_symbol(item_c item);
    int admit;
    int index;
    int last_period;
    admit = period;
    index = 0;
    for (int v = 0; v < item.spacing.size(); v++) begin
      admit = (v == 0) ? ((period > next_admit) ? period : next_admit) : admit + item.spacing[v];
      for (int p = 0; p < N_ANT; p++) begin
        timed_t entry;
        entry.due         = admit + PAIR_GAP * p;
        entry.record      = item.records[index++];
        entry.record.slot = 1'(tracked);
        if ((v == item.spacing.size() - 1) && (p == N_ANT - 1)) begin
          entry.record.last  = 1'b1;
          entry.record.gain  = PILOT_GAIN_W'(item.gain);
          entry.record.ahead = 1'(item.ahead);
          last_period        = entry.due;
        end
        pair_q[p].push_back(entry);
      end
    end
    next_admit = admit + 1;
    if (last_period > last_record_period) last_record_period = last_period;
    pending.push_back('{count: tracked, last_period: last_period, writes_seen: 0, item: item});
    tracked++;
  endtask

  function automatic bit queues_empty();
    for (int p = 0; p < N_ANT; p++) begin
      if (pair_q[p].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic plan();
    while ((next_item < items.size()) && (reset_left == 0)) begin
      item_c item = items[next_item];
      if (item.kind == SYMBOL) begin
        // The rotator's rule: tracked symbol G waits for the update of G - 2
        if (tracked > done + 1) break;
        if (wait_until < 0) wait_until = period + item.delay;
        if (period < wait_until) break;
        schedule_symbol(item);
      end else begin
        if (!queues_empty()) break;
        if (wait_until < 0) wait_until = last_record_period + 1 + item.delay;
        if (period < wait_until) break;
        reset_left = item.reset_len;
      end
      wait_until = -1;
      next_item++;
    end
  endtask

  task automatic drive();
    tap = '0;
    for (int p = 0; p < N_ANT; p++) begin
      if ((pair_q[p].size() != 0) && (pair_q[p][0].due == period)) begin
        timed_t next;
        next   = pair_q[p].pop_front();
        tap[p] = next.record;
      end
      if ((pair_q[p].size() != 0) && (pair_q[p][0].due <= period))
        check(1'b0, "record left behind");
    end
  endtask

  task automatic start_reset();
    rst_n = 1'b0;
    pending.delete();
    for (int e = 0; e < 2; e++) expect_table[e] = pilot_entry_zero(N_ANT);
    tracked = 0;
    done = 0;
    next_admit = period + reset_left + 1;
    last_count_period = -1000000;
  endtask

  // Outputs of the clock that has just begun
  task automatic monitor();
    int requested;

    // Update count and the entry it publishes
    if (updates != seen_updates) begin
      check(updates == seen_updates + 1'b1, $sformatf(
            "update count jumped from %0d to %0d", seen_updates, updates));
      if (pending.size() == 0) begin
        check(1'b0, "update counted with none requested");
      end else begin
        pending_t front;
        int due;
        front = pending.pop_front();
        due   = front.last_period + START_LAT;
        if (last_count_period > due) begin
          due = last_count_period;
          queued_updates++;
        end
        due += RUN_LAT;
        check(period == due, $sformatf(
              "update of G=%0d counted in period %0d, expected %0d", front.count, period, due));
        check(front.writes_seen == front.item.write_stream.size(), $sformatf(
              "update of G=%0d wrote %0d of %0d phases",
              front.count,
              front.writes_seen,
              front.item.write_stream.size()
              ));
        expect_table[front.count%2] = front.item.entry;
        check(table_out[front.count%2] == front.item.entry, $sformatf(
              "entry %0d after the update of G=%0d: %h, expected %h",
              front.count % 2,
              front.count,
              table_out[front.count%2],
              front.item.entry
              ));
        updates_checked++;
        done++;
        last_count_period = period;
      end
      seen_updates = updates;
    end

    // An entry holds still unless its update may be writing it
    for (int e = 0; e < 2; e++) begin
      bit writing = 1'b0;
      foreach (pending[i]) begin
        if ((pending[i].count % 2 == e) && (pending[i].last_period < period)) writing = 1'b1;
      end
      if (!writing && (table_out[e] != expect_table[e])) begin
        check(1'b0, $sformatf("entry %0d changed: %h, expected %h", e, table_out[e], expect_table[e]
              ));
      end
    end

    // PILOT_PHASE writes of the oldest update, in stream order
    if (phase_wr.we) begin
      if (pending.size() == 0) begin
        check(1'b0, "phase write with no update running");
      end else begin
        int w;
        w = pending[0].writes_seen;
        if (w >= pending[0].item.write_stream.size()) begin
          check(1'b0, $sformatf("extra phase write of stream %0d", phase_wr.stream));
        end else begin
          check(
              (int'(phase_wr.stream) == pending[0].item.write_stream[w])
                && (int'(phase_wr.theta) == pending[0].item.write_theta[w]),
              $sformatf(
              "G=%0d phase write %0d: stream %0d theta %0d, expected stream %0d theta %0d",
              pending[0].count,
              w,
              phase_wr.stream,
              phase_wr.theta,
              pending[0].item.write_stream[w],
              pending[0].item.write_theta[w]
              ));
          writes_checked++;
        end
        pending[0].writes_seen++;
      end
    end

    // Busy from the clock after a last record until its update is counted
    requested = done;
    foreach (pending[i]) begin
      if (pending[i].last_period < period) requested++;
    end
    check(busy == (requested > done), $sformatf(
          "busy %0b with %0d requested and %0d done", busy, requested, done));
  endtask

  task automatic check_reset_state();
    check(updates == '0, "update count after reset");
    check(!busy, "busy after reset");
    check(!phase_wr.we, "phase write after reset");
    for (int e = 0; e < 2; e++) begin
      check(table_out[e] == pilot_entry_zero(N_ANT), $sformatf(
            "entry %0d after reset: %h", e, table_out[e]));
    end
  endtask

  initial begin
    string vecdir;
    tap = '0;
    for (int e = 0; e < 2; e++) expect_table[e] = pilot_entry_zero(N_ANT);
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    check(load_items($sformatf("%s/pilot_items_%0d.txt", vecdir, N_ANT)), $sformatf(
          "vectors in %s", vecdir));

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    check_reset_state();

    while (((next_item < items.size()) || (pending.size() != 0) || !queues_empty() || (reset_left != 0))
           && (period < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      #1;
      period++;
      if (reset_left != 0) begin
        reset_left--;
        seen_updates = '0;
        check_reset_state();
        if (reset_left == 0) rst_n = 1'b1;
        tap = '0;
        continue;
      end
      monitor();
      plan();
      if (reset_left != 0) begin
        start_reset();
        tap = '0;
        continue;
      end
      drive();
    end
    if (period >= WATCHDOG_CYCLES)
      $fatal(1, "watchdog: bench still running after %0d cycles", period);

    check(updates_checked > 0, "no update checked");
    $display("%0d updates, %0d of them queued, %0d phase writes checked over %0d clocks",
             updates_checked, queued_updates, writes_checked, period);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
