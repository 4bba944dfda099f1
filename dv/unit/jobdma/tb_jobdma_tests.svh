// Tests of tb_jobdma, one task each, chosen with +test=NAME[,NAME]

int unsigned mem_errors_mark = 0;
int errors_mark = 0;
int bus_mark = 0;
int empty_mark = 0;
int soft_mark = 0;

task automatic soft_reset();
  wr_expect(A_CTRL, 32'h1, 1'b0, "CTRL.SOFT_RESET");
endtask

// Returns in the first clock after the soft reset
task automatic wait_soft_end();
  while (soft_req) @(negedge clk);
endtask

task automatic finish_test();
  $display(
      "%0d: %s done: %0d jobs, peak %0d reads and %0d writes outstanding, %0d error responses, %0d bus-error and %0d ring-empty events, %0d soft resets",
      cycle, test_name, jobs.size(), u_mem.reads_outstanding_max, u_mem.writes_outstanding_max,
      error_handshakes - errors_mark, bus_err_events - bus_mark, ring_empty_events - empty_mark,
      soft_resets - soft_mark);
  soft_mark = soft_resets;
  errors_mark = error_handshakes;
  bus_mark = bus_err_events;
  empty_mark = ring_empty_events;
  u_mem.reads_outstanding_max = 0;
  u_mem.writes_outstanding_max = 0;
  check(u_mem.errors == mem_errors_mark, $sformatf(
        "memory model found %0d protocol errors", u_mem.errors - mem_errors_mark));
  mem_errors_mark = u_mem.errors;
  end_test();
endtask

// Forgets every job, as a block reset does
function automatic void forget_jobs();
  live.delete();
  slot_job.delete();
  push_q.delete();
  hread_q.delete();
  yread_q.delete();
  llrwr_q.delete();
  pread_q.delete();
  lread_q.delete();
  hread_off = 0;
  yread_off = 0;
  llrwr_off = 0;
  pread_off = 0;
  lread_off = 0;
  ring_base = '0;
  ring_n = 1;
  head_reg = 0;
  tail_model = 0;
  fetch_model = 0;
  enable_model = 1'b0;
  refresh_regions();
endfunction

function automatic settings_t sized(input int tones, input int symbols);
  return legal_settings(1 + $urandom % N_ANT, $urandom % KCODES, tones, symbols);
endfunction

// One per-tone K setting of a job: T16 (0), T4 (1) or SHARE16 (2)
function automatic settings_t with_ksel(input settings_t s, input int field, input int value);
  unique case (field)
    0: s.qam[22:16] = 7'(value);
    1: s.qam[30:24] = 7'(value);
    default: s.rank[22:16] = 7'(value);
  endcase
  return s;
endfunction

// One illegal job of a chosen kind
function automatic settings_t illegal_settings(input int kind);
  settings_t s = sized(1 + $urandom % 8, 1 + $urandom % 4);
  case (kind)
    0: s.mode[2:0] = 3'd0;
    1: s.mode[2:0] = 3'(N_ANT + 1 + $urandom % (7 - N_ANT));
    2: begin
      // AUTO with one setting above 64
      s.mode[5:4] = 2'd3;
      s = with_ksel(s, $urandom_range(0, 2), $urandom_range(65, 127));
    end
    3: s.mode[22:16] = 7'd0;
    4: s.h_bad = 64'h20;
    5: s.y_bad = 64'h1 << (AXI_ADDR_W + $urandom % (64 - AXI_ADDR_W));
    6: s.llr_bad = 64'(1 + $urandom % 63);
    7: begin
      // A fixed K above the build's, or AUTO with every setting above 64 in a
      // build that has every fixed K
      if (KCODES < 3) begin
        s.mode[5:4] = 2'(KCODES);
      end else begin
        s.mode[5:4] = 2'd3;
        for (int f = 0; f < 3; f++) s = with_ksel(s, f, $urandom_range(65, 127));
      end
    end
    9: begin
      s.mode[9] = 1'b1;
      if ($urandom % 2 == 0) s.prior_bad = 64'(1 + $urandom % 63);
      else s.prior_bad = 64'h1 << (AXI_ADDR_W + $urandom % (64 - AXI_ADDR_W));
    end
    default: begin
      if (QAM_MAX < 3) s.qam[4*(s.mode[2:0]-1)+:2] = 2'(QAM_MAX + 1);
      else s.mode[2:0] = 3'd0;
    end
  endcase
  return s;
endfunction

