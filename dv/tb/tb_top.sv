// Top-level testbench of build S
module tb_top #(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
);

  import ank_pkg::*;
  import tb_pkg::*;

  // BUILD register of the build under test
  localparam logic [31:0] BUILD_VALUE = 32'(N_ANT) | (32'(QAM_MAX) << 4) | (32'(KMAX) << 8) |
      BUILD_KAUTO_BIT;

  // Stream formats of the build
  localparam int unsigned H_W = h_tdata_w(N_ANT);
  localparam int unsigned Y_W = y_tdata_w(N_ANT);
  localparam int unsigned O_W = o_tdata_w(N_ANT);
  localparam int unsigned KEEP_W = o_tkeep_w(N_ANT);
  localparam int unsigned H_BEATS = ank_pkg::h_beats(N_ANT);
  localparam int unsigned FIFO_DEPTH = out_fifo_depth(N_ANT);

  // Stream count and QAM fields beyond four streams exist only at eight antennas
  localparam int unsigned MODE_STREAMS_W = (N_ANT > 4) ? 4 : 3;
  localparam logic [31:0] QAM_RESET = (N_ANT > 4) ? 32'h2222_2222 : CFG_QAM_RESET;

  // y tuser as the vector files hold it, with the pilot mark and a code for each
  // antenna of the port, and as wide as the port takes it
  localparam int unsigned Y_USER_W = 32 + 4 * (Y_W / 32);
  localparam int unsigned Y_PORT_USER_W = y_tuser_w(N_ANT);

  // Update latency of pilot tracking and its part in the pilot unit, which
  // takes one update at a time, from the specification's table
  localparam int PILOT_UPD_LAT = (N_ANT == 2) ? 93 : (N_ANT == 8) ? 539 : 248;
  localparam int PILOT_UNIT_LAT = (N_ANT == 2) ? 49 : (N_ANT == 8) ? 202 : 96;

  // Settings registers written before each commit, CFG_KSEL last
  localparam int CFG_REGS = 6;

  // Phasors of an update, and the clocks from the end of one update to the end
  // of the next when it queued: 46, 93 and 199
  localparam int PILOT_PHASORS = N_ANT + N_ANT * (N_ANT - 1) / 2;
  localparam int PILOT_QUEUE_LAT = 3 + 20 * N_ANT + PILOT_PHASORS;

  typedef struct {
    logic [H_W-1:0]       data;
    logic [H_TUSER_W-1:0] user;
    logic                 last;
  } h_beat_t;

  typedef struct {
    logic [Y_W-1:0]      data;
    logic [Y_USER_W-1:0] user;
    logic                last;
  } y_beat_t;

  // A prior beat has the LLR beat's tdata and y's tuser
  typedef struct {
    logic [O_W-1:0]       data;
    logic [Y_TUSER_W-1:0] user;
    logic                 last;
  } prior_stream_beat_t;

  typedef struct {
    logic [O_W-1:0]       data;
    logic [KEEP_W-1:0]    keep;
    logic [O_TUSER_W-1:0] user;
    logic                 last;
  } llr_beat_t;

  function automatic int mode_streams(logic [31:0] mode);
    return int'(mode[MODE_STREAMS_W-1:0]);
  endfunction

  function automatic bit mode_apriori(logic [31:0] mode);
    return mode[MODE_APRIORI_BIT];
  endfunction

  function automatic bit mode_pilot(logic [31:0] mode);
    return mode[MODE_PILOT_BIT];
  endfunction

  // Knobs
  string           vecdir = ".";
  string           test_name = "top_basic";
  int unsigned     seed = 1;
  int unsigned     h_gap = 10;
  int unsigned     y_gap = 10;
  int unsigned     ready_pct = 80;
  int              stall_at = -1;
  int              stall_every = 0;
  int unsigned     stall_len = 0;
  int unsigned     release_len = 0;
  bit              release_check = 0;
  bit              check_counters = 0;
  bit              poll_counters = 0;
  int unsigned     max_cycles = 400000;
  int unsigned     hang_limit = 20000;
  real             rate_min = 0.0;
  real             rate_total_min = 0.0;
  string           cover_require = "";
  bit              irq_exact = 0;
  string           llr_dump = "";
  int              llr_dump_fd = 0;
  int unsigned     prior_gap = 10;
  string           prior_source = "apart";
  int unsigned     prior_late = 0;
  string           same_llr = "";
  bit              agree_check = 1'b0;
  string           reset_cut = "out";
  bit              decide_check = 1'b0;
  bit              upd_check = 1'b0;

  // A case with AUTO packets or with CFG_KSEL in its packet settings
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
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  logic                  h_valid = 1'b0;
  logic                  h_ready;
  logic [       H_W-1:0] h_data = '0;
  logic [ H_TUSER_W-1:0] h_user = '0;
  logic                  h_last = 1'b0;

  logic                  y_valid = 1'b0;
  logic                  y_ready;
  logic [       Y_W-1:0] y_data = '0;
  logic [  Y_USER_W-1:0] y_user = '0;
  logic                  y_last = 1'b0;

  logic                  prior_valid = 1'b0;
  logic                  prior_ready;
  logic [       O_W-1:0] prior_data = '0;
  logic [ Y_TUSER_W-1:0] prior_user = '0;
  logic                  prior_last = 1'b0;

  logic                  llr_valid;
  logic                  llr_ready = 1'b0;
  logic [       O_W-1:0] llr_data;
  logic [    KEEP_W-1:0] llr_keep;
  logic [ O_TUSER_W-1:0] llr_user;
  logic                  llr_last;

  logic                  irq;

  // A netlist is built for one parameter set and takes no overrides
  ank_mimo_s
`ifndef GATE_LEVEL
  #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  )
`endif
  u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .i_h_tvalid    (h_valid),
      .o_h_tready    (h_ready),
      .i_h_tdata     (h_data),
      .i_h_tuser     (h_user),
      .i_h_tlast     (h_last),
      .i_y_tvalid    (y_valid),
      .o_y_tready    (y_ready),
      .i_y_tdata     (y_data),
      .i_y_tuser     (y_user[Y_PORT_USER_W-1:0]),
      .i_y_tlast     (y_last),
      .i_prior_tvalid(prior_valid),
      .o_prior_tready(prior_ready),
      .i_prior_tdata (prior_data),
      .i_prior_tuser (prior_user),
      .i_prior_tlast (prior_last),
      .o_llr_tvalid  (llr_valid),
      .i_llr_tready  (llr_ready),
      .o_llr_tdata   (llr_data),
      .o_llr_tkeep   (llr_keep),
      .o_llr_tuser   (llr_user),
      .o_llr_tlast   (llr_last),
      .o_irq         (irq)
  );

  // Port rules
  logic in_rules_off = 1'b0;
  logic out_rules_off = 1'b0;
  logic expect_quiet = 1'b0;

  tb_axis_rules #(
      .WIDTH(H_W + H_TUSER_W + 1),
      .NAME ("H")
  ) u_h_rules (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_off    (in_rules_off),
      .i_valid  (h_valid),
      .i_ready  (h_ready),
      .i_payload({h_data, h_user, h_last})
  );

  tb_axis_rules #(
      .WIDTH(Y_W + Y_USER_W + 1),
      .NAME ("y")
  ) u_y_rules (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_off    (in_rules_off),
      .i_valid  (y_valid),
      .i_ready  (y_ready),
      .i_payload({y_data, y_user, y_last})
  );

  tb_axis_rules #(
      .WIDTH(O_W + Y_TUSER_W + 1),
      .NAME ("prior")
  ) u_prior_rules (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_off    (in_rules_off),
      .i_valid  (prior_valid),
      .i_ready  (prior_ready),
      .i_payload({prior_data, prior_user, prior_last})
  );

  tb_axis_rules #(
      .WIDTH(O_W + KEEP_W + O_TUSER_W + 1),
      .NAME ("LLR")
  ) u_llr_rules (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_off    (out_rules_off),
      .i_valid  (llr_valid),
      .i_ready  (llr_ready),
      .i_payload({llr_data, llr_keep, llr_user, llr_last})
  );

  int unsigned quiet_failures = 0;

  // Ready and LLR valid are low on every clock with i_rst_n low
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
    h_ready === 1'b0 && y_ready === 1'b0 && prior_ready === 1'b0 && llr_valid === 1'b0)
  else begin
    quiet_failures++;
    $error("i_rst_n low: H ready %b, y ready %b, prior ready %b, LLR valid %b", $sampled(h_ready),
           $sampled(y_ready), $sampled(prior_ready), $sampled(llr_valid));
  end

  a_quiet_in_soft_reset :
  assert property (@(posedge clk) expect_quiet |->
    h_ready === 1'b0 && y_ready === 1'b0 && prior_ready === 1'b0 && llr_valid === 1'b0)
  else begin
    quiet_failures++;
    $error("soft reset in progress: H ready %b, y ready %b, prior ready %b, LLR valid %b",
           $sampled(h_ready), $sampled(y_ready), $sampled(prior_ready), $sampled(llr_valid));
  end

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else begin
    quiet_failures++;
    $error("o_irq is X");
  end

  // Control outputs known in every clock out of reset, on request
  bit          x_check = 1'b0;
  int unsigned x_checked = 0;
  int unsigned x_failures = 0;

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || !x_check)
    !$isunknown({h_ready, y_ready, prior_ready, llr_valid, irq, pready, pslverr}))
    x_checked++;
  else begin
    x_failures++;
    if (x_failures <= 10)
      $error("X on a control output at clock %0d: H ready %b, y ready %b, prior ready %b, LLR valid %b, irq %b, PREADY %b, PSLVERR %b",
             cycle, $sampled(h_ready), $sampled(y_ready), $sampled(prior_ready),
             $sampled(llr_valid), $sampled(irq), $sampled(pready), $sampled(pslverr));
  end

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

  // Interrupt events expected in INT_STATUS
  bit        seen_done = 1'b0;
  bit        seen_ctx = 1'b0;
  bit        seen_refused = 1'b0;

  // Vectors
  packet_t            packets          [$];
  h_beat_t            h_beats          [$];
  y_beat_t            y_beats          [$];
  prior_stream_beat_t prior_beats      [$];
  llr_beat_t          llr_expected     [$];
  int                 h_beat_packet    [$];
  int                 y_beat_packet    [$];
  int                 prior_beat_packet[$];
  int                 out_beat_packet  [$];
  logic [7:0]         beat_notes       [$];
  bit                 h_error_beat     [int];
  bit                 y_error_beat     [int];
  bit                 prior_error_beat [int];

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
    string words[$];
    int build[3];
    h_beat_t h;
    y_beat_t y;
    prior_stream_beat_t prior;
    llr_beat_t o;
    packet_t p;
    bit any_apriori;

    // Vectors of one build mean nothing on another
    fd = open_vector_file("build.txt");
    items = $fscanf(fd, "%d %d %d\n", build[0], build[1], build[2]);
    $fclose(fd);
    if (items != 3 || build[0] != N_ANT || build[1] != QAM_MAX || build[2] != KMAX)
      $fatal(1, "%s/build.txt is for another build than the bench's", vecdir);

    // A case with AUTO packets gives CFG_KSEL as a sixth word, and the others
    // commit with its reset value
    fd = open_vector_file("packets.txt");
    forever begin
      if ($fgets(line, fd) == 0) break;
      split_words(line, words);
      if (words.size() != 5 && words.size() != 6) break;
      p = '{default: 0};
      p.mode = words[0].atohex();
      p.qam = words[1].atohex();
      p.n0 = words[2].atohex();
      p.size = words[3].atohex();
      p.rank_thresh = words[4].atohex();
      p.ksel = (words.size() == 6) ? words[5].atohex() : CFG_KSEL_RESET;
      p.tones = int'(p.size[9:0]) + 1;
      p.symbols = int'(p.size[27:16]) + 1;
      if (words.size() == 6) kauto_case = 1'b1;
      if (int'(p.mode[5:4]) == K_CODE_AUTO) kauto_case = 1'b1;
      packets.push_back(p);
    end
    $fclose(fd);

    fd = open_vector_file("h.hex");
    forever begin
      items = $fscanf(fd, "%h %h %h\n", h.data, h.user, h.last);
      if (items != 3) break;
      h_beats.push_back(h);
    end
    $fclose(fd);

    fd = open_vector_file("y.hex");
    forever begin
      items = $fscanf(fd, "%h %h %h\n", y.data, y.user, y.last);
      if (items != 3) break;
      y_beats.push_back(y);
    end
    $fclose(fd);

    fd = open_vector_file("llr.hex");
    forever begin
      items = $fscanf(fd, "%h %h %h %h\n", o.data, o.keep, o.user, o.last);
      if (items != 4) break;
      llr_expected.push_back(o);
    end
    $fclose(fd);

    // Prior beats, which only APRIORI packets take
    any_apriori = 1'b0;
    foreach (packets[n]) any_apriori |= mode_apriori(packets[n].mode);
    fd = $fopen({vecdir, "/prior.hex"}, "r");
    if (fd == 0 && any_apriori) $fatal(1, "cannot open %s/prior.hex", vecdir);
    if (fd != 0) begin
      forever begin
        items = $fscanf(fd, "%h %h %h\n", prior.data, prior.user, prior.last);
        if (items != 3) break;
        prior_beats.push_back(prior);
      end
      $fclose(fd);
    end

    if (packets.size() == 0) $fatal(1, "no packets in %s/packets.txt", vecdir);
    load_notes();
    load_summary();
    split_packets();
    load_pilot_files();
    load_kauto_files();
    $display("vectors: %0d packets, %0d H beats, %0d y beats, %0d prior beats, %0d LLR beats from %s",
             packets.size(), h_beats.size(), y_beats.size(), prior_beats.size(), llr_expected.size(),
             vecdir);
  endtask

  // Per-packet counts from the model: beats as sent, errors and flags
  int summary[$][string];

  function automatic void split_words(string line, ref string words[$]);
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

  task automatic load_summary();
    int fd;
    string line;
    string names[$];
    string words[$];
    int row[string];

    fd = $fopen({vecdir, "/summary.txt"}, "r");
    if (fd == 0) return;
    if ($fgets(line, fd) == 0) begin
      $fclose(fd);
      return;
    end
    split_words(line, names);
    forever begin
      if ($fgets(line, fd) == 0) break;
      split_words(line, words);
      if (words.size() != names.size()) continue;
      row.delete();
      foreach (words[i]) row[names[i]] = words[i].atoi();
      summary.push_back(row);
    end
    $fclose(fd);
  endtask

  // Model notes per expected beat and the beats that break a framing rule
  task automatic load_notes();
    int fd;
    int items;
    int place;
    logic [7:0] mask;
    string stream;

    fd = $fopen({vecdir, "/notes.txt"}, "r");
    if (fd != 0) begin
      forever begin
        items = $fscanf(fd, "%h\n", mask);
        if (items != 1) break;
        beat_notes.push_back(mask);
      end
      $fclose(fd);
    end

    fd = $fopen({vecdir, "/errors.txt"}, "r");
    if (fd != 0) begin
      forever begin
        items = $fscanf(fd, "%s %d\n", stream, place);
        if (items != 2) break;
        if (stream == "h") h_error_beat[place] = 1'b1;
        else if (stream == "y") y_error_beat[place] = 1'b1;
        else if (stream == "prior") prior_error_beat[place] = 1'b1;
        else $fatal(1, "errors.txt: unknown stream %s", stream);
      end
      $fclose(fd);
    end
  endtask

  function automatic int summary_total(string name);
    int total = 0;
    foreach (summary[n]) if (summary[n].exists(name)) total += summary[n][name];
    return total;
  endfunction

  // Protocol errors of a packet on every input stream, whose summary columns
  // end in _proto_err
  function automatic int summary_proto(int n);
    int total = 0;
    string name;
    if (n >= summary.size() || !summary[n].first(name)) return 0;
    do begin
      if (name.len() > 10 && name.substr(name.len() - 10, name.len() - 1) == "_proto_err")
        total += summary[n][name];
    end while (summary[n].next(name));
    return total;
  endfunction

  function automatic int summary_proto_total();
    int total = 0;
    foreach (summary[n]) total += summary_proto(n);
    return total;
  endfunction

  // Packet boundaries come from the summary's beat counts. Without them we
  // follow the framing rules, so that a missing tlast or a surplus beat still
  // paces correctly. Boundaries only steer the sources, never an expected value.
  task automatic split_packets();
    int h_next = 0;
    int y_next = 0;
    int prior_next = 0;
    int out_next = 0;
    int count;

    foreach (packets[n]) begin
      packets[n].h_first = h_next;
      count = 0;
      while (h_next < h_beats.size()) begin
        h_next++;
        count++;
        if (h_beats[h_next-1].last) break;
        if (count == H_BEATS * packets[n].tones) begin
          while (h_next < h_beats.size() && h_beats[h_next].user != 0) begin
            h_next++;
            if (h_beats[h_next-1].last) break;
          end
          break;
        end
      end
      if (n < summary.size() && summary[n].exists("h_beats"))
        h_next = packets[n].h_first + summary[n]["h_beats"];
      if (n == packets.size() - 1) h_next = h_beats.size();
      packets[n].h_count = h_next - packets[n].h_first;

      packets[n].y_first = y_next;
      count = 0;
      while (y_next < y_beats.size()) begin
        y_next++;
        count++;
        if (y_beats[y_next-1].last) break;
        if (count == packets[n].tones * packets[n].symbols) begin
          while (y_next < y_beats.size() && y_beats[y_next].user[Y_INDEX_W-1:0] != 0) begin
            y_next++;
            if (y_beats[y_next-1].last) break;
          end
          break;
        end
      end
      if (n < summary.size() && summary[n].exists("y_beats"))
        y_next = packets[n].y_first + summary[n]["y_beats"];
      if (n == packets.size() - 1) y_next = y_beats.size();
      packets[n].y_count   = y_next - packets[n].y_first;

      // The prior stream skips packets without APRIORI
      packets[n].prior_first = prior_next;
      count = 0;
      while (mode_apriori(packets[n].mode) && prior_next < prior_beats.size()) begin
        prior_next++;
        count++;
        if (prior_beats[prior_next-1].last) break;
        if (count == packets[n].tones * packets[n].symbols) begin
          while (prior_next < prior_beats.size() && prior_beats[prior_next].user != 0) begin
            prior_next++;
            if (prior_beats[prior_next-1].last) break;
          end
          break;
        end
      end
      if (n < summary.size() && summary[n].exists("prior_beats"))
        prior_next = packets[n].prior_first + summary[n]["prior_beats"];
      if (n == packets.size() - 1) prior_next = prior_beats.size();
      packets[n].prior_count = prior_next - packets[n].prior_first;

      packets[n].out_first = out_next;
      packets[n].out_count = packets[n].tones * packets[n].symbols;
      out_next += packets[n].out_count;

      for (int i = 0; i < packets[n].h_count; i++) h_beat_packet.push_back(n);
      for (int i = 0; i < packets[n].y_count; i++) y_beat_packet.push_back(n);
      for (int i = 0; i < packets[n].prior_count; i++) prior_beat_packet.push_back(n);
      for (int i = 0; i < packets[n].out_count; i++) out_beat_packet.push_back(n);
    end

    check(out_next == llr_expected.size(), $sformatf(
          "LLR file holds %0d beats, packets give %0d", llr_expected.size(), out_next));
  endtask

  // Stream sources
  tb_random h_random;
  tb_random y_random;
  tb_random prior_random;
  tb_random ready_random;

  int h_index = 0;
  int h_stop_packet = 1 << 30;
  bit h_flush = 1'b0;
  bit h_hold = 1'b0;
  bit h_now = 1'b0;
  int h_accepted = 0;
  longint h_first_accept_cycle = -1;

  int y_index = 0;
  int y_stop_packet = 1 << 30;
  bit y_flush = 1'b0;
  bit y_hold = 1'b0;
  bit y_now = 1'b0;
  int y_accepted = 0;
  int y_packet_presented = -1;
  int y_packet_accepted = -1;
  longint first_input_cycle = -1;

  int prior_index = 0;
  int prior_end = 0;
  int prior_stop_packet = 1 << 30;
  bit prior_flush = 1'b0;
  bit prior_hold = 1'b0;
  bit prior_now = 1'b0;
  int prior_accepted = 0;
  int prior_early = 0;
  int thread_overlaps = 0;
  int late_wait = 0;

  int overlaps = 0;

  // Beats on the ports, counted per packet, and the packet whose QRD runs
  int h_presented = 0;
  int y_presented = 0;
  int prior_presented = 0;
  int h_taken[int];
  int y_taken[int];
  int prior_taken[int];
  longint y_first_take_cycle[int];
  longint y_take_at[int];
  int qrd_packet = -1;
  bit qrd_active = 1'b0;
  longint qrd_done = -1;
  longint h_present_cycle[int];
  longint h_take_cycle[int];
  longint h_done_cycle[int];
  longint out_start_cycle[int];
  longint out_done_cycle[int];

  always @(posedge clk) begin : h_source
    bit take;
    bit allowed;
    int packet;

    take = h_valid && h_ready && rst_n;
    if (take) begin
      if (first_input_cycle < 0) first_input_cycle = cycle;
      if (h_accepted == 0) h_first_accept_cycle = cycle;
      if (h_index == packets[h_beat_packet[h_index]].h_first) begin
        seen_ctx = 1'b1;
        h_take_cycle[h_beat_packet[h_index]] = cycle;
      end
      if (h_index == packets[h_beat_packet[h_index]].h_first &&
          y_packet_accepted == h_beat_packet[h_index] - 1 &&
          y_index < y_beats.size() && y_beat_packet[y_index] == h_beat_packet[h_index] - 1)
        overlaps++;
      h_done_cycle[h_beat_packet[h_index]] = cycle;
      packet = h_beat_packet[h_index];
      h_taken[packet] = h_taken.exists(packet) ? h_taken[packet] + 1 : 1;
      if (h_index == packets[packet].h_first) begin
        qrd_packet = packet;
        qrd_active = 1'b1;
      end
      if (h_index == packets[packet].h_first + packets[packet].h_count - 1) begin
        qrd_active = 1'b0;
        qrd_done   = cycle;
      end
      h_index++;
      h_accepted++;
    end

    if (h_flush) begin
      h_valid <= 1'b0;
    end else if (!h_valid || take) begin
      allowed = 1'b0;
      if (!h_hold && h_index < h_beats.size()) begin
        packet  = h_beat_packet[h_index];
        allowed = packet <= h_stop_packet && packet <= y_packet_presented + 1;
      end
      if (allowed && (h_now || !h_random.chance(h_gap))) begin
        if (h_index == packets[packet].h_first && !h_present_cycle.exists(packet))
          h_present_cycle[packet] = cycle + 1;
        h_valid <= 1'b1;
        h_presented <= h_index;
        h_data  <= h_beats[h_index].data;
        h_user  <= h_beats[h_index].user;
        h_last  <= h_beats[h_index].last;
        h_now   <= 1'b0;
      end else begin
        h_valid <= 1'b0;
      end
    end
  end

  // The y and prior sources. With prior_source "apart" each runs on its own
  // gaps. With "thread" one thread alternates them: it presents a y beat,
  // waits for its transfer, then presents the vector's prior beat and waits
  // for that. With prior_late the prior beats of each APRIORI packet start
  // that many clocks after the packet's first y beat was taken.
  function automatic int count_of(ref int counts[int], input int packet);
    return counts.exists(packet) ? counts[packet] : 0;
  endfunction

  function automatic bit thread_allows_y(int packet);
    if (prior_index < packets[packet].prior_first && prior_index < prior_end) return 1'b0;
    if (!mode_apriori(packets[packet].mode)) return 1'b1;
    return count_of(y_taken, packet) <= count_of(prior_taken, packet) ||
        count_of(prior_taken, packet) >= packets[packet].prior_count;
  endfunction

  function automatic bit thread_allows_prior(int packet);
    return count_of(y_taken, packet) > count_of(prior_taken, packet) ||
        count_of(y_taken, packet) >= packets[packet].y_count;
  endfunction

  function automatic bit late_allows_prior(int index);
    int packet = prior_beat_packet[index];
    if (prior_late == 0 || index != packets[packet].prior_first) return 1'b1;
    return y_first_take_cycle.exists(packet) &&
        longint'(cycle) >= y_first_take_cycle[packet] + longint'(prior_late);
  endfunction

  always @(posedge clk) begin : y_prior_sources
    bit y_take;
    bit prior_take;
    bit allowed;
    int packet;

    y_take = y_valid && y_ready && rst_n;
    prior_take = prior_valid && prior_ready && rst_n;
    if (y_take) begin
      if (first_input_cycle < 0) first_input_cycle = cycle;
      packet = y_beat_packet[y_index];
      y_packet_accepted <= packet;
      if (!y_first_take_cycle.exists(packet)) y_first_take_cycle[packet] = cycle;
      y_taken[packet] = count_of(y_taken, packet) + 1;
      y_take_at[y_index] = cycle;
      y_index++;
      y_accepted++;
    end
    if (prior_take) begin
      if (first_input_cycle < 0) first_input_cycle = cycle;
      packet = prior_beat_packet[prior_index];
      if (!h_take_cycle.exists(packet) || h_take_cycle[packet] >= longint'(cycle)) begin
        prior_early++;
        if (prior_early <= 4)
          $error("prior beat %0d of packet %0d taken at clock %0d, before the clock after its first H beat",
                 prior_index, packet, cycle);
      end
      prior_taken[packet] = count_of(prior_taken, packet) + 1;
      prior_index++;
      prior_accepted++;
    end

    if (y_flush) begin
      y_valid <= 1'b0;
    end else if (!y_valid || y_take) begin
      allowed = !y_hold && y_index < y_beats.size() && y_beat_packet[y_index] <= y_stop_packet;
      if (allowed && prior_source == "thread") allowed = thread_allows_y(y_beat_packet[y_index]);
      if (allowed && (y_now || !y_random.chance(y_gap))) begin
        y_valid <= 1'b1;
        y_presented <= y_index;
        y_data  <= y_beats[y_index].data;
        y_user  <= y_beats[y_index].user;
        y_last  <= y_beats[y_index].last;
        y_now   <= 1'b0;
        if (y_beat_packet[y_index] > y_packet_presented)
          y_packet_presented <= y_beat_packet[y_index];
      end else begin
        y_valid <= 1'b0;
      end
    end

    if (prior_flush) begin
      prior_valid <= 1'b0;
    end else if (!prior_valid || prior_take) begin
      allowed = !prior_hold && prior_index < prior_end &&
          prior_beat_packet[prior_index] <= prior_stop_packet && late_allows_prior(prior_index);
      if (allowed && prior_source == "thread")
        allowed = thread_allows_prior(prior_beat_packet[prior_index]);
      if (allowed && (prior_now || !prior_random.chance(prior_gap))) begin
        prior_valid <= 1'b1;
        prior_presented <= prior_index;
        prior_data <= prior_beats[prior_index].data;
        prior_user <= prior_beats[prior_index].user;
        prior_last <= prior_beats[prior_index].last;
        prior_now <= 1'b0;
      end else begin
        prior_valid <= 1'b0;
      end
    end
  end

  // One thread never offers y and prior beats together
  always @(posedge clk) begin : thread_monitor
    if (rst_n && prior_source == "thread" && y_valid && prior_valid) thread_overlaps++;
  end

  // LLR sink and scoreboard
  int     expect_index = 0;
  int     expect_end = 0;
  longint out_cycle[$];
  int     out_beats = 0;
  longint out_slots = 0;
  int     mismatches = 0;
  int     unexpected = 0;
  longint first_out_cycle = -1;
  longint last_out_cycle = -1;
  longint first_done_cycle = -1;

  bit     sink_low = 1'b0;
  int     stall_next = -1;
  int     stall_left = 0;
  int     release_left = 0;
  int     release_expect = 0;
  int     stall_available = 0;
  int     release_gaps = 0;
  int     release_checked = 0;
  int     release_clock = 0;

  // Running totals since the counters were last cleared
  longint total_vectors = 0;
  longint total_packets = 0;
  longint total_stalls = 0;
  longint total_ped_sat = 0;
  longint total_clip = 0;
  longint total_zsat = 0;
  longint total_k4 = 0;
  longint total_k16 = 0;
  bit     rank_tones            [int];

  // Per-packet counts from the summary, held as ranges, because a packet cut
  // by a soft reset may or may not have counted its tones and faulty beats
  longint expect_rank_lo = 0;
  longint expect_rank_hi = 0;
  longint expect_proto_lo = 0;
  longint expect_proto_hi = 0;
  longint slack_ped_sat = 0;
  longint slack_clip = 0;
  longint slack_zsat = 0;

  // Protocol errors behind INT_STATUS.PROTO_ERR, kept through a soft reset
  longint int_proto_lo = 0;
  longint int_proto_hi = 0;

  // Cover points, from what the bench drove and saw and what the model noted
  string cover_names[$] = '{
      "ped_tie",
      "ped_sat",
      "ped_sat_stage",
      "z_sat",
      "singular",
      "near_singular",
      "rank_flag",
      "mixed_qam",
      "stall_qrd",
      "llr_clip",
      "perr",
      "zero_forcing",
      "k16",
      "proto_error",
      "proto_both",
      "commit_full",
      "commit_full_take",
      "commit_after_take",
      "commit_illegal",
      "commit_soft_reset",
      "soft_reset_cut",
      "hard_reset_cut",
      "u_boundary",
      "apriori",
      "prior_late",
      "proto_prior",
      "proto_y_prior",
      "agree_clip",
      "pilot",
      "pilot_packet",
      "pilot_apriori",
      "pilot_proto",
      "pilot_reset",
      "pilot_stall",
      "auto_k4",
      "auto_k8",
      "auto_k16",
      "auto_mixed_k",
      "auto_fixed_switch",
      "auto_one_tone",
      "auto_t16_0",
      "auto_t4_64",
      "auto_share_0",
      "auto_share_64",
      "auto_cut_64",
      "code_t16",
      "code_t4",
      "code_cut",
      "tie_cut",
      "cut_binds",
      "auto_zero_h",
      "auto_rank",
      "auto_n0_zero",
      "auto_apriori",
      "auto_pilot",
      "auto_proto",
      "auto_reset",
      "k16_last_next",
      "commit_illegal_ksel",
      "pilot_bank"
  };
  int unsigned cover_count[string];

  // Last H beat of a packet to its last store write, from the QRD latency
  // table: 145 clocks at four antennas, 59 at two and 359 at eight, where a
  // downdate takes 4 clocks and the last Q^H words 3 more
  localparam int QRD_DOWNDATE = (N_ANT > 4) ? 4 : 3;
  localparam int QRD_LAST_WORDS = (N_ANT > 4) ? 3 : 0;
  localparam int QRD_TAIL = 8 + 8 * N_ANT * (1 + $clog2(N_ANT + 1)) +
      QRD_DOWNDATE * (int'(N_ANT) - 1) + QRD_LAST_WORDS;
  bit stall_qrd_marked = 1'b0;
  int stall_run = 0;

  // A late prior stream holds y back: y waits on a packet whose QRD has ended
  // and whose first prior beat the source still holds
  always @(posedge clk) begin : late_monitor
    int packet;
    if (rst_n && prior_late > 0 && y_valid && y_ready === 1'b0 && !prior_valid &&
        prior_index < prior_end && !late_allows_prior(prior_index)) begin
      packet = prior_beat_packet[prior_index];
      if (y_beat_packet[y_presented] == packet && h_done_cycle.exists(packet) &&
          longint'(cycle) > h_done_cycle[packet] + QRD_TAIL) begin
        late_wait++;
        if (late_wait == 32) cover_hit("prior_late");
      end
    end else if (prior_valid) begin
      late_wait = 0;
    end
  end

  function automatic void cover_hit(string name);
    if (!cover_count.exists(name)) $fatal(1, "cover point %s is not in the list", name);
    cover_count[name]++;
  endfunction

  function automatic bit packet_mixed(int n);
    int streams = mode_streams(packets[n].mode);
    for (int j = 1; j < streams && j < int'(N_ANT); j++)
      if (packets[n].qam[4*j+:2] != packets[n].qam[1:0]) return 1'b1;
    return 1'b0;
  endfunction

  // Counts of a packet whose last beat has been checked. A packet already
  // taken as cut keeps the range it was given then.
  bit cut_packet[int];

  function automatic void packet_complete(int n);
    if (n >= summary.size() || cut_packet.exists(n)) return;
    expect_rank_lo  += summary[n]["rank_def_tones"];
    expect_rank_hi  += summary[n]["rank_def_tones"];
    expect_proto_lo += summary_proto(n);
    expect_proto_hi += summary_proto(n);
    int_proto_lo    += summary_proto(n);
    int_proto_hi    += summary_proto(n);
  endfunction

  // LLR beats as seen, per packet, for the packets compared by same_llr
  llr_beat_t seen_llr[int][$];
  int unsigned extr_mismatches = 0;

  // From the model: PILOT_PHASE0 to 7 after each packet and the streams the packet
  // updated, every estimate of every packet, and the bytes whose hard decision
  // is checked with the bit that was sent
  logic [127:0]      phase_after   [$];
  logic [7:0]        phase_touched [$];
  logic [15:0]       phase_estimates[longint];
  logic [KEEP_W-1:0] decide_mask   [$];
  logic [KEEP_W-1:0] decide_ones   [$];
  bit                pilot_case = 1'b0;
  bit                pilot_files = 1'b0;

  int unsigned       pilot_mismatches = 0;
  int unsigned       decide_checked = 0;
  int unsigned       decide_wrong = 0;
  int unsigned       phase_reads = 0;
  int unsigned       phase_failures = 0;

  // PILOT_PHASE as the bench expects it, the packets done whose updates are
  // still to be taken into it, and the registers as they were at the last reset
  logic [15:0]       phase_expected[8];
  int                phase_pending [$];
  logic [15:0]       phase_at_reset[8];
  longint            phase_reset_clock = -1;

  // Bits without a counter-hypothesis in the model's search: agree.txt gives
  // per expected beat the bytes whose bit no path has at 1 and those whose bit
  // no path has at 0. They must carry +CLIP and -CLIP.
  logic [KEEP_W-1:0] agree_zero[$];
  logic [KEEP_W-1:0] agree_one[$];
  int unsigned agree_failures = 0;

  task automatic load_agreement();
    int fd;
    int items;
    logic [KEEP_W-1:0] zero;
    logic [KEEP_W-1:0] one;
    fd = $fopen({vecdir, "/agree.txt"}, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("%s/agree.txt from the model, which the agreement check needs", vecdir
            ));
      agree_check = 1'b0;
      return;
    end
    forever begin
      items = $fscanf(fd, "%h %h\n", zero, one);
      if (items != 2) break;
      agree_zero.push_back(zero);
      agree_one.push_back(one);
    end
    $fclose(fd);
    check(agree_zero.size() == llr_expected.size(), $sformatf(
          "agree.txt holds %0d lines for %0d LLR beats", agree_zero.size(), llr_expected.size()));
  endtask

  function automatic void check_agreed_bits(llr_beat_t seen, int index, int packet);
    logic [7:0] clip;
    logic [7:0] value;
    if (index >= agree_zero.size()) return;
    clip = {1'b0, packets[packet].mode[22:16]};
    for (int i = 0; i < int'(KEEP_W); i++) begin
      if (!agree_zero[index][i] && !agree_one[index][i]) continue;
      value = seen.data[8*i+:8];
      if ((agree_zero[index][i] && value !== clip) || (agree_one[index][i] && value !== -clip)) begin
        agree_failures++;
        if (agree_failures <= 10)
          $error("beat %0d byte %0d: every path has the bit at %0d, LLR 0x%02h, expected 0x%02h",
                 index, i, agree_one[index][i], value, agree_one[index][i] ? -clip : clip);
      end else begin
        cover_hit("agree_clip");
      end
    end
  endfunction

  // Packets that must give the same LLR bytes, such as a packet with zero
  // priors and the same packet without APRIORI: tdata, tkeep, tlast and tuser
  // but for bit 27. A pair may differ in the pilot fields instead, and then
  // every tuser bit must match. A fixed-K pair may differ in CFG_KSEL alone,
  // with every bit equal, and an AUTO packet with T16 = 0 and T4 = 64 pairs with
  // the same packet at K=8, whose beats lack only the AUTO packet's K code 1.
  task automatic check_same_llr();
    string items[$];
    string item;
    int colon;
    int a;
    int b;
    int differ;
    logic [31:0] mode_diff;
    logic [O_TUSER_W-1:0] user_diff;
    bit ksel_pair;
    bit k8_pair;
    item = "";
    for (int i = 0; i <= same_llr.len(); i++) begin
      if (i == same_llr.len() || same_llr[i] == ",") begin
        if (item.len() > 0) items.push_back(item);
        item = "";
      end else begin
        item = {item, string'(same_llr[i])};
      end
    end
    foreach (items[i]) begin
      colon = -1;
      for (int c = 0; c < items[i].len(); c++) if (items[i][c] == ":") colon = c;
      if (colon < 0) $fatal(1, "+same_llr takes pairs A:B, not %s", items[i]);
      a = items[i].substr(0, colon - 1).atoi();
      b = items[i].substr(colon + 1, items[i].len() - 1).atoi();
      if (a >= packets.size() || b >= packets.size()) $fatal(1, "+same_llr names packet %s", items[i]);
      mode_diff = packets[a].mode ^ packets[b].mode;
      user_diff = mode_diff[MODE_APRIORI_BIT] ? O_TUSER_W'(1) << TUSER_EXTR : '0;
      ksel_pair = mode_diff == 0 && int'(packets[a].mode[5:4]) != K_CODE_AUTO &&
          packets[a].ksel != packets[b].ksel;
      k8_pair = mode_diff != 0 && (mode_diff & ~32'h30) == 0 && auto_k8_pair(a, b);
      if (k8_pair) user_diff = O_TUSER_W'(1) << TUSER_K;
      check((mode_diff == (32'h1 << MODE_APRIORI_BIT) ||
             (mode_diff != 0 && (mode_diff & ~MODE_PILOT_FIELDS) == 0) || ksel_pair || k8_pair) &&
            (packets[a].ksel == packets[b].ksel || ksel_pair || k8_pair) &&
            packets[a].qam == packets[b].qam && packets[a].n0 == packets[b].n0 &&
            packets[a].size == packets[b].size && packets[a].rank_thresh == packets[b].rank_thresh,
            $sformatf("packets %0d and %0d differ in APRIORI alone, in the pilot fields alone, in CFG_KSEL alone at a fixed K or as AUTO with T16 = 0 and T4 = 64 against K=8", a, b));
      differ = 0;
      if (seen_llr[a].size() != packets[a].out_count || seen_llr[b].size() != packets[b].out_count) begin
        check(1'b0, $sformatf("packets %0d and %0d: %0d and %0d of %0d beats seen", a, b,
                              seen_llr[a].size(), seen_llr[b].size(), packets[a].out_count));
        continue;
      end
      for (int v = 0; v < seen_llr[a].size(); v++) begin
        if (seen_llr[a][v].data !== seen_llr[b][v].data ||
            seen_llr[a][v].keep !== seen_llr[b][v].keep ||
            seen_llr[a][v].last !== seen_llr[b][v].last ||
            (seen_llr[a][v].user ^ seen_llr[b][v].user) !== user_diff) begin
          differ++;
          if (differ <= 4)
            $error("packets %0d and %0d, beat %0d:\n  %s\n  %s", a, b, v,
                   beat_text(seen_llr[a][v]), beat_text(seen_llr[b][v]));
        end
      end
      check(differ == 0, $sformatf(
            "packets %0d and %0d give the same LLR beats but for tuser bit 27 of APRIORI or the K code of AUTO (%0d of %0d differ)",
            a, b, differ, seen_llr[a].size()));
    end
  endtask

  function automatic string beat_text(llr_beat_t beat);
    return $sformatf("tdata=%h tkeep=%h tuser=%08h tlast=%0d", beat.data, beat.keep, beat.user,
                     beat.last);
  endfunction

  task automatic score_beat(llr_beat_t seen);
    llr_beat_t expected;
    int packet;

    if (expect_index >= expect_end) begin
      unexpected++;
      failed++;
      $error("beat %0d not expected: %s", out_beats, beat_text(seen));
      return;
    end

    expected = llr_expected[expect_index];
    packet   = out_beat_packet[expect_index];
    out_cycle.push_back(cycle);
    if (!out_start_cycle.exists(packet)) out_start_cycle[packet] = cycle;
    out_done_cycle[packet] = cycle;
    if (same_llr != "") seen_llr[packet].push_back(seen);
    if (seen.user[TUSER_EXTR] !== mode_apriori(packets[packet].mode)) begin
      extr_mismatches++;
      if (extr_mismatches <= 10)
        $error("beat %0d: tuser bit 27 is %b, packet %0d has APRIORI %0d", expect_index,
               seen.user[TUSER_EXTR], packet, mode_apriori(packets[packet].mode));
    end
    if (agree_check) check_agreed_bits(seen, expect_index, packet);
    if (seen.user[TUSER_PILOT] !== expected.user[TUSER_PILOT]) begin
      pilot_mismatches++;
      if (pilot_mismatches <= 10)
        $error("beat %0d: tuser bit 28 is %b, the model gives %b", expect_index,
               seen.user[TUSER_PILOT], expected.user[TUSER_PILOT]);
    end
    if (expect_index < decide_mask.size()) check_decisions(seen, expect_index);
    kauto_beat(seen, expected, packet);
    if (seen.data === expected.data && seen.keep === expected.keep &&
        seen.user === expected.user && seen.last === expected.last) begin
      passed++;
    end else begin
      failed++;
      mismatches++;
      if (mismatches <= 20) begin
        $error("beat %0d mismatch: packet %0d tone %0d symbol %0d\n  expected %s\n  seen     %s",
               expect_index, packet, expected.user[9:0], expected.user[21:10], beat_text(expected),
               beat_text(seen));
      end
    end

    if (expected.user[TUSER_RANK]) rank_tones[packet*TONES_MAX+int'(expected.user[9:0])] = 1'b1;
    if (expected.user[TUSER_PEDSAT]) total_ped_sat++;
    if (expected.user[TUSER_CLIP]) total_clip++;
    if (expected.user[TUSER_ZSAT]) total_zsat++;

    if (expected.user[TUSER_RANK]) cover_hit("rank_flag");
    if (expected.user[TUSER_PEDSAT]) cover_hit("ped_sat");
    if (expected.user[TUSER_CLIP]) cover_hit("llr_clip");
    if (expected.user[TUSER_ZSAT]) cover_hit("z_sat");
    if (expected.user[TUSER_PERR]) cover_hit("perr");
    if (expect_index < beat_notes.size()) begin
      if (beat_notes[expect_index][NOTE_PED_TIE]) cover_hit("ped_tie");
      if (beat_notes[expect_index][NOTE_PED_SAT_STAGE]) cover_hit("ped_sat_stage");
      if (beat_notes[expect_index][NOTE_SINGULAR]) cover_hit("singular");
      if (beat_notes[expect_index][NOTE_NEAR_SINGULAR]) cover_hit("near_singular");
      if (beat_notes[expect_index][NOTE_U_BOUNDARY]) cover_hit("u_boundary");
    end
    if (packet_mixed(packet)) cover_hit("mixed_qam");
    if (packets[packet].n0 == 0) cover_hit("zero_forcing");
    if (packets[packet].mode[5:4] == 2'd2) cover_hit("k16");
    if (mode_apriori(packets[packet].mode)) cover_hit("apriori");
    if (expected.user[TUSER_PILOT]) cover_hit("pilot");
    if (mode_pilot(packets[packet].mode)) cover_hit("pilot_packet");
    if (mode_pilot(packets[packet].mode) && mode_apriori(packets[packet].mode)) cover_hit("pilot_apriori");

    if (expect_index == packets[packet].out_first + packets[packet].out_count - 1) begin
      packet_complete(packet);
      phase_done(packet);
      kauto_packet_done(packet);
    end
    expect_index++;
  endtask

  always @(posedge clk) begin : llr_sink
    bit take;
    llr_beat_t seen;

    take = llr_valid && llr_ready && rst_n;
    if (take) begin
      seen.data = llr_data;
      seen.keep = llr_keep;
      seen.user = llr_user;
      seen.last = llr_last;
      out_slots += beat_slots(seen.user, expect_index);
      score_beat(seen);
      if (llr_dump_fd != 0)
        $fdisplay(llr_dump_fd, "%h %h %08h %0h", seen.data, seen.keep, seen.user, seen.last);
      out_beats++;
      total_vectors++;
      if (llr_last) begin
        total_packets++;
        seen_done = 1'b1;
        if (first_done_cycle < 0) first_done_cycle = cycle;
      end
      if (first_out_cycle < 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
    end
    if (rst_n && llr_valid === 1'b1 && !llr_ready) total_stalls++;

    // A stall of 16 clocks or more in mid-packet while a later packet's QRD
    // runs, counted once per stall. The QRD of a packet ends QRD_TAIL clocks
    // after its last H beat.
    if (rst_n && llr_valid === 1'b1 && !llr_ready && expect_index < expect_end) begin
      stall_run++;
      if (!stall_qrd_marked && stall_run >= 16 &&
          expect_index > packets[out_beat_packet[expect_index]].out_first &&
          qrd_packet > out_beat_packet[expect_index] &&
          (qrd_active || longint'(cycle) <= qrd_done + QRD_TAIL)) begin
        cover_hit("stall_qrd");
        stall_qrd_marked = 1'b1;
      end
    end else begin
      stall_qrd_marked = 1'b0;
      stall_run = 0;
    end

    // Back-to-back beats after a long stall
    if (release_expect > 0) begin
      release_checked++;
      release_clock++;
      if (!take) begin
        release_gaps++;
        failed++;
        $error("no beat on clock %0d after the stall released, %0d beats were waiting",
               release_clock, stall_available);
        release_expect = 0;
      end else begin
        passed++;
        release_expect--;
      end
    end

    if (sink_low) begin
      llr_ready <= 1'b0;
    end else if (stall_left > 0) begin
      stall_left--;
      llr_ready <= stall_left == 0;
      if (stall_left == 0) begin
        release_left = release_len;
        if (release_check && stall_len >= 600) begin
          release_clock  = 0;
          release_expect = stall_available;
          if (release_expect > int'(FIFO_DEPTH)) release_expect = FIFO_DEPTH;
          if (release_expect > int'(release_len)) release_expect = release_len;
        end
      end
    end else if (stall_next >= 0 && out_beats >= stall_next && stall_len > 0) begin
      stall_left = stall_len;
      stall_available = y_accepted - out_beats;
      $display("output stalled for %0d clocks at beat %0d, %0d vectors in flight", stall_len,
               out_beats, stall_available);
      stall_next = stall_every > 0 ? stall_next + stall_every : -1;
      llr_ready <= 1'b0;
    end else if (release_left > 0) begin
      release_left--;
      llr_ready <= 1'b1;
    end else begin
      llr_ready <= ready_random.chance(ready_pct);
    end
  end

  // Admissions as the vector order checker in the core sees them, in order and,
  // since the last reset, by vector. The sources are aimed at the vector that
  // comes next. A netlist has no core to bind into.
  longint admit_cycle[$];
  longint admit_vector_cycle[int];
  int admit_next_vector = 0;

`ifndef GATE_LEVEL
  always @(posedge clk) begin : admission_monitor
    if (rst_n && u_dut.u_core.u_pipeline_order_sva.i_admit === 1'b1) begin
      admit_cycle.push_back(cycle);
      admit_vector_cycle[admit_next_vector] = cycle;
      admit_next_vector++;
    end
  end
`endif

  // Interrupt on packet done
  bit irq_watch = 1'b0;

  always @(posedge clk) begin : irq_monitor
    if (irq_watch && rst_n) begin
      if (first_done_cycle < 0 || cycle <= first_done_cycle) begin
        if (irq !== 1'b0) begin
          failed++;
          $error("o_irq high at clock %0d before a packet was done", cycle);
        end
      end else if (cycle > first_done_cycle + 2) begin
        if (irq !== 1'b1) begin
          failed++;
          $error("o_irq low at clock %0d, packet done at clock %0d", cycle, first_done_cycle);
        end
      end
    end
  end

  // Watchdog
  longint last_progress = 0;

  always @(posedge clk) begin : watchdog
    if ((h_valid && h_ready) || (y_valid && y_ready) || (prior_valid && prior_ready) ||
        (llr_valid && llr_ready) || (psel && penable && pready))
      last_progress = cycle;
    if (cycle > max_cycles || cycle > last_progress + hang_limit) begin
      failed++;
      $display("watchdog: clock %0d, last progress at %0d, %0d of %0d beats out", cycle,
               last_progress, expect_index, expect_end);
      $display(
          "watchdog: APB sel %b enable %b ready %b address 0x%03h, H valid %b ready %b, y valid %b ready %b, prior valid %b ready %b, LLR valid %b ready %b",
          psel, penable, pready, paddr, h_valid, h_ready, y_valid, y_ready, prior_valid,
          prior_ready, llr_valid, llr_ready);
      $display("watchdog: %0d H, %0d y and %0d prior beats taken", h_index, y_index, prior_index);
      $display("RESULT: %0d passed, %0d failed", passed, failed);
      $fatal(1, "watchdog expired");
    end
  end

  // APB master
  logic   [31:0] cfg_shadow            [CFG_REGS];
  longint        last_commit_cycle = 0;
  int            refused = 0;
  bit            check_pslverr = 1'b1;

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

  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    u_apb.access(write, addr, wdata, rdata, err);
    if (!write && addr == REG_STATUS) log_status_read(u_apb.setup_cycle, rdata);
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

  function automatic logic [APB_ADDR_W-1:0] cfg_address(int i);
    case (i)
      0: return REG_CFG_MODE;
      1: return REG_CFG_QAM;
      2: return REG_CFG_N0;
      3: return REG_CFG_SIZE;
      4: return REG_CFG_RANK_THRESH;
      default: return REG_CFG_KSEL;
    endcase
  endfunction

  function automatic logic [31:0] cfg_value(int n, int i);
    case (i)
      0: return packets[n].mode;
      1: return packets[n].qam;
      2: return packets[n].n0;
      3: return packets[n].size;
      4: return packets[n].rank_thresh;
      default: return packets[n].ksel;
    endcase
  endfunction

  task automatic reset_shadow();
    cfg_shadow[0] = CFG_MODE_RESET;
    cfg_shadow[1] = QAM_RESET;
    cfg_shadow[2] = 32'h0;
    cfg_shadow[3] = CFG_SIZE_RESET;
    cfg_shadow[4] = 32'h0;
    cfg_shadow[5] = CFG_KSEL_RESET;
  endtask

  // Only changed settings are written, so equal packets commit back to back
  task automatic write_settings(int n);
    for (int i = 0; i < CFG_REGS; i++) begin
      if (cfg_value(n, i) !== cfg_shadow[i]) begin
        apb_write(cfg_address(i), cfg_value(n, i));
        cfg_shadow[i] = cfg_value(n, i);
      end
    end
  endtask

  task automatic wait_queue_below(int limit);
    logic [31:0] status;
    forever begin
      apb_read(REG_STATUS, status);
      if (int'(status[STATUS_QUEUE_LSB+:2]) < limit) break;
      repeat (8) @(posedge clk);
    end
  endtask

  task automatic commit(int n);
    logic [31:0] status;
    write_settings(n);
    wait_queue_below(2);
    apb_write(REG_COMMIT, 32'h1);
    last_commit_cycle = u_apb.access_cycle;
    apb_read(REG_STATUS, status);
    check(int'(status[STATUS_RESULT_LSB+:2]) == RESULT_TAKEN, $sformatf(
          "commit of packet %0d taken, COMMIT_RESULT %0d", n, status[STATUS_RESULT_LSB+:2]));
  endtask

  task automatic commit_expect(int result, string what);
    logic [31:0] status;
    apb_write(REG_COMMIT, 32'h1);
    apb_read(REG_STATUS, status);
    check(int'(status[STATUS_RESULT_LSB+:2]) == result, $sformatf(
          "%s: COMMIT_RESULT expected %0d, seen %0d", what, result, status[STATUS_RESULT_LSB+:2]));
    if (result != RESULT_TAKEN) begin
      refused++;
      seen_refused = 1'b1;
    end
  endtask

  // Commit results and the context queue as the interface gives them. A
  // commit is refused for a soft reset in progress, then an illegal field,
  // then a queue holding two contexts at the start of its access clock. H
  // takes a context in the clock its first beat is accepted. STATUS is read
  // in the setup clock of its access.
  bit          commit_check = 1'b0;
  int          queue_model = 0;
  longint      soft_reset_last = -1;
  logic [31:0] cfg_model             [CFG_REGS];
  int          commit_predicted = RESULT_TAKEN;
  int          commits_modelled = 0;
  int          status_queue_expected = 0;
  bit          status_soft_expected = 1'b0;
  longint      full_take_cycle = -10;

  // K code 3 is legal in every build, with T16, T4 and SHARE16 of at most 64
  function automatic bit settings_legal(logic [31:0] mode, logic [31:0] qam, logic [31:0] ksel);
    int streams = mode_streams(mode);
    int k_code = int'(mode[5:4]);
    if (streams == 0 || streams > int'(N_ANT)) return 1'b0;
    if (k_code == K_CODE_AUTO && !ksel_legal(ksel)) return 1'b0;
    if (k_code != K_CODE_AUTO && (4 << k_code) > int'(KMAX)) return 1'b0;
    for (int j = 0; j < streams; j++) if (int'(qam[4*j+:2]) > int'(QAM_MAX)) return 1'b0;
    return mode[22:16] != 0;
  endfunction

  function automatic bit h_first_beat(int index);
    return index < h_beat_packet.size() && index == packets[h_beat_packet[index]].h_first;
  endfunction

  always @(posedge clk) begin : commit_model
    bit access;
    bit commit_now;
    bit take_now;
    int result;

    if (!rst_n) begin
      queue_model = 0;
      soft_reset_last = -1;
      commit_predicted = RESULT_TAKEN;
      cfg_model[0] = CFG_MODE_RESET;
      cfg_model[1] = QAM_RESET;
      cfg_model[2] = 32'h0;
      cfg_model[3] = CFG_SIZE_RESET;
      cfg_model[4] = 32'h0;
      cfg_model[5] = CFG_KSEL_RESET;
    end else begin
      access = psel && penable && pready === 1'b1;
      commit_now = access && pwrite && paddr == REG_COMMIT;
      take_now = h_valid && h_ready === 1'b1 && h_first_beat(h_presented);

      if (psel && !penable && !pwrite && paddr == REG_STATUS) begin
        status_queue_expected = queue_model;
        status_soft_expected  = longint'(cycle) <= soft_reset_last;
      end

      result = RESULT_TAKEN;
      if (commit_now) begin
        if (longint'(cycle) <= soft_reset_last) result = RESULT_SOFT_RESET;
        else if (!settings_legal(cfg_model[0], cfg_model[1], cfg_model[5])) result = RESULT_ILLEGAL;
        else if (queue_model >= int'(CTX_QUEUE_DEPTH)) result = RESULT_FULL;
        commit_predicted = result;
        commits_modelled++;
        case (result)
          RESULT_SOFT_RESET: cover_hit("commit_soft_reset");
          RESULT_ILLEGAL: cover_hit("commit_illegal");
          RESULT_FULL: cover_hit("commit_full");
          default: ;
        endcase
        if (result == RESULT_FULL && take_now) cover_hit("commit_full_take");
        if (result == RESULT_TAKEN && full_take_cycle == longint'(cycle) - 1) cover_hit("commit_after_take");
        if (commit_check && result != RESULT_TAKEN) begin
          refused++;
          seen_refused = 1'b1;
        end
      end

      if (take_now) begin
        if (queue_model >= int'(CTX_QUEUE_DEPTH)) full_take_cycle = longint'(cycle);
        if (commit_check)
          check(queue_model > 0, $sformatf(
                "H beat %0d took a context at clock %0d, and none was committed", h_presented, cycle
                ));
        if (queue_model > 0) queue_model--;
      end
      if (commit_now && result == RESULT_TAKEN) queue_model++;

      if (access && pwrite) begin
        for (int i = 0; i < CFG_REGS; i++) if (paddr == cfg_address(i)) cfg_model[i] = pwdata;
        if (paddr == REG_CFG_KSEL) cfg_model[5] = pwdata & CFG_KSEL_MASK;
        if (paddr == REG_CTRL && pwdata[0]) begin
          queue_model = 0;
          soft_reset_last = longint'(cycle) + SOFT_RESET_CYCLES;
        end
      end
    end
  end

  // INT_STATUS.PROTO_ERR and o_irq clock by clock, for the tests that ask for
  // it. A faulty beat of clock c is an event of clock c + 1, which sets the
  // bit at its end, and o_irq follows the bit.
  bit          proto_bit = 1'b0;
  bit          proto_event = 1'b0;
  bit          proto_bit_at_read = 1'b0;
  logic [ 3:0] enable_model = '0;
  int unsigned irq_mismatches = 0;

  always @(posedge clk) begin : proto_model
    bit access;
    bit h_error;
    bit y_error;
    bit prior_error;

    if (!rst_n) begin
      proto_bit = 1'b0;
      proto_event = 1'b0;
      enable_model = '0;
    end else begin
      access  = psel && penable && pready === 1'b1;
      h_error = h_valid && h_ready === 1'b1 && h_error_beat.exists(h_presented);
      y_error = y_valid && y_ready === 1'b1 && y_error_beat.exists(y_presented);
      prior_error = prior_valid && prior_ready === 1'b1 && prior_error_beat.exists(prior_presented);
      if (h_error) cover_hit("proto_error");
      if (y_error) cover_hit("proto_error");
      if (prior_error) cover_hit("proto_error");
      if (prior_error) cover_hit("proto_prior");
      if (h_error && y_error) cover_hit("proto_both");
      if (y_error && prior_error) cover_hit("proto_y_prior");
      if (y_error && mode_pilot(packets[y_beat_packet[y_presented]].mode)) cover_hit("pilot_proto");

      if (irq_exact && enable_model == (4'h1 << INT_PROTO_ERR) && irq !== proto_bit) begin
        irq_mismatches++;
        if (irq_mismatches <= 10)
          $error("o_irq %b at clock %0d, INT_STATUS.PROTO_ERR is %0d from the beats seen", irq, cycle,
                 proto_bit);
      end
      if (psel && !penable && !pwrite && paddr == REG_INT_STATUS) proto_bit_at_read = proto_bit;

      if (access && pwrite && paddr == REG_INT_STATUS && pwdata[INT_PROTO_ERR])
        proto_bit = proto_event;
      else if (proto_event) proto_bit = 1'b1;
      proto_event = h_error || y_error || prior_error;
      if (access && pwrite && paddr == REG_INT_ENABLE) enable_model = pwdata[3:0];
    end
  end

  // Sequencing helpers
  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_outputs(int target);
    while (expect_index < target) begin
      if (poll_counters) poll_counter_reads();
      else @(posedge clk);
    end
  endtask

  task automatic aim_sources(int first, int last);
    h_index = packets[first].h_first;
    y_index = packets[first].y_first;
    prior_index = packets[first].prior_first;
    prior_end = packets[last].prior_first + packets[last].prior_count;
    h_stop_packet = last;
    y_stop_packet = last;
    prior_stop_packet = last;
    y_packet_presented = first - 1;
    y_packet_accepted = first - 1;
    expect_index = packets[first].out_first;
    expect_end = packets[last].out_first + packets[last].out_count;
    admit_next_vector = packets[first].out_first;
  endtask

  task automatic run_packets(int first, int last);
    for (int n = first; n <= last; n++) commit(n);
    wait_outputs(expect_end);
  endtask

  task automatic power_on_reset();
    rst_n   = 1'b0;
    h_flush = 1'b1;
    y_flush = 1'b1;
    prior_flush = 1'b1;
    reset_shadow();
    wait_clocks(8);
    @(negedge clk);
    rst_n   = 1'b1;
    h_flush = 1'b0;
    y_flush = 1'b0;
    prior_flush = 1'b0;
    @(posedge clk);
  endtask

  // Counters are read during traffic too, so that a read meeting an event
  // is covered. The reads of one counter must add up to the events seen.
  longint counter_sum[int];

  task automatic read_counter(logic [APB_ADDR_W-1:0] addr);
    logic [31:0] value;
    apb_read(addr, value);
    if (!counter_sum.exists(int'(addr))) counter_sum[int'(addr)] = 0;
    counter_sum[int'(addr)] += value;
  endtask

  task automatic poll_counter_reads();
    read_counter(REG_CNT_VECTORS);
    read_counter(REG_CNT_STALL);
    wait_clocks(3);
  endtask

  task automatic clear_counter_totals();
    counter_sum.delete();
    total_vectors = 0;
    total_packets = 0;
    total_stalls = 0;
    total_ped_sat = 0;
    total_clip = 0;
    total_zsat = 0;
    rank_tones.delete();
    total_k4 = 0;
    total_k16 = 0;
    refused = 0;
    expect_rank_lo = 0;
    expect_rank_hi = 0;
    expect_proto_lo = 0;
    expect_proto_hi = 0;
    slack_ped_sat = 0;
    slack_clip = 0;
    slack_zsat = 0;
  endtask

  task automatic check_counter(logic [APB_ADDR_W-1:0] addr, longint expected, string name);
    read_counter(addr);
    check(counter_sum[int'(addr)] == expected, $sformatf(
          "%s: reads add up to %0d, expected %0d", name, counter_sum[int'(addr)], expected));
  endtask

  task automatic check_counter_range(logic [APB_ADDR_W-1:0] addr, longint low, longint high,
                                     string name);
    if (low == high) begin
      check_counter(addr, low, name);
      return;
    end
    read_counter(addr);
    check(counter_sum[int'(addr)] >= low && counter_sum[int'(addr)] <= high, $sformatf(
          "%s: reads add up to %0d, expected %0d to %0d", name, counter_sum[int'(addr)], low, high));
  endtask

  task automatic check_all_counters();
    check_counter(REG_CNT_VECTORS, total_vectors, "CNT_VECTORS");
    check_counter(REG_CNT_PACKETS, total_packets, "CNT_PACKETS");
    if (summary.size() > 0) begin
      check_counter_range(REG_CNT_RANK_DEF, expect_rank_lo, expect_rank_hi, "CNT_RANK_DEF");
      check_counter_range(REG_CNT_PROTO_ERR, expect_proto_lo, expect_proto_hi, "CNT_PROTO_ERR");
    end else begin
      check_counter(REG_CNT_RANK_DEF, rank_tones.num(), "CNT_RANK_DEF");
    end
    check_counter_range(REG_CNT_PED_SAT, total_ped_sat, total_ped_sat + slack_ped_sat,
                        "CNT_PED_SAT");
    check_counter_range(REG_CNT_LLR_CLIP, total_clip, total_clip + slack_clip, "CNT_LLR_CLIP");
    check_counter_range(REG_CNT_ZSAT, total_zsat, total_zsat + slack_zsat, "CNT_ZSAT");
    check_counter(REG_CNT_REFUSED, refused, "CNT_REFUSED");
    check_counter(REG_CNT_STALL, total_stalls, "CNT_STALL");
    if (kauto_case) begin
      check_counter(REG_CNT_K4, total_k4, "CNT_K4");
      check_counter(REG_CNT_K16, total_k16, "CNT_K16");
    end
  endtask

  // Cover counts in the log, and the ones a test must reach. A name may carry
  // the least count it needs, as in ped_tie:10.
  task automatic cover_report();
    string items[$];
    string item;
    string name;
    int least;
    int colon;

    foreach (cover_names[i]) $display("COVER %s %0d", cover_names[i], cover_count[cover_names[i]]);
    item = "";
    for (int i = 0; i <= cover_require.len(); i++) begin
      if (i == cover_require.len() || cover_require[i] == ",") begin
        if (item.len() > 0) items.push_back(item);
        item = "";
      end else begin
        item = {item, string'(cover_require[i])};
      end
    end
    foreach (items[i]) begin
      colon = -1;
      for (int c = 0; c < items[i].len(); c++) if (items[i][c] == ":") colon = c;
      name  = colon < 0 ? items[i] : items[i].substr(0, colon - 1);
      least = colon < 0 ? 1 : items[i].substr(colon + 1, items[i].len() - 1).atoi();
      if (!cover_count.exists(name)) begin
        check(1'b0, $sformatf("required cover point %s is unknown", name));
      end else begin
        check(cover_count[name] >= least, $sformatf(
              "cover point %s reached %0d times, at least %0d required", name, cover_count[name],
              least));
      end
    end
  endtask

  // Quiet end: no further beat, the block idle, interrupts as expected
  task automatic finish_checks();
    logic [31:0] value;
    bit proto_expected;

    proto_expected = int_proto_lo > 0;

    // IDLE also waits for the updates of tracked symbols. The rotator lets at
    // most two run or wait, which end by PILOT_UPD_LAT + PILOT_UNIT_LAT clocks
    // after the last admission, longer than 300 clocks at eight antennas.
    wait_clocks((pilot_case && PILOT_UPD_LAT + PILOT_UNIT_LAT > 300) ? PILOT_UPD_LAT + PILOT_UNIT_LAT : 300);
    check(unexpected == 0, $sformatf("%0d beats beyond the expected stream", unexpected));
    check(expect_index == expect_end, $sformatf(
          "%0d of %0d expected beats seen", expect_index, expect_end));
    apb_read(REG_STATUS, value);
    check_value(value & 32'hFF, STATUS_RESET, "STATUS at the end (banks FREE, queue empty, IDLE)");
    apb_read(REG_INT_STATUS, value);
    check(value[INT_PACKET_DONE] == seen_done, "INT_STATUS.PACKET_DONE follows the packets done");
    check(value[INT_CTX_TAKEN] == seen_ctx, "INT_STATUS.CTX_TAKEN follows the contexts taken");
    check(value[INT_COMMIT_REFUSED] == seen_refused, "INT_STATUS.COMMIT_REFUSED");
    if (irq_exact) proto_expected = proto_bit_at_read;
    if (irq_exact || int_proto_lo > 0 || int_proto_hi == 0)
      check(value[INT_PROTO_ERR] == proto_expected, $sformatf(
            "INT_STATUS.PROTO_ERR expected %0d", proto_expected));
    if (check_counters) check_all_counters();
`ifndef GATE_LEVEL
    check(out_beats == 0 || admit_cycle.size() > 0, $sformatf(
          "the vector order checker in the core saw %0d admissions", admit_cycle.size()));
`endif
    prior_checks();
    pilot_checks();
    kauto_checks();
  endtask

  // Every prior beat taken, tuser bit 27 as the packets' APRIORI, and the
  // checks that the knobs ask for
  task automatic prior_checks();
    // A faulty prior stream can leave beats that no packet frames
    if (prior_error_beat.num() == 0)
      check(prior_index == prior_end, $sformatf(
            "prior source at beat %0d at the end, the run sends up to beat %0d", prior_index,
            prior_end));
    check(prior_early == 0, $sformatf(
          "no prior beat taken before the clock after its packet's first H beat (%0d were)",
          prior_early));
    check(extr_mismatches == 0, $sformatf(
          "tuser bit 27 follows APRIORI on every beat (%0d beats differ)", extr_mismatches));
    if (prior_source == "thread") begin
      check(thread_overlaps == 0, $sformatf(
            "the one-thread source never offered y and prior together (%0d clocks)",
            thread_overlaps));
      check(prior_accepted > 0, "the one-thread source sent prior beats");
    end
    if (same_llr != "") check_same_llr();
    if (agree_check)
      check(agree_failures == 0 && cover_count["agree_clip"] > 0, $sformatf(
            "bits without a counter-hypothesis at +-CLIP: %0d right, %0d wrong",
            cover_count["agree_clip"], agree_failures));
  endtask

  // Admission slots of an LLR beat: a vector of an AUTO packet that tuser
  // marks K=16 takes two, every other beat one
  localparam int K_CODE_16 = 2;

  function automatic int beat_slots(logic [O_TUSER_W-1:0] user, int index);
    if (index >= expect_end) return 1;
    if (int'(packets[out_beat_packet[index]].mode[5:4]) != K_CODE_AUTO) return 1;
    return (int'(user[TUSER_K+:2]) == K_CODE_16) ? 2 : 1;
  endfunction

  task automatic report_stats();
    longint span;
    longint total;
    real slot_total_pct;
    real slot_span_pct;
    span = (first_out_cycle < 0) ? 0 : last_out_cycle - first_out_cycle + 1;
    total = (first_input_cycle < 0 || last_out_cycle < 0) ? 0 : last_out_cycle - first_input_cycle + 1;
    slot_total_pct = total ? 100.0 * out_slots / total : 0.0;
    slot_span_pct = span ? 100.0 * out_slots / span : 0.0;
    $display(
        "STAT %s: clocks %0d, vectors out %0d, output beat on %0.2f%% of clocks (%0.2f%% from the first beat out)",
        test_name, total, out_beats, total ? 100.0 * out_beats / total : 0.0,
        span ? 100.0 * out_beats / span : 0.0);
    $display(
        "STAT %s: vector slots %0d in %0d clocks from the first beat in (%0.2f%%), %0d from the first beat out (%0.2f%%)",
        test_name, out_slots, total, slot_total_pct, span, slot_span_pct);

    // The rate checks count slots, which equal beats in fixed-K packets. The
    // first QRD and the pipeline fill are left out here, so short packets
    // measure what each packet change costs.
    if (rate_min > 0)
      check(span > 0 && slot_span_pct >= rate_min, $sformatf(
            "vector slots on %0.2f%% of clocks from the first beat out, at least %0.2f%%",
            slot_span_pct,
            rate_min
            ));

    // The throughput target counts from the first input beat, so the first
    // QRD and the pipeline fill are included
    if (rate_total_min > 0)
      check(total > 0 && slot_total_pct >= rate_total_min, $sformatf(
            "vector slots on %0.2f%% of clocks from the first beat in, at least %0.2f%%",
            slot_total_pct,
            rate_total_min
            ));
    if (stall_len > 0)
      $display(
          "STAT %s: %0d clocks checked back to back after stalls, %0d gaps",
          test_name,
          release_checked,
          release_gaps
      );
    foreach (h_take_cycle[n]) begin
      if (h_present_cycle.exists(n) && h_done_cycle.exists(n) && out_done_cycle.exists(n))
        $display(
            "STAT %s: packet %0d H at clock %0d, first beat taken %0d, last %0d, LLR out %0d to %0d",
            test_name,
            n,
            h_present_cycle[n],
            h_take_cycle[n],
            h_done_cycle[n],
            out_start_cycle[n],
            out_done_cycle[n]
        );
    end
  endtask

  `include "tb_pilot.svh"
  `include "tb_tests.svh"
  `include "tb_kauto.svh"

  // Main
  initial begin
    void'($value$plusargs("vecdir=%s", vecdir));
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($value$plusargs("h_gap=%d", h_gap));
    void'($value$plusargs("y_gap=%d", y_gap));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("stall_at=%d", stall_at));
    void'($value$plusargs("stall_every=%d", stall_every));
    void'($value$plusargs("stall_len=%d", stall_len));
    void'($value$plusargs("release_len=%d", release_len));
    void'($value$plusargs("release_check=%d", release_check));
    void'($value$plusargs("check_counters=%d", check_counters));
    void'($value$plusargs("poll_counters=%d", poll_counters));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("hang_limit=%d", hang_limit));
    void'($value$plusargs("rate_min=%f", rate_min));
    void'($value$plusargs("rate_total_min=%f", rate_total_min));
    void'($value$plusargs("cover_require=%s", cover_require));
    void'($value$plusargs("irq_exact=%d", irq_exact));
    void'($value$plusargs("x_check=%d", x_check));
    void'($value$plusargs("llr_dump=%s", llr_dump));
    void'($value$plusargs("prior_gap=%d", prior_gap));
    void'($value$plusargs("prior_source=%s", prior_source));
    void'($value$plusargs("prior_late=%d", prior_late));
    void'($value$plusargs("same_llr=%s", same_llr));
    void'($value$plusargs("agree_check=%d", agree_check));
    void'($value$plusargs("reset_cut=%s", reset_cut));
    void'($value$plusargs("decide_check=%d", decide_check));
    void'($value$plusargs("upd_check=%d", upd_check));
    if (reset_cut != "out" && reset_cut != "prior")
      $fatal(1, "+reset_cut is out or prior, not %s", reset_cut);
    if (prior_source != "apart" && prior_source != "thread")
      $fatal(1, "+prior_source is apart or thread, not %s", prior_source);
    stall_next = stall_at;
    foreach (cover_names[i]) cover_count[cover_names[i]] = 0;

    h_random = new(seed, 1);
    y_random = new(seed, 2);
    ready_random = new(seed, 3);
    prior_random = new(seed, 5);

    $display("test %s, seed %0d, H gap %0d%%, y gap %0d%%, prior gap %0d%%, ready %0d%%", test_name,
             seed, h_gap, y_gap, prior_gap, ready_pct);
    load_vectors();
    if (agree_check) load_agreement();
    aim_sources(0, packets.size() - 1);

    // Every accepted LLR beat as seen at the port, for the accuracy figures
    if (llr_dump != "") begin
      llr_dump_fd = $fopen({vecdir, "/", llr_dump}, "w");
      if (llr_dump_fd == 0) $fatal(1, "cannot write %s/%s", vecdir, llr_dump);
    end
    // A small-build or eight-antenna case runs the flow of the full-build test it
    // is named after
    if (test_name.len() > 10 && test_name.substr(0, 9) == "top_small_")
      test_name = {"top_", test_name.substr(10, test_name.len() - 1)};
    if (test_name.len() > 10 && test_name.substr(0, 9) == "top_eight_")
      test_name = {"top_", test_name.substr(10, test_name.len() - 1)};
    if (test_name.len() > 10 && test_name.substr(0, 9) == "top_random") test_name = "top_random";
    if (test_name.len() > 16 && test_name.substr(0, 15) == "top_kauto_random") test_name = "top_random";
    h_hold = test_name == "top_regs";
    y_hold = h_hold;
    prior_hold = h_hold;
    h_now  = 1'b1;
    y_now  = 1'b1;
    prior_now = 1'b1;
    power_on_reset();

    case (test_name)
      "top_basic": test_basic();
      "top_dr1": test_dr1();
      "top_reset": test_reset();
      "top_regs": test_regs();
      "top_singular": test_singular();
      "top_proto": test_proto();
      "top_prior_proto": test_prior_proto();
      "top_prior_reset", "top_prior_reset_mid": test_reset();
      "top_proto_both", "top_prior_proto_both": test_proto_both();
      "top_latency": test_latency();
      "top_random", "top_prior_sched": test_random();
      "top_stall", "top_dr2", "top_dr6", "top_dr7", "top_dr8", "top_dr9", "top_kmix", "top_rate",
      "top_rate_full", "top_spare", "top_accuracy", "top_streams", "top_mixed", "top_dr16",
      "top_boundary", "top_prior_zero", "top_prior_zero_zf", "top_prior_strong", "top_prior_ignored",
      "top_prior_mixed", "top_prior_alternate", "top_prior_late", "top_prior_thread", "top_prior_stall",
      "top_prior_rate_full", "top_pilot_zero", "top_pilot_offsets", "top_pilot_ramp", "top_pilot_step",
      "top_pilot_mixed", "top_pilot_alternate", "top_pilot_b2b", "top_pilot_stall", "top_pilot_prior",
      "top_pilot_rate_full", "top_n0zero_full":
      test_stream();
      "top_pilot_short": test_pilot_short();
      "top_pilot_proto": test_proto();
      "top_pilot_reset": test_reset();
      "top_pilot_each": test_pilot_each();
      "top_pilot_regs": test_pilot_regs();
      "top_pilot_sched": test_random();
      "top_kregs": test_kregs();
      "top_kauto_reset": test_reset();
      "top_kauto_dr35": test_proto();
      "top_kauto_k8", "top_kauto_ends", "top_kauto_dr32", "top_kauto_zero_rank", "top_kauto_dr31", "top_kauto_dr29",
      "top_kauto_stall", "top_kauto_b2b", "top_kauto_alternate", "top_kauto_prior",
      "top_kauto_pilot", "top_kauto_mixed", "top_kauto", "top_kauto_rate_full":
      test_stream();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    report_stats();
    cover_report();
    if (x_check) begin
      $display("STAT %s: control outputs checked for X in %0d clocks out of reset, X in %0d",
               test_name, x_checked + x_failures, x_failures);
      check(x_checked > 0 && x_failures == 0, "control outputs known in every clock out of reset");
    end
    failed += u_h_rules.failures + u_y_rules.failures + u_prior_rules.failures;
    failed += u_llr_rules.failures + quiet_failures;
    failed += irq_mismatches;
    if (llr_dump_fd != 0) $fclose(llr_dump_fd);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
