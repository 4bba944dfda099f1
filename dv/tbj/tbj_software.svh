// Driver software of the build J testbench, included into tb_top_j

tb_random software_random;

function automatic void memory_knobs(int unsigned ready, int unsigned latency, int unsigned extra);
  u_mem.pct_ar        = ready;
  u_mem.pct_r         = ready;
  u_mem.pct_aw        = ready;
  u_mem.pct_w         = ready;
  u_mem.pct_b         = ready;
  u_mem.base_latency  = latency;
  u_mem.extra_latency = extra;
  u_mem.reorder       = mem_reorder;
  u_mem.interleave    = mem_interleave;
  u_mem.turns         = mem_turns;
endfunction

// APB
bit check_pslverr = 1'b1;

task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
  u_apb.access(write, addr, wdata, rdata, err);
  if (trace)
    $display(
        "trace %0d: APB %s 0x%03h %08h%s",
        u_apb.setup_cycle,
        write ? "write" : "read ",
        addr,
        write ? wdata : rdata,
        err ? " PSLVERR" : ""
    );
  if (check_pslverr && err !== 1'b0) begin
    failed++;
    $error("PSLVERR on %s of 0x%03h", write ? "write" : "read", addr);
  end
endtask

task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value);
  logic [31:0] rdata;
  logic err;
  apb_access(1'b1, addr, value, rdata, err);
endtask

task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] value);
  logic err;
  apb_access(1'b0, addr, 32'h0, value, err);
endtask

task automatic read_check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                          input string what);
  logic [31:0] value;
  apb_read(addr, value);
  check_value(value, expected, what);
endtask

