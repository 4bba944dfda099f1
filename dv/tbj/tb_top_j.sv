// Top-level testbench of build J
module tb_top_j #(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
);

  import ank_pkg::*;
  import tb_pkg::*;
  import tbj_pkg::*;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int CH_READ = 0;
  localparam int CH_WRITE = 1;
  localparam int RECORD_BYTES = 32;
  localparam logic [31:0] INT_ALL = 32'h7F;
  localparam logic [31:0] BUILD_VALUE = 32'(N_ANT) | (32'(QAM_MAX) << 4) | (32'(KMAX) << 8) |
      BUILD_KAUTO_BIT;
  localparam int PILOT_UPD_LAT = (N_ANT == 2) ? 93 : (N_ANT == 8) ? 539 : 248;

  // Phasors of an update, and the clocks from the end of one update to the end
  // of the next when it queued: 46, 93 and 199
  localparam int PILOT_PHASORS = N_ANT + N_ANT * (N_ANT - 1) / 2;
  localparam int PILOT_QUEUE_LAT = 3 + 20 * N_ANT + PILOT_PHASORS;

  // Knobs
  string           vecdir = ".";
  string           test_name = "topj_basic";
  int unsigned     seed = 1;
  int unsigned     mem_latency = 200;
  int unsigned     mem_extra = 0;
  int unsigned     mem_ready = 100;
  bit              mem_reorder = 1'b1;
  bit              mem_interleave = 1'b1;
  bit              mem_turns = 1'b0;
  int unsigned     post_batch = 4;
  int unsigned     post_gap = 50;
  int unsigned     post_ahead = 0;
  int unsigned     empty_every = 0;
  int unsigned     poll_gap = 40;
  bit              check_counters = 1'b0;
  int unsigned     max_cycles = 400000;
  int unsigned     hang_limit = 20000;
  real             rate_min = 0.0;
  real             rate_total_min = 0.0;
  bit              trace = 1'b0;
  string           same_records = "";
  bit              agree_check = 1'b0;
  bit              order_check = 1'b0;

  // A case with AUTO jobs, whose summary counts the vectors at K=4 and K=16
  bit              kauto_case = 1'b0;

  // Clock and reset
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT ports
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic     [APB_ADDR_W-1:0] paddr;
  logic     [APB_DATA_W-1:0] pwdata;
  logic     [APB_DATA_W-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;

  logic                      arvalid;
  logic                      arready;
  logic     [  AXI_ID_W-1:0] arid;
  tb_addr_t                  araddr;
  logic     [ AXI_LEN_W-1:0] arlen;
  logic     [           2:0] arsize;
  logic     [           1:0] arburst;
  logic                      rvalid;
  logic                      rready;
  logic     [  AXI_ID_W-1:0] rid;
  tb_beat_t                  rdata;
  logic     [           1:0] rresp;
  logic                      rlast;
  logic                      awvalid;
  logic                      awready;
  logic     [  AXI_ID_W-1:0] awid;
  tb_addr_t                  awaddr;
  logic     [ AXI_LEN_W-1:0] awlen;
  logic     [           2:0] awsize;
  logic     [           1:0] awburst;
  logic                      wvalid;
  logic                      wready;
  tb_beat_t                  wdata;
  logic     [AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic     [  AXI_ID_W-1:0] bid;
  logic     [           1:0] bresp;

  ank_mimo_j #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp)
  );

  tb_apb_master #(
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) u_apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  tb_axi_mem #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .LEN_W (AXI_LEN_W),
      .NAME  ("memory")
  ) u_mem (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_axi_arvalid(arvalid),
      .o_axi_arready(arready),
      .i_axi_arid   (arid),
      .i_axi_araddr (araddr),
      .i_axi_arlen  (arlen),
      .i_axi_arsize (arsize),
      .i_axi_arburst(arburst),
      .o_axi_rvalid (rvalid),
      .i_axi_rready (rready),
      .o_axi_rid    (rid),
      .o_axi_rdata  (rdata),
      .o_axi_rresp  (rresp),
      .o_axi_rlast  (rlast),
      .i_axi_awvalid(awvalid),
      .o_axi_awready(awready),
      .i_axi_awid   (awid),
      .i_axi_awaddr (awaddr),
      .i_axi_awlen  (awlen),
      .i_axi_awsize (awsize),
      .i_axi_awburst(awburst),
      .i_axi_wvalid (wvalid),
      .o_axi_wready (wready),
      .i_axi_wdata  (wdata),
      .i_axi_wstrb  (wstrb),
      .i_axi_wlast  (wlast),
      .o_axi_bvalid (bvalid),
      .i_axi_bready (bready),
      .o_axi_bid    (bid),
      .o_axi_bresp  (bresp)
  );

  // Checks and results
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", what);
    end
  endfunction

  function automatic void check_value(logic [31:0] seen, logic [31:0] expected, string what);
    check(seen === expected, $sformatf("%s: expected 0x%08h, seen 0x%08h", what, expected, seen));
  endfunction

  // Vectors
  tb_job_t    jobs       [$];
  tb_record_t records    [$];
  tb_addr_t   ring_base;
  int         ring_slots;
  int         ring_start;

  typedef struct {
    int    job;
    int    channel;
    tb_addr_t lo;
    tb_addr_t hi;
  } error_rule_t;

  error_rule_t data_errors[$];

  function automatic int open_vector_file(string name);
    int fd;
    fd = $fopen({vecdir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", vecdir, name);
    return fd;
  endfunction

  task automatic load_vectors();
    int fd;
    int items;
    string line;
    tb_job_t job;
    tb_record_t rec;
    error_rule_t rule;
    tb_addr_t addr;
    tb_beat_t data;
    int number;
    int values[11];
    string channel;
    string names[$];
    string words[$];
    int column[string];
    int loaded = 0;

    fd = open_vector_file("ring.txt");
    items = $fscanf(fd, "%h %h %h\n", ring_base, ring_slots, ring_start);
    $fclose(fd);
    if (items != 3) $fatal(1, "cannot read %s/ring.txt", vecdir);

    // A line may carry more fields than the nine read here
    fd = open_vector_file("jobs.txt");
    forever begin
      job = '{state: JOB_WAITING, default: 0};
      if ($fgets(line, fd) == 0) break;
      items = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h",
          job.desc,
          job.status,
          job.kind,
          job.records,
          job.h_addr,
          job.h_beats,
          job.y_addr,
          job.y_beats,
          job.llr_addr
      );
      if (items != 9) break;
      job.state = JOB_WAITING;
      job.slot = -1;
      job.fetch_cycle = -1;
      job.status_b_cycle = -1;

      // The prior buffer of an APRIORI data job, from its descriptor
      if ((job.kind & KIND_DATA) && job.desc[8*DESC_MODE+MODE_APRIORI_BIT]) begin
        job.prior_addr  = job.desc[8*DESC_PRIOR_ADDR+:AXI_ADDR_W];
        job.prior_beats = (job.records + 1) / 2;
      end
      jobs.push_back(job);
    end
    $fclose(fd);
    if (jobs.size() == 0) $fatal(1, "no jobs in %s/jobs.txt", vecdir);

    fd = open_vector_file("llr.hex");
    forever begin
      items = $fscanf(fd, "%h %h %h %h\n", rec.job, rec.addr, rec.data, rec.written);
      if (items != 4) break;
      records.push_back(rec);
    end
    $fclose(fd);

    fd = open_vector_file("errors.txt");
    forever begin
      items = $fscanf(fd, "%h %s %h %h\n", rule.job, channel, rule.lo, rule.hi);
      if (items != 4) break;
      rule.channel = (channel == "w") ? CH_WRITE : CH_READ;
      data_errors.push_back(rule);
    end
    $fclose(fd);

    // H and y buffers go straight into memory
    fd = open_vector_file("mem.hex");
    forever begin
      items = $fscanf(fd, "%h %h\n", addr, data);
      if (items != 2) break;
      u_mem.poke_beat(addr, data);
      loaded++;
    end
    $fclose(fd);

    fd = open_vector_file("summary.txt");
    if ($fgets(line, fd) == 0) $fatal(1, "empty %s/summary.txt", vecdir);

    // The K=4 and K=16 columns come last, in a case with AUTO jobs only
    words_of(line, names);
    foreach (names[i]) column[names[i]] = i;
    kauto_case = column.exists("k4") && column.exists("k16");
    forever begin
      if ($fgets(line, fd) == 0) break;
      items = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10]
      );
      if (items != 11) break;
      number = values[0];
      if (number < 0 || number >= jobs.size()) $fatal(1, "summary names job %0d", number);
      jobs[number].legal = values[1] != 0;
      jobs[number].tones = values[3];
      jobs[number].symbols = values[4];
      jobs[number].rank_def_tones = values[6];
      jobs[number].zsat = values[7];
      jobs[number].ped_sat = values[8];
      jobs[number].llr_clip = values[9];
      if (kauto_case) begin
        words_of(line, words);
        if (words.size() != names.size()) $fatal(1, "summary.txt: a row without the K columns");
        jobs[number].k4  = words[column["k4"]].atoi();
        jobs[number].k16 = words[column["k16"]].atoi();
      end
    end
    $fclose(fd);

    // Records of each job, in order
    number = 0;
    foreach (jobs[n]) begin
      jobs[n].first_record = number;
      for (int r = 0; r < jobs[n].records; r++) begin
        if (number + r >= records.size() || records[number+r].job != n)
          $fatal(1, "llr.hex does not hold the %0d records of job %0d", jobs[n].records, n);
      end
      number += jobs[n].records;
      if (jobs[n].kind & KIND_DATA) begin
        for (
            int b = 0;
            b < (jobs[n].records + 1) / 2;
            b += burst_beats(
                jobs[n].llr_addr + tb_addr_t'(BEAT_BYTES * b), (jobs[n].records + 1) / 2 - b
            )
        )
        jobs[n].llr_bursts_expected++;
      end
      check(jobs[n].status[63:32] == 32'(jobs[n].records), $sformatf(
            "job %0d: status word counts %0d vectors, llr.hex holds %0d",
            n,
            jobs[n].status[63:32],
            jobs[n].records
            ));
      if (jobs[n].kind & KIND_DATA)
        check(jobs[n].status[STATUS_EXTR_BIT] == jobs[n].desc[8*DESC_MODE+MODE_APRIORI_BIT],
              $sformatf("job %0d: status EXTR %0d with MODE bit 9 %0d", n,
                        jobs[n].status[STATUS_EXTR_BIT], jobs[n].desc[8*DESC_MODE+MODE_APRIORI_BIT]
              ));
    end
    check(number == records.size(), "llr.hex holds only the records of the jobs");
    load_pilot_files();
    $display(
        "vectors: %0d jobs, %0d LLR records, %0d memory beats, %0d error ranges, ring of %0d at 0x%010h",
        jobs.size(), records.size(), loaded, data_errors.size(), ring_slots, ring_base);
  endtask

  function automatic void words_of(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'd13) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic tb_addr_t slot_addr(int slot);
    return ring_base + tb_addr_t'(BEAT_BYTES * slot);
  endfunction

  // Error rules: the data ranges of every job, and the descriptor and status
  // rules of the jobs that sit in a slot now
  function automatic void install_errors();
    logic [1:0] resp;
    u_mem.clear_errors();
    foreach (data_errors[i]) begin
      resp = (i % 2) ? RESP_DECERR : RESP_SLVERR;
      u_mem.error_range(data_errors[i].channel, data_errors[i].lo, data_errors[i].hi, resp);
    end
    foreach (jobs[n]) begin
      if (jobs[n].state != JOB_POSTED) continue;
      resp = (n % 2) ? RESP_DECERR : RESP_SLVERR;
      if (jobs[n].kind & KIND_DESC_ERR)
        u_mem.error_range(CH_READ, slot_addr(jobs[n].slot), slot_addr(jobs[n].slot) + 1, resp);
      if (jobs[n].kind & KIND_STATUS_ERR)
        u_mem.error_range(CH_WRITE, slot_addr(jobs[n].slot), slot_addr(jobs[n].slot) + 1, resp);
    end
  endfunction

  // Writes may land in the LLR buffers of data jobs and in status fields
  function automatic void install_write_regions();
    u_mem.clear_write_regions();
    foreach (jobs[n]) begin
      if (jobs[n].kind & KIND_DATA)
        u_mem.allow_writes(jobs[n].llr_addr,
                           jobs[n].llr_addr + tb_addr_t'(RECORD_BYTES * jobs[n].records));
    end
    for (int s = 0; s < ring_slots; s++)
    u_mem.allow_writes(slot_addr(s) + DESC_STATUS, slot_addr(s) + DESC_STATUS + 8);
  endfunction

  `include "tbj_pilot.svh"
  `include "tbj_monitor.svh"
  `include "tbj_software.svh"
  `include "tbj_tests.svh"

  // Main
  initial begin
    void'($value$plusargs("vecdir=%s", vecdir));
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($value$plusargs("mem_latency=%d", mem_latency));
    void'($value$plusargs("mem_extra=%d", mem_extra));
    void'($value$plusargs("mem_ready=%d", mem_ready));
    void'($value$plusargs("mem_reorder=%d", mem_reorder));
    void'($value$plusargs("mem_interleave=%d", mem_interleave));
    void'($value$plusargs("mem_turns=%d", mem_turns));
    void'($value$plusargs("post_batch=%d", post_batch));
    void'($value$plusargs("post_gap=%d", post_gap));
    void'($value$plusargs("post_ahead=%d", post_ahead));
    void'($value$plusargs("empty_every=%d", empty_every));
    void'($value$plusargs("poll_gap=%d", poll_gap));
    void'($value$plusargs("check_counters=%d", check_counters));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("hang_limit=%d", hang_limit));
    void'($value$plusargs("rate_min=%f", rate_min));
    void'($value$plusargs("rate_total_min=%f", rate_total_min));
    void'($value$plusargs("trace=%d", trace));
    void'($value$plusargs("same_records=%s", same_records));
    void'($value$plusargs("agree_check=%d", agree_check));
    void'($value$plusargs("order_check=%d", order_check));
    software_random = new(seed, 7);
    u_mem.seed_pending = seed;
    memory_knobs(mem_ready, mem_latency, mem_extra);

    $display("test %s, seed %0d, memory latency %0d + 0..%0d, ready %0d%%", test_name, seed,
             mem_latency, mem_extra, mem_ready);
    load_vectors();
    if (agree_check) load_agreement();
    install_write_regions();
    install_errors();
    power_on_reset();

    case (test_name)
      "topj_basic", "topj_modes", "topj_wrap", "topj_errors", "topj_random", "topj_rate",
      "topj_rate_full", "topj_kauto_rate_full":
      test_jobs();
      "topj_dr5": test_dr5();
      "topj_dr4": test_dr4();
      "topj_r3": test_r3();
      "topj_reset": test_reset();
      "topj_regs": test_regs();
      "topj_prior", "topj_prior_random", "topj_prior_rate_full", "topj_prior_rate_5sym",
      "topj_prior_zero", "topj_prior_strong", "topj_small_prior_random":
      test_jobs();
      "topj_prior_errors": test_prior_errors();
      "topj_prior_reset", "topj_small_prior_reset": test_prior_reset();
      "topj_pilot", "topj_pilot_skip", "topj_pilot_errors", "topj_pilot_prior", "topj_small_pilot",
      "topj_pilot_rate_full", "topj_pilot_prior_rate_full":
      test_pilot_jobs();
      "topj_pilot_reset": test_pilot_reset();
      "topj_kauto", "topj_kauto_errors", "topj_kauto_random", "topj_small_kauto",
      "topj_small_kauto_random":
      test_kauto_jobs();
      "topj_kauto_reset": test_kauto_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    report_stats();
    failed += u_mem.errors + monitor_failures;
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
