// Bus monitor of the build J testbench, included into tb_top_j

int unsigned monitor_failures = 0;
int unsigned monitor_reported = 0;

function automatic void bus_fail(string what);
  monitor_failures++;
  monitor_reported++;
  if (monitor_reported <= 40) $error("bus rule, clock %0d: %s", cycle, what);
endfunction

typedef struct {
  bit status;
  int job;
  int first;
  int beats;
  int sent;
} w_burst_t;

typedef struct {
  bit status;
  int job;
} b_entry_t;

w_burst_t w_queue [$];
b_entry_t aw_queue[$];
b_entry_t b_queue [$];

// Walk pointers of the readers and the LLR writer: job and beat
localparam int WALK_H = 0;
localparam int WALK_Y = 1;
localparam int WALK_LLR = 2;
localparam int WALK_PRIOR = 3;
localparam int WALK_LIST = 4;

int     walk_job                [5] = '{0, 0, 0, 0, 0};
int     walk_beat               [5] = '{0, 0, 0, 0, 0};
int     status_job = 0;
int     fetch_job = 0;

// Traffic
bit     ar_waiting = 1'b0;
bit     aw_waiting = 1'b0;
bit     rst_n_prev = 1'b0;
int     reads_out = 0;
int     writes_out = 0;
int     w_owed = 0;
bit     status_b_owed = 1'b0;
int     fetched_live = 0;
int     fetched_live_max = 0;
bit     no_issue = 1'b0;
bit     no_fetch = 1'b0;
bit     bus_busy = 1'b0;
longint drained_cycle = -1;
int     error_responses = 0;
int     status_writes = 0;
int     ar_count = 0;
int     aw_count = 0;

// Read return order across IDs
localparam int READ_IDS = 1 << AXI_ID_W;
longint read_serial = 0;
longint read_issued[READ_IDS][$];
bit     read_open[READ_IDS];
int     reads_overtaking = 0;
int     beats_interleaved = 0;

// Rate figures
longint records_written = 0;
longint first_ar_cycle = -1;
longint first_record_cycle = -1;
longint last_record_cycle = -1;

// Soft reset coverage: a write burst cut by the request, reads in flight
bit     w_mid_burst = 1'b0;

// Prior and pilot list bursts cut short by a 4 KB boundary
int     prior_page_splits = 0;
int     list_page_splits = 0;

function automatic bit walks_data(int n);
  return (jobs[n].kind & KIND_DATA) != 0 && jobs[n].state != JOB_CANCELLED &&
      jobs[n].state != JOB_RETIRED;
endfunction

// A walk passes jobs without data, the prior walk also jobs without priors and
// the list walk jobs without a pilot list
function automatic bit walk_passes(int walk, int n);
  if (jobs[n].state == JOB_WAITING) return 1'b0;
  return !walks_data(n) || (walk == WALK_PRIOR && jobs[n].prior_beats == 0) ||
      (walk == WALK_LIST && jobs[n].list_beats == 0);
endfunction

// Next job whose buffers a walk may visit, from its pointer on
function automatic int data_pointer(int walk);
  while (walk_job[walk] < jobs.size() && walk_passes(walk, walk_job[walk])) begin
    walk_job[walk]++;
    walk_beat[walk] = 0;
  end
  return walk_job[walk];
endfunction

function automatic tb_addr_t walk_base(int walk, int n);
  case (walk)
    WALK_H: return jobs[n].h_addr;
    WALK_Y: return jobs[n].y_addr;
    WALK_LIST: return jobs[n].list_addr;
    default: return jobs[n].prior_addr;
  endcase
endfunction

function automatic int walk_total(int walk, int n);
  case (walk)
    WALK_H: return jobs[n].h_beats;
    WALK_Y: return jobs[n].y_beats;
    WALK_LIST: return jobs[n].list_beats;
    default: return jobs[n].prior_beats;
  endcase
endfunction

