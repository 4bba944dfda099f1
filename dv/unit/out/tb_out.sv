// Testbench of ank_out: byte order, tkeep, tuser, backpressure, credits and release
/* verilator lint_off BLKSEQ */
// The scoreboard updates its own model in order within each clock
/* verilator lint_off PROCASSINIT */
// Bench state starts from its declared value and the reset task sets it again
/* verilator lint_off UNUSEDSIGNAL */
// The reference formatter ignores the bank, which only the release uses
module tb_out #(
    parameter int N_ANT   = 4,
    parameter int QAM_MAX = 3
);
  import ank_pkg::*;

  // Admission-to-FIFO delay of the modelled pipeline, shortened from the real one
  localparam int unsigned PIPE_LAT = 12;
  // A written beat is presented at most this many clocks later when nothing is ahead
  localparam int unsigned FALL_THROUGH = 3;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned STREAM_BYTES = 8;
  localparam int unsigned TDATA_W = o_tdata_w(N_ANT);
  localparam int unsigned TKEEP_W = o_tkeep_w(N_ANT);
  localparam int unsigned DEPTH = out_fifo_depth(N_ANT);
  // Vectors offered during the long stall, more than the FIFO holds
  localparam int unsigned STALL_SEND = DEPTH + 144;

  logic                     clk;
  logic                     rst_n;
  logic                     in_valid;
  llr_vec_t                 in_llr;
  llr_sb_t                  in_sb;
  logic                     tvalid;
  logic                     tready;
  logic     [  TDATA_W-1:0] tdata;
  logic     [  TKEEP_W-1:0] tkeep;
  logic     [O_TUSER_W-1:0] tuser;
  logic                     tlast;
  logic                     credit_return;
  logic                     release_valid;
  logic                     release_bank;
  logic                     ev_vector_out;
  logic                     ev_packet_done;
  logic                     ev_ped_sat;
  logic                     ev_llr_clip;
  logic                     ev_stall;
  logic                     ev_auto_k4;
  logic                     ev_auto_k16;
  logic                     empty;

  ank_out #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (in_valid),
      .i_llr           (in_llr),
      .i_sb            (in_sb),
      .o_llr_tvalid    (tvalid),
      .i_llr_tready    (tready),
      .o_llr_tdata     (tdata),
      .o_llr_tkeep     (tkeep),
      .o_llr_tuser     (tuser),
      .o_llr_tlast     (tlast),
      .o_credit_return (credit_return),
      .o_release       (release_valid),
      .o_release_bank  (release_bank),
      .o_ev_vector_out (ev_vector_out),
      .o_ev_packet_done(ev_packet_done),
      .o_ev_ped_sat    (ev_ped_sat),
      .o_ev_llr_clip   (ev_llr_clip),
      .o_ev_stall      (ev_stall),
      .o_ev_auto_k4    (ev_auto_k4),
      .o_ev_auto_k16   (ev_auto_k16),
      .o_empty         (empty)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  typedef struct {
    logic [TDATA_W-1:0]   tdata;
    logic [TKEEP_W-1:0]   tkeep;
    logic [O_TUSER_W-1:0] tuser;
    logic                 tlast;
  } beat_t;

  typedef struct {
    llr_vec_t llr;
    llr_sb_t  sb;
    longint   due;
  } vec_t;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_out: %s", what);
    end
  endfunction

  // Reference byte order
  function automatic beat_t format(llr_vec_t llr, llr_sb_t sb);
    beat_t beat;
    beat = '{default: '0};
    for (int j = 0; j < int'(sb.nstreams); j++) begin
      int q;
      q = int'(sb.qam[j]) + 1;
      for (int b = 0; b < q; b++) begin
        int byte_i;
        int byte_q;
        if (sb.llr_std == LLR_STD_80211) begin
          byte_i = STREAM_BYTES * j + b;
          byte_q = STREAM_BYTES * j + q + b;
        end else begin
          byte_i = STREAM_BYTES * j + 2 * b;
          byte_q = STREAM_BYTES * j + 2 * b + 1;
        end
        beat.tdata[8*byte_i+:8] = llr.llr_i[j][b];
        beat.tdata[8*byte_q+:8] = llr.llr_q[j][b];
        beat.tkeep[byte_i]      = 1'b1;
        beat.tkeep[byte_q]      = 1'b1;
      end
    end
    beat.tuser[9:0]   = sb.tone;
    beat.tuser[21:10] = sb.symbol;
    beat.tuser[22]    = sb.flags.rank_def;
    beat.tuser[23]    = sb.flags.zsat;
    beat.tuser[24]    = sb.flags.ped_sat;
    beat.tuser[25]    = sb.flags.llr_clip;
    beat.tuser[26]    = sb.flags.perr;
    beat.tuser[27]    = sb.extr;
    beat.tuser[28]    = sb.pilot;
    beat.tuser[30:29] = sb.kauto ? sb.kfield : 2'd0;
    beat.tlast        = sb.last;
    return beat;
  endfunction

  // Stimulus state
  typedef enum int {
    READY_HIGH,
    READY_RANDOM,
    READY_LOW,
    READY_TOGGLE
  } ready_mode_e;

  ready_mode_e ready_mode = READY_HIGH;
  int          ready_percent = 50;
  int          send_percent = 100;
  int          to_send = 0;
  bit          pattern = 1'b0;
  int          pattern_qam = 0;
  int          pattern_std = 0;
  int          pattern_streams = N_ANT;
  bit          inject_now = 1'b0;
  int          credits = DEPTH;
  int          tone_next = 0;
  int          packet_left = 5;
  bit          bank_next = 1'b0;
  vec_t        pipe                    [$];

  // Scoreboard state
  longint      cycle = 0;
  beat_t       expected                [$];
  longint      write_cycle             [$];
  // K count of each expected beat: 4 or 16 for an AUTO beat at that K, else 0
  int          expected_k              [$];
  int          count_k4 = 0;
  int          count_k16 = 0;
  int          seen_k4 = 0;
  int          seen_k16 = 0;
  int          auto_beats[3] = '{0, 0, 0};
  bit          hs_k4_prev = 1'b0;
  bit          hs_k16_prev = 1'b0;
  bit          auto_packet = 1'b0;
  bit          release_banks           [$];
  int          count_hs = 0;
  int          count_last = 0;
  int          count_stall = 0;
  int          count_ped_sat = 0;
  int          count_clip = 0;
  int          seen_vector_out = 0;
  int          seen_packet_done = 0;
  int          seen_stall = 0;
  int          seen_ped_sat = 0;
  int          seen_clip = 0;
  int          seen_credit = 0;
  bit          prev_stalled = 1'b0;
  beat_t       prev_beat;
  bit          in_reset = 1'b1;
  bit          reset_past = 1'b1;
  longint      first_out = -1;
  longint      last_out = -1;
  int          out_in_window = 0;

  function automatic llr_vec_t random_llr();
    llr_vec_t llr;
    for (int n = 0; n < $bits(llr_vec_t); n += 32) llr[n+:32] = $urandom;
    return llr;
  endfunction

  // A smaller build has no LLRs and no constellation beyond its own, which
  // the LLR unit drives with zero
  function automatic vec_t build_vector(vec_t v);
    if (int'(v.sb.nstreams) > N_ANT) v.sb.nstreams = STREAMS_W'(N_ANT);
    for (int j = 0; j < ANT_MAX; j++) begin
      if (j >= N_ANT) begin
        v.sb.qam[j]    = QAM4;
        v.llr.llr_i[j] = '0;
        v.llr.llr_q[j] = '0;
      end else begin
        if (int'(v.sb.qam[j]) > QAM_MAX) v.sb.qam[j] = qam_e'(QAM_MAX);
        for (int b = QAM_MAX + 1; b < BITS_PER_DIM_MAX; b++) begin
          v.llr.llr_i[j][b] = '0;
          v.llr.llr_q[j][b] = '0;
        end
      end
    end
    return v;
  endfunction

  function automatic vec_t random_vector();
    vec_t v;
    v.llr = random_llr();
    v.sb.bank = bank_next;
    v.sb.tone = 10'(tone_next);
    v.sb.symbol = 12'($urandom);
    v.sb.nstreams = STREAMS_W'($urandom_range(N_ANT, 1));
    v.sb.qam = $bits(v.sb.qam)'($urandom);
    v.sb.llr_std = llr_std_e'($urandom_range(1));
    v.sb.flags = 5'($urandom);
    v.sb.extr = 1'($urandom);
    v.sb.pilot = 1'($urandom);
    v.sb.kauto = auto_packet;
    v.sb.kfield = auto_packet ? 2'($urandom_range(0, 2)) : 2'd0;
    v.sb.last = 1'b0;
    if (pattern) begin
      v.sb.nstreams = STREAMS_W'(pattern_streams);
      v.sb.qam      = {ANT_MAX{qam_e'(pattern_qam)}};
      v.sb.llr_std  = llr_std_e'(pattern_std);
      for (int j = 0; j < ANT_MAX; j++) begin
        for (int b = 0; b < BITS_PER_DIM_MAX; b++) begin
          v.llr.llr_i[j][b] = 8'(16 * j + b + 1);
          v.llr.llr_q[j][b] = 8'(16 * j + 8 + b + 1);
        end
      end
    end
    v = build_vector(v);
    tone_next++;
    packet_left--;
    if (packet_left == 0) begin
      v.sb.last   = 1'b1;
      packet_left = $urandom_range(40, 1);
      bank_next   = !bank_next;
      auto_packet = ($urandom_range(0, 2) != 0);
    end
    return v;
  endfunction

  task automatic drive(vec_t v);
    in_valid <= 1'b1;
    in_llr   <= v.llr;
    in_sb    <= v.sb;
    expected.push_back(format(v.llr, v.sb));
    expected_k.push_back(!v.sb.kauto ? 0 : (v.sb.kfield == 2'd0) ? 4 : (v.sb.kfield == 2'd2) ? 16 : 0);
  endtask

  function automatic bit next_ready();
    case (ready_mode)
      READY_HIGH:   return 1'b1;
      READY_LOW:    return 1'b0;
      READY_TOGGLE: return !tready;
      default:      return $urandom_range(99) < ready_percent;
    endcase
  endfunction

  // One clock of the source, the sink and the scoreboard
  always @(posedge clk) begin
    bit handshake;
    bit hs_k4;
    bit hs_k16;
    cycle <= cycle + 1;
    hs_k4 = 1'b0;
    hs_k16 = 1'b0;
    handshake = tvalid && tready;
    reset_past <= rst_n;

    if (!rst_n) begin
      if (!reset_past) check(!tvalid, "tvalid high during reset");
    end else begin
      // empty flag against the beats written before this clock
      check(empty == (write_cycle.size() == 0), $sformatf(
            "o_empty %0d with %0d beats inside", empty, write_cycle.size()));

      // no bubble while an old enough beat waits
      if (!tvalid && write_cycle.size() > 0) begin
        check(write_cycle[0] > cycle - longint'(FALL_THROUGH), $sformatf(
              "beat written at %0d not presented by %0d", write_cycle[0], cycle));
      end

      // held beat stays unchanged
      if (prev_stalled) begin
        check(
            tvalid && tdata == prev_beat.tdata && tkeep == prev_beat.tkeep &&
              tuser == prev_beat.tuser && tlast == prev_beat.tlast,
            "beat changed or dropped before it was accepted");
      end
      prev_stalled = tvalid && !tready;
      prev_beat    = '{tdata, tkeep, tuser, tlast};

      if (tvalid && !tready) count_stall++;
      if (handshake) begin
        if (expected.size() == 0) begin
          check(1'b0, "beat with nothing expected");
        end else begin
          beat_t want;
          int    want_k;
          want = expected.pop_front();
          want_k = expected_k.pop_front();
          hs_k4 = (want_k == 4);
          hs_k16 = (want_k == 16);
          count_k4 += hs_k4;
          count_k16 += hs_k16;
          if (tuser[30:29] != 2'd0) auto_beats[tuser[30:29]]++;
          else if (hs_k4) auto_beats[0]++;
          void'(write_cycle.pop_front());
          check(
              tdata == want.tdata && tkeep == want.tkeep && tuser == want.tuser &&
                tlast == want.tlast,
              $sformatf(
              "beat tone %0d: tdata %h/%h tkeep %h/%h tuser %h/%h tlast %0d/%0d",
              want.tuser[9:0],
              tdata,
              want.tdata,
              tkeep,
              want.tkeep,
              tuser,
              want.tuser,
              tlast,
              want.tlast
              ));
        end
        count_hs++;
        if (tlast) count_last++;
        if (first_out < 0) first_out = cycle;
        last_out = cycle;
        out_in_window++;
      end

      // events and credits, one pulse each, at most one clock behind
      seen_vector_out += ev_vector_out;
      seen_packet_done += ev_packet_done;
      seen_stall += ev_stall;
      seen_ped_sat += ev_ped_sat;
      seen_clip += ev_llr_clip;
      seen_k4 += ev_auto_k4;
      seen_k16 += ev_auto_k16;

      // K counts in the clock after their beat left, as the vector count
      check(ev_auto_k4 == hs_k4_prev && ev_auto_k16 == hs_k16_prev, $sformatf(
            "cycle %0d: K events %0b/%0b, expected %0b/%0b after the last clock's beat", cycle,
            ev_auto_k4, ev_auto_k16, hs_k4_prev, hs_k16_prev));
      hs_k4_prev  = hs_k4;
      hs_k16_prev = hs_k16;
      seen_credit += credit_return;
      credits += credit_return;
      if (release_valid) begin
        if (release_banks.size() == 0) begin
          check(1'b0, "release with no last vector written");
        end else begin
          check(release_bank == release_banks.pop_front(), "release of the wrong bank");
        end
      end
      if (count_hs - seen_vector_out > 1 || seen_vector_out > count_hs ||
          count_hs - seen_credit > 1 || seen_credit > count_hs ||
          count_last - seen_packet_done > 1 || seen_packet_done > count_last ||
          count_stall - seen_stall > 1 || seen_stall > count_stall) begin
        check(1'b0, $sformatf(
              "event counts hs %0d/%0d/%0d last %0d/%0d stall %0d/%0d",
              count_hs,
              seen_vector_out,
              seen_credit,
              count_last,
              seen_packet_done,
              count_stall,
              seen_stall
              ));
      end

      // record the write of this clock
      if (in_valid) begin
        write_cycle.push_back(cycle);
        if (in_sb.last) release_banks.push_back(in_sb.bank);
        if (in_sb.flags.ped_sat) count_ped_sat++;
        if (in_sb.flags.llr_clip) count_clip++;
      end
    end

    // Source: admission against credits, then the modelled pipeline
    in_valid <= 1'b0;
    in_llr   <= random_llr();
    in_sb    <= llr_sb_t'($urandom);
    if (rst_n && !in_reset) begin
      if (inject_now && credits > 0) begin
        credits--;
        drive(random_vector());
        inject_now = 1'b0;
      end else begin
        if (to_send > 0 && credits > 0 && $urandom_range(99) < send_percent) begin
          vec_t v;
          v     = random_vector();
          v.due = cycle + longint'(PIPE_LAT);
          credits--;
          to_send--;
          pipe.push_back(v);
        end
        if (pipe.size() > 0 && pipe[0].due <= cycle) drive(pipe.pop_front());
      end
    end
    tready <= next_ready();
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "tb_out: watchdog expired at cycle %0d", cycle);
  end

  task automatic wait_drained();
    while (to_send > 0 || pipe.size() > 0 || expected.size() > 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  task automatic phase(int count, int send, ready_mode_e mode, int percent);
    send_percent  = send;
    ready_mode    = mode;
    ready_percent = percent;
    to_send       = count;
    wait_drained();
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    repeat (cycles) @(posedge clk);
    expected.delete();
    expected_k.delete();
    write_cycle.delete();
    release_banks.delete();
    pipe.delete();
    to_send          = 0;
    credits          = DEPTH;
    count_hs         = 0;
    count_last       = 0;
    count_stall      = 0;
    count_ped_sat    = 0;
    count_clip       = 0;
    seen_vector_out  = 0;
    seen_packet_done = 0;
    seen_stall       = 0;
    seen_ped_sat     = 0;
    seen_clip        = 0;
    seen_credit      = 0;
    count_k4         = 0;
    count_k16        = 0;
    seen_k4          = 0;
    seen_k16         = 0;
    hs_k4_prev       = 1'b0;
    hs_k16_prev      = 1'b0;
    prev_stalled     = 1'b0;
    rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic final_counts();
    check(seen_vector_out == count_hs && seen_credit == count_hs, $sformatf(
          "vector_out %0d, credits %0d, beats %0d", seen_vector_out, seen_credit, count_hs));
    check(seen_packet_done == count_last, "packet_done count");
    check(seen_stall == count_stall, "stall_cycle count");
    check(seen_ped_sat == count_ped_sat && seen_clip == count_clip, "ped_sat and llr_clip counts");
    check(seen_k4 == count_k4 && seen_k16 == count_k16, $sformatf(
          "K=4 and K=16 counts %0d/%0d and %0d/%0d", seen_k4, count_k4, seen_k16, count_k16));
    check(auto_beats[0] > 0 && auto_beats[1] > 0 && auto_beats[2] > 0, $sformatf(
          "AUTO beats at K=4, 8 and 16: %0d, %0d and %0d", auto_beats[0], auto_beats[1],
          auto_beats[2]));
    check(release_banks.size() == 0, "last vectors without release");
    check(credits == DEPTH, $sformatf("%0d credits back of %0d", credits, DEPTH));
  endtask

  initial begin
    rst_n    = 1'b0;
    tready   = 1'b0;
    in_valid = 1'b0;
    in_llr   = '0;
    in_sb    = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;
    repeat (2) @(posedge clk);

    // Full rate with ready high: no gap between the first and the last beat
    first_out     = -1;
    out_in_window = 0;
    phase(600, 100, READY_HIGH, 100);
    check(out_in_window == 600 && last_out - first_out == 599, $sformatf(
          "full rate: %0d beats over %0d clocks", out_in_window, last_out - first_out + 1));

    // Byte order and tkeep of every constellation in both standards
    pattern = 1'b1;
    pattern_streams = N_ANT;
    for (int standard = 0; standard < 2; standard++) begin
      for (int qam = 0; qam <= QAM_MAX; qam++) begin
        pattern_std = standard;
        pattern_qam = qam;
        phase(4, 100, READY_RANDOM, 70);
      end
    end

    // tkeep of every stream count with every constellation
    for (int streams = 1; streams <= N_ANT; streams++) begin
      for (int qam = 0; qam <= QAM_MAX; qam++) begin
        pattern_streams = streams;
        pattern_std     = (streams + qam) % 2;
        pattern_qam     = qam;
        phase(2, 100, READY_RANDOM, 70);
      end
    end
    pattern = 1'b0;

    // Random traffic and random ready
    phase(2000, 60, READY_RANDOM, 50);
    phase(1000, 100, READY_RANDOM, 90);
    phase(500, 100, READY_TOGGLE, 50);

    // Long stall: the FIFO fills to exactly the credit count, then drains at full rate
    ready_mode   = READY_LOW;
    send_percent = 100;
    to_send      = STALL_SEND;
    repeat (DEPTH + PIPE_LAT + 50) @(posedge clk);
    check(credits == 0 && to_send == STALL_SEND - DEPTH && pipe.size() == 0, $sformatf(
          "stalled: %0d credits left, %0d admitted", credits, STALL_SEND - to_send));
    check(write_cycle.size() == DEPTH, $sformatf("FIFO holds %0d of %0d", write_cycle.size(), DEPTH
          ));
    first_out     = -1;
    out_in_window = 0;
    ready_mode    = READY_HIGH;
    while (out_in_window < DEPTH) @(posedge clk);
    check(out_in_window == DEPTH && last_out - first_out == longint'(DEPTH) - 1, $sformatf(
          "release after stall: %0d beats over %0d clocks", out_in_window, last_out - first_out + 1
          ));
    wait_drained();

    // Stalls of many lengths in mid-packet
    for (int i = 0; i < 20; i++) begin
      ready_mode   = READY_HIGH;
      send_percent = 100;
      to_send      = $urandom_range(60, 5);
      repeat ($urandom_range(20, 1)) @(posedge clk);
      ready_mode = READY_LOW;
      repeat ($urandom_range(300, 1)) @(posedge clk);
      ready_mode = READY_RANDOM;
      wait_drained();
    end
    final_counts();

    // Reset while stalled with the FIFO part full, then a write in its first clock
    ready_mode   = READY_LOW;
    send_percent = 100;
    to_send      = 150;
    repeat (100) @(posedge clk);
    apply_reset(3);
    inject_now = 1'b1;
    ready_mode = READY_RANDOM;
    phase(300, 80, READY_RANDOM, 60);
    final_counts();

    $display("tb_out: %0d clocks, %0d beats since the last reset", cycle, count_hs);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
