// Unit testbench of the build J DMA against the AXI4 memory model and a core model
module tb_jobdma;
  import ank_pkg::*;

`ifdef JOBDMA_SMALL
  localparam int unsigned N_ANT = 2;
  localparam int unsigned QAM_MAX = 1;
  localparam int unsigned KMAX = 4;
`else
  localparam int unsigned N_ANT = 4;
  localparam int unsigned QAM_MAX = 3;
  localparam int unsigned KMAX = 16;
`endif
  localparam int unsigned KCODES = $clog2(KMAX / 4) + 1;

  // Register map
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_BASE_LO = 12'h080;
  localparam logic [11:0] A_BASE_HI = 12'h084;
  localparam logic [11:0] A_SIZE = 12'h088;
  localparam logic [11:0] A_HEAD = 12'h08C;
  localparam logic [11:0] A_TAIL = 12'h090;
  localparam logic [11:0] A_RING_CTRL = 12'h094;
  localparam logic [11:0] A_FETCH = 12'h098;
  localparam logic [11:0] A_JOB_STATUS = 12'h09C;

  localparam int unsigned EV_JOB_DONE = 0;
  localparam int unsigned EV_RING_EMPTY = 1;
  localparam int unsigned EV_BUS_ERR = 2;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int CH_READ = 0;
  localparam int CH_WRITE = 1;

  localparam logic [63:0] STATUS_STRB = 64'h00FF_0000_0000_0000;
  localparam logic [63:0] STATUS_SENTINEL = 64'h5EED_0000_0000_0000;
  localparam int unsigned JOB_DONE_SLACK = 2;
  localparam int unsigned BUS_ERR_SLACK = 4;
  localparam int unsigned CORE_LLR_DEPTH = 64;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;

  // Knobs
  string           test_list = "";
  int unsigned     seed = 1;
  int unsigned     random_rounds = 12;
  int unsigned     test_clocks = 200000;
  bit              trace = 1'b0;

  // Clock, reset, checks
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  int              passed = 0;
  int              failed = 0;
  string           test_name = "";
  longint unsigned test_start = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%0d: %s: %s", cycle, test_name, what);
    end
  endfunction

  function automatic void fail(input string what);
    check(1'b0, what);
  endfunction

  // Watchdog over each test
  always @(posedge clk) begin
    if (test_name != "" && cycle - test_start > longint'(test_clocks)) begin
      failed++;
      $display("RESULT: %0d passed, %0d failed", passed, failed);
      $fatal(1, "watchdog: test %s ran past %0d clocks", test_name, test_clocks);
    end
  end

  // DUT
  logic                   psel = 1'b0;
  logic                   penable = 1'b0;
  logic                   pwrite = 1'b0;
  logic  [APB_ADDR_W-1:0] paddr = '0;
  logic  [APB_DATA_W-1:0] pwdata = '0;
  logic  [APB_DATA_W-1:0] ext_rdata;
  logic                   ext_err;
  logic                   soft_req = 1'b0;
  logic                   soft_rst = 1'b0;
  logic                   drained;
  logic  [           2:0] job_events;
  logic                   ctx_push;
  ctx_t                   ctx;
  logic  [           1:0] ctx_level = '0;
  logic                   h_valid;
  logic                   h_ready = 1'b0;
  logic  [ H_TDATA_W-1:0] h_data;
  logic  [ H_TUSER_W-1:0] h_user;
  logic                   h_last;
  logic                   y_valid;
  logic                   y_ready = 1'b0;
  logic  [ Y_TDATA_W-1:0] y_data;
  logic  [y_tuser_w(N_ANT)-1:0] y_user;
  logic                   y_last;
  logic                   p_valid;
  logic                   p_ready = 1'b0;
  logic  [ O_TDATA_W-1:0] p_data;
  logic  [ Y_TUSER_W-1:0] p_user;
  logic                   p_last;
  logic                   llr_valid = 1'b0;
  logic                   llr_ready;
  logic  [ O_TDATA_W-1:0] llr_data = '0;
  logic  [ O_TKEEP_W-1:0] llr_keep = '0;
  logic  [ O_TUSER_W-1:0] llr_user = '0;
  logic                   llr_last = 1'b0;

  logic                   arvalid;
  logic                   arready;
  logic  [  AXI_ID_W-1:0] arid;
  addr_t                  araddr;
  logic  [ AXI_LEN_W-1:0] arlen;
  logic  [           2:0] arsize;
  logic  [           1:0] arburst;
  logic                   rvalid;
  logic                   rready;
  logic  [  AXI_ID_W-1:0] rid;
  beat_t                  rdata;
  logic  [           1:0] rresp;
  logic                   rlast;
  logic                   awvalid;
  logic                   awready;
  logic  [  AXI_ID_W-1:0] awid;
  addr_t                  awaddr;
  logic  [ AXI_LEN_W-1:0] awlen;
  logic  [           2:0] awsize;
  logic  [           1:0] awburst;
  logic                   wvalid;
  logic                   wready;
  beat_t                  wdata;
  logic  [AXI_STRB_W-1:0] wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic  [  AXI_ID_W-1:0] bid;
  logic  [           1:0] bresp;

  ank_jobdma #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .o_ext_rdata   (ext_rdata),
      .o_ext_err     (ext_err),
      .i_soft_req    (soft_req),
      .i_soft_rst    (soft_rst),
      .o_drained     (drained),
      .o_job_events  (job_events),
      .o_ctx_push    (ctx_push),
      .o_ctx         (ctx),
      .i_ctx_level   (ctx_level),
      .o_h_tvalid    (h_valid),
      .i_h_tready    (h_ready),
      .o_h_tdata     (h_data),
      .o_h_tuser     (h_user),
      .o_h_tlast     (h_last),
      .o_y_tvalid    (y_valid),
      .i_y_tready    (y_ready),
      .o_y_tdata     (y_data),
      .o_y_tuser     (y_user),
      .o_y_tlast     (y_last),
      .o_prior_tvalid(p_valid),
      .i_prior_tready(p_ready),
      .o_prior_tdata (p_data),
      .o_prior_tuser (p_user),
      .o_prior_tlast (p_last),
      .i_llr_tvalid  (llr_valid),
      .o_llr_tready  (llr_ready),
      .i_llr_tdata   (llr_data),
      .i_llr_tkeep   (llr_keep),
      .i_llr_tuser   (llr_user),
      .i_llr_tlast   (llr_last),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (bresp)
  );

  tb_axi_mem #(
      .ID_W        (AXI_ID_W),
      .ADDR_W      (AXI_ADDR_W),
      .DATA_W      (AXI_DATA_W),
      .LEN_W       (AXI_LEN_W),
      .BASE_LATENCY(200),
      .MAX_READS   (READS_OUT_MAX),
      .MAX_WRITES  (WRITES_OUT_MAX),
      .MAX_LEN     (BURST_BEATS_MAX - 1),
      .SEED        (7),
      .NAME        ("jobdma memory")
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

  // Stream rules at the core side
  tb_axis_rules #(
      .WIDTH(H_TDATA_W + H_TUSER_W + 1),
      .NAME ("H")
  ) u_h_rules (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_off    (soft_req || soft_rst),
      .i_valid  (h_valid),
      .i_ready  (h_ready),
      .i_payload({h_data, h_user, h_last})
  );

  tb_axis_rules #(
      .WIDTH(Y_TDATA_W + y_tuser_w(N_ANT) + 1),
      .NAME ("y")
  ) u_y_rules (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_off    (soft_req || soft_rst),
      .i_valid  (y_valid),
      .i_ready  (y_ready),
      .i_payload({y_data, y_user, y_last})
  );

  tb_axis_rules #(
      .WIDTH(O_TDATA_W + Y_TUSER_W + 1),
      .NAME ("prior")
  ) u_p_rules (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_off    (soft_req || soft_rst),
      .i_valid  (p_valid),
      .i_ready  (p_ready),
      .i_payload({p_data, p_user, p_last})
  );

  // Jobs as software posted them
  typedef struct {
    int              slot;
    addr_t           desc_addr;
    logic [63:0]     h_addr;
    logic [63:0]     y_addr;
    logic [63:0]     llr_addr;
    logic [63:0]     prior_addr;
    logic [31:0]     mode;
    logic [31:0]     qam;
    logic [31:0]     n0;
    logic [31:0]     size;
    logic [31:0]     rank;
    int              tones;
    int              symbols;
    int              vectors;
    int              h_beats;
    int              y_beats;
    int              llr_beats;
    int              prior_beats;
    bit              apriori;
    bit              legal;
    bit              desc_err;
    bit              has_data;
    ctx_t            ctx;
    logic [31:0]     keep;
    logic [4:0]      flag_mask;
    int unsigned     tag;
    bit              fetched;
    bit              h_read;
    bit              h_err;
    bit              y_err;
    bit              llr_err;
    bit              prior_err;
    bit              pilot;
    int              list_count;
    logic [63:0]     list_addr;
    int              list_beats;
    bit              list_err;
    bit              desc_err_seen;
    bit              status_err;
    int              llr_in;
    int              llr_aw_beats;
    int              llr_b_beats;
    bit              status_aw;
    bit              status_b;
    longint unsigned status_b_cycle;
    bit              retired;
    bit              cancelled;
  } job_t;

  // Settings of a job to post
  typedef struct {
    logic [31:0] mode;
    logic [31:0] qam;
    logic [31:0] n0;
    logic [31:0] size;
    logic [31:0] rank;
    logic [63:0] h_bad;
    logic [63:0] y_bad;
    logic [63:0] llr_bad;
    logic [63:0] prior_bad;
    logic [31:0] pilot_count;
    int          list_style;
  } settings_t;

  // Pilot lists: entries as software wrote them, and the marks the core saw,
  // both by job in the upper and entry or vector in the lower 32 bits
  localparam int LIST_ASCENDING = 0;
  localparam int LIST_MIXED = 1;
  localparam int LIST_EVERY = 2;
  logic  [63:0] list_entry          [longint];
  bit           mark_seen           [longint];

  job_t  jobs                [$];

  // Ring as the registers should hold it
  addr_t ring_base = '0;
  int    ring_n = 1;
  int    head_reg = 0;
  int    tail_model = 0;
  int    fetch_model = 0;
  bit    enable_model = 1'b0;
  int    live                [$];
  int    slot_job            [int];
  int    retired_count = 0;

  // Expected order of each data unit, legal jobs only
  int    push_q              [$];
  int    hread_q             [$];
  int    yread_q             [$];
  int    llrwr_q             [$];
  int    pread_q             [$];
  int    lread_q             [$];
  int    hread_off = 0;
  int    yread_off = 0;
  int    llrwr_off = 0;
  int    pread_off = 0;
  int    lread_off = 0;

  // Memory allocation
  addr_t heap_next;
  addr_t heap_base;

  // Error beats seen on R, by beat address
  bit    read_err_beat       [longint unsigned];
  bit    write_err_beat      [longint unsigned];

  function automatic int unsigned hash3(input int unsigned a, input int unsigned b,
                                        input int unsigned c);
    int unsigned x;
    x = a * 32'h9E37_79B1 ^ b * 32'h85EB_CA77 ^ c * 32'hC2B2_AE3D;
    x ^= x >> 15;
    x *= 32'h2C1B_3C6D;
    x ^= x >> 12;
    return x;
  endfunction

  function automatic beat_t sentinel(input addr_t addr);
    beat_t data;
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      data[32*w+:32] = hash3(32'(addr >> BEAT_LOG2), w, 32'h5EED);
    end
    return data;
  endfunction

  function automatic int beats_to_page(input addr_t addr);
    return int'((PAGE_BYTES - (addr % PAGE_BYTES)) / BEAT_BYTES);
  endfunction

  // Burst length rule: 16 beats, shorter at the buffer end or a 4 KB line
  function automatic int burst_beats(input addr_t addr, input int remaining);
    int beats = BURST_BEATS_MAX;
    if (remaining < beats) beats = remaining;
    if (beats_to_page(addr) < beats) beats = beats_to_page(addr);
    return beats;
  endfunction

  function automatic ctx_t settings_ctx(input logic [31:0] mode, input logic [31:0] qam,
                                        input logic [31:0] n0, input logic [31:0] size,
                                        input logic [31:0] rank);
    ctx_t c;
    c = '0;
    c.nstreams = {1'b0, mode[2:0]};
    c.kmode = kmode_e'(mode[5:4]);
    c.llr_std = llr_std_e'(mode[8]);
    c.apriori = mode[9];
    c.pilot = mode[10];
    c.pilot_amp = mode[11];
    c.pilot_gain = mode[13:12];
    c.clip = mode[22:16];
    // Build J has at most four streams, and the QAM bits of streams 4 to 7 are ignored
    for (int s = 0; s < 4; s++) c.qam[s] = qam_e'(qam[4*s+:2]);
    c.n0 = n0;
    c.tones_m1 = size[TONE_W-1:0];
    c.symbols_m1 = size[16+:SYMBOL_W];
    c.rank_thresh = rank[15:0];
    // Per-tone K settings from the bits that the interface assigns them
    c.t16 = qam[22:16];
    c.t4 = qam[30:24];
    c.share16 = rank[22:16];
    return c;
  endfunction

  // Illegal settings as the interface's Commit section and Per-tone K give
  // them: the stream count, a fixed K above the build's, an AUTO setting above
  // 64, a clip level of 0 or the constellation of an active stream
  function automatic bit settings_illegal(input ctx_t c);
    bit bad;
    bad = (c.nstreams == 0) || (int'(c.nstreams) > N_ANT) || (c.clip == 0);
    if (c.kmode == KMODE_AUTO) bad |= (c.t16 > 64) || (c.t4 > 64) || (c.share16 > 64);
    else bad |= ((4 << int'(c.kmode)) > KMAX);
    for (int j = 0; j < int'(c.nstreams) && j < ANT_MAX; j++) bad |= (int'(c.qam[j]) > QAM_MAX);
    return bad;
  endfunction

  function automatic bit address_ok(input logic [63:0] addr);
    return addr[5:0] == 6'd0 && addr[63:AXI_ADDR_W] == '0;
  endfunction

  // Kept LLR bytes of one vector: stream j holds 2 (QAM code + 1) LLRs. An
  // illegal job may name more streams than a record holds, so the loop stops at
  // the record's last stream.
  function automatic logic [31:0] keep_mask(input ctx_t c);
    logic [31:0] keep = '0;
    for (int s = 0; s < $bits(keep) / 8; s++) begin
      if (s < int'(c.nstreams)) begin
        for (int b = 0; b < 2 * (int'(c.qam[s]) + 1); b++) keep[8*s+b] = 1'b1;
      end
    end
    return keep;
  endfunction

  // Core model output of one vector, a function of job, vector, y and prior
  function automatic logic [O_TDATA_W-1:0] llr_record(
      input int j, input int v, input logic [Y_TDATA_W-1:0] y, input logic [O_TDATA_W-1:0] prior);
    logic [O_TDATA_W-1:0] data = '0;
    for (int b = 0; b < O_TKEEP_W; b++) begin
      if (jobs[j].keep[b]) begin
        data[8*b+:8] = 8'(hash3(jobs[j].tag, v, b)) ^ y[8*(b%16)+:8] ^
            prior[8*((b+7)%O_TKEEP_W)+:8];
      end
    end
    return data;
  endfunction

  function automatic vec_flags_t vector_flags(input int j, input int v);
    return vec_flags_t'(5'(hash3(jobs[j].tag, v, 32'h0F1A)) & jobs[j].flag_mask);
  endfunction

  function automatic logic [H_TDATA_W-1:0] expected_h(input int j, input int tone, input int half);
    addr_t addr = addr_t'(jobs[j].h_addr) + addr_t'(tone * BEAT_BYTES);
    beat_t data;
    if (read_err_beat.exists(longint'(addr))) return '0;
    data = u_mem.peek_beat(addr);
    return data[H_TDATA_W*half+:H_TDATA_W];
  endfunction

  function automatic logic [Y_TDATA_W-1:0] expected_y(input int j, input int v);
    addr_t addr = addr_t'(jobs[j].y_addr) + addr_t'((v / 4) * BEAT_BYTES);
    beat_t data;
    if (read_err_beat.exists(longint'(addr))) return '0;
    data = u_mem.peek_beat(addr);
    return data[Y_TDATA_W*(v%4)+:Y_TDATA_W];
  endfunction

  // Prior record of a vector, zero for a job without priors
  function automatic logic [O_TDATA_W-1:0] expected_prior(input int j, input int v);
    addr_t addr = addr_t'(jobs[j].prior_addr) + addr_t'((v / 2) * BEAT_BYTES);
    beat_t data;
    if (!jobs[j].apriori || read_err_beat.exists(longint'(addr))) return '0;
    data = u_mem.peek_beat(addr);
    return data[O_TDATA_W*(v%2)+:O_TDATA_W];
  endfunction

  function automatic longint key(input int j, input int n);
    return (longint'(j) << 32) | longint'(n);
  endfunction

  // The list reader's walk of a job's list: entries taken while they rise
  // and stay below the vector count, up to the first failed beat. Gives
  // whether vector v is marked, with its codes, or with v < 0 whether an
  // entry was skipped.
  function automatic bit list_walk(input int j, input int v, output logic [15:0] codes);
    bit          taken_any = 1'b0;
    bit          skipped = 1'b0;
    logic [31:0] last = '0;
    logic [31:0] vector;
    addr_t       beat_addr;
    codes = '0;
    if (!jobs[j].has_data || !jobs[j].pilot) return 1'b0;
    for (int e = 0; e < jobs[j].list_count; e++) begin
      beat_addr = addr_t'(jobs[j].list_addr) + addr_t'((e / 8) * BEAT_BYTES);
      if (read_err_beat.exists(longint'(beat_addr))) break;
      vector = list_entry[key(j, e)][31:0];
      if (vector < 32'(jobs[j].vectors) && (!taken_any || vector > last)) begin
        if (v >= 0 && vector == 32'(v)) begin
          codes = list_entry[key(j, e)][47:32];
          return 1'b1;
        end
        if (v >= 0 && vector > 32'(v)) return 1'b0;
        taken_any = 1'b1;
        last = vector;
      end else begin
        skipped = 1'b1;
      end
    end
    return (v < 0) ? skipped : 1'b0;
  endfunction

  function automatic int ring_dist(input int from, input int to);
    return (to - from + ring_n) % ring_n;
  endfunction

  // Regions the block may write: status fields and LLR buffers of live jobs
  function automatic void refresh_regions();
    u_mem.clear_write_regions();
    foreach (live[i]) begin
      u_mem.allow_writes(jobs[live[i]].desc_addr + DESC_STATUS,
                         jobs[live[i]].desc_addr + DESC_STATUS + 8);
      if (jobs[live[i]].has_data) begin
        u_mem.allow_writes(addr_t'(jobs[live[i]].llr_addr),
                           addr_t'(jobs[live[i]].llr_addr) + addr_t'(32 * jobs[live[i]].vectors));
      end
    end
  endfunction

  // Status and LLR buffer of a retiring job against the expectation
  function automatic void check_retired(input int j);
    job_status_t        expected;
    logic        [63:0] seen;
    vec_flags_t         flags = '0;
    addr_t              beat_addr;
    beat_t              beat;
    int                 bad = 0;

    expected = '0;
    expected.done = 1'b1;
    expected.illegal = !jobs[j].legal && !jobs[j].desc_err;
    expected.desc_err = jobs[j].desc_err;
    expected.h_err = jobs[j].h_err;
    expected.y_err = jobs[j].y_err;
    expected.llr_err = jobs[j].llr_err;
    expected.prior_err = jobs[j].prior_err;
    expected.list_err = jobs[j].list_err;
    expected.extr = jobs[j].apriori && jobs[j].has_data;
    if (jobs[j].has_data) begin
      logic [15:0] codes;
      for (int v = 0; v < jobs[j].vectors; v++) begin
        flags |= vector_flags(j, v);
        expected.pilot |= list_walk(j, v, codes);
      end
      expected.pilot_err = list_walk(j, -1, codes);
      expected.vectors = 32'(jobs[j].vectors);
    end
    expected.flags = flags;
    check(jobs[j].desc_err == jobs[j].desc_err_seen, $sformatf(
          "job %0d: descriptor error %0b injected, %0b returned",
          j,
          jobs[j].desc_err,
          jobs[j].desc_err_seen
          ));

    seen = u_mem.peek_u64(jobs[j].desc_addr + DESC_STATUS);
    if (jobs[j].status_err) begin
      check(seen == (STATUS_SENTINEL | 64'(j)), $sformatf(
            "job %0d: status write had an error, field 0x%016h changed", j, seen));
    end else begin
      check(seen == 64'(expected), $sformatf(
            "job %0d (slot %0d): status word expected 0x%016h, seen 0x%016h",
            j,
            jobs[j].slot,
            64'(expected),
            seen
            ));
    end

    if (!jobs[j].has_data) return;
    for (int v = 0; v < jobs[j].vectors; v++) begin
      logic [O_TDATA_W-1:0] want;
      beat_addr = addr_t'(jobs[j].llr_addr) + addr_t'((v / 2) * BEAT_BYTES);
      beat = u_mem.peek_beat(beat_addr);
      if (write_err_beat.exists(longint'(beat_addr))) begin
        want = sentinel(beat_addr) >> (O_TDATA_W * (v % 2));
      end else begin
        want = llr_record(j, v, expected_y(j, v), expected_prior(j, v));
      end
      if (beat[O_TDATA_W*(v%2)+:O_TDATA_W] !== want) begin
        if (bad < 4) begin
          fail($sformatf(
               "job %0d: LLR record %0d at 0x%0h: expected %h, seen %h",
               j,
               v,
               beat_addr + addr_t'(32 * (v % 2)),
               want,
               beat[O_TDATA_W*(v%2)+:O_TDATA_W]
               ));
        end
        bad++;
      end
    end
    check(bad == 0, $sformatf("job %0d: %0d of %0d LLR records wrong", j, bad, jobs[j].vectors));

    // Guards around the buffer, and the unused half of an odd last beat
    beat_addr = addr_t'(jobs[j].llr_addr) - addr_t'(BEAT_BYTES);
    check(u_mem.peek_beat(beat_addr) === sentinel(beat_addr), $sformatf(
          "job %0d: beat below the LLR buffer changed", j));
    beat_addr = addr_t'(jobs[j].llr_addr) + addr_t'(jobs[j].llr_beats * BEAT_BYTES);
    check(u_mem.peek_beat(beat_addr) === sentinel(beat_addr), $sformatf(
          "job %0d: beat above the LLR buffer changed", j));
    if (jobs[j].vectors % 2 == 1) begin
      beat_addr = addr_t'(jobs[j].llr_addr) + addr_t'((jobs[j].llr_beats - 1) * BEAT_BYTES);
      beat = u_mem.peek_beat(beat_addr);
      check(beat[AXI_DATA_W-1-:O_TDATA_W] === sentinel(beat_addr) >> O_TDATA_W, $sformatf(
            "job %0d: unused half of the last LLR beat changed", j));
    end
  endfunction

  // ank_regs side of the soft reset
  int              soft_count = 0;
  longint unsigned soft_req_cycle = 0;
  bit              soft_started = 1'b0;
  int              soft_resets = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_req   <= 1'b0;
      soft_rst   <= 1'b0;
      soft_count <= 0;
    end else begin
      if (psel && penable && pwrite && paddr == A_CTRL && pwdata[0] && !soft_req) begin
        soft_req <= 1'b1;
        soft_req_cycle <= cycle + 1;
      end
      if (soft_req && !soft_rst && soft_count == 0 && drained === 1'b1) begin
        soft_rst   <= 1'b1;
        soft_count <= SOFT_RESET_CYCLES;
      end
      if (soft_rst) begin
        soft_count <= soft_count - 1;
        if (soft_count == 1) begin
          soft_rst <= 1'b0;
          soft_req <= 1'b0;
          soft_resets <= soft_resets + 1;
        end
      end
    end
  end


  // AXI monitor: what each address, beat and response belongs to
  localparam int KIND_DESC = 0;
  localparam int KIND_H = 1;
  localparam int KIND_Y = 2;
  localparam int KIND_LLR = 3;
  localparam int KIND_STATUS = 4;
  localparam int KIND_PRIOR = 5;
  localparam int KIND_LIST = 6;
  localparam int READ_IDS = 5;
  localparam int READER_BURSTS_MAX = 8;

  typedef struct {
    int    kind;
    int    job;
    addr_t addr;
    int    beats;
    int    done;
    int    first;
  } burst_t;

  burst_t          read_bursts           [READ_IDS] [$];
  burst_t          w_owed                [       $];
  burst_t          aw_shown              [       $];
  burst_t          b_wait                [       $];
  int              reads_out = 0;
  int              writes_out = 0;
  int              w_beats_owed = 0;
  int              h_out_beats = 0;
  int              y_out_beats = 0;
  int              p_out_beats = 0;
  int              l_out_beats = 0;
  int              list_over_y = 0;
  int              list_page_ends = 0;
  int              h_held = 0;
  int              y_held = 0;
  int              p_held = 0;
  int              contended_grants = 0;
  int              y_over_prior = 0;
  int              prior_over_h = 0;
  int              prior_page_ends = 0;
  int              priors_behind_h = 0;
  int              pace_job = -1;
  int              pace_bursts = 0;
  int              pace_beats_max = 0;
  int              paced_bursts = 0;
  bit              ar_prev_valid = 1'b0;
  bit              ar_prev_taken = 1'b0;
  bit              aw_prev_valid = 1'b0;
  bit              aw_prev_taken = 1'b0;
  bit              soft_req_prev = 1'b0;
  bit              enable_prev = 1'b0;
  bit              soft_rst_prev = 1'b0;
  longint unsigned last_busy = 0;
  longint unsigned err_cycles            [       $];
  longint unsigned pulse_cycles          [       $];
  int              bus_err_events = 0;
  int              error_handshakes = 0;
  int              job_done_events = 0;
  int              ring_empty_events = 0;
  int              desc_reads = 0;
  int              data_reads = 0;
  int              llr_bursts = 0;
  int              status_writes = 0;
  bit              cancel_window;

  function automatic void drop_monitor();
    for (int i = 0; i < READ_IDS; i++) read_bursts[i].delete();
    w_owed.delete();
    aw_shown.delete();
    b_wait.delete();
    reads_out = 0;
    writes_out = 0;
    w_beats_owed = 0;
    h_out_beats = 0;
    y_out_beats = 0;
    p_out_beats = 0;
    l_out_beats = 0;
    h_held = 0;
    y_held = 0;
    p_held = 0;
    ar_prev_valid = 1'b0;
    ar_prev_taken = 1'b0;
    aw_prev_valid = 1'b0;
    aw_prev_taken = 1'b0;
    err_cycles.delete();
    pulse_cycles.delete();
  endfunction

  // H pacing (specification, Read sizing): once the core has taken the first
  // y vector of an APRIORI job, the H bursts of later jobs keep within the
  // credit that the y vectors taken so far can have earned. Each vector earns
  // at most the largest H beat count seen, a burst costs H_PACE_COST times the
  // y job's vector count, and up to two bursts may pass as the pacing starts.
  localparam int H_PACE_COST = 12;

  function automatic void h_pace_check(input int j);
    int     y_job;
    longint earned;
    if (packets.size() == 0) return;
    y_job = packets[0].job;
    if (j == y_job || !jobs[y_job].apriori || packets[0].y_got == 0 ||
        packets[0].y_got >= jobs[y_job].vectors) begin
      return;
    end
    if (pace_job != y_job) begin
      pace_job = y_job;
      pace_bursts = 0;
      pace_beats_max = 0;
    end
    pace_bursts++;
    paced_bursts++;
    if (jobs[j].h_beats > pace_beats_max) pace_beats_max = jobs[j].h_beats;
    earned = longint'(packets[0].y_got) * longint'(pace_beats_max);
    check(longint'(pace_bursts) <= 2 + earned / (longint'(H_PACE_COST) * jobs[y_job].vectors),
          $sformatf(
          "job %0d: H burst %0d of later jobs after %0d y vectors of APRIORI job %0d, above its pace",
          j,
          pace_bursts,
          packets[0].y_got,
          y_job
          ));
  endfunction

  // A new address on AR, sorted to its reader and checked against that
  // reader's expected next burst
  function automatic void read_address();
    burst_t burst;
    int     j;
    int     slot;
    burst.addr  = araddr;
    burst.beats = int'(arlen) + 1;
    burst.done  = 0;
    burst.job   = -1;
    if (arid == AXI_ID_DESC) begin
      burst.kind = KIND_DESC;
      desc_reads++;
      slot = fetch_model;
      check(burst.beats == 1, $sformatf("descriptor read of %0d beats", burst.beats));
      check(araddr == ring_base + addr_t'(BEAT_BYTES * slot), $sformatf(
            "descriptor read at 0x%0h, expected slot %0d at 0x%0h",
            araddr,
            slot,
            ring_base + addr_t'(BEAT_BYTES * slot)
            ));
      check(enable_model || enable_prev, "descriptor read while the ring is disabled");
      check(ring_dist(tail_model, slot) < ring_dist(tail_model, head_reg), $sformatf(
            "descriptor read of slot %0d outside tail %0d to head %0d", slot, tail_model, head_reg
            ));
      check(ring_dist(tail_model, slot) < JOB_SLOTS, $sformatf(
            "descriptor read of slot %0d more than %0d jobs ahead of tail %0d",
            slot,
            JOB_SLOTS,
            tail_model
            ));
      if (slot_job.exists(slot)) begin
        burst.job = slot_job[slot];
        jobs[burst.job].fetched = 1'b1;
      end else begin
        fail($sformatf("descriptor read of slot %0d, which holds no posted job", slot));
      end
      fetch_model = (fetch_model + 1) % ring_n;
    end else if (arid == AXI_ID_H || arid == AXI_ID_Y) begin
      data_reads++;
      burst.kind = (arid == AXI_ID_H) ? KIND_H : KIND_Y;
      if (burst.kind == KIND_H ? hread_q.size() == 0 : yread_q.size() == 0) begin
        fail($sformatf("%s read at 0x%0h with no job to read", arid == AXI_ID_H ? "H" : "y", araddr
             ));
      end else if (burst.kind == KIND_H) begin
        j = hread_q[0];
        burst.job = j;
        jobs[j].h_read = 1'b1;
        h_pace_check(j);
        burst.first = hread_off;
        check(
            araddr == addr_t'(jobs[j].h_addr) + addr_t'(hread_off * BEAT_BYTES) &&
                  burst.beats == burst_beats(
            araddr, jobs[j].h_beats - hread_off), $sformatf(
            "job %0d: H read at 0x%0h of %0d beats, expected 0x%0h of %0d",
            j,
            araddr,
            burst.beats,
            addr_t'(jobs[j].h_addr) + addr_t'(hread_off * BEAT_BYTES),
            burst_beats(
                addr_t'(jobs[j].h_addr) + addr_t'(hread_off * BEAT_BYTES),
                jobs[j].h_beats - hread_off
            )
            ));
        hread_off += burst.beats;
        if (hread_off >= jobs[j].h_beats) begin
          void'(hread_q.pop_front());
          hread_off = 0;
        end
        h_out_beats += burst.beats;
        check(h_out_beats + h_held <= H_LAND_BEATS, $sformatf(
              "H reader: %0d beats in flight and %0d held exceed the landing buffer",
              h_out_beats,
              h_held
              ));
      end else begin
        j = yread_q[0];
        burst.job = j;
        burst.first = yread_off;
        check(
            araddr == addr_t'(jobs[j].y_addr) + addr_t'(yread_off * BEAT_BYTES) &&
                  burst.beats == burst_beats(
            araddr, jobs[j].y_beats - yread_off), $sformatf(
            "job %0d: y read at 0x%0h of %0d beats, expected 0x%0h of %0d",
            j,
            araddr,
            burst.beats,
            addr_t'(jobs[j].y_addr) + addr_t'(yread_off * BEAT_BYTES),
            burst_beats(
                addr_t'(jobs[j].y_addr) + addr_t'(yread_off * BEAT_BYTES),
                jobs[j].y_beats - yread_off
            )
            ));
        yread_off += burst.beats;
        if (yread_off >= jobs[j].y_beats) begin
          void'(yread_q.pop_front());
          yread_off = 0;
        end
        y_out_beats += burst.beats;
        check(y_out_beats + y_held <= Y_LAND_BEATS, $sformatf(
              "y reader: %0d beats in flight and %0d held exceed the landing buffer",
              y_out_beats,
              y_held
              ));
      end
    end else if (arid == AXI_ID_PRIOR) begin
      data_reads++;
      burst.kind = KIND_PRIOR;
      if (pread_q.size() == 0) begin
        fail($sformatf("prior read at 0x%0h with no job to read", araddr));
      end else begin
        j = pread_q[0];
        burst.job = j;
        burst.first = pread_off;
        // A job's priors wait until all its H reads are out
        if (pread_off == 0) begin
          check(jobs[j].h_read && !(j inside {hread_q}), $sformatf(
                "job %0d: first prior read before its last H read (H read %0b, H jobs %p, at beat %0d)",
                j, jobs[j].h_read, hread_q, hread_off));
          priors_behind_h++;
        end
        check(
            araddr == addr_t'(jobs[j].prior_addr) + addr_t'(pread_off * BEAT_BYTES) &&
                  burst.beats == burst_beats(
            araddr, jobs[j].prior_beats - pread_off), $sformatf(
            "job %0d: prior read at 0x%0h of %0d beats, expected 0x%0h of %0d",
            j,
            araddr,
            burst.beats,
            addr_t'(jobs[j].prior_addr) + addr_t'(pread_off * BEAT_BYTES),
            burst_beats(
                addr_t'(jobs[j].prior_addr) + addr_t'(pread_off * BEAT_BYTES),
                jobs[j].prior_beats - pread_off
            )
            ));
        if (burst.beats < BURST_BEATS_MAX && burst.beats == beats_to_page(
                araddr
            ) && pread_off + burst.beats < jobs[j].prior_beats) begin
          prior_page_ends++;
        end
        pread_off += burst.beats;
        if (pread_off >= jobs[j].prior_beats) begin
          void'(pread_q.pop_front());
          pread_off = 0;
        end
        p_out_beats += burst.beats;
        check(p_out_beats + p_held <= P_LAND_BEATS, $sformatf(
              "prior reader: %0d beats in flight and %0d held exceed the landing buffer",
              p_out_beats,
              p_held
              ));
      end
    end else if (arid == AXI_ID_LIST) begin
      data_reads++;
      burst.kind = KIND_LIST;
      if (lread_q.size() == 0) begin
        fail($sformatf("pilot list read at 0x%0h with no job to read", araddr));
      end else begin
        j = lread_q[0];
        burst.job = j;
        burst.first = lread_off;
        check(
            araddr == addr_t'(jobs[j].list_addr) + addr_t'(lread_off * BEAT_BYTES) &&
                  burst.beats == burst_beats(
            araddr, jobs[j].list_beats - lread_off), $sformatf(
            "job %0d: list read at 0x%0h of %0d beats, expected 0x%0h of %0d",
            j,
            araddr,
            burst.beats,
            addr_t'(jobs[j].list_addr) + addr_t'(lread_off * BEAT_BYTES),
            burst_beats(
                addr_t'(jobs[j].list_addr) + addr_t'(lread_off * BEAT_BYTES),
                jobs[j].list_beats - lread_off
            )
            ));
        if (burst.beats < BURST_BEATS_MAX && burst.beats == beats_to_page(
                araddr
            ) && lread_off + burst.beats < jobs[j].list_beats) begin
          list_page_ends++;
        end
        lread_off += burst.beats;
        if (lread_off >= jobs[j].list_beats) begin
          void'(lread_q.pop_front());
          lread_off = 0;
        end
        l_out_beats += burst.beats;
        check(l_out_beats <= L_LAND_BEATS, $sformatf(
              "list reader: %0d beats in flight exceed the landing buffer", l_out_beats));
      end
    end else begin
      fail($sformatf("read with ID %0d", arid));
      return;
    end
    if (arid != AXI_ID_DESC) begin
      check(read_bursts[arid].size() < READER_BURSTS_MAX, $sformatf(
            "read ID %0d: more than %0d bursts outstanding", arid, READER_BURSTS_MAX));
    end
    read_bursts[arid].push_back(burst);
    reads_out++;
  endfunction

  // Fixed read priority: pilot list, y, priors, H, descriptors, among the
  // readers that ask in the clock an address is first presented
  function automatic void read_priority();
    int asking;
    asking = int'(u_dut.l_req) + int'(u_dut.y_req) + int'(u_dut.p_req) + int'(u_dut.h_req) +
        int'(u_dut.desc_req);
    if (asking > 1) contended_grants++;
    if (arid == AXI_ID_LIST && u_dut.y_req === 1'b1) list_over_y++;
    if (arid != AXI_ID_LIST) begin
      check(u_dut.l_req === 1'b0, $sformatf("read of ID %0d granted while the list asks", arid));
    end
    if (arid == AXI_ID_Y && u_dut.p_req === 1'b1) y_over_prior++;
    if (arid == AXI_ID_PRIOR && u_dut.h_req === 1'b1) prior_over_h++;
    case (arid)
      AXI_ID_LIST: check(u_dut.l_req === 1'b1, "list read granted without its request");
      AXI_ID_Y: check(u_dut.y_req === 1'b1, "y read granted without its request");
      AXI_ID_PRIOR:
      check(u_dut.p_req === 1'b1 && u_dut.y_req === 1'b0, "prior read granted while y asks");
      AXI_ID_H:
      check(u_dut.h_req === 1'b1 && u_dut.y_req === 1'b0 && u_dut.p_req === 1'b0,
            "H read granted while y or priors ask");
      AXI_ID_DESC:
      check(
          u_dut.desc_req === 1'b1 && u_dut.y_req === 1'b0 &&
                         u_dut.p_req === 1'b0 && u_dut.h_req === 1'b0,
          "descriptor read granted while a data reader asks");
      default: ;
    endcase
  endfunction

  function automatic void read_beat();
    burst_t burst;
    addr_t  addr;
    if (rid >= READ_IDS || read_bursts[rid].size() == 0) begin
      fail($sformatf("R beat with ID %0d and no burst of that ID", rid));
      return;
    end
    burst = read_bursts[rid][0];
    addr  = burst.addr + addr_t'(burst.done * BEAT_BYTES);
    if (rresp != AXI_RESP_OKAY) begin
      read_err_beat[longint'(addr)] = 1'b1;
      err_cycles.push_back(cycle);
      error_handshakes++;
      if (burst.job >= 0) begin
        case (burst.kind)
          KIND_DESC: jobs[burst.job].desc_err_seen = 1'b1;
          KIND_H: jobs[burst.job].h_err = 1'b1;
          KIND_Y: jobs[burst.job].y_err = 1'b1;
          KIND_PRIOR: jobs[burst.job].prior_err = 1'b1;
          KIND_LIST: jobs[burst.job].list_err = 1'b1;
          default: ;
        endcase
      end
    end
    if (burst.kind == KIND_H) begin
      h_out_beats--;
      if (!soft_req) h_held++;
    end
    if (burst.kind == KIND_Y) begin
      y_out_beats--;
      if (!soft_req) y_held++;
    end
    if (burst.kind == KIND_LIST) l_out_beats--;
    if (burst.kind == KIND_PRIOR) begin
      p_out_beats--;
      if (!soft_req) p_held++;
    end
    read_bursts[rid][0].done++;
    if (read_bursts[rid][0].done == burst.beats) begin
      void'(read_bursts[rid].pop_front());
      reads_out--;
    end
  endfunction

  // A new address on AW: the next status write in ring order, or the LLR
  // writer's next burst
  function automatic void write_address();
    burst_t burst;
    int     j = -1;
    int     records;
    burst.addr  = awaddr;
    burst.beats = int'(awlen) + 1;
    burst.done  = 0;
    burst.job   = -1;
    check(awid == AXI_ID_WRITE, $sformatf("write with ID %0d", awid));
    foreach (live[i]) begin
      if (!jobs[live[i]].status_aw) begin
        j = live[i];
        break;
      end
    end
    if (j >= 0 && awaddr == jobs[j].desc_addr) begin
      burst.kind = KIND_STATUS;
      burst.job  = j;
      status_writes++;
      check(burst.beats == 1, $sformatf("job %0d: status write of %0d beats", j, burst.beats));
      check(!jobs[j].has_data || jobs[j].llr_b_beats == jobs[j].llr_beats, $sformatf(
            "job %0d: status write with %0d of %0d LLR beats answered",
            j,
            jobs[j].llr_b_beats,
            jobs[j].llr_beats
            ));
      foreach (live[i]) begin
        if (live[i] == j) break;
        check(jobs[live[i]].status_b, $sformatf(
              "job %0d: status write before job %0d's status response", j, live[i]));
      end
      jobs[j].status_aw = 1'b1;
    end else begin
      burst.kind = KIND_LLR;
      llr_bursts++;
      if (llrwr_q.size() == 0) begin
        fail($sformatf("write at 0x%0h is neither the next status nor an LLR burst", awaddr));
      end else begin
        j = llrwr_q[0];
        burst.job = j;
        burst.first = llrwr_off;
        check(
            awaddr == addr_t'(jobs[j].llr_addr) + addr_t'(llrwr_off * BEAT_BYTES) &&
                  burst.beats == burst_beats(
            awaddr, jobs[j].llr_beats - llrwr_off), $sformatf(
            "job %0d: LLR write at 0x%0h of %0d beats, expected 0x%0h of %0d",
            j,
            awaddr,
            burst.beats,
            addr_t'(jobs[j].llr_addr) + addr_t'(llrwr_off * BEAT_BYTES),
            burst_beats(
                addr_t'(jobs[j].llr_addr) + addr_t'(llrwr_off * BEAT_BYTES),
                jobs[j].llr_beats - llrwr_off
            )
            ));
        records = 2 * (llrwr_off + burst.beats);
        if (records > jobs[j].vectors) records = jobs[j].vectors;
        check(jobs[j].llr_in >= records, $sformatf(
              "job %0d: LLR burst issued with %0d of its %0d records buffered",
              j,
              jobs[j].llr_in,
              records
              ));
        llrwr_off += burst.beats;
        jobs[j].llr_aw_beats += burst.beats;
        if (llrwr_off >= jobs[j].llr_beats) begin
          void'(llrwr_q.pop_front());
          llrwr_off = 0;
        end
      end
    end
    w_owed.push_back(burst);
    aw_shown.push_back(burst);
    w_beats_owed += burst.beats;
  endfunction

  function automatic void write_beat();
    logic [63:0] strb_want;
    int          index;
    if (w_owed.size() == 0) begin
      fail("W beat with no address presented");
      return;
    end
    index = w_owed[0].done;
    if (w_owed[0].kind == KIND_STATUS) begin
      strb_want = STATUS_STRB;
    end else if (w_owed[0].job >= 0 && w_owed[0].first + index == jobs[w_owed[0].job].llr_beats - 1 &&
                 jobs[w_owed[0].job].vectors % 2 == 1) begin
      strb_want = 64'h0000_0000_FFFF_FFFF;
    end else begin
      strb_want = '1;
    end
    check(wstrb === strb_want, $sformatf(
          "write beat %0d of the burst at 0x%0h: strobes %h, expected %h",
          index,
          w_owed[0].addr,
          wstrb,
          strb_want
          ));
    w_owed[0].done++;
    w_beats_owed--;
    if (w_owed[0].done == w_owed[0].beats) void'(w_owed.pop_front());
  endfunction

  function automatic void write_response();
    burst_t burst;
    if (b_wait.size() == 0) begin
      fail("B response with no write outstanding");
      return;
    end
    burst = b_wait.pop_front();
    writes_out--;
    if (bresp != AXI_RESP_OKAY) begin
      err_cycles.push_back(cycle);
      error_handshakes++;
    end
    if (burst.job < 0) return;
    if (burst.kind == KIND_STATUS) begin
      jobs[burst.job].status_b = 1'b1;
      jobs[burst.job].status_b_cycle = cycle;
      if (bresp != AXI_RESP_OKAY) jobs[burst.job].status_err = 1'b1;
    end else begin
      jobs[burst.job].llr_b_beats += burst.beats;
      if (bresp != AXI_RESP_OKAY) begin
        jobs[burst.job].llr_err = 1'b1;
        for (int b = 0; b < burst.beats; b++) begin
          write_err_beat[longint'(burst.addr+addr_t'(b*BEAT_BYTES))] = 1'b1;
        end
      end
    end
  endfunction

  // Soft reset end: every job not retired is cancelled
  function automatic void forget_desc_error(input int j);
    if (jobs[j].desc_err) begin
      u_mem.remove_error_range(CH_READ, jobs[j].desc_addr, jobs[j].desc_addr + BEAT_BYTES);
    end
  endfunction

  function automatic void cancel_jobs();
    foreach (live[i]) begin
      jobs[live[i]].cancelled = 1'b1;
      forget_desc_error(live[i]);
    end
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
    tail_model = head_reg;
    fetch_model = head_reg;
    h_held = 0;
    y_held = 0;
    p_held = 0;
    refresh_regions();
  endfunction

  task automatic monitor_step();
    bit new_ar;
    bit new_aw;
    bit busy_now;
    int j;
    if (!rst_n) begin
      drop_monitor();
      soft_req_prev <= 1'b0;
      soft_rst_prev <= 1'b0;
    end else begin
      cancel_window = soft_rst || soft_rst_prev;
      soft_rst_prev <= soft_rst;

      // New addresses and the drain rule
      new_ar = arvalid === 1'b1 && (!ar_prev_valid || ar_prev_taken);
      new_aw = awvalid === 1'b1 && (!aw_prev_valid || aw_prev_taken);
      if (soft_req && soft_req_prev) begin
        check(!new_ar, "read address issued during the soft reset drain");
        check(!new_aw, "write address issued during the soft reset drain");
      end
      if (trace && new_ar)
        $display("%0d: AR id %0d addr 0x%0h len %0d", cycle, arid, araddr, arlen);
      if (trace && new_aw) $display("%0d: AW addr 0x%0h len %0d", cycle, awaddr, awlen);
      if (trace && job_events != 3'b0) $display("%0d: events %b", cycle, job_events);
      if (trace && psel && penable) begin
        $display("%0d: APB %s 0x%03h data 0x%08h", cycle, pwrite ? "write" : "read", paddr,
                 pwrite ? pwdata : ext_rdata);
      end
      if (new_ar) begin
        read_priority();
        read_address();
      end
      if (new_aw) write_address();
      if (w_beats_owed > 0) begin
        check(wvalid === 1'b1, "WVALID low while beats of a presented burst are owed");
      end

      // Handshakes
      if (rvalid && rready === 1'b1) read_beat();
      if (awvalid === 1'b1 && awready) begin
        if (aw_shown.size() != 0) b_wait.push_back(aw_shown.pop_front());
        writes_out++;
      end
      if (wvalid === 1'b1 && wready) write_beat();
      if (bvalid && bready === 1'b1) write_response();
      ar_prev_valid = arvalid === 1'b1;
      ar_prev_taken = arvalid === 1'b1 && arready;
      aw_prev_valid = awvalid === 1'b1;
      aw_prev_taken = awvalid === 1'b1 && awready;

      // Ready outputs stay high out of reset
      check(rready === 1'b1 && bready === 1'b1, "RREADY or BREADY low out of reset");

      // Drain report
      busy_now = reads_out != 0 || writes_out != 0 || w_beats_owed != 0 || arvalid === 1'b1 ||
          awvalid === 1'b1;
      if (soft_req && !soft_rst) begin
        if (drained === 1'b1) begin
          check(!busy_now, $sformatf(
                "drained reported with %0d reads, %0d writes, %0d W beats outstanding",
                reads_out,
                writes_out,
                w_beats_owed
                ));
        end else if (cycle > last_busy + 1 && cycle >= soft_req_cycle + 1 && !soft_started) begin
          fail($sformatf(
               "drained not reported %0d clocks after the last transfer", cycle - last_busy));
        end
      end
      if (busy_now) last_busy = cycle;
      if (soft_rst) soft_started = 1'b1;

      // Job done, in ring order, after the status response
      if (job_events[EV_JOB_DONE] === 1'b1) begin
        job_done_events++;
        if (live.size() == 0 || (cancel_window && !jobs[live[0]].status_b)) begin
          if (!cancel_window) fail("job-done event with no job live");
        end else begin
          j = live[0];
          check(jobs[j].status_b && cycle - jobs[j].status_b_cycle <= JOB_DONE_SLACK, $sformatf(
                "job %0d: job-done event without its status response", j));
          check_retired(j);
          jobs[j].retired = 1'b1;
          void'(live.pop_front());
          slot_job.delete(jobs[j].slot);
          forget_desc_error(j);
          retired_count++;
          tail_model = (tail_model + 1) % ring_n;
          refresh_regions();
        end
      end else if (live.size() != 0 && jobs[live[0]].status_b &&
                   cycle - jobs[live[0]].status_b_cycle == JOB_DONE_SLACK + 1) begin
        fail($sformatf(
             "job %0d: no job-done event within %0d clocks of its status response",
             live[0],
             JOB_DONE_SLACK
             ));
      end
      if (!cancel_window) begin
        check(
            job_events[EV_RING_EMPTY] === (job_events[EV_JOB_DONE] === 1'b1 &&
                                             tail_model == head_reg),
            $sformatf(
            "ring-empty event %b with tail %0d, head %0d",
            job_events[EV_RING_EMPTY],
            tail_model,
            head_reg
            ));
      end
      if (job_events[EV_RING_EMPTY] === 1'b1) ring_empty_events++;

      // Bus error events within a few clocks after error responses, and
      // never without one
      if (job_events[EV_BUS_ERR] === 1'b1) begin
        bus_err_events++;
        pulse_cycles.push_back(cycle);
        check(err_cycles.size() != 0 && err_cycles[err_cycles.size()-1] + BUS_ERR_SLACK >= cycle,
              "bus-error event without an error response");
      end
      while (err_cycles.size() != 0 && err_cycles[0] + BUS_ERR_SLACK < cycle) begin
        bit seen = 1'b0;
        foreach (pulse_cycles[i]) begin
          if (pulse_cycles[i] >= err_cycles[0] && pulse_cycles[i] <= err_cycles[0] + BUS_ERR_SLACK)
            seen = 1'b1;
        end
        check(seen, $sformatf(
              "no bus-error event within %0d clocks of the error response at %0d",
              BUS_ERR_SLACK,
              err_cycles[0]
              ));
        void'(err_cycles.pop_front());
      end
      while (pulse_cycles.size() != 0 && pulse_cycles[0] + 2 * BUS_ERR_SLACK < cycle) begin
        void'(pulse_cycles.pop_front());
      end

      // Soft reset: cancel in its last clock
      if (soft_rst && soft_count == 1) begin
        check(reads_out == 0 && writes_out == 0 && w_beats_owed == 0,
              "transfers outstanding at the end of the soft reset");
        cancel_jobs();
      end
      if (soft_req && !soft_req_prev) enable_model = 1'b0;
      if (!soft_req) soft_started = 1'b0;
      soft_req_prev <= soft_req;
      enable_prev = enable_model;
    end
  endtask

  // Core model: context queue, H and y sinks, LLR source
  typedef struct {
    int              job;
    longint unsigned ready_at;
  } core_ctx_t;

  typedef struct {
    int              job;
    int              h_got;
    bit              h_done;
    longint unsigned y_at;
    int              y_got;
    int              p_got;
    int              admitted;
  } packet_t;

  typedef struct {
    int              job;
    int              v;
    longint unsigned due;
  } llr_pend_t;

  core_ctx_t   core_ctx            [$];
  packet_t     packets             [$];
  llr_pend_t   llr_pend            [$];
  llr_pend_t   llr_now;
  int unsigned pct_h = 80;
  int unsigned pct_y = 80;
  int unsigned pct_llr = 80;
  int unsigned pct_p = 80;
  int unsigned prior_ahead = 4;
  int unsigned llr_delay = 30;
  int unsigned qrd_delay = 40;
  int          h_beats_total = 0;
  int          y_beats_total = 0;
  int          p_beats_total = 0;
  int          llr_beats_total = 0;
  int          pushes_total = 0;

  function automatic bit chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Packet whose priors come next: the first one with APRIORI and priors
  // still to come, or -1
  function automatic int prior_target();
    foreach (packets[i]) begin
      if (jobs[packets[i].job].apriori && packets[i].p_got < jobs[packets[i].job].vectors) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic core_step();
    int      last;
    int      j;
    int      tone;
    int      half;
    int      v;
    bit      can_h;
    bit      can_y;
    bit      can_p;
    int      target;
    int      admit;
    ctx_t    want;
    packet_t packet;

    if (!rst_n || soft_rst) begin
      core_ctx.delete();
      packets.delete();
      llr_pend.delete();
      ctx_level <= '0;
      h_ready   <= 1'b0;
      y_ready   <= 1'b0;
      p_ready   <= 1'b0;
      llr_valid <= 1'b0;
    end else begin

      // Context push
      if (ctx_push === 1'b1) begin
        pushes_total++;
        check(ctx_level < CTX_QUEUE_DEPTH, "context pushed into a full queue");
        if (push_q.size() == 0) begin
          fail("context pushed with no legal job waiting for one");
        end else begin
          j = push_q.pop_front();
          want = jobs[j].ctx;
          check(ctx === want, $sformatf("job %0d: context expected %h, seen %h", j, want, ctx));
          core_ctx.push_back('{job: j, ready_at: cycle + ($urandom % 41)});
        end
      end

      // H beat
      if (h_valid === 1'b1 && h_ready) begin
        h_beats_total++;
        last = packets.size() - 1;
        if (packets.size() == 0 || packets[last].h_done) begin
          if (core_ctx.size() == 0) begin
            fail("H beat taken with no context");
            return;
          end
          packet = '{
              job: core_ctx[0].job,
              h_got: 0,
              h_done: 1'b0,
              y_at: 0,
              y_got: 0,
              p_got: 0,
              admitted: 0
          };
          void'(core_ctx.pop_front());
          packets.push_back(packet);
        end
        last = packets.size() - 1;
        j = packets[last].job;
        tone = packets[last].h_got / 2;
        half = packets[last].h_got % 2;
        check(h_data === expected_h(j, tone, half), $sformatf(
              "job %0d: H tone %0d beat %0d: expected %h, seen %h",
              j,
              tone,
              half,
              expected_h(
                  j, tone, half
              ),
              h_data
              ));
        check(h_user === H_TUSER_W'(tone), $sformatf(
              "job %0d: H tone %0d beat %0d: tuser %0d", j, tone, half, h_user));
        check(h_last === (tone == jobs[j].tones - 1 && half == 1), $sformatf(
              "job %0d: H tone %0d beat %0d: tlast %b", j, tone, half, h_last));
        if (half == 1 && h_held > 0) h_held--;
        packets[last].h_got++;
        if (packets[last].h_got == 2 * jobs[j].tones) begin
          packets[last].h_done = 1'b1;
          packets[last].y_at   = cycle + ($urandom % (qrd_delay + 1));
        end
      end

      // y beat
      if (y_valid === 1'b1 && y_ready) begin
        y_beats_total++;
        if (packets.size() == 0 || !packets[0].h_done) begin
          fail("y beat taken with no packet ready");
          return;
        end
        j = packets[0].job;
        v = packets[0].y_got;
        if ((v % 4 == 3 || v == jobs[j].vectors - 1) && y_held > 0) y_held--;
        check(y_data === expected_y(j, v), $sformatf(
              "job %0d: y vector %0d: expected %h, seen %h", j, v, expected_y(j, v), y_data));
        begin
          logic [y_tuser_w(N_ANT)-1:0] want_user;
          logic [15:0]                 codes;
          want_user = '0;
          want_user[Y_TUSER_W-1:0] = {SYMBOL_W'(v / jobs[j].tones), TONE_W'(v % jobs[j].tones)};
          want_user[PILOT_MARK_BIT] = list_walk(j, v, codes);
          want_user[PILOT_CODE_BASE+:16] = codes;
          check(y_user === want_user, $sformatf(
                "job %0d: y vector %0d: tuser 0x%0h, expected 0x%0h", j, v, y_user, want_user));
          if (y_user[PILOT_MARK_BIT] === 1'b1) mark_seen[key(j, v)] = 1'b1;
        end
        check(y_last === (v == jobs[j].vectors - 1), $sformatf(
              "job %0d: y vector %0d: tlast %b", j, v, y_last));
        packets[0].y_got++;
      end

      // Prior beat, for the first packet with priors still to come
      if (p_valid === 1'b1 && p_ready) begin
        p_beats_total++;
        target = prior_target();
        if (target < 0) begin
          fail("prior beat taken with no packet waiting for priors");
          return;
        end
        j = packets[target].job;
        v = packets[target].p_got;
        if ((v % 2 == 1 || v == jobs[j].vectors - 1) && p_held > 0) p_held--;
        check(p_data === expected_prior(j, v), $sformatf(
              "job %0d: prior vector %0d: expected %h, seen %h", j, v, expected_prior(j, v), p_data
              ));
        check(p_user === {SYMBOL_W'(v / jobs[j].tones), TONE_W'(v % jobs[j].tones)}, $sformatf(
              "job %0d: prior vector %0d: tuser 0x%0h", j, v, p_user));
        check(p_last === (v == jobs[j].vectors - 1), $sformatf(
              "job %0d: prior vector %0d: tlast %b", j, v, p_last));
        packets[target].p_got++;
      end

      // Admission: a vector of a packet with priors waits for both beats
      if (packets.size() != 0 && packets[0].h_done) begin
        j = packets[0].job;
        admit = packets[0].y_got;
        if (jobs[j].apriori && packets[0].p_got < admit) admit = packets[0].p_got;
        while (packets[0].admitted < admit) begin
          llr_pend.push_back('{job: j, v: packets[0].admitted,
                             due: cycle + 1 + ($urandom % (llr_delay + 1))});
          packets[0].admitted++;
        end
        if (packets[0].admitted == jobs[j].vectors) void'(packets.pop_front());
      end

      // LLR beat, held until taken
      if (llr_valid && llr_ready === 1'b1) begin
        llr_beats_total++;
        jobs[llr_now.job].llr_in++;
        llr_valid <= 1'b0;
      end
      if (!llr_valid || llr_ready === 1'b1) begin
        if (llr_pend.size() != 0 && llr_pend[0].due <= cycle && chance(pct_llr)) begin
          llr_now = llr_pend.pop_front();
          j = llr_now.job;
          v = llr_now.v;
          llr_valid <= 1'b1;
          llr_data <= llr_record(j, v, expected_y(j, v), expected_prior(j, v));
          llr_keep <= jobs[j].keep;
          llr_user <= {
            3'd0,
            mark_seen.exists(key(j, v)),
            jobs[j].apriori,
            vector_flags(j, v),
            SYMBOL_W'(v / jobs[j].tones),
            TONE_W'(v % jobs[j].tones)
          };
          llr_last <= (v == jobs[j].vectors - 1);
        end
      end

      // Ready for the next clock
      last = packets.size() - 1;
      if (packets.size() != 0 && !packets[last].h_done) begin
        can_h = 1'b1;
      end else begin
        can_h = core_ctx.size() != 0 && core_ctx[0].ready_at <= cycle && packets.size() < 2;
      end
      can_y = packets.size() != 0 && packets[0].h_done && packets[0].y_at <= cycle &&
          llr_pend.size() < CORE_LLR_DEPTH;
      if (can_y) can_y = packets[0].y_got < jobs[packets[0].job].vectors;
      if (can_y && jobs[packets[0].job].apriori) begin
        can_y = packets[0].y_got < packets[0].p_got + int'(prior_ahead);
      end
      target = prior_target();
      can_p  = target >= 0;
      if (can_p) can_p = packets[target].p_got < packets[target].y_got + int'(prior_ahead);
      h_ready   <= can_h && chance(pct_h);
      y_ready   <= can_y && chance(pct_y);
      p_ready   <= can_p && chance(pct_p);
      ctx_level <= 2'(core_ctx.size());
    end
  endtask

  // Monitor first, so each check sees the core's state of the clock before
  always @(posedge clk) begin
    if (cycle == 0) void'($urandom(seed + 11));
    monitor_step();
    core_step();
  end

  // Every valid and ready of the block low during reset
  always @(negedge clk) begin
    if (!rst_n) begin
      check({arvalid, awvalid, wvalid, rready, bready} === 5'b0,
            "AXI valid or ready high during reset");
    end
  end

  // APB, driven just after a falling edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] write_data,
                     output logic [31:0] read_data, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write_data;
    #1;
    read_data = ext_rdata;
    err = ext_err;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    logic        err;
    apb(1'b0, addr, '0, data, err);
    check(err === 1'b0, $sformatf("%s: read of 0x%03h refused", what, addr));
    check(data === expected, $sformatf(
          "%s: read of 0x%03h expected 0x%08h, seen 0x%08h", what, addr, expected, data));
  endtask

  task automatic rd_tail(input string what);
    logic [31:0] data;
    logic        err;
    int          expected;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_TAIL;
    #1;
    expected = tail_model;
    data = ext_rdata;
    err = ext_err;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check(err === 1'b0 && data === 32'(expected), $sformatf(
          "%s: RING_TAIL expected %0d, seen %0d (err %b)", what, expected, data, err));
  endtask

  task automatic wr_expect(input logic [11:0] addr, input logic [31:0] data, input bit refused,
                           input string what);
    logic [31:0] unused;
    logic        err;
    apb(1'b1, addr, data, unused, err);
    check(err === refused, $sformatf(
          "%s: write of 0x%08h to 0x%03h: PSLVERR %b, expected %b", what, data, addr, err, refused
          ));

    // After a mismatch the model follows the block, so one fault is reported once
    if (err !== 1'b1) begin
      case (addr)
        A_HEAD: head_reg = int'(data[RING_IDX_W-1:0]);
        A_RING_CTRL: enable_model = data[0];
        A_BASE_LO: ring_base[31:0] = {data[31:6], 6'd0};
        A_BASE_HI: ring_base[AXI_ADDR_W-1:32] = data[AXI_ADDR_W-33:0];
        A_SIZE: ring_n = int'(data[RING_IDX_W-1:0]) + 1;
        default: ;
      endcase
    end
  endtask

  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_head(input int head);
    wr_expect(A_HEAD, 32'(head), 1'b0, "RING_HEAD");
  endtask

  task automatic set_enable(input bit enable);
    wr_expect(A_RING_CTRL, 32'(enable), 1'b0, "RING_CTRL");
  endtask

  task automatic setup_ring(input addr_t base, input int slots);
    wr_expect(A_BASE_LO, base[31:0], 1'b0, "RING_BASE_LO");
    wr_expect(A_BASE_HI, 32'(base[AXI_ADDR_W-1:32]), 1'b0, "RING_BASE_HI");
    wr_expect(A_SIZE, 32'(slots - 1), 1'b0, "RING_SIZE");
  endtask

  // Memory for the buffers, sometimes placed just below a 4 KB line
  int unsigned pct_page_edge = 25;

  function automatic addr_t alloc(input int beats);
    addr_t addr;
    if (($urandom % 100) < pct_page_edge) begin
      addr = (heap_next + addr_t'(PAGE_BYTES)) & ~addr_t'(PAGE_BYTES - 1);
      addr -= addr_t'(BEAT_BYTES * (1 + $urandom % 15));
      if (addr < heap_next) addr += addr_t'(PAGE_BYTES);
      heap_next = addr;
    end
    addr = heap_next;
    heap_next += addr_t'(BEAT_BYTES * (beats + 2 + $urandom % 3));
    return addr;
  endfunction

  // Settings helpers; a share of the jobs take priors
  int unsigned pct_apriori = 40;
  int unsigned pct_pilot = 0;

  function automatic settings_t legal_settings(input int streams, input int kcode, input int tones,
                                               input int symbols);
    settings_t s;
    s.mode = 32'(streams) | (32'(kcode) << 4) | (32'($urandom % 2) << 8) |
        (32'(($urandom % 100) < pct_apriori) << 9) | (32'(1 + $urandom % 127) << 16);
    s.qam = '0;
    // Streams 4 to 7 are ignored in build J and hold junk, which the T16 and T4
    // bits of a job with a fixed K ignore too
    for (int j = 0; j < ANT_MAX; j++) begin
      if (j < 4) s.qam |= 32'($urandom % (QAM_MAX + 1)) << (4 * j);
      else s.qam |= 32'(4'($urandom)) << (4 * j);
    end
    s.n0 = $urandom;
    s.size = 32'(tones - 1) | (32'(symbols - 1) << 16);
    s.rank = $urandom;
    if (kcode == 3) begin
      s.qam[22:16] = 7'($urandom_range(0, 64));
      s.qam[30:24] = 7'($urandom_range(0, 64));
      s.rank[22:16] = 7'($urandom_range(0, 64));
    end
    s.h_bad = '0;
    s.y_bad = '0;
    s.llr_bad = '0;
    s.prior_bad = '0;
    s.pilot_count = '0;
    s.list_style = LIST_ASCENDING;
    if (pct_pilot != 0 && ($urandom % 100) < pct_pilot) begin
      s.mode[10] = 1'b1;
      s.pilot_count = 32'($urandom % (tones * symbols + 1));
      s.list_style = $urandom % 3;
    end
    return s;
  endfunction

  function automatic settings_t random_settings(input int tones_max, input int symbols_max);
    return legal_settings(
        1 + $urandom % N_ANT,
        $urandom % KCODES,
        1 + $urandom % tones_max,
        1 + $urandom % symbols_max
    );
  endfunction

  // Places a descriptor in the head slot (head itself is written later)
  function automatic int post(input settings_t s, input int slot, input bit desc_err = 1'b0);
    job_t  job;
    beat_t desc;
    int    j = jobs.size();
    addr_t addr;

    job.slot = slot;
    job.desc_addr = ring_base + addr_t'(BEAT_BYTES * slot);
    job.mode = s.mode;
    job.qam = s.qam;
    job.n0 = s.n0;
    job.size = s.size;
    job.rank = s.rank;
    job.ctx = settings_ctx(s.mode, s.qam, s.n0, s.size, s.rank);
    job.tones = int'(job.ctx.tones_m1) + 1;
    job.symbols = int'(job.ctx.symbols_m1) + 1;
    job.vectors = job.tones * job.symbols;
    job.h_beats = job.tones;
    job.y_beats = (job.vectors + 3) / 4;
    job.llr_beats = (job.vectors + 1) / 2;
    job.apriori = job.ctx.apriori;
    job.prior_beats = job.apriori ? job.llr_beats : 0;
    job.pilot = s.mode[10];
    job.list_count = (job.pilot && s.pilot_count <= 32'(job.vectors)) ? int'(s.pilot_count) : 0;
    job.list_beats = (job.list_count + 7) / 8;
    job.h_addr = 64'(alloc(job.h_beats)) | s.h_bad;
    job.y_addr = 64'(alloc(job.y_beats + job.list_beats)) | s.y_bad;
    job.list_addr = job.y_addr + 64'(job.y_beats * BEAT_BYTES);
    job.llr_addr = 64'(alloc(job.llr_beats) + addr_t'(BEAT_BYTES)) | s.llr_bad;

    // Without APRIORI the field holds whatever software left there
    if (job.apriori) job.prior_addr = 64'(alloc(job.prior_beats)) | s.prior_bad;
    else job.prior_addr = {$urandom, $urandom} | s.prior_bad;
    job.legal = !settings_illegal(job.ctx) && address_ok(job.h_addr) && address_ok(
        job.y_addr) && address_ok(job.llr_addr) && (!job.apriori || address_ok(job.prior_addr)) &&
        (!job.pilot || s.pilot_count <= 32'(job.vectors));
    job.desc_err = desc_err;
    job.has_data = job.legal && !desc_err;
    job.keep = keep_mask(job.ctx);
    job.flag_mask = ($urandom % 3 == 0) ? 5'd0 : 5'($urandom);
    job.tag = $urandom;

    // Descriptor, with the ignored words random
    desc = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    desc[8*DESC_H_ADDR+:64] = job.h_addr;
    desc[8*DESC_Y_ADDR+:64] = job.y_addr;
    desc[8*DESC_LLR_ADDR+:64] = job.llr_addr;
    desc[8*DESC_MODE+:32] = job.mode;
    desc[8*DESC_QAM+:32] = job.qam;
    desc[8*DESC_N0+:32] = job.n0;
    desc[8*DESC_SIZE+:32] = job.size;
    desc[8*DESC_RANK_THRESH+:32] = job.rank;
    if (job.pilot) desc[8*DESC_PILOT_COUNT+:32] = s.pilot_count;
    desc[8*DESC_STATUS+:64] = STATUS_SENTINEL | 64'(j);
    desc[8*DESC_PRIOR_ADDR+:64] = job.prior_addr;
    u_mem.poke_beat(job.desc_addr, desc);
    if (desc_err)
      u_mem.error_range(CH_READ, job.desc_addr, job.desc_addr + BEAT_BYTES, RESP_SLVERR);

    // Buffers of a job that can move data
    if (address_ok(job.h_addr)) begin
      for (int b = 0; b < job.h_beats; b++) begin
        u_mem.poke_beat(addr_t'(job.h_addr) + addr_t'(b * BEAT_BYTES), random_beat());
      end
    end
    if (address_ok(job.y_addr)) begin
      for (int b = 0; b < job.y_beats; b++) begin
        u_mem.poke_beat(addr_t'(job.y_addr) + addr_t'(b * BEAT_BYTES), random_beat());
      end
    end
    if (job.legal && job.list_beats != 0) begin
      make_list(j, job.vectors, job.list_count, s.list_style);
      for (int b = 0; b < job.list_beats; b++) begin
        beat_t data = random_beat();
        for (int e = 8 * b; e < 8 * b + 8 && e < job.list_count; e++) begin
          data[64*(e%8)+:64] = list_entry[key(j, e)];
        end
        u_mem.poke_beat(addr_t'(job.list_addr) + addr_t'(b * BEAT_BYTES), data);
      end
    end
    if (job.apriori && address_ok(job.prior_addr)) begin
      for (int b = 0; b < job.prior_beats; b++) begin
        u_mem.poke_beat(addr_t'(job.prior_addr) + addr_t'(b * BEAT_BYTES), random_beat());
      end
    end
    if (address_ok(job.llr_addr)) begin
      for (int b = -1; b <= job.llr_beats; b++) begin
        addr = addr_t'(longint'(job.llr_addr) + longint'(b) * BEAT_BYTES);
        u_mem.poke_beat(addr, sentinel(addr));
      end
    end

    jobs.push_back(job);
    live.push_back(j);
    slot_job[slot] = j;
    if (job.has_data) begin
      push_q.push_back(j);
      hread_q.push_back(j);
      yread_q.push_back(j);
      llrwr_q.push_back(j);
      if (job.apriori) pread_q.push_back(j);
      if (job.list_beats != 0) lread_q.push_back(j);
    end
    refresh_regions();
    return j;
  endfunction

  // Entries of a pilot list: rising vectors, or rising ones with entries out
  // of order and out of range among them, or every vector. Bits 63:48 are random.
  function automatic void make_list(input int j, input int vectors, input int count,
                                    input int style);
    int step;
    int v = 0;
    logic [63:0] entry;
    step = (count == 0) ? 1 : ((vectors / count > 1) ? vectors / count : 1);
    for (int e = 0; e < count; e++) begin
      entry = {16'($urandom), 16'($urandom), 32'(0)};
      if (style == LIST_EVERY) begin
        entry[31:0] = 32'(e);
      end else if (style == LIST_MIXED && $urandom % 4 == 0) begin
        case ($urandom % 3)
          0: entry[31:0] = 32'(vectors + $urandom % 64);
          1: entry[31:0] = (v > 0) ? 32'($urandom % v) : 32'hFFFF_FFFF;
          default: entry[31:0] = {8'($urandom), 24'($urandom)} | 32'h0100_0000;
        endcase
      end else begin
        v += (e == 0) ? $urandom % step : 1 + $urandom % step;
        if (v >= vectors) v = vectors - 1;
        entry[31:0] = 32'(v);
      end
      list_entry[key(j, e)] = entry;
    end
  endfunction

  function automatic beat_t random_beat();
    beat_t data;
    for (int w = 0; w < AXI_DATA_W / 32; w++) data[32*w+:32] = $urandom;
    return data;
  endfunction

  // Posts a list of jobs at the head and advances RING_HEAD once
  task automatic post_jobs(input settings_t list[$], output int ids[$]);
    int slot = head_reg;
    ids.delete();
    foreach (list[i]) begin
      ids.push_back(post(list[i], slot));
      slot = (slot + 1) % ring_n;
    end
    set_head(slot);
  endtask

  task automatic wait_for(input int retired_target, input string what);
    while (retired_count < retired_target) begin
      @(negedge clk);
      if (cycle - test_start > longint'(test_clocks) - 10) begin
        fail($sformatf("%s: %0d of %0d jobs retired", what, retired_count, retired_target));
        return;
      end
    end
  endtask

  // The ring at rest: everything retired and nothing outstanding
  task automatic check_rest(input string what);
    int guard = 0;
    while ((reads_out != 0 || writes_out != 0 || live.size() != 0) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    check(live.size() == 0, $sformatf("%s: %0d jobs never retired", what, live.size()));
    clocks(4);
    rd_expect(A_TAIL, 32'(tail_model), {what, ": RING_TAIL at rest"});
    rd_expect(A_FETCH, 32'(head_reg), {what, ": RING_FETCH at rest"});
    rd_expect(A_JOB_STATUS, 32'h0, {what, ": JOB_STATUS at rest"});
    check(
        push_q.size() == 0 && hread_q.size() == 0 && yread_q.size() == 0 &&
              llrwr_q.size() == 0 && pread_q.size() == 0 && lread_q.size() == 0,
        $sformatf(
        "%s: left undone: %0d contexts, %0d H, %0d y, %0d prior, %0d list, %0d LLR jobs",
        what,
        push_q.size(),
        hread_q.size(),
        yread_q.size(),
        pread_q.size(),
        lread_q.size(),
        llrwr_q.size()
        ));
    check(
        packets.size() == 0 && llr_pend.size() == 0 && !llr_valid, $sformatf(
        "%s: core still holds %0d packets and %0d LLR beats", what, packets.size(), llr_pend.size()
        ));
    check(u_mem.idle(), {what, ": memory still has transfers in flight"});
    check(drained === 1'b1, {what, ": drained low at rest"});
  endtask

  // Block reset, then a clean memory and bench state for a test
  task automatic begin_test(input string name);
    test_name  = name;
    test_start = cycle;
    $display("%0d: test %s", cycle, name);
    rst_n = 1'b0;
    clocks(3);
    jobs.delete();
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
    list_entry.delete();
    mark_seen.delete();
    read_err_beat.delete();
    write_err_beat.delete();
    ring_base = '0;
    ring_n = 1;
    head_reg = 0;
    tail_model = 0;
    fetch_model = 0;
    enable_model = 1'b0;
    retired_count = 0;
    pace_job = -1;
    u_mem.clear_memory();
    u_mem.clear_errors();
    u_mem.clear_write_regions();
    u_mem.base_latency = 200;
    u_mem.extra_latency = 40;
    u_mem.extra_fixed = 1'b0;
    u_mem.pct_ar = 80;
    u_mem.pct_aw = 80;
    u_mem.pct_w = 80;
    u_mem.pct_r = 80;
    u_mem.pct_b = 80;
    pct_h = 80;
    pct_y = 80;
    pct_llr = 80;
    pct_p = 80;
    pct_apriori = 40;
    pct_pilot = 0;
    pct_page_edge = 25;
    heap_base = addr_t'(40'h01_0000_0000) + addr_t'(PAGE_BYTES * ($urandom % 256));
    heap_next = heap_base;
    rst_n = 1'b1;
  endtask

  task automatic end_test();
    test_name = "";
  endtask

  `include "tb_jobdma_tests.svh"

endmodule