function automatic void check_read(string reader, int walk, tb_addr_t addr, int beats);
  int n;
  int want;
  tb_addr_t base;
  int total;
  int beat;

  n = data_pointer(walk);
  beat = walk_beat[walk];
  if (n >= jobs.size() || jobs[n].state != JOB_POSTED) begin
    bus_fail($sformatf(
             "%s read of %0d beats at 0x%010h with no posted job to read", reader, beats, addr));
    return;
  end
  base  = walk_base(walk, n);
  total = walk_total(walk, n);
  want  = burst_beats(base + tb_addr_t'(BEAT_BYTES * beat), total - beat);
  if (walk == WALK_PRIOR && want < 16 && want < total - beat) prior_page_splits++;
  if (walk == WALK_LIST && want < 16 && want < total - beat) list_page_splits++;
  if (!jobs[n].fetched) bus_fail($sformatf("%s read of job %0d before its descriptor", reader, n));
  if (addr !== base + tb_addr_t'(BEAT_BYTES * beat) || beats != want) begin
    bus_fail($sformatf(
             "%s read of job %0d: %0d beats at 0x%010h, expected %0d beats at 0x%010h (beat %0d of %0d)",
             reader,
             n,
             beats,
             addr,
             want,
             base + tb_addr_t'(BEAT_BYTES * beat),
             beat,
             total
             ));
  end
  beat += beats;
  case (walk)
    WALK_H: jobs[n].h_read += beats;
    WALK_Y: jobs[n].y_read += beats;
    WALK_LIST: jobs[n].list_read += beats;
    default: jobs[n].prior_read += beats;
  endcase
  walk_beat[walk] = beat;
  if (beat >= total) begin
    walk_job[walk]  = n + 1;
    walk_beat[walk] = 0;
  end
endfunction

function automatic void check_descriptor_read(tb_addr_t addr, int beats);
  int slot;
  int n;
  if (addr < ring_base || addr >= slot_addr(
          ring_slots
      ) || (addr - ring_base) % BEAT_BYTES != 0) begin
    bus_fail($sformatf("descriptor read at 0x%010h outside the ring's slots", addr));
    return;
  end
  if (beats != 1) bus_fail($sformatf("descriptor read of %0d beats", beats));
  if (no_fetch) bus_fail($sformatf("descriptor read at 0x%010h while ENABLE is clear", addr));
  slot = int'((addr - ring_base) / BEAT_BYTES);
  n = fetch_job;
  while (n < jobs.size() && (jobs[n].state == JOB_CANCELLED || jobs[n].fetched)) n++;
  fetch_job = n;
  if (n >= jobs.size() || jobs[n].state != JOB_POSTED) begin
    bus_fail($sformatf("descriptor read of slot %0d, which holds no posted job", slot));
    return;
  end
  if (jobs[n].slot != slot) begin
    bus_fail($sformatf(
             "descriptor read of slot %0d, expected slot %0d of job %0d", slot, jobs[n].slot, n));
    return;
  end
  jobs[n].fetched = 1'b1;
  jobs[n].fetch_cycle = cycle;
  fetched_live++;
  if (fetched_live > fetched_live_max) fetched_live_max = fetched_live;
  if (fetched_live > JOB_SLOTS)
    bus_fail($sformatf("%0d jobs fetched and not retired, at most %0d", fetched_live, JOB_SLOTS));
endfunction

// A new write address: the status of the oldest job or the next LLR burst
function automatic void write_address(tb_addr_t addr, int beats);
  w_burst_t burst;
  int n;
  int want;
  int total;
  int llr_beat;

  burst = '{default: 0};
  burst.beats = beats;
  if (addr >= ring_base && addr < slot_addr(ring_slots)) begin
    n = status_job;
    while (n < jobs.size() && (jobs[n].state == JOB_CANCELLED || jobs[n].status_issued)) n++;
    status_job = n;
    burst.status = 1'b1;
    burst.job = n;
    if (n >= jobs.size() || jobs[n].state != JOB_POSTED) begin
      bus_fail($sformatf("status write at 0x%010h with no job waiting to retire", addr));
      burst.job = -1;
    end else begin
      if (addr !== slot_addr(jobs[n].slot) || beats != 1)
        bus_fail($sformatf(
                 "status write of %0d beats at 0x%010h, expected job %0d at 0x%010h",
                 beats,
                 addr,
                 n,
                 slot_addr(
                     jobs[n].slot
                 )
                 ));
      if (jobs[n].llr_bursts_done != jobs[n].llr_bursts_expected)
        bus_fail($sformatf(
                 "status write of job %0d after %0d of its %0d LLR responses",
                 n,
                 jobs[n].llr_bursts_done,
                 jobs[n].llr_bursts_expected
                 ));
      if (status_b_owed)
        bus_fail($sformatf("status write of job %0d before the previous status response", n));
      if ((jobs[n].kind & KIND_DATA) && jobs[n].h_read != jobs[n].h_beats)
        bus_fail(
            $sformatf(
            "status write of job %0d after %0d of %0d H beats", n, jobs[n].h_read, jobs[n].h_beats
            ));
      if ((jobs[n].kind & KIND_DATA) && jobs[n].y_read != jobs[n].y_beats)
        bus_fail(
            $sformatf(
            "status write of job %0d after %0d of %0d y beats", n, jobs[n].y_read, jobs[n].y_beats
            ));
      if ((jobs[n].kind & KIND_DATA) && jobs[n].list_read != jobs[n].list_beats)
        bus_fail($sformatf(
                 "status write of job %0d after %0d of %0d pilot list beats",
                 n,
                 jobs[n].list_read,
                 jobs[n].list_beats
                 ));
      if ((jobs[n].kind & KIND_DATA) && jobs[n].prior_read != jobs[n].prior_beats)
        bus_fail($sformatf(
                 "status write of job %0d after %0d of %0d prior beats",
                 n,
                 jobs[n].prior_read,
                 jobs[n].prior_beats
                 ));
      jobs[n].status_issued = 1'b1;
    end
    status_b_owed = 1'b1;
  end else begin
    n = data_pointer(WALK_LLR);
    llr_beat = walk_beat[WALK_LLR];
    burst.job = n;
    burst.first = llr_beat;
    if (n >= jobs.size() || jobs[n].state != JOB_POSTED) begin
      bus_fail($sformatf("LLR write of %0d beats at 0x%010h with no job to write", beats, addr));
      burst.job = -1;
    end else begin
      total = (jobs[n].records + 1) / 2;
      want  = burst_beats(jobs[n].llr_addr + tb_addr_t'(BEAT_BYTES * llr_beat), total - llr_beat);
      if (addr !== jobs[n].llr_addr + tb_addr_t'(BEAT_BYTES * llr_beat) || beats != want)
        bus_fail($sformatf(
                 "LLR write of job %0d: %0d beats at 0x%010h, expected %0d beats at 0x%010h",
                 n,
                 beats,
                 addr,
                 want,
                 jobs[n].llr_addr + tb_addr_t'(BEAT_BYTES * llr_beat)
                 ));
      llr_beat += beats;
      jobs[n].llr_bursts++;
      walk_beat[WALK_LLR] = llr_beat;
      if (llr_beat >= total) begin
        walk_job[WALK_LLR]  = n + 1;
        walk_beat[WALK_LLR] = 0;
      end
    end
  end
  w_queue.push_back(burst);
  aw_queue.push_back('{status: burst.status, job: burst.job});
  w_owed += beats;
endfunction

function automatic void write_beat();
  int n;
  int beat;
  int r;
  logic [AXI_STRB_W-1:0] want_strb;
  logic [63:0] status;

  if (w_queue.size() == 0) begin
    bus_fail("W beat with no write address presented");
    return;
  end
  n = w_queue[0].job;
  beat = w_queue[0].first + w_queue[0].sent;
  if (w_queue[0].status) begin
    if (wstrb !== STATUS_STRB) bus_fail($sformatf("status write strobes 0x%016h", wstrb));
    if (n >= 0) begin
      status = wdata[8*DESC_STATUS+:64];
      if (status !== jobs[n].status)
        bus_fail($sformatf(
                 "job %0d: status 0x%016h written, expected 0x%016h", n, status, jobs[n].status));
    end
  end else if (n >= 0) begin
    r = 2 * beat;
    want_strb = (r + 1 < jobs[n].records) ? '1 : HALF_STRB;
    if (wstrb !== want_strb)
      bus_fail($sformatf(
               "job %0d LLR beat %0d: strobes 0x%016h, expected 0x%016h", n, beat, wstrb, want_strb
               ));
    for (int half = 0; half < 2 && r + half < jobs[n].records; half++) begin
      if (wdata[256*half+:256] !== records[jobs[n].first_record+r+half].data) begin
        failed++;
        if (jobs[n].records_seen < 4 || failed < 20)
          $error(
              "job %0d record %0d (tone %0d, symbol %0d): written %064h, expected %064h",
              n,
              r + half,
              (r + half) % jobs[n].tones,
              (r + half) / jobs[n].tones,
              wdata[256*half+:256],
              records[jobs[n].first_record+r+half].data
          );
      end else begin
        passed++;
      end
      jobs[n].records_seen++;
      records_written++;
    end
    if (first_record_cycle < 0) first_record_cycle = cycle;
    last_record_cycle = cycle;
    jobs[n].llr_sent++;
  end
  w_queue[0].sent++;
  w_owed--;
  if (w_queue[0].sent == w_queue[0].beats) void'(w_queue.pop_front());
endfunction

function automatic void write_response();
  b_entry_t entry;
  if (b_queue.size() == 0) begin
    bus_fail("write response with no write outstanding");
    return;
  end
  if (bid !== AXI_ID_WRITE) bus_fail($sformatf("write response with ID %0d", bid));
  entry = b_queue.pop_front();
  writes_out--;
  if (entry.job < 0) return;
  if (entry.status) begin
    jobs[entry.job].status_b_cycle = cycle;
    status_b_owed = 1'b0;
    status_writes++;
    fetched_live--;
  end else begin
    jobs[entry.job].llr_bursts_done++;
  end
endfunction

// Jobs cut off by a reset leave the walks
function automatic void monitor_cancel();
  foreach (jobs[n]) begin
    if (jobs[n].state == JOB_POSTED) begin
      jobs[n].state = JOB_CANCELLED;
      if (jobs[n].fetched) fetched_live--;
    end
  end
endfunction

function automatic void monitor_reset();
  w_queue.delete();
  aw_queue.delete();
  b_queue.delete();
  reads_out     = 0;
  writes_out    = 0;
  w_owed        = 0;
  status_b_owed = 1'b0;
  ar_waiting    = 1'b0;
  aw_waiting    = 1'b0;
  bus_busy      = 1'b0;
  foreach (read_issued[id]) read_issued[id].delete();
  read_open = '{default: 1'b0};
endfunction

// A burst overtakes when its first beat comes before that of an older burst
// of another ID, and a beat interleaves when another ID's burst is open
function automatic void read_order(int id, bit last);
  if (read_issued[id].size() == 0) return;
  if (!read_open[id]) begin
    for (int other = 0; other < READ_IDS; other++) begin
      if (other != id && !read_open[other] && read_issued[other].size() != 0 &&
          read_issued[other][0] < read_issued[id][0]) begin
        reads_overtaking++;
        break;
      end
    end
  end
  for (int other = 0; other < READ_IDS; other++) begin
    if (other != id && read_open[other]) begin
      beats_interleaved++;
      break;
    end
  end
  read_open[id] = !last;
  if (last) void'(read_issued[id].pop_front());
endfunction

always @(posedge clk) begin : bus_monitor
  bit ar_new;
  bit aw_new;
  bit busy_now;

  if (!rst_n) begin
    monitor_reset();
  end else begin
    // Ready outputs stay high out of reset
    if (rst_n_prev && (rready !== 1'b1 || bready !== 1'b1))
      bus_fail($sformatf("RREADY %b, BREADY %b out of reset", rready, bready));

    ar_new = arvalid === 1'b1 && !ar_waiting;
    aw_new = awvalid === 1'b1 && !aw_waiting;

    if ((ar_new || aw_new) && no_issue)
      bus_fail($sformatf(
               "%s address 0x%010h issued while no address may be issued",
               ar_new ? "read" : "write",
               ar_new ? araddr : awaddr
               ));

    if (trace && ar_new)
      $display("trace %0d: AR id %0d 0x%010h %0d beats", cycle, arid, araddr, arlen + 1);
    if (trace && aw_new) $display("trace %0d: AW 0x%010h %0d beats", cycle, awaddr, awlen + 1);
    if (trace && bvalid && bready === 1'b1) $display("trace %0d: B %0d", cycle, bresp);

    if (ar_new) begin
      ar_count++;
      if (first_ar_cycle < 0) first_ar_cycle = cycle;
      case (arid)
        AXI_ID_DESC: check_descriptor_read(araddr, int'(arlen) + 1);
        AXI_ID_H: check_read("H", WALK_H, araddr, int'(arlen) + 1);
        AXI_ID_Y: check_read("y", WALK_Y, araddr, int'(arlen) + 1);
        AXI_ID_PRIOR: check_read("prior", WALK_PRIOR, araddr, int'(arlen) + 1);
        LIST_READ_ID: check_read("pilot list", WALK_LIST, araddr, int'(arlen) + 1);
        default: bus_fail($sformatf("read ID %0d", arid));
      endcase
    end
    if (aw_new) begin
      aw_count++;
      if (awid !== AXI_ID_WRITE) bus_fail($sformatf("write ID %0d", awid));
      write_address(awaddr, int'(awlen) + 1);
    end

    // W valid from the clock of the address until the burst's last beat
    if (w_owed > 0 && wvalid !== 1'b1)
      bus_fail($sformatf("WVALID low with %0d beats owed to issued addresses", w_owed));
    if (w_owed == 0 && wvalid === 1'b1) bus_fail("WVALID high with no write address issued");
    w_mid_burst = w_queue.size() > 0 && w_queue[0].sent > 0 && !w_queue[0].status;

    // Handshakes
    if (arvalid === 1'b1 && arready) begin
      reads_out++;
      read_issued[arid].push_back(read_serial++);
    end
    if (rvalid && rready === 1'b1) begin
      if (rresp != AXI_RESP_OKAY) error_responses++;
      if (rlast) reads_out--;
      read_order(int'(rid), rlast);
    end
    if (awvalid === 1'b1 && awready) begin
      writes_out++;
      if (aw_queue.size() != 0) b_queue.push_back(aw_queue.pop_front());
    end
    if (wvalid === 1'b1 && wready) write_beat();
    if (bvalid && bready === 1'b1) begin
      if (bresp != AXI_RESP_OKAY) error_responses++;
      write_response();
    end

    ar_waiting = arvalid === 1'b1 && !arready;
    aw_waiting = awvalid === 1'b1 && !awready;

    // The clock on which the last response and the last W beat are in
    busy_now   = reads_out != 0 || writes_out != 0 || w_owed != 0 || ar_waiting || aw_waiting;
    if (bus_busy && !busy_now) drained_cycle = cycle;
    bus_busy = busy_now;
  end
  rst_n_prev = rst_n;
end

// Watchdog: no handshake on any channel for hang_limit clocks
longint last_progress = 0;

always @(posedge clk) begin : watchdog
  if ((arvalid && arready) || (rvalid && rready) || (awvalid && awready) || (wvalid && wready) ||
      (bvalid && bready) || !rst_n)
    last_progress = cycle;
  if (cycle > max_cycles || cycle > last_progress + hang_limit) begin
    failed++;
    $display(
        "watchdog: clock %0d, last handshake at %0d, %0d reads and %0d writes in flight, %0d W beats owed",
        cycle, last_progress, reads_out, writes_out, w_owed);
    foreach (jobs[n]) begin
      if (jobs[n].state == JOB_POSTED)
        $display(
            "watchdog: job %0d in slot %0d: fetched %0d, H %0d/%0d, y %0d/%0d, priors %0d/%0d, list %0d/%0d, records %0d/%0d, LLR bursts %0d/%0d",
            n,
            jobs[n].slot,
            jobs[n].fetched,
            jobs[n].h_read,
            jobs[n].h_beats,
            jobs[n].y_read,
            jobs[n].y_beats,
            jobs[n].prior_read,
            jobs[n].prior_beats,
            jobs[n].list_read,
            jobs[n].list_beats,
            jobs[n].records_seen,
            jobs[n].records,
            jobs[n].llr_bursts_done,
            jobs[n].llr_bursts_expected
        );
    end
    $display("RESULT: %0d passed, %0d failed", passed, failed + monitor_failures + u_mem.errors);
    $fatal(1, "watchdog expired");
  end
end
