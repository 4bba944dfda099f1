// Named build J tests, included into tb_top_j

task automatic test_jobs();
  int kinds;
  program_ring();
  enable_ring();
  run_jobs(0, jobs.size() - 1);

  case (test_name)
    "topj_wrap": begin
      check(wraps > 0, $sformatf("RING_HEAD wrapped %0d times", wraps));
      check(posted_live_max == ring_slots - 1, $sformatf(
            "ring filled to %0d of %0d descriptors", posted_live_max, ring_slots - 1));
      check(empties_seen > 0, "the ring ran empty during the run");
      write_refused(REG_RING_HEAD, 32'(ring_slots), "RING_HEAD above RING_SIZE");
      read_check(REG_RING_HEAD, 32'(sw_head), "RING_HEAD unchanged by the refused write");
    end
    "topj_errors": begin
      kinds = 0;
      foreach (jobs[n]) begin
        if (jobs[n].kind & KIND_DESC_ERR) kinds |= 1;
        if (jobs[n].kind & KIND_STATUS_ERR) kinds |= 2;
        if (jobs[n].status[STATUS_H_ERR_BIT]) kinds |= 4;
        if (jobs[n].status[STATUS_Y_ERR_BIT]) kinds |= 8;
        if (jobs[n].status[STATUS_LLR_ERR_BIT]) kinds |= 16;
      end
      check(kinds == 31, $sformatf("errors on descriptor, status, H, y and LLR (mask %0d)", kinds));
      check(error_responses >= 5, $sformatf("%0d error responses seen", error_responses));
    end
    default: ;
  endcase
  finish_checks();
endtask

// An illegal descriptor behind a long job retires after it
task automatic test_dr5();
  int long_job = -1;
  foreach (jobs[n]) begin
    if (long_job < 0 && n + 1 < jobs.size() && (jobs[n].kind & KIND_DATA) && jobs[n].records >= 256 &&
        !jobs[n+1].legal)
      long_job = n;
  end
  if (long_job < 0) $fatal(1, "topj_dr5 needs an illegal job behind a long one");

  program_ring();
  enable_ring();
  post_batch = jobs.size();
  run_jobs(0, jobs.size() - 1);
  check(jobs[long_job+1].fetch_cycle < jobs[long_job].status_b_cycle, $sformatf(
        "illegal job %0d fetched at clock %0d, before job %0d retired at clock %0d",
        long_job + 1,
        jobs[long_job+1].fetch_cycle,
        long_job,
        jobs[long_job].status_b_cycle
        ));
  check(jobs[long_job+1].status_b_cycle > jobs[long_job].status_b_cycle, $sformatf(
        "illegal job %0d retired after job %0d", long_job + 1, long_job));
  finish_checks();
endtask

// Soft reset, ENABLE refused during it and taken in the first clock after it,
// then a job posted on the next access
task automatic soft_reset_then_job(int job, string cut);
  logic [31:0] rdata;
  logic err;
  tb_beat_t seen;

  soft_reset_write();
  $display("soft reset at clock %0d during %s: %0d reads, %0d W beats owed, %0d writes in flight",
           soft_write_cycle, cut, reads_out, w_owed, writes_out);
  if (cut == "a write burst")
    check(w_owed > 0 && !w_queue[0].status && w_queue[0].sent > 0,
          "soft reset lands inside an LLR write burst");
  else if (cut == "a tracked job in mid-packet")
    check(jobs[job-1].records_seen < jobs[job-1].records, $sformatf(
          "soft reset lands with job %0d at %0d of %0d records", job - 1, jobs[job-1].records_seen,
          jobs[job-1].records));
  else check(reads_out > 0, "soft reset lands with reads in flight");
  write_refused(REG_RING_CTRL, 32'h1, "ENABLE during the soft reset");
  wait_soft_reset_end();

  check_pslverr = 1'b0;
  apb_access(1'b1, REG_RING_CTRL, 32'h1, rdata, err);
  check_pslverr = 1'b1;
  check_soft_end_clock("ENABLE write after the soft reset");
  check(err === 1'b0, "ENABLE taken in the first clock after the soft reset");
  no_issue = 1'b0;
  read_check(REG_RING_CTRL, 32'h1, "RING_CTRL.ENABLE set by the write after the soft reset");

  // Cancelled jobs leave the walks, and the next job goes on the next access
  foreach (jobs[n]) begin
    if (jobs[n].state == JOB_POSTED) begin
      seen = u_mem.peek_beat(slot_addr(jobs[n].slot));
      check(seen === jobs[n].desc, $sformatf("cancelled job %0d: descriptor and status untouched", n
            ));
      posted_live--;
      if (jobs[n].kind & KIND_DATA) begin
        int_may[INT_PACKET_DONE] = 1'b1;
        int_may[INT_CTX_TAKEN]   = 1'b1;
      end
    end
  end
  phase_soft_reset(soft_end_cycle - SOFT_RESET_CYCLES);
  monitor_cancel();
  sw_tail   = sw_head;
  post_next = job;
  post_jobs(1, job);

  // The next job's first update is hundreds of clocks away
  if (pilot_files) phase_check("after the soft reset");
endtask

task automatic test_dr4();
  if (jobs.size() < 6) $fatal(1, "topj_dr4 needs six jobs");
  program_ring();
  enable_ring();

  // Soft reset inside an LLR burst, with W ready held low most of the time
  post_next = 0;
  post_jobs(2, 1);
  while (jobs[0].llr_bursts == 0) begin
    wait_clocks(4);
  end
  u_mem.pct_w = 5;
  while (!w_mid_burst) @(posedge clk);
  soft_reset_then_job(2, "a write burst");
  u_mem.pct_w = mem_ready;
  wait_retired();

  // Soft reset with reads in flight at the longest latency
  memory_knobs(mem_ready, mem_latency, 300);
  u_mem.extra_fixed = 1'b1;
  post_next = 3;
  post_jobs(2, 4);
  while (jobs[3].y_read == 0 || reads_out == 0) begin
    @(posedge clk);
    if (jobs[3].state != JOB_POSTED) $fatal(1, "job 3 retired before its y reads were caught");
  end
  soft_reset_then_job(5, "reads at the longest latency");
  wait_retired();
  u_mem.extra_fixed = 1'b0;
  memory_knobs(mem_ready, mem_latency, mem_extra);
  finish_checks();
endtask

// RING_TAIL 2, RING_HEAD 5 and job 2 half done when the soft reset comes.
// Nothing may run again until software sets ENABLE.
task automatic test_r3();
  int before_ar;
  int before_aw;
  if (jobs.size() < 6) $fatal(1, "topj_r3 needs six jobs");
  if (ring_start != 0 || ring_slots < 7) $fatal(1, "topj_r3 needs a ring of 7 slots from slot 0");

  program_ring();
  enable_ring();
  post_next = 0;
  post_jobs(5, 4);
  while (sw_tail != 2) begin
    wait_clocks(poll_gap);
    poll_tail();
  end
  while (jobs[2].records_seen < jobs[2].records / 2) @(posedge clk);
  read_check(REG_RING_TAIL, 32'd2, "RING_TAIL with job 2 half done");
  read_check(REG_RING_HEAD, 32'd5, "RING_HEAD with job 2 half done");
  check(jobs[2].records_seen < jobs[2].records, $sformatf(
        "job 2 cut in mid-run at %0d of %0d records", jobs[2].records_seen, jobs[2].records));
  soft_reset();
  clear_counters();
  clear_interrupts();

  // No address at all while ENABLE is clear, even with a job posted
  before_ar = ar_count;
  before_aw = aw_count;
  wait_clocks(1000);
  post_next = 5;
  post_jobs(1, 5);
  wait_clocks(1000);
  check(ar_count == before_ar && aw_count == before_aw, $sformatf(
        "no address issued before ENABLE (%0d reads, %0d writes)",
        ar_count - before_ar,
        aw_count - before_aw
        ));
  read_check(REG_RING_FETCH, 32'd5, "RING_FETCH stays at 5 while ENABLE is clear");
  read_check(REG_RING_TAIL, 32'd5, "RING_TAIL stays at 5 while ENABLE is clear");
  read_check(REG_JOB_STATUS, 32'h0, "JOB_STATUS idle while ENABLE is clear");
  check(jobs[5].fetched == 0, "job 5 not fetched before ENABLE");

  enable_ring();
  wait_retired();
  check(jobs[5].state == JOB_RETIRED, "job 5 runs once ENABLE is set");
  for (int n = 2; n <= 4; n++)
    check(jobs[n].state == JOB_CANCELLED && jobs[n].status_b_cycle < 0, $sformatf(
          "job %0d cancelled without a status write", n));
  finish_checks();
endtask

// Block reset in mid-traffic, an APB access in its first clock after, then jobs
task automatic test_reset();
  int split;
  longint first_clock;
  if (jobs.size() < 4) $fatal(1, "topj_reset needs four jobs");
  split = 3;
  program_ring();
  enable_ring();
  post_next = 0;
  post_jobs(split, split - 1);
  while (jobs[1].records_seen < jobs[1].records / 2) begin
    wait_clocks(poll_gap);
    poll_tail();
  end
  $display("i_rst_n asserted at clock %0d, job 1 at %0d of %0d records", cycle,
           jobs[1].records_seen, jobs[1].records);

  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  foreach (jobs[n]) if (jobs[n].state == JOB_POSTED) posted_live--;
  monitor_cancel();
  sw_head = 0;
  sw_tail = 0;
  wraps   = 0;
  counter_sum.delete();
  total_vectors = 0;
  total_packets = 0;
  total_rank = 0;
  total_ped_sat = 0;
  total_clip = 0;
  total_zsat = 0;
  int_must = '0;
  int_may = '0;
  errors_at_clear = error_responses;
  no_issue = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  first_clock = cycle + 1;

  // First clock after the reset
  read_check(REG_RING_TAIL, 32'h0, "RING_TAIL in the first clock after i_rst_n");
  check(
      u_apb.setup_cycle == first_clock, $sformatf(
      "APB setup at clock %0d, the first clock after i_rst_n is %0d", u_apb.setup_cycle, first_clock
      ));
  read_check(REG_RING_HEAD, 32'h0, "RING_HEAD reset");
  read_check(REG_RING_FETCH, 32'h0, "RING_FETCH reset");
  read_check(REG_RING_BASE_LO, 32'h0, "RING_BASE_LO reset");
  read_check(REG_RING_SIZE, 32'h0, "RING_SIZE reset");
  read_check(REG_RING_CTRL, 32'h0, "RING_CTRL reset");
  read_check(REG_JOB_STATUS, 32'h0, "JOB_STATUS reset");
  read_check(REG_INT_STATUS, 32'h0, "INT_STATUS reset");
  read_check(REG_CNT_VECTORS, 32'h0, "CNT_VECTORS reset");
  read_check(REG_STATUS, STATUS_RESET, "STATUS reset");

  ring_start = 0;
  program_ring();
  enable_ring();
  run_jobs(split, jobs.size() - 1);
  finish_checks();
endtask

// Ring register map, access rules and ENABLE
task automatic test_regs();
  logic [31:0] value;
  logic [31:0] rdata;
  logic err;
  logic [APB_ADDR_W-1:0] unmapped[4] = '{12'h081, 12'h08E, 12'h0A0, 12'h0FC};

  if (jobs.size() < 3) $fatal(1, "topj_regs needs three jobs");

  // Reset values
  read_check(REG_ID, ID_VALUE, "ID");
  read_check(REG_BUILD, BUILD_VALUE | BUILD_J_BIT, "BUILD of build J");
  read_check(REG_STATUS, STATUS_RESET, "STATUS reset");
  read_check(REG_INT_STATUS, 32'h0, "INT_STATUS reset");
  for (int a = int'(REG_RING_BASE_LO); a <= int'(REG_JOB_STATUS); a += 4)
    read_check(a[APB_ADDR_W-1:0], 32'h0, $sformatf("ring register 0x%03h reset", a));

  // Settings and COMMIT are not mapped, every job brings its own
  check_pslverr = 1'b0;
  for (int a = int'(REG_CFG_MODE); a <= int'(REG_COMMIT); a += 4) begin
    apb_access(1'b1, a[APB_ADDR_W-1:0], 32'h0000_0011, value, err);
    check(err === 1'b1, $sformatf("PSLVERR on a write of 0x%03h", a));
    apb_access(1'b0, a[APB_ADDR_W-1:0], 32'h0, value, err);
    check(err === 1'b1 && value === 32'h0, $sformatf(
          "read of 0x%03h: PSLVERR %b, data 0x%08h", a, err, value));
  end
  check_pslverr = 1'b1;
  read_check(REG_STATUS, STATUS_RESET, "STATUS after the settings writes");
  apb_write(REG_INT_ENABLE, 32'hFFFF_FFFF);
  read_check(REG_INT_ENABLE, INT_ALL, "INT_ENABLE has bits 6:0");
  apb_write(REG_INT_ENABLE, 32'h0);

  // Field widths
  apb_write(REG_RING_BASE_LO, 32'hFFFF_FFFF);
  read_check(REG_RING_BASE_LO, 32'hFFFF_FFC0, "RING_BASE_LO keeps bits 31:6");
  apb_write(REG_RING_BASE_HI, 32'hFFFF_FFFF);
  read_check(REG_RING_BASE_HI, 32'h0000_00FF, "RING_BASE_HI keeps bits 7:0");
  apb_write(REG_RING_SIZE, 32'hFFFF_FFFF);
  read_check(REG_RING_SIZE, 32'h0000_0FFF, "RING_SIZE keeps bits 11:0");
  apb_write(REG_RING_HEAD, 32'h0000_0ABC);
  read_check(REG_RING_HEAD, 32'h0000_0ABC, "RING_HEAD write");
  apb_write(REG_RING_HEAD, 32'h0);

  // Read-only ring registers ignore writes
  apb_write(REG_RING_TAIL, 32'h0000_0123);
  apb_write(REG_RING_FETCH, 32'h0000_0123);
  apb_write(REG_JOB_STATUS, 32'hFFFF_FFFF);
  read_check(REG_RING_TAIL, 32'h0, "RING_TAIL after a write");
  read_check(REG_RING_FETCH, 32'h0, "RING_FETCH after a write");
  read_check(REG_JOB_STATUS, 32'h0, "JOB_STATUS after a write");

  // Addresses off the map
  check_pslverr = 1'b0;
  foreach (unmapped[i]) begin
    apb_access(1'b0, unmapped[i], 32'h0, value, err);
    check(err === 1'b1, $sformatf("PSLVERR on a read of 0x%03h", unmapped[i]));
    apb_access(1'b1, unmapped[i], 32'hFFFF_FFFF, value, err);
    check(err === 1'b1, $sformatf("PSLVERR on a write of 0x%03h", unmapped[i]));
  end
  check_pslverr = 1'b1;
  read_check(REG_RING_SIZE, 32'h0000_0FFF, "RING_SIZE after writes off the map");

  // RING_HEAD above RING_SIZE
  apb_write(REG_RING_SIZE, 32'd7);
  write_refused(REG_RING_HEAD, 32'd8, "RING_HEAD of 8 with RING_SIZE 7");
  read_check(REG_RING_HEAD, 32'h0, "RING_HEAD unchanged by the refused write");
  apb_write(REG_RING_HEAD, 32'd7);
  read_check(REG_RING_HEAD, 32'd7, "RING_HEAD of 7 with RING_SIZE 7");

  // An accepted RING_SIZE write starts the ring again at slot 0
  apb_write(REG_RING_SIZE, 32'd7);
  read_check(REG_RING_HEAD, 32'h0, "RING_HEAD cleared by a RING_SIZE write");
  read_check(REG_RING_TAIL, 32'h0, "RING_TAIL cleared by a RING_SIZE write");
  read_check(REG_RING_FETCH, 32'h0, "RING_FETCH cleared by a RING_SIZE write");

  // Base and size are locked while ENABLE is set
  apb_write(REG_RING_CTRL, 32'h1);
  read_check(REG_RING_CTRL, 32'h1, "RING_CTRL.ENABLE set");
  write_refused(REG_RING_BASE_LO, 32'h0000_1000, "RING_BASE_LO write while ENABLE is set");
  write_refused(REG_RING_BASE_HI, 32'h0000_0001, "RING_BASE_HI write while ENABLE is set");
  write_refused(REG_RING_SIZE, 32'd3, "RING_SIZE write while ENABLE is set");
  read_check(REG_RING_BASE_LO, 32'hFFFF_FFC0, "RING_BASE_LO unchanged");
  read_check(REG_RING_BASE_HI, 32'h0000_00FF, "RING_BASE_HI unchanged");
  read_check(REG_RING_SIZE, 32'd7, "RING_SIZE unchanged");

  // ENABLE refused during a soft reset, which also clears it
  soft_reset_write();
  write_refused(REG_RING_CTRL, 32'h1, "ENABLE write during a soft reset");
  wait_soft_reset_end();
  apb_read(REG_STATUS, value);
  check_soft_end_clock("STATUS read after the soft reset");
  check_value(value, STATUS_RESET, "STATUS in the first clock after the soft reset");
  read_check(REG_RING_CTRL, 32'h0, "ENABLE clear after the soft reset");
  no_issue = 1'b0;

  // Jobs: BUSY while the first runs, base and size locked by it, and no fetch
  // after ENABLE is cleared
  program_ring();
  enable_ring();
  post_next = 0;
  post_jobs(1, 0);
  while (!jobs[0].fetched) @(posedge clk);
  disable_ring();
  apb_read(REG_JOB_STATUS, value);
  check(value[JOB_STATUS_BUSY_BIT] === 1'b1 && value[3:0] == 4'd1, $sformatf(
        "JOB_STATUS with one job fetched: 0x%08h", value));
  write_refused(REG_RING_BASE_LO, ring_base[31:0], "RING_BASE_LO write while BUSY");
  write_refused(REG_RING_SIZE, 32'(ring_slots - 1), "RING_SIZE write while BUSY");
  post_jobs(1, 1);
  wait_retired_first();
  wait_clocks(1000);
  check(!jobs[1].fetched, "no fetch while ENABLE is clear");
  read_check(REG_JOB_STATUS, 32'h0, "JOB_STATUS idle once the fetched job retired");
  enable_ring();
  post_jobs(jobs.size(), jobs.size() - 1);
  wait_retired();
  finish_checks();
endtask

// Waits for job 0 alone while later jobs stay posted
task automatic wait_retired_first();
  while (jobs[0].state != JOB_RETIRED) begin
    wait_clocks(poll_gap);
    poll_tail();
  end
endtask

// PRIOR_ADDR breaks the address rule: not a multiple of 64 or a bit above bit 39
function automatic bit prior_addr_illegal(int n);
  logic [63:0] addr;
  addr = jobs[n].desc[8*DESC_PRIOR_ADDR+:64];
  return addr[5:0] != 0 || addr[63:AXI_ADDR_W] != 0;
endfunction

function automatic bit job_apriori(int n);
  return jobs[n].desc[8*DESC_MODE+MODE_APRIORI_BIT];
endfunction

// Prior reads with error responses and at 4 KB boundaries, an illegal
// PRIOR_ADDR behind a long legal job, and an illegal PRIOR_ADDR that a job
// without APRIORI ignores
task automatic test_prior_errors();
  int behind = -1;
  int ignored = -1;
  int prior_errors = 0;

  foreach (jobs[n]) begin
    if (behind < 0 && n > 0 && job_apriori(n) && prior_addr_illegal(n) && !jobs[n].legal &&
        jobs[n-1].legal && jobs[n-1].records >= 256)
      behind = n;
    if (ignored < 0 && !job_apriori(n) && prior_addr_illegal(n) && (jobs[n].kind & KIND_DATA))
      ignored = n;
    if (jobs[n].status[STATUS_PRIOR_ERR_BIT]) prior_errors++;
  end
  if (behind < 0) $fatal(1, "topj_prior_errors needs an illegal PRIOR_ADDR behind a long legal job");
  if (ignored < 0) $fatal(1, "topj_prior_errors needs a job without APRIORI and an illegal PRIOR_ADDR");
  check(prior_errors > 0, "the case has jobs with PRIOR_ERR");

  program_ring();
  enable_ring();
  run_jobs(0, jobs.size() - 1);

  check(jobs[behind].fetch_cycle < jobs[behind-1].status_b_cycle, $sformatf(
        "job %0d with an illegal PRIOR_ADDR fetched at clock %0d, before job %0d retired at clock %0d",
        behind,
        jobs[behind].fetch_cycle,
        behind - 1,
        jobs[behind-1].status_b_cycle
        ));
  check(jobs[behind].status[STATUS_ILLEGAL_BIT] && jobs[behind].status[63:32] == 0, $sformatf(
        "job %0d retires ILLEGAL with no vectors, status 0x%016h", behind, jobs[behind].status));
  check(!jobs[ignored].status[STATUS_ILLEGAL_BIT] && jobs[ignored].prior_read == 0, $sformatf(
        "job %0d without APRIORI ignores its PRIOR_ADDR (status 0x%016h, %0d prior beats read)",
        ignored,
        jobs[ignored].status,
        jobs[ignored].prior_read
        ));
  $display("%0d prior bursts cut short by a 4 KB boundary", prior_page_splits);
  check(prior_page_splits > 0, $sformatf(
        "%0d prior bursts end at a 4 KB boundary", prior_page_splits));
  check(error_responses > 0, $sformatf("%0d error responses seen", error_responses));
  finish_checks();
endtask

// Soft reset with prior reads in flight at the longest latency, then i_rst_n
// in mid-traffic with an APB access in the first clock after it
task automatic test_prior_reset();
  int first;
  longint first_clock;

  if (jobs.size() < 7) $fatal(1, "topj_prior_reset needs seven jobs");
  program_ring();
  enable_ring();

  memory_knobs(mem_ready, mem_latency, 300);
  u_mem.extra_fixed = 1'b1;
  post_next = 0;
  post_jobs(2, 1);
  while (!(jobs[0].prior_read > 0 && u_mem.reads_outstanding_id(AXI_ID_PRIOR) > 0)) begin
    @(posedge clk);
    if (jobs[0].state != JOB_POSTED) $fatal(1, "job 0 retired before its prior reads were caught");
  end
  $display("soft reset with %0d prior reads in flight", u_mem.reads_outstanding_id(AXI_ID_PRIOR));
  check(u_mem.reads_outstanding_id(AXI_ID_PRIOR) > 0, "prior reads in flight at the soft reset");
  soft_reset_then_job(2, "prior reads at the longest latency");
  wait_retired();
  u_mem.extra_fixed = 1'b0;
  memory_knobs(mem_ready, mem_latency, mem_extra);

  // i_rst_n while job 4's priors stream
  first = 3;
  post_next = first;
  post_jobs(2, first + 1);
  while (jobs[first+1].prior_read == 0 || jobs[first+1].records_seen < jobs[first+1].records / 2)
  begin
    wait_clocks(poll_gap);
    poll_tail();
    if (jobs[first+1].state != JOB_POSTED) $fatal(1, "job %0d retired before the reset", first + 1);
  end
  $display("i_rst_n asserted at clock %0d, job %0d at %0d of %0d records", cycle, first + 1,
           jobs[first+1].records_seen, jobs[first+1].records);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  foreach (jobs[n]) if (jobs[n].state == JOB_POSTED) posted_live--;
  monitor_cancel();
  sw_head = 0;
  sw_tail = 0;
  counter_sum.delete();
  total_vectors = 0;
  total_packets = 0;
  total_rank = 0;
  total_ped_sat = 0;
  total_clip = 0;
  total_zsat = 0;
  int_must = '0;
  int_may = '0;
  errors_at_clear = error_responses;
  no_issue = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  first_clock = cycle + 1;

  read_check(REG_STATUS, STATUS_RESET, "STATUS in the first clock after i_rst_n");
  check(
      u_apb.setup_cycle == first_clock, $sformatf(
      "APB setup at clock %0d, the first clock after i_rst_n is %0d", u_apb.setup_cycle, first_clock
      ));
  read_check(REG_RING_TAIL, 32'h0, "RING_TAIL reset");
  read_check(REG_JOB_STATUS, 32'h0, "JOB_STATUS reset");

  ring_start = 0;
  program_ring();
  enable_ring();
  run_jobs(first + 2, jobs.size() - 1);
  finish_checks();
endtask

// Jobs with pilot lists, and the corners each case must reach
task automatic test_pilot_jobs();
  int with_list = 0;
  int empty_list = 0;
  int untracked = 0;
  int illegal_count = 0;
  int marked = 0;
  int skipped = 0;
  int list_errors = 0;
  int with_priors = 0;

  foreach (jobs[n]) begin
    if (!(jobs[n].kind & KIND_DATA)) begin
      if (job_pilot(n) && !jobs[n].legal && jobs[n].status[STATUS_ILLEGAL_BIT] &&
          job_pilot_count(n) > jobs[n].tones * jobs[n].symbols)
        illegal_count++;
      continue;
    end
    if (!job_pilot(n)) untracked++;
    else if (jobs[n].list_beats == 0) empty_list++;
    else with_list++;
    if (jobs[n].status[STATUS_PILOT_BIT]) marked++;
    if (jobs[n].status[STATUS_PILOT_ERR_BIT]) skipped++;
    if (jobs[n].status[STATUS_LIST_ERR_BIT]) list_errors++;
    if (job_pilot(n) && job_apriori(n)) with_priors++;
  end
  $display("STAT %s: %0d jobs with a list, %0d PILOT jobs without one, %0d without PILOT, %0d illegal by their count; PILOT on %0d, PILOT_ERR on %0d, LIST_ERR on %0d, %0d with APRIORI",
           test_name, with_list, empty_list, untracked, illegal_count, marked, skipped, list_errors,
           with_priors);
  check(with_list > 0 && marked > 0, "the case has jobs with pilot lists that mark vectors");

  program_ring();
  enable_ring();
  run_jobs(0, jobs.size() - 1);

  case (test_name)
    "topj_pilot": begin
      check(untracked > 0 && empty_list > 0, "jobs without PILOT and a PILOT job with no list");
      check(phase_reads >= 8 * (with_list + 1), $sformatf(
            "PILOT_PHASE read after every job (%0d reads)", phase_reads));
    end
    "topj_pilot_skip": begin
      check(skipped > 0 && illegal_count > 0, "jobs with PILOT_ERR and a count above the vectors");
      check(list_page_splits > 0, $sformatf(
            "%0d list bursts end at a 4 KB boundary", list_page_splits));
    end
    "topj_pilot_errors": begin
      check(list_errors > 0 && error_responses > 0, $sformatf(
            "jobs with LIST_ERR (%0d) and error responses (%0d)", list_errors, error_responses));
      check(list_page_splits > 0, $sformatf(
            "%0d list bursts end at a 4 KB boundary", list_page_splits));
    end
    "topj_pilot_prior", "topj_pilot_prior_rate_full":
    check(with_priors > 0, "jobs with APRIORI and PILOT together");
    "topj_small_pilot":
    check(skipped > 0 && list_errors > 0 && illegal_count > 0,
          "jobs with PILOT_ERR, LIST_ERR and a count above the vectors");
    default: ;
  endcase
  $display("%0d list bursts cut short by a 4 KB boundary", list_page_splits);
  finish_checks();
  check(admit_unplaced == 0, $sformatf("%0d admissions beyond the vectors of the jobs fetched", admit_unplaced));
  $display("STAT %s: %0d PILOT_PHASE reads, %0d wrong, %0d writes kept and %0d dropped by soft resets",
           test_name, phase_reads, phase_failures, phase_writes_kept, phase_writes_dropped);
endtask

// Soft reset with pilot list reads in flight at the longest latency and ENABLE
// in the first clock after it, then i_rst_n with list reads in flight and
// PILOT_PHASE read in the first clock after it, then a soft reset in the third
// symbol of a tracked job
task automatic test_pilot_reset();
  int first;
  int cut;
  longint first_clock;

  if (jobs.size() < 9) $fatal(1, "topj_pilot_reset needs nine jobs");
  program_ring();
  enable_ring();

  memory_knobs(mem_ready, mem_latency, 300);
  u_mem.extra_fixed = 1'b1;
  post_next = 0;
  post_jobs(2, 1);
  while (!(jobs[0].list_read > 0 && u_mem.reads_outstanding_id(LIST_READ_ID) > 0)) begin
    @(posedge clk);
    if (jobs[0].state != JOB_POSTED) $fatal(1, "job 0 retired before its list reads were caught");
  end
  $display("soft reset with %0d list reads in flight", u_mem.reads_outstanding_id(LIST_READ_ID));
  check(u_mem.reads_outstanding_id(LIST_READ_ID) > 0, "list reads in flight at the soft reset");
  soft_reset_then_job(2, "list reads at the longest latency");
  wait_retired();
  phase_check_idle("after the soft reset and job 2");
  u_mem.extra_fixed = 1'b0;
  memory_knobs(mem_ready, mem_latency, mem_extra);

  // i_rst_n while job 4's list is read, with job 3 in its y
  first = 3;
  post_next = first;
  post_jobs(2, first + 1);
  while (!(jobs[first+1].list_read > 0 && u_mem.reads_outstanding_id(LIST_READ_ID) > 0)) begin
    @(posedge clk);
    if (jobs[first+1].state != JOB_POSTED) $fatal(1, "job %0d retired before the reset", first + 1);
  end
  $display("i_rst_n asserted at clock %0d with %0d list reads in flight, job %0d at %0d of %0d records",
           cycle, u_mem.reads_outstanding_id(LIST_READ_ID), first, jobs[first].records_seen,
           jobs[first].records);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  foreach (jobs[n]) if (jobs[n].state == JOB_POSTED) posted_live--;
  monitor_cancel();
  phase_reset_all();
  sw_head = 0;
  sw_tail = 0;
  counter_sum.delete();
  total_vectors = 0;
  total_packets = 0;
  total_rank = 0;
  total_ped_sat = 0;
  total_clip = 0;
  total_zsat = 0;
  int_must = '0;
  int_may = '0;
  errors_at_clear = error_responses;
  no_issue = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  first_clock = cycle + 1;

  read_check(REG_PILOT_PHASE0, 32'h0, "PILOT_PHASE0 in the first clock after i_rst_n");
  check(
      u_apb.setup_cycle == first_clock, $sformatf(
      "APB setup at clock %0d, the first clock after i_rst_n is %0d", u_apb.setup_cycle, first_clock
      ));
  phase_check("after i_rst_n");
  read_check(REG_STATUS, STATUS_RESET, "STATUS after i_rst_n");
  read_check(REG_RING_TAIL, 32'h0, "RING_TAIL reset");
  read_check(REG_JOB_STATUS, 32'h0, "JOB_STATUS reset");

  ring_start = 0;
  program_ring();
  enable_ring();
  run_jobs(first + 2, first + 3);

  // The updates run on through the drain, and PILOT_PHASE keeps the writes up
  // to the first clock of the data path reset. The cut job's vectors that
  // left are counted, so the counters are checked before it and cleared after.
  if (check_counters) check_all_counters();
  cut = first + 4;
  post_next = cut;
  post_jobs(1, cut);
  while (!(job_admit_cycle.exists(cut) && job_admit_cycle[cut].size() >= 5 * jobs[cut].tones / 2)) begin
    @(posedge clk);
    if (jobs[cut].state != JOB_POSTED) $fatal(1, "job %0d retired before the soft reset", cut);
  end
  soft_reset_then_job(cut + 1, "a tracked job in mid-packet");
  clear_counters();
  wait_retired();
  phase_check_idle($sformatf("after the soft reset and job %0d", cut + 1));
  finish_checks();
  check(admit_unplaced == 0, $sformatf("%0d admissions beyond the vectors of the jobs fetched", admit_unplaced));
  $display("STAT %s: %0d PILOT_PHASE reads, %0d wrong, %0d writes kept and %0d dropped by soft resets",
           test_name, phase_reads, phase_failures, phase_writes_kept, phase_writes_dropped);
endtask

// Per-tone K

function automatic bit job_auto(int n);
  return int'(jobs[n].desc[8*DESC_MODE+4+:2]) == K_CODE_AUTO;
endfunction

// The settings bits of a descriptor: T16 and T4 in QAM bits 30:16, SHARE16 in
// RANK_THRESH bits 22:16, with the other upper bits ignored
function automatic logic [31:0] job_ksel_bits(int n);
  return {jobs[n].desc[8*DESC_QAM+16+:16] & 16'h7F7F, jobs[n].desc[8*DESC_RANK_THRESH+16+:16] & 16'h007F};
endfunction

// AUTO jobs among fixed-K ones. The case must hold what its name promises:
// an illegal AUTO descriptor and a fixed-K one with those bits set, or an
// AUTO job with an H read error.
task automatic test_kauto_jobs();
  int auto_jobs = 0;
  int illegal_auto = 0;
  int fixed_junk = 0;
  int auto_h_error = 0;

  foreach (jobs[n]) begin
    if (job_auto(n) && (jobs[n].kind & KIND_DATA)) auto_jobs++;
    if (job_auto(n) && !jobs[n].legal && (jobs[n].kind & KIND_DESC_ERR) == 0) illegal_auto++;
    if (!job_auto(n) && jobs[n].legal && job_ksel_bits(n) != 0) fixed_junk++;
    if (job_auto(n) && jobs[n].status[STATUS_H_ERR_BIT]) auto_h_error++;
  end
  $display("STAT %s: %0d AUTO jobs with data, %0d illegal AUTO descriptors, %0d fixed-K with settings bits, %0d AUTO with an H read error",
           test_name, auto_jobs, illegal_auto, fixed_junk, auto_h_error);
  check(kauto_case && auto_jobs > 0, "the case has AUTO jobs and the K=4 and K=16 counts");
  if (test_name == "topj_kauto")
    check(illegal_auto > 0 && fixed_junk > 0,
          "an illegal AUTO descriptor and a fixed-K descriptor with settings bits set");
  if (test_name == "topj_kauto_errors") check(auto_h_error > 0, "an AUTO job with an H read error");
  program_ring();
  enable_ring();
  run_jobs(0, jobs.size() - 1);
  finish_checks();
endtask

// A soft reset and then i_rst_n, each while an AUTO job is half written, each
// followed by an access in the first clock after it
task automatic test_kauto_reset();
  longint first_clock;

  if (jobs.size() < 8 || !job_auto(1) || !job_auto(5))
    $fatal(1, "topj_kauto_reset needs eight jobs, jobs 1 and 5 AUTO");
  program_ring();
  enable_ring();
  post_next = 0;
  post_jobs(3, 2);
  while (jobs[1].records_seen < jobs[1].records / 2) begin
    wait_clocks(poll_gap);
    poll_tail();
  end
  $display("soft reset at clock %0d, AUTO job 1 at %0d of %0d records", cycle,
           jobs[1].records_seen, jobs[1].records);
  soft_reset();
  clear_counters();
  enable_ring();
  run_jobs(3, 3);

  post_next = 4;
  post_jobs(2, 5);
  while (jobs[5].records_seen < jobs[5].records / 2) begin
    wait_clocks(poll_gap);
    poll_tail();
  end
  $display("i_rst_n asserted at clock %0d, AUTO job 5 at %0d of %0d records", cycle,
           jobs[5].records_seen, jobs[5].records);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  foreach (jobs[n]) if (jobs[n].state == JOB_POSTED) posted_live--;
  monitor_cancel();
  sw_head = 0;
  sw_tail = 0;
  wraps   = 0;
  counter_sum.delete();
  total_vectors = 0;
  total_packets = 0;
  total_rank = 0;
  total_ped_sat = 0;
  total_clip = 0;
  total_zsat = 0;
  total_k4 = 0;
  total_k16 = 0;
  int_must = '0;
  int_may = '0;
  errors_at_clear = error_responses;
  no_issue = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  first_clock = cycle + 1;

  read_check(REG_CNT_K4, 32'h0, "CNT_K4 in the first clock after i_rst_n");
  check(u_apb.setup_cycle == first_clock, $sformatf(
        "APB setup at clock %0d, the first clock after i_rst_n is %0d", u_apb.setup_cycle, first_clock));
  read_check(REG_CNT_K16, 32'h0, "CNT_K16 cleared by i_rst_n");
  read_check(REG_STATUS, STATUS_RESET, "STATUS reset");
  ring_start = 0;
  program_ring();
  enable_ring();
  run_jobs(6, jobs.size() - 1);
  finish_checks();
endtask