task automatic rd_reset_values(input string what);
  rd_expect(A_BASE_LO, 32'h0, what);
  rd_expect(A_BASE_HI, 32'h0, what);
  rd_expect(A_SIZE, 32'h0, what);
  rd_expect(A_HEAD, 32'h0, what);
  rd_expect(A_TAIL, 32'h0, what);
  rd_expect(A_RING_CTRL, 32'h0, what);
  rd_expect(A_FETCH, 32'h0, what);
  rd_expect(A_JOB_STATUS, 32'h0, what);
endtask

// Register map, refusals and the soft reset's register effects
task automatic test_regs();
  logic [31:0] data;
  logic        err;
  int          id;
  int          id2;
  logic [11:0] addr;
  logic [11:0] unaligned[5] = '{12'h081, 12'h082, 12'h083, 12'h08D, 12'h09F};
  logic [11:0] outside  [6] = '{12'h000, 12'h004, 12'h00C, 12'h07C, 12'h0C0, 12'h100};

  begin_test("regs");
  rd_expect(A_RING_CTRL, 32'h0, "first access after reset");
  rd_reset_values("reset value");

  // Writable fields
  wr_expect(A_BASE_LO, 32'hFFFF_FFFF, 1'b0, "RING_BASE_LO ones");
  rd_expect(A_BASE_LO, 32'hFFFF_FFC0, "RING_BASE_LO bits 5:0 read zero");
  wr_expect(A_BASE_HI, 32'hFFFF_FFFF, 1'b0, "RING_BASE_HI ones");
  rd_expect(A_BASE_HI, 32'h0000_00FF, "RING_BASE_HI");
  wr_expect(A_SIZE, 32'hFFFF_FFFF, 1'b0, "RING_SIZE ones");
  rd_expect(A_SIZE, 32'h0000_0FFF, "RING_SIZE");
  wr_expect(A_HEAD, 32'h0000_0FFF, 1'b0, "RING_HEAD at RING_SIZE");
  rd_expect(A_HEAD, 32'h0000_0FFF, "RING_HEAD");
  wr_expect(A_HEAD, 32'h0, 1'b0, "RING_HEAD back");
  wr_expect(A_RING_CTRL, 32'hFFFF_FFFF, 1'b0, "RING_CTRL ones");
  rd_expect(A_RING_CTRL, 32'h1, "RING_CTRL holds ENABLE only");
  wr_expect(A_RING_CTRL, 32'h0, 1'b0, "RING_CTRL off");

  // Read-only registers ignore writes
  wr_expect(A_TAIL, 32'h5, 1'b0, "RING_TAIL write");
  wr_expect(A_FETCH, 32'h5, 1'b0, "RING_FETCH write");
  wr_expect(A_JOB_STATUS, 32'h105, 1'b0, "JOB_STATUS write");
  rd_expect(A_TAIL, 32'h0, "RING_TAIL ignores writes");
  rd_expect(A_FETCH, 32'h0, "RING_FETCH ignores writes");
  rd_expect(A_JOB_STATUS, 32'h0, "JOB_STATUS ignores writes");

  // Unlisted and unaligned ring addresses are refused
  for (int a = 'h0A0; a <= 'h0BC; a += 4) begin
    addr = 12'(a);
    apb(1'b0, addr, '0, data, err);
    check(err === 1'b1, $sformatf("read of unlisted 0x%03h not refused", addr));
    apb(1'b1, addr, 32'hFFFF_FFFF, data, err);
    check(err === 1'b1, $sformatf("write of unlisted 0x%03h not refused", addr));
  end
  foreach (unaligned[i]) begin
    apb(1'b0, unaligned[i], '0, data, err);
    check(err === 1'b1, $sformatf("read of unaligned 0x%03h not refused", unaligned[i]));
    apb(1'b1, unaligned[i], 32'h0000_0123, data, err);
    check(err === 1'b1, $sformatf("write of unaligned 0x%03h not refused", unaligned[i]));
  end
  rd_expect(A_HEAD, 32'h0, "unaligned write left RING_HEAD alone");
  rd_expect(A_SIZE, 32'h0000_0FFF, "unaligned write left RING_SIZE alone");

  // Outside the ring range the block stays silent
  foreach (outside[i]) begin
    apb(1'b0, outside[i], '0, data, err);
    check(err === 1'b0, $sformatf("read of 0x%03h outside the ring range flagged", outside[i]));
  end
  apb(1'b1, 12'h0C0, 32'hFFFF_FFFF, data, err);
  check(err === 1'b0, "write of 0x0C0 outside the ring range flagged");

  // RING_HEAD above RING_SIZE
  setup_ring(heap_base + addr_t'(PAGE_BYTES * 64), 4);
  wr_expect(A_HEAD, 32'h4, 1'b1, "RING_HEAD above RING_SIZE");
  rd_expect(A_HEAD, 32'h0, "refused RING_HEAD write has no effect");
  wr_expect(A_HEAD, 32'h3, 1'b0, "RING_HEAD at RING_SIZE");
  rd_expect(A_HEAD, 32'h3, "RING_HEAD");
  wr_expect(A_HEAD, 32'h0, 1'b0, "RING_HEAD back");

  // Base and size refused while enabled
  set_enable(1'b1);
  wr_expect(A_BASE_LO, 32'h0000_1000, 1'b1, "RING_BASE_LO while enabled");
  wr_expect(A_BASE_HI, 32'h0000_0007, 1'b1, "RING_BASE_HI while enabled");
  wr_expect(A_SIZE, 32'h0000_0007, 1'b1, "RING_SIZE while enabled");
  rd_expect(A_BASE_LO, ring_base[31:0], "RING_BASE_LO kept");
  rd_expect(A_BASE_HI, 32'(ring_base[AXI_ADDR_W-1:32]), "RING_BASE_HI kept");
  rd_expect(A_SIZE, 32'(ring_n - 1), "RING_SIZE kept");

  // Base and size refused while busy with the ring disabled; fetched jobs
  // still retire and an unfetched one waits for ENABLE
  u_mem.extra_latency = 0;
  id = post(sized(64, 8), 0);
  set_head(1);
  while (!jobs[id].fetched) @(negedge clk);
  set_enable(1'b0);
  id2 = post(sized(4, 2), 1);
  set_head(2);
  rd_expect(A_JOB_STATUS, 32'h0000_0101, "JOB_STATUS with one job fetched");
  wr_expect(A_SIZE, 32'h0000_0007, 1'b1, "RING_SIZE while busy");
  wr_expect(A_BASE_LO, 32'h0000_2000, 1'b1, "RING_BASE_LO while busy");
  wait_for(1, "fetched job with the ring disabled");
  clocks(600);
  check(!jobs[id2].fetched, "job fetched while the ring was disabled");
  rd_expect(A_JOB_STATUS, 32'h0, "JOB_STATUS with nothing fetched");
  rd_expect(A_TAIL, 32'h1, "RING_TAIL after one job");
  set_enable(1'b1);
  wait_for(2, "job posted while disabled");
  check_rest("regs, disabled ring");

  // Soft reset: ENABLE cleared and refused, RING_HEAD taken by RING_TAIL
  soft_reset();
  wr_expect(A_RING_CTRL, 32'h1, 1'b1, "ENABLE during soft reset");
  wr_expect(A_HEAD, 32'h3, 1'b0, "RING_HEAD during soft reset");
  check(soft_req, "soft reset over before the RING_HEAD write");
  wait_soft_end();
  rd_expect(A_TAIL, 32'h3, "RING_TAIL takes RING_HEAD at the end of the soft reset");
  rd_expect(A_FETCH, 32'h3, "RING_FETCH takes RING_HEAD at the end of the soft reset");
  rd_expect(A_RING_CTRL, 32'h0, "ENABLE stays off after the soft reset");
  wr_expect(A_SIZE, 32'h0000_0007, 1'b0, "RING_SIZE when idle and disabled");
  rd_expect(A_SIZE, 32'h0000_0007, "RING_SIZE");
  finish_test();
endtask

// Every stream count, constellation and K, sizes changing job to job
task automatic test_streams();
  settings_t list   [ $];
  settings_t first  [ $];
  int        ids    [ $];
  int        tones  [12] = '{1, 3, 16, 17, 64, 5, 100, 2, 33, 7, 12, 40};
  int        symbols[12] = '{1, 5, 4, 3, 2, 33, 1, 64, 3, 9, 1, 2};
  settings_t s;
  int        n;

  begin_test("streams");
  setup_ring(addr_t'(40'hA5_0000_0000) + addr_t'(PAGE_BYTES * ($urandom % 16)), 16);
  n = 0;
  for (int streams = 1; streams <= N_ANT; streams++) begin
    for (int k = 0; k < 3; k++) begin
      s = legal_settings(streams, k % KCODES, tones[n], symbols[n]);
      s.qam = '0;
      for (int j = 0; j < ANT_MAX; j++) s.qam |= 32'((j + streams + k) % (QAM_MAX + 1)) << (4 * j);
      if (n < 6) first.push_back(s);
      else list.push_back(s);
      n++;
    end
  end
  post_jobs(first, ids);
  set_enable(1'b1);
  clocks(300);
  post_jobs(list, ids);
  wait_for(n, "streams");

  // Largest tone count, and a symbol count past 1,024
  list.delete();
  list.push_back(legal_settings(N_ANT, KCODES - 1, TONES_MAX, 2));
  list.push_back(legal_settings(1, 0, 1, 4096));
  post_jobs(list, ids);
  wait_for(n + 2, "streams, large jobs");
  check_rest("streams");
  finish_test();
endtask

// A ring of four slots used many times over
task automatic test_wrap();
  settings_t list         [$];
  int        ids          [$];
  int        posted = 0;
  int        free;
  int        batch;
  int        empty_before;

  begin_test("wrap");
  setup_ring(addr_t'(40'h00_FFFF_FF00), 4);
  empty_before = ring_empty_events;
  set_enable(1'b1);
  while (posted < 11) begin
    free = ring_n - 1 - live.size();
    if (free > 0) begin
      batch = 1 + $urandom % free;
      if (batch > 11 - posted) batch = 11 - posted;
      list.delete();
      repeat (batch) list.push_back(random_settings(8, 4));
      post_jobs(list, ids);
      posted += batch;
    end
    clocks(50 + $urandom % 400);
  end
  wait_for(11, "wrap");
  check(ring_empty_events > empty_before, "no ring-empty event in the wrap test");
  check_rest("wrap");

  // Largest ring, wrapping from slot 4094 to 1; the soft reset moves the
  // tail to the head written during it
  set_enable(1'b0);
  wr_expect(A_SIZE, 32'h0000_0FFF, 1'b0, "RING_SIZE largest");
  soft_reset();
  wr_expect(A_HEAD, 32'd4094, 1'b0, "RING_HEAD during the soft reset");
  wait_soft_end();
  rd_expect(A_TAIL, 32'd4094, "RING_TAIL after the soft reset");
  list.delete();
  repeat (4) list.push_back(random_settings(6, 3));
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(15, "wrap at slot 4095");
  rd_expect(A_TAIL, 32'd2, "RING_TAIL after wrapping the largest ring");
  check_rest("wrap, largest ring");
  finish_test();
endtask

// A full ring, the fetch limit of eight jobs, and refilling while busy
task automatic test_full();
  settings_t        list     [$];
  int               ids      [$];
  logic      [31:0] data;
  logic             err;
  int               most = 0;

  begin_test("full");
  pct_y = 30;
  setup_ring(addr_t'(40'h12_3456_0000), 12);
  repeat (11) list.push_back(random_settings(12, 4));
  post_jobs(list, ids);
  set_enable(1'b1);
  clocks(100);
  while (retired_count < 4) begin
    apb(1'b0, A_JOB_STATUS, '0, data, err);
    check(err === 1'b0 && data[3:0] <= JOB_SLOTS && data[31:9] == '0 && data[7:4] == '0, $sformatf(
          "JOB_STATUS 0x%08h with the ring full", data));
    check(data[8] === 1'b1, "JOB_STATUS.BUSY low with jobs live");
    if (int'(data[3:0]) > most) most = int'(data[3:0]);
    clocks(40);
  end
  list.delete();
  repeat (4) list.push_back(random_settings(12, 4));
  post_jobs(list, ids);
  wait_for(15, "full ring");
  $display("%0d: most jobs fetched at once: %0d", cycle, most);
  check_rest("full");
  finish_test();
endtask

// DR5: illegal descriptors behind a long job retire after it
task automatic test_dr5();
  settings_t list[$];
  int        ids [$];

  begin_test("dr5");
  setup_ring(addr_t'(40'h20_0000_0000), 8);
  list.push_back(legal_settings(N_ANT, KCODES - 1, 128, 16));
  for (int kind = 0; kind < 6; kind++) list.push_back(illegal_settings(kind));
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(7, "dr5 first seven jobs");
  list.delete();
  list.push_back(illegal_settings(6));
  list.push_back(sized(3, 3));
  post_jobs(list, ids);
  wait_for(9, "dr5");
  for (int i = 1; i < 7; i++) begin
    check(jobs[i].status_b && jobs[i].status_b_cycle > jobs[0].status_b_cycle, $sformatf(
          "illegal job %0d answered before the long job", i));
  end
  check_rest("dr5");
  finish_test();
endtask

// Descriptor read errors
task automatic test_desc_err();
  int ids[4];

  begin_test("desc_err");
  setup_ring(addr_t'(40'h30_0000_0040) & ~addr_t'(63), 8);
  ids[0] = post(sized(8, 4), 0);
  ids[1] = post(sized(8, 4), 1, 1'b1);
  ids[2] = post(sized(20, 2), 2);
  ids[3] = post(sized(8, 4), 3, 1'b1);
  u_mem.clear_errors();
  u_mem.error_range(CH_READ, jobs[ids[1]].desc_addr, jobs[ids[1]].desc_addr + BEAT_BYTES,
                    RESP_SLVERR);
  u_mem.error_range(CH_READ, jobs[ids[3]].desc_addr, jobs[ids[3]].desc_addr + BEAT_BYTES,
                    RESP_DECERR);
  set_head(4);
  set_enable(1'b1);
  wait_for(4, "descriptor errors");
  check_rest("desc_err");
  finish_test();
endtask

// H and y read errors: zeros in their place and every vector still out
task automatic test_read_err();
  int    ids[3];
  addr_t h;
  addr_t y;

  begin_test("read_err");
  setup_ring(addr_t'(40'h40_0000_0000), 8);
  ids[0] = post(sized(40, 8), 0);
  ids[1] = post(sized(40, 8), 1);
  ids[2] = post(sized(40, 8), 2);
  h = addr_t'(jobs[ids[0]].h_addr);
  y = addr_t'(jobs[ids[0]].y_addr);
  u_mem.error_range(CH_READ, h, h + BEAT_BYTES, RESP_SLVERR);
  u_mem.error_range(CH_READ, y + 17 * BEAT_BYTES, y + 21 * BEAT_BYTES, RESP_DECERR);
  h = addr_t'(jobs[ids[2]].h_addr);
  y = addr_t'(jobs[ids[2]].y_addr);
  u_mem.error_range(CH_READ, h + 16 * BEAT_BYTES, h + 32 * BEAT_BYTES, RESP_DECERR);
  u_mem.error_range(CH_READ, y + addr_t'((jobs[ids[2]].y_beats - 1) * BEAT_BYTES),
                    y + addr_t'(jobs[ids[2]].y_beats * BEAT_BYTES), RESP_SLVERR);
  set_head(3);
  set_enable(1'b1);
  wait_for(3, "read errors");
  check(
      jobs[ids[0]].h_err && jobs[ids[0]].y_err && !jobs[ids[1]].h_err && !jobs[ids[1]].y_err &&
            jobs[ids[2]].h_err && jobs[ids[2]].y_err,
      "read errors not returned where injected");
  check_rest("read_err");
  finish_test();
endtask

// LLR write errors, one in a full burst and one on an odd last beat
task automatic test_llr_err();
  int    ids[3];
  addr_t llr;

  begin_test("llr_err");
  setup_ring(addr_t'(40'h50_0000_0000), 8);
  ids[0] = post(sized(25, 4), 0);
  ids[1] = post(sized(16, 2), 1);
  ids[2] = post(sized(11, 3), 2);
  llr = addr_t'(jobs[ids[0]].llr_addr);
  u_mem.error_range(CH_WRITE, llr + 20 * BEAT_BYTES, llr + 21 * BEAT_BYTES, RESP_SLVERR);
  llr = addr_t'(jobs[ids[2]].llr_addr);
  u_mem.error_range(CH_WRITE, llr + addr_t'((jobs[ids[2]].llr_beats - 1) * BEAT_BYTES),
                    llr + addr_t'(jobs[ids[2]].llr_beats * BEAT_BYTES), RESP_DECERR);
  set_head(3);
  set_enable(1'b1);
  wait_for(3, "LLR write errors");
  check(jobs[ids[0]].llr_err && !jobs[ids[1]].llr_err && jobs[ids[2]].llr_err,
        "LLR write errors not returned where injected");
  check_rest("llr_err");
  finish_test();
endtask

// A status write error still retires the job
task automatic test_status_err();
  int ids[3];

  begin_test("status_err");
  setup_ring(addr_t'(40'h60_0000_0000), 8);
  ids[0] = post(sized(6, 2), 0);
  ids[1] = post(sized(6, 2), 1);
  ids[2] = post(illegal_settings(0), 2);
  u_mem.error_range(CH_WRITE, jobs[ids[1]].desc_addr, jobs[ids[1]].desc_addr + BEAT_BYTES,
                    RESP_SLVERR);
  u_mem.error_range(CH_WRITE, jobs[ids[2]].desc_addr, jobs[ids[2]].desc_addr + BEAT_BYTES,
                    RESP_DECERR);
  set_head(3);
  set_enable(1'b1);
  wait_for(3, "status write errors");
  check(!jobs[ids[0]].status_err && jobs[ids[1]].status_err && jobs[ids[2]].status_err,
        "status write errors not returned where injected");
  check_rest("status_err");
  finish_test();
endtask

// DR4: soft reset during an LLR write burst, a job in the first clock after
task automatic test_dr4_write();
  settings_t list      [$];
  int        ids       [$];
  int        guard = 0;
  int        done_mark;

  begin_test("dr4_write");
  setup_ring(addr_t'(40'h70_0000_0000), 8);
  u_mem.pct_w = 5;
  list.push_back(sized(64, 8));
  list.push_back(sized(64, 8));
  post_jobs(list, ids);
  set_enable(1'b1);
  while (!(w_owed.size() != 0 && w_owed[0].kind == KIND_LLR && w_owed[0].done > 0) &&
         guard < 60000) begin
    @(negedge clk);
    guard++;
  end
  check(w_owed.size() != 0 && w_owed[0].kind == KIND_LLR, "no LLR burst in progress to cut");
  soft_reset();
  u_mem.pct_w = 80;
  wait_soft_end();
  list.delete();
  list.push_back(sized(9, 3));
  done_mark = retired_count;
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(done_mark + 1, "job after the soft reset");
  check(jobs[ids[0]].retired, "job posted after the soft reset did not run");
  check_rest("dr4_write");
  finish_test();
endtask

// DR4: soft reset while reads wait at the longest latency, with ring
// register writes during the drain and a job in the first clock after
task automatic test_dr4_read();
  settings_t list      [$];
  int        ids       [$];
  int        guard = 0;
  int        done_mark;
  addr_t     new_base;

  begin_test("dr4_read");
  setup_ring(addr_t'(40'h80_0000_0000), 8);
  u_mem.extra_latency = 300;
  u_mem.extra_fixed   = 1'b1;
  list.push_back(sized(128, 8));
  list.push_back(sized(128, 8));
  post_jobs(list, ids);
  set_enable(1'b1);
  while (reads_out < 8 && guard < 20000) begin
    @(negedge clk);
    guard++;
  end
  check(reads_out >= 8, $sformatf("only %0d reads outstanding before the soft reset", reads_out));
  soft_reset();
  new_base = addr_t'(40'h81_0000_0000);
  wr_expect(A_HEAD, 32'h5, 1'b0, "RING_HEAD during the drain");
  wr_expect(A_BASE_LO, new_base[31:0], 1'b0, "RING_BASE_LO during the drain");
  wr_expect(A_BASE_HI, 32'(new_base[AXI_ADDR_W-1:32]), 1'b0, "RING_BASE_HI during the drain");
  check(soft_req && reads_out > 0, "drain over before the ring register writes");
  wait_soft_end();
  u_mem.extra_fixed = 1'b0;
  list.delete();
  list.push_back(sized(10, 2));
  done_mark = retired_count;
  post_jobs(list, ids);
  set_enable(1'b1);
  rd_expect(A_BASE_LO, new_base[31:0], "RING_BASE_LO written during the drain");
  wait_for(done_mark + 1, "job after the soft reset");
  check(jobs[ids[0]].slot == 5 && jobs[ids[0]].retired, "job after the soft reset did not run");
  check_rest("dr4_read");
  finish_test();
endtask

// R3: soft reset with RING_TAIL 2, RING_HEAD 5 and job 2 half done; nothing
// runs again until software enables the ring, then only new jobs run
task automatic test_r3();
  settings_t list        [$];
  int        ids         [$];
  int        mid         [$];
  int        guard = 0;
  int        reads_mark;
  int        writes_mark;
  int        pushes_mark;
  int        llr_mark;

  begin_test("r3");
  setup_ring(addr_t'(40'h90_0000_0000), 8);
  list.push_back(sized(4, 2));
  list.push_back(sized(5, 1));
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(2, "r3 first jobs");
  list.delete();
  list.push_back(legal_settings(N_ANT, KCODES - 1, 128, 8));
  list.push_back(sized(16, 4));
  list.push_back(sized(16, 4));
  post_jobs(list, mid);
  while (jobs[mid[0]].llr_aw_beats < jobs[mid[0]].llr_beats / 2 && guard < 100000) begin
    @(negedge clk);
    guard++;
  end
  check(jobs[mid[0]].llr_aw_beats >= jobs[mid[0]].llr_beats / 2 && !jobs[mid[0]].status_aw,
        "R3: job 2 not half done before the soft reset");
  rd_tail("R3 before the soft reset");
  check(tail_model == 2 && head_reg == 5, $sformatf(
        "R3 set-up: tail %0d, head %0d", tail_model, head_reg));
  soft_reset();
  wait_soft_end();
  rd_expect(A_TAIL, 32'h5, "R3: RING_TAIL after the soft reset");
  rd_expect(A_FETCH, 32'h5, "R3: RING_FETCH after the soft reset");
  rd_expect(A_RING_CTRL, 32'h0, "R3: ENABLE after the soft reset");
  rd_expect(A_JOB_STATUS, 32'h0, "R3: JOB_STATUS after the soft reset");

  // Nothing moves while the ring is disabled
  reads_mark = desc_reads + data_reads;
  writes_mark = llr_bursts + status_writes;
  pushes_mark = pushes_total;
  llr_mark = u_mem.w_beats;
  clocks(2000);
  check(desc_reads + data_reads == reads_mark, "reads after the soft reset with the ring disabled");
  check(llr_bursts + status_writes == writes_mark && u_mem.w_beats == llr_mark,
        "writes after the soft reset with the ring disabled");
  check(pushes_total == pushes_mark, "context pushed after the soft reset");
  foreach (mid[i]) begin
    check(u_mem.peek_u64(jobs[mid[i]].desc_addr + DESC_STATUS) == (STATUS_SENTINEL | 64'(mid[i])),
          $sformatf("R3: status of cancelled job in slot %0d written", jobs[mid[i]].slot));
  end

  // Enabling runs the newly posted jobs only
  list.delete();
  list.push_back(sized(7, 3));
  list.push_back(sized(3, 5));
  reads_mark = desc_reads;
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(4, "R3 new jobs");
  check(desc_reads - reads_mark == 2, $sformatf(
        "R3: %0d descriptors read after enabling", desc_reads - reads_mark));
  check(jobs[ids[0]].slot == 5 && jobs[ids[1]].slot == 6, "R3: new jobs not in slots 5 and 6");
  check_rest("r3");
  finish_test();
endtask

// Block reset in mid-traffic, an access in its first clock, then traffic
task automatic test_block_reset();
  settings_t list      [$];
  int        ids       [$];
  int        guard = 0;

  begin_test("block_reset");
  setup_ring(addr_t'(40'hA0_0000_0000), 8);
  repeat (3) list.push_back(sized(64, 8));
  post_jobs(list, ids);
  set_enable(1'b1);
  while (!(reads_out >= 4 && llr_bursts > 0) && guard < 60000) begin
    @(negedge clk);
    guard++;
  end
  check(reads_out >= 4 && llr_bursts > 0, "no traffic to cut with the block reset");
  rst_n = 1'b0;
  #1;
  check({arvalid, awvalid, wvalid, rready, bready} === 5'b0,
        "AXI valid or ready high as soon as reset is asserted");
  clocks(3);
  forget_jobs();
  rst_n = 1'b1;
  rd_expect(A_RING_CTRL, 32'h0, "first access after the block reset");
  rd_reset_values("after the block reset");

  setup_ring(addr_t'(40'hA1_0000_0000), 8);
  list.delete();
  list.push_back(sized(20, 4));
  list.push_back(sized(9, 9));
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(2, "traffic after the block reset");
  check_rest("block_reset");
  finish_test();
endtask

// Same-clock outcomes: RING_TAIL read back to back while jobs retire, and
// RING_HEAD read right after its write
task automatic test_same_clock();
  settings_t list[$];
  int        ids [$];

  begin_test("same_clock");
  setup_ring(addr_t'(40'hB0_0000_0000), 16);
  repeat (8) list.push_back(random_settings(4, 4));
  post_jobs(list, ids);
  rd_expect(A_HEAD, 32'h8, "RING_HEAD in the clock after its write");
  set_enable(1'b1);
  while (retired_count < 8 && cycle - test_start < longint'(test_clocks) - 100) begin
    rd_tail("back-to-back RING_TAIL");
  end
  list.delete();
  list.push_back(random_settings(4, 4));
  post_jobs(list, ids);
  repeat (40) rd_tail("RING_TAIL around a single job");
  wait_for(9, "same_clock");
  check_rest("same_clock");
  finish_test();
endtask

// Random rings, sizes, latencies and errors on fixed seeds
task automatic test_random(input int round, input int unsigned pilot_share = 0);
  settings_t list       [$];
  int        ids        [$];
  int        total;
  int        posted = 0;
  int        free;
  int        batch;
  int        slot;
  int        j;
  int        roll;
  addr_t     a;

  begin_test($sformatf("random%0d", round));
  pct_pilot = pilot_share;
  u_mem.base_latency = 50 + $urandom % 200;
  u_mem.extra_latency = $urandom % 300;
  u_mem.pct_ar = 30 + $urandom % 71;
  u_mem.pct_r = 30 + $urandom % 71;
  u_mem.pct_aw = 30 + $urandom % 71;
  u_mem.pct_w = 30 + $urandom % 71;
  u_mem.pct_b = 30 + $urandom % 71;
  u_mem.interleave = $urandom % 4 != 0;
  u_mem.reorder = $urandom % 4 != 0;
  pct_h = 30 + $urandom % 71;
  pct_y = 30 + $urandom % 71;
  pct_llr = 30 + $urandom % 71;
  setup_ring(addr_t'({8'($urandom % 255 + 1), 32'($urandom)}) & ~addr_t'(PAGE_BYTES - 1),
             2 + $urandom % 15);
  total = 6 + $urandom % 8;
  set_enable(1'b1);
  while (posted < total) begin
    free = ring_n - 1 - live.size();
    if (free > 0) begin
      batch = 1 + $urandom % free;
      if (batch > total - posted) batch = total - posted;
      slot = head_reg;
      for (int i = 0; i < batch; i++) begin
        roll = $urandom % 100;
        if (roll < 15) begin
          j = post(illegal_settings($urandom % 10), slot);
        end else begin
          j = post(random_settings(40, 12), slot, roll < 25);
          if (jobs[j].has_data) begin
            roll = $urandom % 100;
            if (roll < 15) begin
              a = addr_t'(jobs[j].h_addr) + addr_t'(BEAT_BYTES * ($urandom % jobs[j].h_beats));
              u_mem.error_range(CH_READ, a, a + BEAT_BYTES, RESP_SLVERR);
            end else if (roll < 30) begin
              a = addr_t'(jobs[j].y_addr) + addr_t'(BEAT_BYTES * ($urandom % jobs[j].y_beats));
              u_mem.error_range(CH_READ, a, a + 2 * BEAT_BYTES, RESP_DECERR);
            end else if (roll < 40) begin
              a = addr_t'(jobs[j].llr_addr) + addr_t'(BEAT_BYTES * ($urandom % jobs[j].llr_beats));
              u_mem.error_range(CH_WRITE, a, a + BEAT_BYTES, RESP_SLVERR);
            end
          end
        end
        slot = (slot + 1) % ring_n;
      end
      set_head(slot);
      posted += batch;
    end
    if ($urandom % 10 == 0) begin
      set_enable(1'b0);
      clocks($urandom % 500);
      set_enable(1'b1);
    end
    clocks(50 + $urandom % 600);

    // Now and then a soft reset cancels what is live, and software
    // enables the ring again in the first clock after
    if ($urandom % 8 == 0 && live.size() != 0) begin
      soft_reset();
      wait_soft_end();
      set_enable(1'b1);
    end
  end
  while (live.size() != 0 && cycle - test_start < longint'(test_clocks) - 10) @(negedge clk);
  check(live.size() == 0, $sformatf("random: %0d jobs never retired", live.size()));
  check_rest($sformatf("random%0d", round));
  u_mem.interleave = 1'b1;
  u_mem.reorder = 1'b1;
  finish_test();
endtask


// ring writes in the first access after a SOFT_RESET write with the ring enabled
task automatic test_soft_ring_writes();
  settings_t list[$];
  int        ids [$];
  addr_t     new_base;

  begin_test("soft_ring_writes");
  setup_ring(addr_t'(40'hC0_0000_0000), 8);
  list.push_back(sized(64, 8));
  post_jobs(list, ids);
  set_enable(1'b1);
  while (!jobs[ids[0]].fetched) @(negedge clk);
  clocks(50);

  // Setup clock A+1: the soft reset is pending, so the ring may be moved
  soft_reset();
  new_base = addr_t'(40'hC1_2345_6000);
  wr_expect(A_BASE_LO, new_base[31:0], 1'b0, "RING_BASE_LO set up in the first clock of the soft reset");
  wait_soft_end();

  // Setup clock A+1 of a second soft reset: ENABLE reads as cleared
  list.delete();
  list.push_back(sized(64, 8));
  post_jobs(list, ids);
  set_enable(1'b1);
  while (!jobs[ids[0]].fetched) @(negedge clk);
  clocks(50);
  soft_reset();
  rd_expect(A_RING_CTRL, 32'h0, "RING_CTRL read set up in the first clock of the soft reset");
  wr_expect(A_SIZE, 32'h0000_0007, 1'b0, "RING_SIZE during the soft reset");
  head_reg = 0;
  tail_model = 0;
  fetch_model = 0;
  wait_soft_end();
  finish_test();
endtask

// a status response during the drain after RING_SIZE was written in it
task automatic test_size_in_drain();
  settings_t list[$];
  int        ids [$];
  logic [31:0] data;
  logic        err;

  begin_test("size_in_drain");
  setup_ring(addr_t'(40'hC2_0000_0000), 8);
  list.push_back(sized(1, 1));
  post_jobs(list, ids);
  set_enable(1'b1);
  while (!jobs[ids[0]].status_aw) @(negedge clk);
  u_mem.base_latency = 3000;
  u_mem.extra_latency = 0;
  // status AW seen; wait for its W so the long latency applies to its B
  while (w_beats_owed != 0) @(negedge clk);
  check(!jobs[ids[0]].status_b, "status response came too early for the case");
  // A descriptor read that outlives the status response keeps the drain going
  u_mem.extra_latency = 500;
  u_mem.extra_fixed = 1'b1;
  list.delete();
  list.push_back(sized(4, 4));
  post_jobs(list, ids);
  while (!jobs[ids[0]].fetched) @(negedge clk);
  ids[0] = 0;
  soft_reset();
  rd_expect(A_HEAD, 32'h2, "RING_HEAD during the drain");
  wr_expect(A_SIZE, 32'h0000_0007, 1'b0, "RING_SIZE during the drain");
  head_reg = 0;
  tail_model = 0;
  fetch_model = 0;
  rd_expect(A_TAIL, 32'h0, "RING_TAIL after the RING_SIZE write");
  while (!jobs[ids[0]].status_b && soft_req) @(negedge clk);
  check(soft_req, "drain over before the status response");
  clocks(2);
  apb(1'b0, A_TAIL, '0, data, err);
  check(data <= 32'h0, $sformatf("RING_TAIL %0d passed RING_HEAD 0 and RING_FETCH 0 after a status response in the drain", data));
  rd_expect(A_HEAD, 32'h0, "RING_HEAD during the drain");
  rd_expect(A_FETCH, 32'h0, "RING_FETCH during the drain");
  wait_soft_end();
  u_mem.base_latency = 200;
  u_mem.extra_fixed = 1'b0;
  finish_test();
endtask


// soft reset while an AR, then an LLR AW, then a status AW is presented and not taken
task automatic test_held_address();
  settings_t list[$];
  int        ids [$];
  int        guard;

  begin_test("held_address");
  setup_ring(addr_t'(40'hC4_0000_0000), 8);

  // AR held
  u_mem.pct_ar = 0;
  list.push_back(sized(3, 3));
  post_jobs(list, ids);
  set_enable(1'b1);
  while (arvalid !== 1'b1) @(negedge clk);
  clocks(5);
  soft_reset();
  clocks(300);
  check(soft_req === 1'b1 && drained === 1'b0, "AR held: drain ended with the read address not taken");
  u_mem.pct_ar = 80;
  wait_soft_end();
  set_enable(1'b1);

  // LLR AW held
  u_mem.pct_aw = 0;
  list.delete();
  list.push_back(sized(40, 5));
  post_jobs(list, ids);
  // The address is what is held: a one-beat burst's W beat may be gone already
  while (!(awvalid === 1'b1 && aw_shown.size() != 0 && aw_shown[0].kind == KIND_LLR)) begin
    @(negedge clk);
  end
  clocks(5);
  soft_reset();
  clocks(300);
  check(soft_req === 1'b1 && drained === 1'b0, "AW held: drain ended with the write address not taken");
  u_mem.pct_aw = 80;
  wait_soft_end();
  set_enable(1'b1);

  // Status AW held: its response retires the job in the drain
  list.delete();
  list.push_back(sized(2, 1));
  post_jobs(list, ids);
  guard = 0;
  while (!(jobs[ids[0]].llr_aw_beats == jobs[ids[0]].llr_beats && awvalid !== 1'b1) && guard < 50000) begin
    @(negedge clk);
    guard++;
  end
  u_mem.pct_aw = 0;
  check(!jobs[ids[0]].status_aw, "status AW came before the case could hold it");
  while (!(awvalid === 1'b1 && jobs[ids[0]].status_aw)) @(negedge clk);
  clocks(5);
  soft_reset();
  clocks(300);
  check(soft_req === 1'b1, "status AW held: drain ended with the status address not taken");
  u_mem.pct_aw = 80;
  wait_soft_end();
  check(jobs[ids[0]].retired, "status AW held: job not retired by its response in the drain");
  rd_expect(A_TAIL, 32'(head_reg), "RING_TAIL after the held status write");

  // And the ring runs again
  set_enable(1'b1);
  list.delete();
  list.push_back(sized(5, 3));
  post_jobs(list, ids);
  wait_for(retired_count + 1, "held_address last job");
  check_rest("held_address");
  finish_test();
endtask

// a one-slot ring takes no job, and RING_HEAD 1 is refused
task automatic test_one_slot();
  int reads_mark;
  begin_test("one_slot");
  reads_mark = desc_reads;
  setup_ring(addr_t'(40'hC5_0000_0000), 1);
  wr_expect(A_HEAD, 32'h1, 1'b1, "RING_HEAD 1 in a one-slot ring");
  set_enable(1'b1);
  clocks(200);
  check(desc_reads == reads_mark, "descriptor read in an empty one-slot ring");
  rd_expect(A_FETCH, 32'h0, "RING_FETCH in a one-slot ring");
  check_rest("one_slot");
  finish_test();
endtask

// Helpers of the ring corner tests below

// Beats that must keep their contents, by address
beat_t kept_beats[longint unsigned];

function automatic void keep_beats(input addr_t first, input int beats);
  addr_t addr;
  for (int b = 0; b < beats; b++) begin
    addr = first + addr_t'(b * BEAT_BYTES);
    kept_beats[longint'(addr)] = u_mem.peek_beat(addr);
  end
endfunction

function automatic void check_kept(input string what);
  int changed = 0;
  foreach (kept_beats[a]) begin
    if (u_mem.peek_beat(addr_t'(a)) !== kept_beats[a]) begin
      if (changed < 4) fail($sformatf("%s: beat at 0x%0h changed", what, a));
      changed++;
    end
  end
  check(changed == 0, $sformatf("%s: %0d of %0d beats changed", what, changed, kept_beats.size()));
  kept_beats.delete();
endfunction

// LLR buffer of a job without data, with the guard beats around it
function automatic void check_llr_untouched(input int j, input string what);
  addr_t addr;
  int    changed = 0;
  for (int b = -1; b <= jobs[j].llr_beats; b++) begin
    addr = addr_t'(longint'(jobs[j].llr_addr) + longint'(b) * BEAT_BYTES);
    if (u_mem.peek_beat(addr) !== sentinel(addr)) changed++;
  end
  check(changed == 0, $sformatf(
        "%s: job %0d (slot %0d): %0d beats of its LLR buffer at 0x%0h written",
        what,
        j,
        jobs[j].slot,
        changed,
        jobs[j].llr_addr
        ));
endfunction

// Buffers of cancelled jobs, which no address may touch once software owns them
typedef struct {
  addr_t lo;
  addr_t hi;
} span_t;

span_t stale_spans[$];
bit    stale_watch = 1'b0;

function automatic void add_stale(input addr_t lo, input int beats);
  span_t span;
  span.lo = lo;
  span.hi = lo + addr_t'(beats * BEAT_BYTES);
  stale_spans.push_back(span);
endfunction

function automatic bit hits_stale(input addr_t addr, input logic [AXI_LEN_W-1:0] len);
  addr_t last = addr + addr_t'(BEAT_BYTES) * (addr_t'(len) + addr_t'(1));
  foreach (stale_spans[i]) begin
    if (addr < stale_spans[i].hi && last > stale_spans[i].lo) return 1'b1;
  end
  return 1'b0;
endfunction

always @(posedge clk) begin
  if (stale_watch && rst_n) begin
    if (arvalid === 1'b1 && arready && hits_stale(araddr, arlen)) begin
      fail($sformatf("read at 0x%0h of a cancelled job's buffer", araddr));
    end
    if (awvalid === 1'b1 && awready && hits_stale(awaddr, awlen)) begin
      fail($sformatf("write at 0x%0h into a cancelled job's buffer", awaddr));
    end
  end
end

function automatic bit status_accepted(input int j);
  foreach (b_wait[i]) begin
    if (b_wait[i].kind == KIND_STATUS && b_wait[i].job == j) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit owes_w(input int j);
  foreach (w_owed[i]) begin
    if (w_owed[i].job == j) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit status_untouched(input int j);
  return u_mem.peek_u64(jobs[j].desc_addr + addr_t'(DESC_STATUS)) == (STATUS_SENTINEL | 64'(j));
endfunction

// Every LLR beat of the job sent on W
function automatic bit llr_sent(input int j);
  return jobs[j].llr_aw_beats == jobs[j].llr_beats && !owes_w(j);
endfunction

// Read beats the memory still owes
function automatic int reads_owed();
  int beats = 0;
  for (int id = 0; id < READ_IDS; id++) begin
    foreach (read_bursts[id][i]) beats += read_bursts[id][i].beats - read_bursts[id][i].done;
  end
  return beats;
endfunction

// Burst whose address the monitor has seen presented and whose W beats are
// all taken
function automatic bit w_done_at(input addr_t addr);
  bit shown = 1'b0;
  foreach (aw_shown[i]) begin
    if (aw_shown[i].addr == addr) shown = 1'b1;
  end
  foreach (w_owed[i]) begin
    if (w_owed[i].addr == addr) return 1'b0;
  end
  return shown;
endfunction

// Illegal kinds whose LLR address is still a valid buffer
function automatic settings_t illegal_with_buffer();
  int kinds[8] = '{0, 1, 2, 3, 4, 5, 7, 8};
  return illegal_settings(kinds[$urandom%8]);
endfunction

// Illegal descriptors between short legal jobs, each group posted by one
// RING_HEAD write. Timing 0 runs everything at full rate against a short
// latency, timing 1 holds AW until the last legal job's records are all in
// the write buffer, and timing 2 keeps the default random timing.
task automatic test_illegal_between();
  string       patterns              [3] = '{"LIL", "LIIILIIL", "ILIL"};
  int          round_pattern         [7] = '{0, 0, 0, 1, 1, 2, 2};
  int          round_timing          [7] = '{0, 1, 2, 1, 2, 0, 1};
  int unsigned qrd_saved = qrd_delay;
  int unsigned llr_saved = llr_delay;
  settings_t   list                  [$];
  int          ids                   [$];
  string       pattern;
  int          last_legal;
  int          guard;
  int          target = 0;

  begin_test("illegal_between");
  setup_ring(addr_t'(40'hD0_0000_0000), 16);
  set_enable(1'b1);
  foreach (round_pattern[r]) begin
    pattern = patterns[round_pattern[r]];

    // Timing of the round
    u_mem.base_latency = 200;
    u_mem.extra_latency = 40;
    u_mem.pct_ar = 80;
    u_mem.pct_r = 80;
    u_mem.pct_aw = 80;
    u_mem.pct_w = 80;
    u_mem.pct_b = 80;
    pct_h = 80;
    pct_y = 80;
    pct_llr = 80;
    qrd_delay = qrd_saved;
    llr_delay = llr_saved;
    if (round_timing[r] != 2) begin
      qrd_delay = 0;
      llr_delay = 0;
      pct_h = 100;
      pct_y = 100;
      pct_llr = 100;
      u_mem.pct_ar = 100;
      u_mem.pct_r = 100;
      u_mem.pct_w = 100;
      u_mem.pct_b = 100;
      u_mem.pct_aw = (round_timing[r] == 1) ? 0 : 100;
    end
    if (round_timing[r] == 0) begin
      u_mem.base_latency  = 4;
      u_mem.extra_latency = 0;
    end

    // Jobs of one tone, the first of them 1 x 1
    list.delete();
    for (int i = 0; i < pattern.len(); i++) begin
      if (pattern[i] == "I") list.push_back(illegal_with_buffer());
      else if (i == 0) list.push_back(sized(1, 1));
      else list.push_back(sized(1, 1 + $urandom % 3));
    end
    post_jobs(list, ids);
    last_legal = -1;
    foreach (ids[i]) begin
      check(jobs[ids[i]].legal == (pattern[i] == "L"), $sformatf(
            "%s: job %0d legal %0b, pattern %s", pattern, ids[i], jobs[ids[i]].legal, pattern));
      if (jobs[ids[i]].legal) last_legal = ids[i];
    end

    // Timing 1: every record of the group buffered before any write address
    if (round_timing[r] == 1) begin
      guard = 0;
      while (jobs[last_legal].llr_in < jobs[last_legal].vectors && guard < 20000) begin
        @(negedge clk);
        guard++;
      end
      check(jobs[last_legal].llr_in == jobs[last_legal].vectors, $sformatf(
            "%s: last legal job's records not buffered while AW was held", pattern));
      u_mem.pct_aw = 100;
    end

    target += ids.size();
    wait_for(target, $sformatf("illegal_between %s", pattern));

    // Nothing in the illegal jobs' buffers, status responses in ring order
    foreach (ids[i]) begin
      if (!jobs[ids[i]].legal) check_llr_untouched(ids[i], pattern);
      else
        check(jobs[ids[i]].llr_aw_beats == jobs[ids[i]].llr_beats, $sformatf(
              "%s: job %0d: %0d of %0d LLR beats written at its LLR_ADDR",
              pattern,
              ids[i],
              jobs[ids[i]].llr_aw_beats,
              jobs[ids[i]].llr_beats
              ));
      if (i > 0) begin
        check(jobs[ids[i]].status_b_cycle > jobs[ids[i-1]].status_b_cycle, $sformatf(
              "%s: status of job %0d answered before that of job %0d", pattern, ids[i], ids[i-1]));
      end
    end
  end
  qrd_delay = qrd_saved;
  llr_delay = llr_saved;
  check_rest("illegal_between");
  finish_test();
endtask

// SOFT_RESET once a status write's address is accepted, with its response at
// the longest latency. The response comes in the drain and retires the job,
// and the jobs behind it are cancelled without a status write. Round 1 also
// holds the status W beat until the drain, round 2 retires an illegal job.
task automatic test_status_in_drain();
  settings_t list        [$];
  int        ids         [$];
  int        more        [$];
  int        a;
  int        guard;
  int        status_mark;

  begin_test("status_in_drain");
  setup_ring(addr_t'(40'hD1_0000_0000), 8);
  for (int round = 0; round < 3; round++) begin
    u_mem.base_latency  = 200;
    u_mem.extra_latency = 300;
    u_mem.extra_fixed   = 1'b1;
    list.delete();
    list.push_back(round == 2 ? illegal_with_buffer() : sized(2, 2));
    list.push_back(legal_settings(N_ANT, KCODES - 1, 64, 8));
    post_jobs(list, ids);
    set_enable(1'b1);
    a = ids[0];

    // Round 1: W held from the job's last LLR beat on
    guard = 0;
    if (round == 1) begin
      while (guard < 50000) begin
        if (llr_sent(a)) break;
        @(negedge clk);
        guard++;
      end
      u_mem.pct_w = 0;
    end
    while (guard < 50000) begin
      if (status_accepted(a) || jobs[a].status_b) break;
      @(negedge clk);
      guard++;
    end
    check(status_accepted(a), $sformatf(
          "round %0d: status address of job %0d not accepted", round, a));

    // Two more jobs, and their read data held so the drain outlasts the
    // status response
    list.delete();
    list.push_back(sized(16, 4));
    list.push_back(sized(4, 4));
    post_jobs(list, more);
    ids   = {ids, more};
    guard = 0;
    while (reads_owed() < 2 && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    u_mem.pct_r = 0;
    if (round == 1) check(owes_w(a), "round 1: status W beat taken before the soft reset");
    status_mark = status_writes;
    soft_reset();
    u_mem.pct_w = 80;
    check(!jobs[a].status_b && reads_out > 0, $sformatf(
          "round %0d: set-up: status response %0b, %0d reads outstanding at the soft reset",
          round,
          jobs[a].status_b,
          reads_out
          ));
    guard = 0;
    while (!jobs[a].status_b && soft_req && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
    check(jobs[a].status_b && soft_req && !soft_rst, $sformatf(
          "round %0d: status response not in the drain", round));
    clocks(JOB_DONE_SLACK + 1);
    check(jobs[a].retired, $sformatf(
          "round %0d: job %0d not retired by its response in the drain", round, a));
    check(
        tail_model == (jobs[a].slot + 1) % ring_n, $sformatf(
        "round %0d: tail %0d after job %0d in slot %0d retired", round, tail_model, a, jobs[a].slot
        ));
    rd_tail($sformatf("round %0d: RING_TAIL in the drain", round));
    u_mem.pct_r = 80;
    wait_soft_end();

    // The later jobs are cancelled
    rd_expect(A_TAIL, 32'(head_reg), $sformatf("round %0d: RING_TAIL after the soft reset", round));
    clocks(600);
    check(status_writes == status_mark, $sformatf(
          "round %0d: %0d status writes after the soft reset", round, status_writes - status_mark));
    for (int i = 1; i < ids.size(); i++) begin
      check(jobs[ids[i]].cancelled && !jobs[ids[i]].status_aw, $sformatf(
            "round %0d: job %0d not cancelled or its status written", round, ids[i]));
      check(status_untouched(ids[i]), $sformatf(
            "round %0d: status of cancelled job %0d written", round, ids[i]));
    end
  end

  // The ring runs again
  u_mem.extra_fixed   = 1'b0;
  u_mem.extra_latency = 40;
  list.delete();
  list.push_back(sized(6, 2));
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(retired_count + 1, "status_in_drain last job");
  check_rest("status_in_drain");
  finish_test();
endtask

// Soft reset with descriptor, H and y reads at the longest latency, then the
// same slots posted again with new buffers and ENABLE written in the first
// clock after the soft reset. Round 0 moves RING_HEAD back to the tail
// during the drain, round 1 writes RING_SIZE in it.
task automatic test_soft_repost();
  settings_t list  [$];
  int        ids   [$];
  int        old   [$];
  int        fresh [$];
  int        first;
  int        slot;
  int        guard;

  begin_test("soft_repost");
  setup_ring(addr_t'(40'hD2_0000_0000), 8);
  for (int round = 0; round < 2; round++) begin
    u_mem.base_latency  = 200;
    u_mem.extra_latency = 40;
    u_mem.extra_fixed   = 1'b0;
    if (round == 0) begin
      list.delete();
      list.push_back(sized(3, 2));
      list.push_back(sized(2, 1));
      post_jobs(list, ids);
      set_enable(1'b1);
      wait_for(2, "soft_repost first jobs");
    end else begin
      check_rest("soft_repost round 0");
      set_enable(1'b0);
      wr_expect(A_SIZE, 32'(ring_n - 1), 1'b0, "RING_SIZE with the ring idle");
      head_reg = 0;
      tail_model = 0;
      fetch_model = 0;
      set_enable(1'b1);
    end
    first = head_reg;

    // Two jobs reading H and y, then two more whose descriptors are in flight
    u_mem.extra_latency = 300;
    u_mem.extra_fixed = 1'b1;
    list.delete();
    list.push_back(legal_settings(N_ANT, KCODES - 1, 64, 4));
    list.push_back(sized(32, 4));
    post_jobs(list, old);
    guard = 0;
    while (!(read_bursts[KIND_H].size() != 0 && read_bursts[KIND_Y].size() != 0) &&
           guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    list.delete();
    list.push_back(sized(8, 2));
    list.push_back(sized(4, 3));
    post_jobs(list, ids);
    old = {old, ids};
    while (!(read_bursts[KIND_DESC].size() != 0 && read_bursts[KIND_H].size() != 0 &&
             read_bursts[KIND_Y].size() != 0) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    check(
        read_bursts[KIND_DESC].size() != 0 && read_bursts[KIND_H].size() != 0 &&
              read_bursts[KIND_Y].size() != 0,
        $sformatf(
        "round %0d: %0d descriptor, %0d H and %0d y reads outstanding at the soft reset",
        round,
        read_bursts[KIND_DESC].size(),
        read_bursts[KIND_H].size(),
        read_bursts[KIND_Y].size()
        ));
    soft_reset();
    if (round == 0) begin
      wr_expect(A_HEAD, 32'(first), 1'b0, "RING_HEAD back to the tail during the drain");
    end else begin
      wr_expect(A_SIZE, 32'(ring_n - 1), 1'b0, "RING_SIZE during the drain");
      head_reg = 0;
      tail_model = 0;
      fetch_model = 0;
    end
    check(soft_req && reads_out > 0, $sformatf("round %0d: drain ended too early", round));
    wait_soft_end();

    // Software owns the cancelled jobs' buffers from this clock on
    foreach (old[i]) begin
      check(jobs[old[i]].cancelled, $sformatf("round %0d: job %0d not cancelled", round, old[i]));
      add_stale(addr_t'(jobs[old[i]].h_addr), jobs[old[i]].h_beats);
      add_stale(addr_t'(jobs[old[i]].y_addr), jobs[old[i]].y_beats);
      if (jobs[old[i]].apriori) add_stale(addr_t'(jobs[old[i]].prior_addr), jobs[old[i]].prior_beats);
      add_stale(addr_t'(jobs[old[i]].llr_addr) - addr_t'(BEAT_BYTES), jobs[old[i]].llr_beats + 2);
      keep_beats(addr_t'(jobs[old[i]].llr_addr) - addr_t'(BEAT_BYTES), jobs[old[i]].llr_beats + 2);
    end
    stale_watch = 1'b1;
    u_mem.extra_fixed = 1'b0;
    u_mem.extra_latency = 40;
    list.delete();
    list.push_back(sized(5, 3));
    list.push_back(sized(20, 2));
    list.push_back(sized(1, 1));
    list.push_back(sized(12, 4));
    fresh.delete();
    slot = first;
    foreach (list[i]) begin
      fresh.push_back(post(list[i], slot));
      slot = (slot + 1) % ring_n;
    end
    set_enable(1'b1);
    set_head(slot);
    wait_for(retired_count + fresh.size(), $sformatf("soft_repost round %0d", round));
    foreach (fresh[i]) begin
      check(jobs[fresh[i]].slot == jobs[old[i]].slot && jobs[fresh[i]].retired, $sformatf(
            "round %0d: job %0d in slot %0d, cancelled job %0d in slot %0d",
            round,
            fresh[i],
            jobs[fresh[i]].slot,
            old[i],
            jobs[old[i]].slot
            ));
    end
    check_kept($sformatf("round %0d: cancelled jobs' LLR buffers", round));
    stale_watch = 1'b0;
    stale_spans.delete();
  end
  check_rest("soft_repost");
  finish_test();
endtask

// The last LLR response of a job held long while the next job's bursts go.
// AW is let through one address at a time, and the job's last LLR burst
// gets its address accepted only after all its W beats, so its response
// alone takes the long latency.
task automatic test_late_llr_b();
  localparam int unsigned LATE = 2500;
  settings_t list        [$];
  int        ids         [$];
  int        a;
  int        b;
  addr_t     last_burst;
  int        offset;
  int        guard;
  bit        released;
  longint    b_seen;
  longint    status_seen;
  int        next_beats;
  int        log_mark;
  bit        found;

  begin_test("late_llr_b");
  setup_ring(addr_t'(40'hD3_0000_0000), 8);
  set_enable(1'b1);
  for (int round = 0; round < 2; round++) begin
    u_mem.base_latency = 200;
    u_mem.extra_latency = 40;
    u_mem.pct_aw = 0;
    list.delete();
    list.push_back(round == 0 ? sized(20, 3) : sized(1, 1));
    list.push_back(round == 0 ? legal_settings(N_ANT, KCODES - 1, 32, 8) : sized(24, 6));
    post_jobs(list, ids);
    a = ids[0];
    b = ids[1];
    log_mark = u_mem.write_log.size();
    offset = 0;
    while (offset < jobs[a].llr_beats) begin
      last_burst = addr_t'(jobs[a].llr_addr) + addr_t'(offset * BEAT_BYTES);
      offset += burst_beats(last_burst, jobs[a].llr_beats - offset);
    end

    // One AW acceptance at a time until the last burst is through
    released = 1'b0;
    guard = 0;
    while (!released && guard < 50000) begin
      @(negedge clk);
      guard++;
      if (awvalid === 1'b1 && (awaddr != last_burst || w_done_at(last_burst))) begin
        if (awaddr == last_burst) begin
          u_mem.pct_ar = 0;
          clocks(2);
          u_mem.base_latency = LATE;
          released = 1'b1;
        end
        u_mem.pct_aw = 100;
        @(negedge clk);
        u_mem.pct_aw = 0;
        @(negedge clk);
        u_mem.base_latency = 200;
        u_mem.pct_ar = 80;
      end
    end
    u_mem.pct_aw = 80;
    check(released, $sformatf("round %0d: last LLR burst of job %0d never presented", round, a));

    // Its response, then its status address
    b_seen = -1;
    status_seen = -1;
    next_beats = 0;
    guard = 0;
    while (status_seen < 0 && guard < 50000) begin
      @(negedge clk);
      guard++;
      if (b_seen < 0 && jobs[a].llr_b_beats == jobs[a].llr_beats) begin
        b_seen = longint'(cycle);
        next_beats = jobs[b].llr_aw_beats;
      end
      if (status_seen < 0 && jobs[a].status_aw) status_seen = longint'(cycle);
    end
    check(b_seen >= 0 && status_seen > b_seen, $sformatf(
          "round %0d: job %0d: last LLR response at %0d, status address at %0d",
          round,
          a,
          b_seen,
          status_seen
          ));
    found = 1'b0;
    for (int i = log_mark; i < u_mem.write_log.size(); i++) begin
      if (u_mem.write_log[i].addr == last_burst) begin
        found = 1'b1;
        check(u_mem.write_log[i].b_cycle - u_mem.write_log[i].aw_cycle >= longint'(LATE), $sformatf(
              "round %0d: last LLR response came %0d clocks after its address",
              round,
              u_mem.write_log[i].b_cycle - u_mem.write_log[i].aw_cycle
              ));
      end
    end
    check(found, $sformatf("round %0d: no response logged for the last LLR burst", round));
    check(next_beats > 0, $sformatf(
          "round %0d: job %0d wrote no LLR burst while job %0d's response was held", round, b, a));
    wait_for(retired_count + 2, $sformatf("late_llr_b round %0d", round));
  end
  check_rest("late_llr_b");
  finish_test();
endtask

// Jobs with and without priors side by side: prior bursts, the prior stream
// of each APRIORI job, records made from y and priors, and EXTR
task automatic test_priors();
  settings_t list   [$];
  int        ids    [$];
  int        tones  [10] = '{1, 3, 64, 17, 5, 100, 2, 33, 7, 40};
  int        symbols[10] = '{1, 5, 8, 3, 33, 4, 64, 3, 9, 2};
  int        reads_before;
  settings_t s;

  begin_test("priors");
  setup_ring(addr_t'(40'hB1_0000_0000), 16);
  for (int n = 0; n < 10; n++) begin
    s = sized(tones[n], symbols[n]);
    s.mode[9] = (n % 3 != 1);
    list.push_back(s);
  end
  reads_before = data_reads;
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(10, "priors");
  foreach (ids[i]) begin
    check(jobs[ids[i]].apriori == (i % 3 != 1) && !jobs[ids[i]].prior_err, $sformatf(
          "job %0d: APRIORI %0b, prior error %0b", ids[i], jobs[ids[i]].apriori,
          jobs[ids[i]].prior_err));
  end

  // A long job whose priors need more than the landing buffer, behind a
  // short one, with the prior stream slower than y
  pct_p = 35;
  list.delete();
  s = sized(2, 1);
  s.mode[9] = 1'b1;
  list.push_back(s);
  s = legal_settings(N_ANT, KCODES - 1, 128, 8);
  s.mode[9] = 1'b1;
  list.push_back(s);
  post_jobs(list, ids);
  wait_for(12, "priors, long job");
  check(data_reads > reads_before, "no data reads");
  check(p_beats_total != 0, "no prior beat reached the core");
  check_rest("priors");
  finish_test();
endtask

// Prior buffers that start just below a 4 KB line, so that bursts end at the
// line and the next burst starts on it
task automatic test_prior_pages();
  settings_t list[$];
  int        ids [$];
  settings_t s;
  int        ends_before;

  begin_test("prior_pages");
  pct_page_edge = 100;
  pct_apriori = 100;
  ends_before = prior_page_ends;
  setup_ring(addr_t'(40'hB2_0000_0000), 8);
  for (int n = 0; n < 6; n++) begin
    s = sized(16 + $urandom % 80, 2 + $urandom % 6);
    list.push_back(s);
  end
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(6, "prior_pages");
  check(prior_page_ends - ends_before >= 6, $sformatf(
        "only %0d prior bursts ended at a 4 KB line", prior_page_ends - ends_before));
  check_rest("prior_pages");
  finish_test();
endtask

// Prior read errors: zeros in place of the failed records, every vector still
// out, and PRIOR_ERR on exactly the jobs that had one
task automatic test_prior_err();
  int        ids[4];
  addr_t     p;
  settings_t s;
  int        bus_before;

  begin_test("prior_err");
  pct_apriori = 100;
  setup_ring(addr_t'(40'hB3_0000_0000), 8);
  ids[0] = post(sized(40, 8), 0);
  ids[1] = post(sized(40, 8), 1);
  ids[2] = post(sized(33, 5), 2);
  s = sized(24, 4);
  s.mode[9] = 1'b0;
  ids[3] = post(s, 3);
  p = addr_t'(jobs[ids[0]].prior_addr);
  u_mem.error_range(CH_READ, p, p + BEAT_BYTES, RESP_SLVERR);
  p = addr_t'(jobs[ids[2]].prior_addr);
  u_mem.error_range(CH_READ, p + 20 * BEAT_BYTES, p + 37 * BEAT_BYTES, RESP_DECERR);
  u_mem.error_range(CH_READ, p + addr_t'((jobs[ids[2]].prior_beats - 1) * BEAT_BYTES),
                    p + addr_t'(jobs[ids[2]].prior_beats * BEAT_BYTES), RESP_SLVERR);
  bus_before = bus_err_events;
  set_head(4);
  set_enable(1'b1);
  wait_for(4, "prior read errors");
  check(
      jobs[ids[0]].prior_err && !jobs[ids[1]].prior_err && jobs[ids[2]].prior_err &&
            !jobs[ids[3]].prior_err && !jobs[ids[0]].y_err && !jobs[ids[2]].h_err,
      "prior read errors not returned where injected");
  check(bus_err_events > bus_before, "no bus-error event for the prior read errors");
  check_rest("prior_err");
  finish_test();
endtask

// An illegal PRIOR_ADDR behind a legal job with priors, and a bad PRIOR_ADDR
// that a job without APRIORI ignores
task automatic test_prior_illegal();
  int        ids[5];
  settings_t s;

  begin_test("prior_illegal");
  setup_ring(addr_t'(40'hB4_0000_0000), 8);
  s = legal_settings(N_ANT, KCODES - 1, 96, 8);
  s.mode[9] = 1'b1;
  ids[0] = post(s, 0);
  s = sized(8, 4);
  s.mode[9] = 1'b1;
  s.prior_bad = 64'h20;
  ids[1] = post(s, 1);
  s = sized(8, 4);
  s.mode[9] = 1'b1;
  s.prior_bad = 64'h1 << AXI_ADDR_W;
  ids[2] = post(s, 2);
  s = sized(6, 3);
  s.mode[9] = 1'b0;
  s.prior_bad = 64'h1 << 63 | 64'h3;
  ids[3] = post(s, 3);
  s = sized(5, 3);
  s.mode[9] = 1'b1;
  ids[4] = post(s, 4);
  check(!jobs[ids[1]].legal && !jobs[ids[2]].legal && jobs[ids[3]].legal && jobs[ids[4]].legal,
        "legality of the PRIOR_ADDR cases");
  set_head(5);
  set_enable(1'b1);
  wait_for(5, "prior_illegal");
  check_llr_untouched(ids[1], "illegal PRIOR_ADDR");
  check_llr_untouched(ids[2], "PRIOR_ADDR above bit 39");
  check(jobs[ids[1]].status_b_cycle > jobs[ids[0]].status_b_cycle &&
        jobs[ids[2]].status_b_cycle > jobs[ids[1]].status_b_cycle,
        "illegal jobs answered ahead of the legal job before them");
  check_rest("prior_illegal");
  finish_test();
endtask

// A soft reset with prior reads outstanding: the drain waits for them, the
// jobs are cancelled, and jobs posted again in the same slots read their own
// priors and nothing of the cancelled ones
task automatic test_prior_soft();
  settings_t list  [$];
  int        old   [$];
  int        fresh [$];
  int        slot;
  int        guard = 0;
  settings_t s;

  begin_test("prior_soft");
  pct_apriori = 100;
  setup_ring(addr_t'(40'hB5_0000_0000), 8);
  u_mem.extra_latency = 300;
  u_mem.extra_fixed = 1'b1;
  list.push_back(legal_settings(N_ANT, KCODES - 1, 64, 8));
  list.push_back(sized(32, 4));
  list.push_back(sized(12, 3));
  post_jobs(list, old);
  set_enable(1'b1);
  while (read_bursts[AXI_ID_PRIOR].size() < 2 && guard < 20000) begin
    @(negedge clk);
    guard++;
  end
  check(read_bursts[AXI_ID_PRIOR].size() >= 2, $sformatf(
        "%0d prior reads outstanding at the soft reset", read_bursts[AXI_ID_PRIOR].size()));
  soft_reset();
  check(soft_req && read_bursts[AXI_ID_PRIOR].size() != 0, "drain ended before the prior reads");
  wait_soft_end();
  foreach (old[i]) begin
    check(jobs[old[i]].cancelled, $sformatf("job %0d not cancelled", old[i]));
    add_stale(addr_t'(jobs[old[i]].h_addr), jobs[old[i]].h_beats);
    add_stale(addr_t'(jobs[old[i]].y_addr), jobs[old[i]].y_beats);
    add_stale(addr_t'(jobs[old[i]].prior_addr), jobs[old[i]].prior_beats);
  end
  stale_watch = 1'b1;
  u_mem.extra_fixed = 1'b0;
  u_mem.extra_latency = 40;
  slot = head_reg;
  for (int n = 0; n < 4; n++) begin
    s = sized(4 + $urandom % 30, 1 + $urandom % 5);
    s.mode[9] = (n != 2);
    fresh.push_back(post(s, slot));
    slot = (slot + 1) % ring_n;
  end
  set_enable(1'b1);
  set_head(slot);
  wait_for(retired_count + fresh.size(), "prior_soft, jobs after the soft reset");
  stale_watch = 1'b0;
  stale_spans.delete();
  check_rest("prior_soft");
  finish_test();
endtask

// Read priority under a slow read address channel, so that the readers ask
// together: y before priors before H before descriptors
task automatic test_read_priority();
  settings_t list[$];
  int        ids [$];
  int        contended_before;
  int        y_before;
  int        prior_before;

  begin_test("read_priority");
  pct_apriori = 100;
  u_mem.pct_ar = 10;
  pct_y = 95;
  pct_p = 95;
  contended_before = contended_grants;
  y_before = y_over_prior;
  prior_before = prior_over_h;
  setup_ring(addr_t'(40'hB6_0000_0000), 16);
  repeat (10) list.push_back(sized(48 + $urandom % 48, 4 + $urandom % 5));
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(10, "read_priority");
  $display("%0d: %0d contended read grants, %0d of y over priors, %0d of priors over H", cycle,
           contended_grants - contended_before, y_over_prior - y_before,
           prior_over_h - prior_before);
  check(y_over_prior - y_before >= 3 && prior_over_h - prior_before >= 3, $sformatf(
        "the priority was seldom tested: %0d y reads granted over priors, %0d prior reads over H",
        y_over_prior - y_before, prior_over_h - prior_before));
  check_rest("read_priority");
  finish_test();
endtask

// The ring model's counterexample: a legal job without APRIORI must not retire
// while the prior reader's pointers rest on it. Jobs without priors, illegal
// jobs and descriptor errors sit between jobs with priors whose prior stream
// is held back, so the prior reader walks past them late and the retire unit
// must wait for it (the pointer property of the bound assertions checks it).
task automatic test_prior_skip();
  int        ids [8];
  settings_t s;
  bit        with_priors[8] = '{1, 0, 0, 1, 0, 1, 0, 0};

  begin_test("prior_skip");
  setup_ring(addr_t'(40'hB7_0000_0000), 12);
  pct_p = 10;
  for (int n = 0; n < 8; n++) begin
    if (n == 2) begin
      s = illegal_settings($urandom % 4);
    end else begin
      s = sized(2 + $urandom % 6, 1 + $urandom % 3);
    end
    s.mode[9] = with_priors[n];
    ids[n] = post(s, n, n == 6);
  end
  set_head(8);
  set_enable(1'b1);
  wait_for(8, "prior_skip");
  for (int n = 1; n < 8; n++) begin
    check(jobs[ids[n]].status_b_cycle > jobs[ids[n-1]].status_b_cycle, $sformatf(
          "job %0d answered before job %0d", ids[n], ids[n-1]));
  end
  check_rest("prior_skip");
  finish_test();
endtask

// No reader starves: jobs with and without priors and an illegal job against a
// memory whose read latency varies by up to 600 clocks a burst, so that bursts
// of different IDs return in any order, while the core takes each stream at
// its own random rate. Every job's H, y and priors must come through with
// every beat as expected, and the priors of a job behind its H reads.
task automatic test_no_starve();
  settings_t list[$];
  int        ids [$];
  int        behind_before;
  settings_t s;

  begin_test("no_starve");
  setup_ring(addr_t'(40'hB8_0000_0000), 16);
  u_mem.base_latency = 20;
  u_mem.extra_latency = 600;
  u_mem.reorder = 1'b1;
  u_mem.interleave = 1'b1;
  pct_h = 60;
  pct_y = 60;
  pct_p = 60;
  behind_before = priors_behind_h;
  for (int n = 0; n < 12; n++) begin
    if (n == 5) begin
      s = illegal_settings($urandom % 4);
    end else begin
      s = sized(16 + $urandom % 112, 1 + $urandom % 8);
    end
    s.mode[9] = (n % 4 != 2);
    list.push_back(s);
  end
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(12, "no_starve");
  foreach (ids[i]) begin
    check(jobs[ids[i]].retired && !jobs[ids[i]].h_err && !jobs[ids[i]].y_err &&
          !jobs[ids[i]].prior_err, $sformatf("job %0d did not complete cleanly", ids[i]));
  end
  check(priors_behind_h - behind_before >= 4, $sformatf(
        "only %0d jobs had their priors read behind their H", priors_behind_h - behind_before));
  check_rest("no_starve");
  finish_test();
endtask

// H pacing beside an APRIORI job's y: against a fast memory and a core that
// takes every beat at once, the H reader could run jobs ahead of y, so the
// bench's pace check must hold on many bursts of later jobs
task automatic test_h_pace();
  settings_t list[$];
  int        ids [$];
  int        paced_before;
  settings_t s;

  begin_test("h_pace");
  setup_ring(addr_t'(40'hBE_0000_0000), 16);
  u_mem.base_latency = 20;
  u_mem.extra_latency = 0;
  u_mem.pct_ar = 100;
  u_mem.pct_r = 100;
  pct_h = 100;
  pct_y = 100;
  pct_p = 100;
  pct_apriori = 100;
  paced_before = paced_bursts;
  for (int n = 0; n < 6; n++) begin
    s = sized(64 + $urandom % 64, 4 + $urandom % 5);
    s.mode[9] = 1'b1;
    list.push_back(s);
  end
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(6, "h_pace");
  check(paced_bursts - paced_before >= 10, $sformatf(
        "only %0d H bursts went out beside an APRIORI job's y", paced_bursts - paced_before));
  check_rest("h_pace");
  finish_test();
endtask

// Settings of a PILOT job with a list of the given length and style
function automatic settings_t with_list(input settings_t s, input int count, input int style);
  s.mode[10] = 1'b1;
  s.pilot_count = 32'(count);
  s.list_style = style;
  return s;
endfunction

// Number of vectors of the job that the list marks
function automatic int marks_of(input int j);
  int          marks = 0;
  logic [15:0] codes;
  for (int v = 0; v < jobs[j].vectors; v++) marks += int'(list_walk(j, v, codes));
  return marks;
endfunction

// Jobs with and without pilot lists alternating: rising lists, lists with
// entries out of order and out of range between good ones, a list of every
// vector, PILOT with a count of 0, and priors on some jobs. The y stream
// check compares every mark and code with the walk of the list.
task automatic test_pilot_list();
  settings_t list  [$];
  int        ids   [$];
  int        skips = 0;
  int        marks = 0;
  int        over_before;
  settings_t s;
  logic [15:0] codes;

  begin_test("pilot_list");
  setup_ring(addr_t'(40'hB9_0000_0000), 16);
  over_before = list_over_y;
  for (int n = 0; n < 12; n++) begin
    s = sized(4 + $urandom % 60, 1 + $urandom % 8);
    if (n % 2 == 0) begin
      case (n / 2)
        0: s = with_list(s, 8, LIST_ASCENDING);
        1: s = with_list(s, 24, LIST_MIXED);
        2: s = with_list(s, 0, LIST_ASCENDING);
        3: s = with_list(s, (int'(s.size[15:0]) + 1) * (int'(s.size[31:16]) + 1), LIST_EVERY);
        4: s = with_list(s, 40, LIST_MIXED);
        default: s = with_list(s, 3, LIST_MIXED);
      endcase
      if (s.pilot_count > 32'((int'(s.size[15:0]) + 1) * (int'(s.size[31:16]) + 1))) begin
        s.pilot_count = 32'((int'(s.size[15:0]) + 1) * (int'(s.size[31:16]) + 1));
      end
    end
    list.push_back(s);
  end
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(12, "pilot_list");
  foreach (ids[i]) begin
    marks += marks_of(ids[i]);
    skips += int'(list_walk(ids[i], -1, codes));
    check(jobs[ids[i]].legal && !jobs[ids[i]].list_err, $sformatf(
          "job %0d: legal %0b, LIST_ERR %0b", ids[i], jobs[ids[i]].legal, jobs[ids[i]].list_err));
  end
  check(marks > 20 && skips >= 1, $sformatf(
        "the lists marked %0d vectors and skipped entries in %0d jobs", marks, skips));
  check(list_over_y - over_before >= 1, "no list read was granted while y asked");
  check_rest("pilot_list");
  finish_test();
endtask

// A count above the vector count makes the job illegal, a count equal to it
// does not, and PILOT_COUNT is ignored without PILOT
task automatic test_pilot_illegal();
  int        ids[4];
  settings_t s;

  begin_test("pilot_illegal");
  setup_ring(addr_t'(40'hBA_0000_0000), 8);
  ids[0] = post(with_list(sized(6, 2), 13, LIST_ASCENDING), 0);
  ids[1] = post(with_list(sized(6, 2), 12, LIST_EVERY), 1);
  s = sized(5, 3);
  s.pilot_count = 32'hFFFF_FFFF;
  ids[2] = post(s, 2);
  ids[3] = post(with_list(sized(4, 2), 32'h8000_0000, LIST_ASCENDING), 3);
  check(!jobs[ids[0]].legal && jobs[ids[1]].legal && jobs[ids[2]].legal && !jobs[ids[3]].legal,
        "legality of the pilot counts");
  set_head(4);
  set_enable(1'b1);
  wait_for(4, "pilot_illegal");
  check_llr_untouched(ids[0], "pilot count above the vector count");
  check_llr_untouched(ids[3], "pilot count of 2^31");
  check(marks_of(ids[1]) == 12, "a list of every vector did not mark every vector");
  check_rest("pilot_illegal");
  finish_test();
endtask

// Per-tone K descriptors: AUTO with each setting at 0, 64, 65 and 127 beside
// legal others, fixed-K jobs with every setting's bits above 64, and AUTO jobs
// mixed with fixed-K jobs of every size moving all their data
task automatic test_kauto();
  int        values[4] = '{0, 64, 65, 127};
  settings_t list[$];
  int        ids[$];
  bit        want[$];
  int        legal_auto = 0;
  int        retired = 0;

  begin_test("kauto");
  setup_ring(addr_t'(40'h7A_0000_0000), 64);
  set_enable(1'b1);

  // Each setting at the boundaries
  for (int field = 0; field < 3; field++) begin
    list.delete();
    want.delete();
    for (int v = 0; v < 4; v++) begin
      settings_t s;
      s = legal_settings(1 + $urandom % N_ANT, 3, 1 + $urandom % 6, 1 + $urandom % 3);
      s = with_ksel(s, field, values[v]);
      list.push_back(s);
      want.push_back(values[v] <= 64);
    end
    post_jobs(list, ids);
    foreach (ids[i]) begin
      check(jobs[ids[i]].legal == want[i], $sformatf(
            "AUTO job with setting %0d at %0d: legal %0b", field, values[i], jobs[ids[i]].legal));
      check(jobs[ids[i]].ctx.kmode == KMODE_AUTO, "AUTO job's K code");
    end
    retired += ids.size();
    wait_for(retired, $sformatf("kauto setting %0d", field));
    foreach (ids[i]) begin
      if (!want[i]) check_llr_untouched(ids[i], "AUTO job with a setting above 64");
      else check(jobs[ids[i]].llr_aw_beats == jobs[ids[i]].llr_beats, $sformatf(
                 "AUTO job %0d: %0d of %0d LLR beats written", ids[i], jobs[ids[i]].llr_aw_beats,
                 jobs[ids[i]].llr_beats));
    end
  end

  // A fixed K ignores those bits: every setting's bits at 65 to 127
  list.delete();
  for (int k = 0; k < int'(KCODES); k++) begin
    for (int n = 0; n < 2; n++) begin
      settings_t s;
      s = legal_settings(1 + $urandom % N_ANT, k, 1 + $urandom % 6, 1 + $urandom % 3);
      for (int f = 0; f < 3; f++) s = with_ksel(s, f, $urandom_range(65, 127));
      s.qam[31] = 1'b1;
      s.rank[31:23] = 9'h1FF;
      list.push_back(s);
    end
  end
  post_jobs(list, ids);
  foreach (ids[i]) begin
    check(jobs[ids[i]].legal, $sformatf("fixed-K job %0d with junk in the AUTO bits legal", ids[i]));
  end
  retired += ids.size();
  wait_for(retired, "kauto fixed K with junk");
  foreach (ids[i]) begin
    check(jobs[ids[i]].llr_aw_beats == jobs[ids[i]].llr_beats, $sformatf(
          "fixed-K job %0d: %0d of %0d LLR beats written", ids[i], jobs[ids[i]].llr_aw_beats,
          jobs[ids[i]].llr_beats));
  end

  // AUTO and fixed-K jobs mixed, with and without priors, and an illegal AUTO job
  list.delete();
  for (int i = 0; i < 12; i++) begin
    settings_t s;
    if (i == 7) s = illegal_settings(2);
    else if (i % 2 == 0) s = legal_settings(1 + $urandom % N_ANT, 3, 1 + $urandom % 24,
                                            1 + $urandom % 6);
    else s = sized(1 + $urandom % 24, 1 + $urandom % 6);
    list.push_back(s);
  end
  post_jobs(list, ids);
  foreach (ids[i]) begin
    if (jobs[ids[i]].legal && jobs[ids[i]].ctx.kmode == KMODE_AUTO) legal_auto++;
  end
  check(legal_auto == 6 && !jobs[ids[7]].legal, $sformatf(
        "%0d legal AUTO jobs in the mix, the illegal one legal %0b", legal_auto, jobs[ids[7]].legal));
  retired += ids.size();
  wait_for(retired, "kauto mix");
  check_llr_untouched(ids[7], "illegal AUTO job in the mix");
  check_rest("kauto");
  finish_test();
endtask

// List read errors: LIST_ERR, no entry of the failed beat or later taken,
// every vector still out, and the bus-error event
task automatic test_pilot_err();
  int        ids[4];
  addr_t     l;
  int        bus_before;

  begin_test("pilot_err");
  setup_ring(addr_t'(40'hBB_0000_0000), 8);
  ids[0] = post(with_list(sized(32, 8), 200, LIST_ASCENDING), 0);
  ids[1] = post(with_list(sized(16, 4), 40, LIST_MIXED), 1);
  ids[2] = post(with_list(sized(20, 6), 100, LIST_EVERY), 2);
  ids[3] = post(sized(12, 2), 3);
  l = addr_t'(jobs[ids[0]].list_addr);
  u_mem.error_range(CH_READ, l + 10 * BEAT_BYTES, l + 12 * BEAT_BYTES, RESP_SLVERR);
  l = addr_t'(jobs[ids[2]].list_addr);
  u_mem.error_range(CH_READ, l, l + BEAT_BYTES, RESP_DECERR);
  bus_before = bus_err_events;
  set_head(4);
  set_enable(1'b1);
  wait_for(4, "pilot_err");
  check(jobs[ids[0]].list_err && !jobs[ids[1]].list_err && jobs[ids[2]].list_err &&
        !jobs[ids[3]].list_err && !jobs[ids[0]].y_err, "list read errors not returned where injected");
  check(marks_of(ids[0]) > 0 && marks_of(ids[0]) <= 80 && marks_of(ids[2]) == 0,
        $sformatf("marks after list errors: %0d and %0d", marks_of(ids[0]), marks_of(ids[2])));
  check(bus_err_events > bus_before, "no bus-error event for the list read errors");
  check_rest("pilot_err");
  finish_test();
endtask

// Lists that start just below a 4 KB line and run across it
task automatic test_pilot_pages();
  settings_t list[$];
  int        ids [$];
  int        ends_before;
  int        count;

  begin_test("pilot_pages");
  pct_page_edge = 100;
  ends_before = list_page_ends;
  setup_ring(addr_t'(40'hBC_0000_0000), 8);
  for (int n = 0; n < 4; n++) begin
    count = 200 + $urandom % 200;
    list.push_back(with_list(sized(64, 8), count, n % 2 == 0 ? LIST_ASCENDING : LIST_EVERY));
  end
  post_jobs(list, ids);
  set_enable(1'b1);
  wait_for(4, "pilot_pages");
  check(list_page_ends - ends_before >= 4, $sformatf(
        "only %0d list bursts ended at a 4 KB line", list_page_ends - ends_before));
  check_rest("pilot_pages");
  finish_test();
endtask

// A soft reset with list reads outstanding: the drain waits for them, and
// jobs posted again in the same slots read their own lists
task automatic test_pilot_soft();
  settings_t list  [$];
  int        old   [$];
  int        fresh [$];
  int        slot;
  int        guard = 0;
  settings_t s;

  begin_test("pilot_soft");
  setup_ring(addr_t'(40'hBD_0000_0000), 8);
  u_mem.extra_latency = 300;
  u_mem.extra_fixed = 1'b1;
  list.push_back(with_list(legal_settings(N_ANT, KCODES - 1, 64, 8), 400, LIST_ASCENDING));
  list.push_back(with_list(sized(32, 4), 128, LIST_EVERY));
  list.push_back(with_list(sized(12, 3), 20, LIST_MIXED));
  post_jobs(list, old);
  set_enable(1'b1);
  while (read_bursts[AXI_ID_LIST].size() < 1 && guard < 20000) begin
    @(negedge clk);
    guard++;
  end
  check(read_bursts[AXI_ID_LIST].size() >= 1, $sformatf(
        "%0d list reads outstanding at the soft reset", read_bursts[AXI_ID_LIST].size()));
  soft_reset();
  check(soft_req && read_bursts[AXI_ID_LIST].size() != 0, "drain ended before the list reads");
  wait_soft_end();
  foreach (old[i]) begin
    check(jobs[old[i]].cancelled, $sformatf("job %0d not cancelled", old[i]));
    add_stale(addr_t'(jobs[old[i]].h_addr), jobs[old[i]].h_beats);
    add_stale(addr_t'(jobs[old[i]].y_addr), jobs[old[i]].y_beats + jobs[old[i]].list_beats);
  end
  stale_watch = 1'b1;
  u_mem.extra_fixed = 1'b0;
  u_mem.extra_latency = 40;
  slot = head_reg;
  for (int n = 0; n < 4; n++) begin
    s = sized(4 + $urandom % 30, 1 + $urandom % 5);
    if (n != 2) s = with_list(s, 1 + $urandom % 4, n % 2 == 0 ? LIST_ASCENDING : LIST_MIXED);
    fresh.push_back(post(s, slot));
    slot = (slot + 1) % ring_n;
  end
  set_enable(1'b1);
  set_head(slot);
  wait_for(retired_count + fresh.size(), "pilot_soft, jobs after the soft reset");
  stale_watch = 1'b0;
  stale_spans.delete();
  check_rest("pilot_soft");
  finish_test();
endtask

function automatic bit selected(input string name);
  string item = "";
  if (test_list == "") return 1'b1;
  for (int i = 0; i <= test_list.len(); i++) begin
    if (i == test_list.len() || test_list[i] == ",") begin
      if (item == name) return 1'b1;
      item = "";
    end else begin
      item = {item, test_list.substr(i, i)};
    end
  end
  return 1'b0;
endfunction

initial begin
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("test=%s", test_list));
  void'($value$plusargs("random_rounds=%d", random_rounds));
  void'($value$plusargs("test_clocks=%d", test_clocks));
  trace = $test$plusargs("trace");
  void'($urandom(seed));
  rst_n = 1'b0;
  clocks(4);

  if (selected("regs")) test_regs();
  if (selected("streams")) test_streams();
  if (selected("wrap")) test_wrap();
  if (selected("full")) test_full();
  if (selected("dr5")) test_dr5();
  if (selected("desc_err")) test_desc_err();
  if (selected("read_err")) test_read_err();
  if (selected("llr_err")) test_llr_err();
  if (selected("status_err")) test_status_err();
  if (selected("dr4_write")) test_dr4_write();
  if (selected("dr4_read")) test_dr4_read();
  if (selected("r3")) test_r3();
  if (selected("block_reset")) test_block_reset();
  if (selected("same_clock")) test_same_clock();
  if (selected("soft_ring_writes")) test_soft_ring_writes();
  if (selected("size_in_drain")) test_size_in_drain();
  if (selected("held_address")) test_held_address();
  if (selected("one_slot")) test_one_slot();
  if (selected("illegal_between")) test_illegal_between();
  if (selected("status_in_drain")) test_status_in_drain();
  if (selected("soft_repost")) test_soft_repost();
  if (selected("late_llr_b")) test_late_llr_b();
  if (selected("priors")) test_priors();
  if (selected("prior_pages")) test_prior_pages();
  if (selected("prior_err")) test_prior_err();
  if (selected("prior_illegal")) test_prior_illegal();
  if (selected("prior_soft")) test_prior_soft();
  if (selected("read_priority")) test_read_priority();
  if (selected("prior_skip")) test_prior_skip();
  if (selected("no_starve")) test_no_starve();
  if (selected("pilot_list")) test_pilot_list();
  if (selected("pilot_illegal")) test_pilot_illegal();
  if (selected("pilot_err")) test_pilot_err();
  if (selected("pilot_pages")) test_pilot_pages();
  if (selected("pilot_soft")) test_pilot_soft();
  if (selected("kauto")) test_kauto();
  if (selected("random")) begin
    for (int r = 0; r < int'(random_rounds); r++) test_random(r);
  end
  // Random rounds of their own with half the jobs taking pilot lists, so that
  // the rounds above keep their seeds
  if (selected("pilot_random")) begin
    for (int r = 0; r < 6; r++) test_random(100 + r, 50);
  end
  if (selected("h_pace")) test_h_pace();

  check(u_h_rules.failures == 0 && u_y_rules.failures == 0 && u_p_rules.failures == 0,
        "stream rule assertions failed");
  $display("RESULT: %0d passed, %0d failed", passed, failed);
  $finish;
end