// Access expected to be refused with PSLVERR
task automatic write_refused(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                             input string what);
  logic [31:0] rdata;
  logic err;
  bit saved;
  saved = check_pslverr;
  check_pslverr = 1'b0;
  apb_access(1'b1, addr, value, rdata, err);
  check_pslverr = saved;
  check(err === 1'b1, $sformatf("%s refused with PSLVERR", what));
endtask

task automatic wait_clocks(int n);
  repeat (n) @(posedge clk);
endtask

// Bits without a counter-hypothesis in the model's search. agree.txt gives
// per LLR record the bytes whose bit no path has at 1 and those whose bit no
// path has at 0, which must hold +CLIP and -CLIP of the job.
logic [RECORD_BYTES-1:0] agree_zero[$];
logic [RECORD_BYTES-1:0] agree_one[$];
int unsigned agree_clipped = 0;
int unsigned agree_failures = 0;

// Interrupt events: bits that must be set and bits that may be set
logic [31:0] int_must = '0;
logic [31:0] int_may = '0;
int errors_at_clear = 0;
longint head_write_cycle = -1;

// Statistics since the counters were last cleared
longint total_vectors = 0;
longint total_packets = 0;
longint total_rank = 0;
longint total_ped_sat = 0;
longint total_clip = 0;
longint total_zsat = 0;
longint total_k4 = 0;
longint total_k16 = 0;
longint counter_sum[int];
bit counters_exact = 1'b1;

task automatic read_counter(logic [APB_ADDR_W-1:0] addr);
  logic [31:0] value;
  apb_read(addr, value);
  if (!counter_sum.exists(int'(addr))) counter_sum[int'(addr)] = 0;
  counter_sum[int'(addr)] += value;
endtask

task automatic clear_counters();
  for (int a = int'(REG_CNT_VECTORS); a <= int'(REG_CNT_STALL); a += 4)
    read_counter(a[APB_ADDR_W-1:0]);
  if (kauto_case) begin
    read_counter(REG_CNT_K4);
    read_counter(REG_CNT_K16);
  end
  counter_sum.delete();
  total_k4 = 0;
  total_k16 = 0;
  total_vectors = 0;
  total_packets = 0;
  total_rank = 0;
  total_ped_sat = 0;
  total_clip = 0;
  total_zsat = 0;
endtask

task automatic check_counter(logic [APB_ADDR_W-1:0] addr, longint expected, string name);
  read_counter(addr);
  check(counter_sum[int'(addr)] == expected, $sformatf(
        "%s: reads add up to %0d, expected %0d", name, counter_sum[int'(addr)], expected));
endtask

task automatic check_all_counters();
  check_counter(REG_CNT_VECTORS, total_vectors, "CNT_VECTORS");
  check_counter(REG_CNT_PACKETS, total_packets, "CNT_PACKETS");
  check_counter(REG_CNT_RANK_DEF, total_rank, "CNT_RANK_DEF");
  check_counter(REG_CNT_PED_SAT, total_ped_sat, "CNT_PED_SAT");
  check_counter(REG_CNT_LLR_CLIP, total_clip, "CNT_LLR_CLIP");
  check_counter(REG_CNT_ZSAT, total_zsat, "CNT_ZSAT");
  check_counter(REG_CNT_PROTO_ERR, 0, "CNT_PROTO_ERR");
  check_counter(REG_CNT_REFUSED, 0, "CNT_REFUSED");
  if (kauto_case) begin
    check_counter(REG_CNT_K4, total_k4, "CNT_K4");
    check_counter(REG_CNT_K16, total_k16, "CNT_K16");
  end
endtask

task automatic clear_interrupts();
  apb_write(REG_INT_STATUS, 32'hFFFF_FFFF);
  int_must = '0;
  int_may = '0;
  errors_at_clear = error_responses;
endtask

task automatic check_interrupts(string when);
  logic [31:0] value;
  logic [31:0] must;
  logic [31:0] may;
  must = int_must;
  may  = int_may | int_must;
  if (error_responses != errors_at_clear) must[INT_BUS_ERR] = 1'b1;
  apb_read(REG_INT_STATUS, value);
  check((value & must) == must && (value & ~may & ~must) == 0, $sformatf(
        "INT_STATUS %s: 0x%08h, expected bits 0x%08h set, 0x%08h allowed",
        when,
        value,
        must,
        may | must
        ));
  wait_clocks(2);
  check(irq === ((value & INT_ALL) != 0), $sformatf("o_irq %b with INT_STATUS 0x%08h", irq, value));
endtask

// Ring state as software sees it
int sw_head = 0;
int sw_tail = 0;
int post_next = 0;
int posted_live = 0;
int posted_live_max = 0;
int slot_job[int];
int wraps = 0;
int empties_seen = 0;
longint last_retire_cycle = 0;

task automatic program_ring();
  apb_write(REG_RING_BASE_LO, ring_base[31:0]);
  apb_write(REG_RING_BASE_HI, 32'(ring_base[AXI_ADDR_W-1:32]));
  apb_write(REG_RING_SIZE, 32'(ring_slots - 1));
  apb_write(REG_INT_ENABLE, INT_ALL);
  read_check(REG_RING_BASE_LO, {ring_base[31:6], 6'd0}, "RING_BASE_LO");
  read_check(REG_RING_BASE_HI, 32'(ring_base[AXI_ADDR_W-1:32]), "RING_BASE_HI");
  read_check(REG_RING_SIZE, 32'(ring_slots - 1), "RING_SIZE");
  sw_head = 0;
  sw_tail = 0;

  // A soft reset moves the tail and the fetch pointer to a new head
  if (ring_start != 0) begin
    sw_head = ring_start;
    apb_write(REG_RING_HEAD, 32'(ring_start));
    head_write_cycle = u_apb.access_cycle;
    soft_reset();
    read_check(REG_RING_TAIL, 32'(ring_start), "RING_TAIL taken from RING_HEAD by a soft reset");
    read_check(REG_RING_FETCH, 32'(ring_start), "RING_FETCH taken from RING_HEAD by a soft reset");
  end
endtask

task automatic enable_ring();
  apb_write(REG_RING_CTRL, 32'h1);
  no_issue = 1'b0;
  no_fetch = 1'b0;
endtask

// Fetching stops from the clock after the write, and fetched jobs run on
task automatic disable_ring();
  apb_write(REG_RING_CTRL, 32'h0);
  @(negedge clk);
  no_fetch = 1'b1;
endtask

// Descriptors go into their slots and one RING_HEAD write posts them
task automatic post_jobs(int count, int last);
  int posted = 0;
  int limit;
  limit = (post_ahead > 0 && post_ahead < ring_slots - 1) ? post_ahead : ring_slots - 1;
  while (posted < count && post_next <= last && posted_live < limit) begin
    jobs[post_next].slot  = sw_head;
    jobs[post_next].state = JOB_POSTED;
    u_mem.poke_beat(slot_addr(sw_head), jobs[post_next].desc);
    slot_job[sw_head] = post_next;
    sw_head = (sw_head + 1) % ring_slots;
    if (sw_head == 0) wraps++;
    post_next++;
    posted++;
    posted_live++;
  end
  if (posted_live > posted_live_max) posted_live_max = posted_live;
  if (posted == 0) return;
  install_errors();
  apb_write(REG_RING_HEAD, 32'(sw_head));
  head_write_cycle = u_apb.access_cycle;
endtask

// A retired job: its status word, its records and an untouched descriptor
logic [63:0] status_seen[int];

task automatic check_retired(int n);
  tb_beat_t         seen;
  logic     [ 63:0] status;
  logic     [ 63:0] want;
  tb_addr_t         addr;
  tb_beat_t         fresh;
  logic     [255:0] half;
  int               bad = 0;

  check(jobs[n].status_b_cycle >= 0, $sformatf("job %0d retired after its status response", n));
  seen   = u_mem.peek_beat(slot_addr(jobs[n].slot));
  status = seen[8*DESC_STATUS+:64];
  want   = (jobs[n].kind & KIND_STATUS_ERR) ? jobs[n].desc[8*DESC_STATUS+:64] : jobs[n].status;
  check(status === want, $sformatf(
        "job %0d status word in memory 0x%016h, expected 0x%016h", n, status, want));
  status_seen[n] = status;
  seen[8*DESC_STATUS+:64] = jobs[n].desc[8*DESC_STATUS+:64];
  check(seen === jobs[n].desc, $sformatf("job %0d descriptor untouched outside its status", n));

  if (jobs[n].kind & KIND_DATA) begin
    check(jobs[n].h_read == jobs[n].h_beats && jobs[n].y_read == jobs[n].y_beats &&
          jobs[n].prior_read == jobs[n].prior_beats && jobs[n].list_read == jobs[n].list_beats,
          $sformatf(
          "job %0d read %0d of %0d H beats, %0d of %0d y beats, %0d of %0d prior beats and %0d of %0d list beats",
          n,
          jobs[n].h_read,
          jobs[n].h_beats,
          jobs[n].y_read,
          jobs[n].y_beats,
          jobs[n].prior_read,
          jobs[n].prior_beats,
          jobs[n].list_read,
          jobs[n].list_beats
          ));
    check(jobs[n].llr_sent == (jobs[n].records + 1) / 2, $sformatf(
          "job %0d sent %0d of %0d LLR beats", n, jobs[n].llr_sent, (jobs[n].records + 1) / 2));
    for (int r = 0; r < jobs[n].records; r++) begin
      addr = records[jobs[n].first_record+r].addr;
      seen = u_mem.peek_beat(addr);
      half = seen[256*addr[5]+:256];
      if (records[jobs[n].first_record+r].written) begin
        if (half !== records[jobs[n].first_record+r].data) bad++;
      end else begin
        fresh = u_mem.unwritten_beat(u_mem.beat_index(addr));
        if (half !== fresh[256*addr[5]+:256]) bad++;
      end
    end
    check(bad == 0, $sformatf(
          "job %0d: %0d of %0d LLR records in memory differ", n, bad, jobs[n].records));
    if (agree_check) check_agreed_bits(n);
    total_vectors += jobs[n].records;
    total_packets++;
    total_rank += jobs[n].rank_def_tones;
    total_ped_sat += jobs[n].ped_sat;
    total_clip += jobs[n].llr_clip;
    total_zsat += jobs[n].zsat;
    total_k4 += jobs[n].k4;
    total_k16 += jobs[n].k16;
    int_must[INT_PACKET_DONE] = 1'b1;
    int_must[INT_CTX_TAKEN]   = 1'b1;
    if (phase_after.exists(n)) phase_done(n);
  end else begin
    check(jobs[n].h_read == 0 && jobs[n].y_read == 0 && jobs[n].prior_read == 0 &&
          jobs[n].list_read == 0 && jobs[n].llr_bursts == 0, $sformatf(
          "job %0d without data moved no data (%0d H, %0d y, %0d prior, %0d list beats read, %0d LLR bursts)",
          n,
          jobs[n].h_read,
          jobs[n].y_read,
          jobs[n].prior_read,
          jobs[n].list_read,
          jobs[n].llr_bursts
          ));
  end
  int_must[INT_JOB_DONE] = 1'b1;
  jobs[n].state = JOB_RETIRED;
  posted_live--;
endtask

// RING_TAIL shows exactly the jobs whose status response came before the read
task automatic poll_tail();
  logic [31:0] value;
  longint setup;
  int retiring;
  int n;
  int slot;

  apb_read(REG_RING_TAIL, value);
  setup = u_apb.setup_cycle;
  retiring = 0;
  slot = sw_tail;
  while (slot != sw_head) begin
    n = slot_job[slot];
    if (jobs[n].state != JOB_POSTED || jobs[n].status_b_cycle < 0 ||
        jobs[n].status_b_cycle >= setup)
      break;
    retiring++;
    slot = (slot + 1) % ring_slots;
  end
  if (value !== 32'(slot) && slot != sw_tail)
    $display(
        "RING_TAIL read at clock %0d: job %0d had its status response at clock %0d",
        setup,
        slot_job[(slot+ring_slots-1)%ring_slots],
        jobs[slot_job[(slot+ring_slots-1)%ring_slots]].status_b_cycle
    );
  check_value(value, 32'(slot), $sformatf("RING_TAIL read at clock %0d", setup));

  while (sw_tail != slot) begin
    n = slot_job[sw_tail];
    check_retired(n);
    last_retire_cycle = jobs[n].status_b_cycle;
    sw_tail = (sw_tail + 1) % ring_slots;
    if (sw_tail == sw_head && head_write_cycle < jobs[n].status_b_cycle) begin
      int_must[INT_RING_EMPTY] = 1'b1;
      empties_seen++;
    end else if (sw_tail == sw_head) begin
      int_may[INT_RING_EMPTY] = 1'b1;
    end
  end
endtask

task automatic wait_retired();
  while (posted_live > 0) begin
    wait_clocks(poll_gap);
    poll_tail();
  end
endtask

// Posts jobs first to last as the ring has room, with random pauses. With
// empty_every the ring is left to run empty after every group of jobs.
task automatic run_jobs(int first, int last);
  int group_end;
  int gap;
  post_next = first;
  group_end = (empty_every > 0 && first + int'(empty_every) - 1 < last) ?
      first + int'(empty_every) - 1 : last;
  while (post_next <= last || posted_live > 0) begin
    if (post_next <= group_end) post_jobs(post_batch, group_end);
    if (post_next > group_end && group_end < last) begin
      wait_retired();
      check_ring_empty();
      if (pilot_case) phase_check_idle($sformatf("with job %0d retired", group_end));
      group_end = (group_end + int'(empty_every) < last) ? group_end + int'(empty_every) : last;
      continue;
    end
    gap = post_gap > 0 ? 1 + software_random.below(post_gap) : 1;
    for (int g = 0; g < gap; g += poll_gap) begin
      wait_clocks(poll_gap);
      poll_tail();
    end
  end
endtask

// Ring empty: the interrupt is raised and clears with its W1C
task automatic check_ring_empty();
  logic [31:0] value;
  apb_read(REG_INT_STATUS, value);
  check(value[INT_RING_EMPTY] === 1'b1, $sformatf(
        "RING_EMPTY set once every posted job retired, INT_STATUS 0x%08h", value));
  apb_write(REG_INT_STATUS, 32'h1 << INT_RING_EMPTY);
  apb_read(REG_INT_STATUS, value);
  check(value[INT_RING_EMPTY] === 1'b0, $sformatf(
        "RING_EMPTY cleared by its W1C, INT_STATUS 0x%08h", value));
  int_must[INT_RING_EMPTY] = 1'b0;
  int_may[INT_RING_EMPTY]  = 1'b0;
endtask

task automatic power_on_reset();
  rst_n = 1'b0;
  wait_clocks(8);
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
endtask

// Soft reset: the drain, then the data path reset. No address may be issued
// from the clock after the write until software enables the ring again.
longint soft_write_cycle = 0;
longint soft_end_cycle = 0;
int soft_reads = 0;

task automatic soft_reset_write();
  apb_write(REG_CTRL, 32'h1);
  soft_write_cycle = u_apb.access_cycle;
  @(negedge clk);
  no_issue   = 1'b1;
  soft_reads = 0;
endtask

// Returns at the start of the first clock after the soft reset, so the
// caller's next access is set up in that clock. The drained report comes in
// the clock after the last handshake or after the write's access clock,
// whichever is later, and the data path reset takes the SOFT_RESET_CYCLES
// clocks after it. Every STATUS read before then must see the soft reset.
task automatic wait_soft_reset_end();
  logic [31:0] value;
  longint last_reset_clock;

  forever begin
    @(negedge clk);
    if (!bus_busy) break;
    apb_read(REG_STATUS, value);
    check(value[STATUS_SOFT_RESET_BIT] === 1'b1, $sformatf(
          "STATUS.SOFT_RESET high in the drain, read set up at clock %0d", u_apb.setup_cycle));
    soft_reads++;
    if (cycle > soft_write_cycle + 50000) $fatal(1, "the bus never drains after the soft reset");
  end

  last_reset_clock = (drained_cycle > soft_write_cycle ? drained_cycle : soft_write_cycle) + 1 +
      SOFT_RESET_CYCLES;
  soft_end_cycle = last_reset_clock + 1;
  do @(posedge clk); while (cycle + 1 < soft_end_cycle - 2);
  if (cycle + 1 != soft_end_cycle - 2)
    $fatal(1, "testbench late for the soft reset's end at clock %0d", soft_end_cycle);

  // A read set up two clocks before the end still sees the soft reset
  apb_read(REG_STATUS, value);
  check(value[STATUS_SOFT_RESET_BIT] === 1'b1, $sformatf(
        "STATUS.SOFT_RESET high in a read set up at clock %0d, the reset lasts to clock %0d",
        u_apb.setup_cycle, last_reset_clock));
  soft_reads++;
  $display("soft reset written at clock %0d, bus drained at clock %0d, first clock after it %0d",
           soft_write_cycle, drained_cycle, soft_end_cycle);
endtask

// The access just made was set up in the first clock after the soft reset
function automatic void check_soft_end_clock(string what);
  check(u_apb.setup_cycle == soft_end_cycle, $sformatf(
        "%s set up at clock %0d, the first clock after the soft reset is %0d", what,
        u_apb.setup_cycle, soft_end_cycle));
endfunction

task automatic soft_reset();
  logic [31:0] value;

  soft_reset_write();
  wait_soft_reset_end();
  apb_read(REG_STATUS, value);
  check_soft_end_clock("STATUS read after the soft reset");
  check_value(value, STATUS_RESET, "STATUS in the first clock after the soft reset");
  check(soft_reads > 0, "STATUS.SOFT_RESET seen high during the soft reset");
  check(!bus_busy, "nothing outstanding on the bus once the soft reset ends");
  after_soft_reset();
endtask

// Cancelled jobs keep their descriptors, the pointers meet at RING_HEAD
task automatic after_soft_reset();
  tb_beat_t seen;
  foreach (jobs[n]) begin
    if (jobs[n].state == JOB_POSTED) begin
      seen = u_mem.peek_beat(slot_addr(jobs[n].slot));
      check(seen === jobs[n].desc, $sformatf("cancelled job %0d: descriptor and status untouched", n
            ));
      check(jobs[n].status_b_cycle < 0, $sformatf("cancelled job %0d had no status write", n));
      posted_live--;
      if (jobs[n].kind & KIND_DATA) begin
        int_may[INT_PACKET_DONE] = 1'b1;
        int_may[INT_CTX_TAKEN]   = 1'b1;
      end
    end
  end
  phase_soft_reset(soft_end_cycle - SOFT_RESET_CYCLES);
  monitor_cancel();
  sw_tail = sw_head;
  read_check(REG_RING_TAIL, 32'(sw_head), "RING_TAIL equal to RING_HEAD after the soft reset");
  read_check(REG_RING_FETCH, 32'(sw_head), "RING_FETCH equal to RING_HEAD after the soft reset");
  read_check(REG_RING_HEAD, 32'(sw_head), "RING_HEAD kept by the soft reset");
  read_check(REG_RING_CTRL, 32'h0, "RING_CTRL.ENABLE cleared by the soft reset");
  read_check(REG_JOB_STATUS, 32'h0, "JOB_STATUS after the soft reset");
  install_errors();
endtask

// Quiet end: every job retired, the block idle, interrupts and counters
task automatic finish_checks();
  logic [31:0] value;
  longint start = cycle;

  forever begin
    apb_read(REG_JOB_STATUS, value);
    if (value == 32'h0) break;
    if (cycle > start + 5000) begin
      check_value(value, 32'h0, "JOB_STATUS idle at the end");
      break;
    end
    wait_clocks(20);
  end
  wait_clocks(50);
  check(posted_live == 0, $sformatf("%0d posted jobs not retired", posted_live));
  read_check(REG_RING_TAIL, 32'(sw_head), "RING_TAIL at the end");
  read_check(REG_RING_HEAD, 32'(sw_head), "RING_HEAD at the end");
  read_check(REG_RING_FETCH, 32'(sw_head), "RING_FETCH at the end");
  apb_read(REG_STATUS, value);
  check_value(value & 32'hFF, STATUS_RESET, "STATUS at the end (banks FREE, queue empty, IDLE)");
  check(u_mem.idle(), "memory model idle at the end");
  check(w_owed == 0 && reads_out == 0 && writes_out == 0, "no transaction left at the end");
  foreach (jobs[n]) begin
    if (jobs[n].state == JOB_POSTED) check(0, $sformatf("job %0d posted and never retired", n));
  end
  check_interrupts("at the end");
  if (pilot_case) phase_check_idle("at the end");
  if (check_counters) check_all_counters();
  if (same_records != "") check_same_records();
  if (order_check) begin
    $display("STAT %s: %0d read bursts overtook an older burst, %0d R beats interleaved",
             test_name, reads_overtaking, beats_interleaved);
    check(reads_overtaking > 0, "read bursts returned out of issue order across IDs");
    check(beats_interleaved > 0, "R beats of different IDs interleaved");
  end
  if (agree_check) begin
    $display("STAT %s: %0d record bytes without a counter-hypothesis checked", test_name,
             agree_clipped + agree_failures);
    check(agree_failures == 0 && agree_clipped > 0, $sformatf(
          "bits without a counter-hypothesis at +-CLIP: %0d right, %0d wrong", agree_clipped,
          agree_failures));
  end
endtask

task automatic load_agreement();
  int fd;
  int items;
  logic [RECORD_BYTES-1:0] zero;
  logic [RECORD_BYTES-1:0] one;
  fd = open_vector_file("agree.txt");
  forever begin
    items = $fscanf(fd, "%h %h\n", zero, one);
    if (items != 2) break;
    agree_zero.push_back(zero);
    agree_one.push_back(one);
  end
  $fclose(fd);
  check(agree_zero.size() == records.size(), $sformatf(
        "agree.txt holds %0d lines for %0d LLR records", agree_zero.size(), records.size()));
endtask

// The records of a retired job as memory holds them
function automatic void check_agreed_bits(int n);
  logic [7:0] clip;
  logic [7:0] value;
  logic [255:0] half;
  tb_addr_t addr;
  int index;
  clip = {1'b0, jobs[n].desc[8*DESC_MODE+16+:7]};
  for (int r = 0; r < jobs[n].records; r++) begin
    index = jobs[n].first_record + r;
    if (index >= agree_zero.size() || !records[index].written) continue;
    addr = records[index].addr;
    half = u_mem.peek_beat(addr) >> (256 * addr[5]);
    for (int i = 0; i < RECORD_BYTES; i++) begin
      if (!agree_zero[index][i] && !agree_one[index][i]) continue;
      value = half[8*i+:8];
      if ((agree_zero[index][i] && value !== clip) || (agree_one[index][i] && value !== -clip)) begin
        agree_failures++;
        if (agree_failures <= 10)
          $error("job %0d record %0d byte %0d: every path has the bit at %0d, LLR 0x%02h, expected 0x%02h",
                 n, r, i, agree_one[index][i], value, agree_one[index][i] ? -clip : clip);
      end else begin
        agree_clipped++;
      end
    end
  end
endfunction

// Jobs that must leave the same LLR records, such as a job with zero priors
// and the same job without APRIORI. Their descriptors differ in MODE bit 9
// alone, besides the addresses, and the status words that they left in
// memory in EXTR alone.
task automatic check_same_records();
  string items[$];
  string item;
  int colon;
  int a;
  int b;
  int differ;
  tb_addr_t addr_a;
  tb_addr_t addr_b;
  logic [255:0] record_a;
  logic [255:0] record_b;
  logic [63:0] status_a;
  logic [63:0] status_b;

  item = "";
  for (int i = 0; i <= same_records.len(); i++) begin
    if (i == same_records.len() || same_records[i] == ",") begin
      if (item.len() > 0) items.push_back(item);
      item = "";
    end else begin
      item = {item, string'(same_records[i])};
    end
  end
  foreach (items[i]) begin
    colon = -1;
    for (int c = 0; c < items[i].len(); c++) if (items[i][c] == ":") colon = c;
    if (colon < 0) $fatal(1, "+same_records takes pairs A:B, not %s", items[i]);
    a = items[i].substr(0, colon - 1).atoi();
    b = items[i].substr(colon + 1, items[i].len() - 1).atoi();
    if (a >= jobs.size() || b >= jobs.size()) $fatal(1, "+same_records names job %s", items[i]);
    check(jobs[a].state == JOB_RETIRED && jobs[b].state == JOB_RETIRED &&
          (jobs[a].kind & KIND_DATA) && (jobs[b].kind & KIND_DATA), $sformatf(
          "jobs %0d and %0d retired with data", a, b));
    check((jobs[a].desc[8*DESC_MODE+:32] ^ jobs[b].desc[8*DESC_MODE+:32]) ==
          (32'h1 << MODE_APRIORI_BIT) &&
          jobs[a].desc[8*DESC_QAM+:128] == jobs[b].desc[8*DESC_QAM+:128], $sformatf(
          "jobs %0d and %0d differ in APRIORI alone", a, b));
    if (jobs[a].records != jobs[b].records) begin
      check(1'b0, $sformatf("jobs %0d and %0d: %0d and %0d records", a, b, jobs[a].records,
                            jobs[b].records));
      continue;
    end
    status_a = status_seen.exists(a) ? status_seen[a] : 'x;
    status_b = status_seen.exists(b) ? status_seen[b] : 'x;
    check((status_a ^ status_b) === (64'h1 << STATUS_EXTR_BIT), $sformatf(
          "jobs %0d and %0d: status words 0x%016h and 0x%016h differ in EXTR alone", a, b,
          status_a, status_b));
    differ = 0;
    for (int r = 0; r < jobs[a].records; r++) begin
      addr_a = jobs[a].llr_addr + tb_addr_t'(RECORD_BYTES * r);
      addr_b = jobs[b].llr_addr + tb_addr_t'(RECORD_BYTES * r);
      record_a = u_mem.peek_beat(addr_a) >> (256 * addr_a[5]);
      record_b = u_mem.peek_beat(addr_b) >> (256 * addr_b[5]);
      if (record_a !== record_b) begin
        differ++;
        if (differ <= 4)
          $error("jobs %0d and %0d, record %0d:\n  %064h\n  %064h", a, b, r, record_a, record_b);
      end
    end
    check(differ == 0, $sformatf(
          "jobs %0d and %0d leave the same LLR records (%0d of %0d differ)", a, b, differ,
          jobs[a].records));
  end
endtask

// Admission slots of the records written: a vector of an AUTO job at K=16
// takes two, every other record one. Memory holds no K, so the K code of each
// tone comes from the model's codes.txt, and cuts.txt marks the AUTO jobs.
localparam int K_CODE_16 = 2;

function automatic longint record_slots();
  int fd;
  string line;
  int job;
  int auto_job;
  int tone;
  int code;
  int k_code;
  bit auto_jobs[int];
  bit k16_tone[int][int];
  longint slots;
  slots = records_written;
  fd = $fopen({vecdir, "/cuts.txt"}, "r");
  if (fd == 0) return slots;
  forever begin
    if ($fgets(line, fd) == 0) break;
    if ($sscanf(line, "%d %d", job, auto_job) == 2 && auto_job != 0) auto_jobs[job] = 1'b1;
  end
  $fclose(fd);
  fd = $fopen({vecdir, "/codes.txt"}, "r");
  if (fd == 0) $fatal(1, "%s/cuts.txt without codes.txt", vecdir);
  forever begin
    if ($fgets(line, fd) == 0) break;
    if ($sscanf(line, "%d %h %h %h", job, tone, code, k_code) == 4 && k_code == K_CODE_16)
      k16_tone[job][tone] = 1'b1;
  end
  $fclose(fd);
  foreach (jobs[n]) begin
    if (!auto_jobs.exists(n) || !k16_tone.exists(n) || jobs[n].tones == 0) continue;
    for (int r = 0; r < jobs[n].records_seen; r++)
    if (k16_tone[n].exists(r % jobs[n].tones)) slots++;
  end
  return slots;
endfunction

task automatic report_stats();
  longint span;
  longint total;
  longint slots;
  real from_first;
  real from_start;
  real slots_first;
  real slots_start;
  span = (first_record_cycle < 0) ? 0 : last_record_cycle - first_record_cycle + 1;
  total = (first_ar_cycle < 0 || last_record_cycle < 0) ? 0 : last_record_cycle - first_ar_cycle + 1;
  slots = record_slots();
  from_first = span ? 100.0 * records_written / span : 0.0;
  from_start = total ? 100.0 * records_written / total : 0.0;
  slots_first = span ? 100.0 * slots / span : 0.0;
  slots_start = total ? 100.0 * slots / total : 0.0;
  $display(
      "STAT %s: %0d records in %0d clocks from the first record (%0.2f%%), %0d clocks from the first read (%0.2f%%)",
      test_name, records_written, span, from_first, total, from_start);
  $display(
      "STAT %s: %0d vector slots in %0d clocks from the first record (%0.2f%%), %0d clocks from the first read (%0.2f%%)",
      test_name, slots, span, slots_first, total, slots_start);
  $display("STAT %s: %0d clocks in all", test_name, cycle);
  $display(
      "STAT %s: %0d reads, %0d writes, %0d status writes, %0d error responses, peak %0d reads and %0d writes in flight, %0d jobs fetched ahead",
      test_name, ar_count, aw_count, status_writes, error_responses, u_mem.reads_outstanding_max,
      u_mem.writes_outstanding_max, fetched_live_max);

  // Slots equal records in fixed-K jobs
  if (rate_min > 0)
    check(span > 0 && slots_first >= rate_min, $sformatf(
          "vector slots on %0.2f%% of clocks from the first record, at least %0.2f%%",
          slots_first,
          rate_min
          ));
  if (rate_total_min > 0)
    check(total > 0 && slots_start >= rate_total_min, $sformatf(
          "vector slots on %0.2f%% of clocks from the first read, at least %0.2f%%",
          slots_start,
          rate_total_min
          ));
endtask
