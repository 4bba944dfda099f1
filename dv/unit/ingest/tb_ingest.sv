// Unit testbench of ingest against a reference written from the specification.
// With MODEL_VECTORS set it also runs the tones that gen.py wrote with the
// bit-true model and checks the matrices against the model's.
module tb_ingest #(
    parameter int unsigned DUT_ANT = 4,
    parameter int unsigned DUT_QAM_MAX = 3,
    parameter bit MODEL_VECTORS = 1'b0
);
  import ank_pkg::*;

  // Port formats and normalization of the build, from the interface and the
  // specification: ports carry AW = max(N_ANT, 4) antennas, two H columns a beat
  localparam int unsigned AW = (DUT_ANT > 4) ? DUT_ANT : 4;
  localparam int unsigned BPT = AW / 2;
  localparam int unsigned H_W = 64 * AW;
  localparam int unsigned Y_W = 32 * AW;
  localparam int unsigned YU_W = y_tuser_w(DUT_ANT);

  // A prior beat has the LLR beat's format, eight bytes a stream, and only the
  // bytes an LLR beat of the build can fill reach the rotator
  localparam int unsigned P_W = 64 * AW;
  localparam int unsigned KEEP_BYTES = 2 * (DUT_QAM_MAX + 1);
  localparam int NORM = (DUT_ANT > 4) ? 11 : 12;
  localparam int E_BASE = (DUT_ANT > 4) ? 29 : 30;

  localparam int unsigned WATCHDOG_CLOCKS = 400000;
  localparam int unsigned DERIVE_LIMIT = 40;
  localparam int unsigned RATE_TONES = 64;
  localparam int unsigned RATE_Y = 96;

  // Clock, reset, checks
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = !clk;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%0t: %s", $time, what);
    end
  endfunction

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: testbench did not finish in %0d clocks", WATCHDOG_CLOCKS);
  end

  // DUT
  logic                          ctx_push;
  ctx_t                          ctx_in;
  logic        [            1:0] ctx_level;
  logic                          h_tvalid;
  logic                          h_tready;
  logic        [        H_W-1:0] h_tdata;
  logic        [  H_TUSER_W-1:0] h_tuser;
  logic                          h_tlast;
  logic                          y_tvalid;
  logic                          y_tready;
  logic        [        Y_W-1:0] y_tdata;
  logic        [       YU_W-1:0] y_tuser;
  logic                          y_tlast;
  logic                          qrd_valid;
  logic                          qrd_ready;
  qrd_in_t                       qrd;
  logic                          yv_valid;
  logic                          yv_ready;
  y_vec_t                        yv;
  logic                          prior_tvalid;
  logic                          prior_tready;
  logic        [        P_W-1:0] prior_tdata;
  logic        [  Y_TUSER_W-1:0] prior_tuser;
  logic                          prior_tlast;
  logic                          pv_valid;
  logic                          pv_ready;
  prior_beat_t                   pv;
  logic        [PROTO_ERR_W-1:0] ev_proto_err;
  logic                          ev_ctx_taken;
  logic                          busy;

  ank_ingest #(
      .N_ANT  (DUT_ANT),
      .QAM_MAX(DUT_QAM_MAX)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx_push    (ctx_push),
      .i_ctx         (ctx_in),
      .o_ctx_level   (ctx_level),
      .i_h_tvalid    (h_tvalid),
      .o_h_tready    (h_tready),
      .i_h_tdata     (h_tdata),
      .i_h_tuser     (h_tuser),
      .i_h_tlast     (h_tlast),
      .i_y_tvalid    (y_tvalid),
      .o_y_tready    (y_tready),
      .i_y_tdata     (y_tdata),
      .i_y_tuser     (y_tuser),
      .i_y_tlast     (y_tlast),
      .i_prior_tvalid(prior_tvalid),
      .o_prior_tready(prior_tready),
      .i_prior_tdata (prior_tdata),
      .i_prior_tuser (prior_tuser),
      .i_prior_tlast (prior_tlast),
      .o_qrd_valid   (qrd_valid),
      .i_qrd_ready   (qrd_ready),
      .o_qrd         (qrd),
      .o_y_valid     (yv_valid),
      .i_y_ready     (yv_ready),
      .o_y           (yv),
      .o_p_valid     (pv_valid),
      .i_p_ready     (pv_ready),
      .o_p           (pv),
      .o_ev_proto_err(ev_proto_err),
      .o_ev_ctx_taken(ev_ctx_taken),
      .o_busy        (busy)
  );

  // Reference noise terms
  typedef struct {
    int unsigned sqrt_n0;
    int unsigned inv_mant;
    int          inv_exp;
    bit          n0_zero;
  } derived_t;

  function automatic derived_t ref_derive(input longint unsigned n0);
    derived_t        d;
    longint          s;
    int              lz;
    longint unsigned nm;
    if (n0 == 0) begin
      d.sqrt_n0  = 0;
      d.inv_mant = 65535;
      d.inv_exp  = -16;
      d.n0_zero  = 1'b1;
      return d;
    end
    s = longint'($floor($sqrt(real'(n0))));
    while (s * s > longint'(n0)) s--;
    while ((s + 1) * (s + 1) <= longint'(n0)) s++;
    lz = 0;
    while ((64'd1 << (lz + 1)) <= n0) lz++;
    d.sqrt_n0 = 32'(s);
    d.inv_exp = lz - 15;
    nm = (d.inv_exp >= 0) ? (n0 >> d.inv_exp) : (n0 << -d.inv_exp);
    d.inv_mant = 32'((64'd2147483647) / nm);
    d.n0_zero = 1'b0;
    return d;
  endfunction

  // Reference L_N0 and LIMIT of per-tone K. lg4 takes the leading one and
  // the next eight bits against 256 2^(k/4), rounded up.
  function automatic int ref_lg4(input int unsigned x);
    int b;
    int unsigned mant;
    int q;
    if (x == 0) return 0;
    b = 0;
    while ((x >> (b + 1)) != 0) b++;
    mant = (b <= 8) ? (x << (8 - b)) : (x >> (b - 8));
    q = 0;
    if (mant >= 305) q++;
    if (mant >= 363) q++;
    if (mant >= 431) q++;
    return 4 * b + q;
  endfunction

  function automatic int ref_limit(input ctx_t c);
    int share;
    share = (int'(c.share16) > 64) ? 64 : int'(c.share16);
    return ((int'(c.tones_m1) + 1) * share) / 64;
  endfunction

  // Reference scaling and tone exponent
  function automatic longint ref_rnd(input longint v, input int n);
    if (n <= 0) begin
      return v * (64'sd1 <<< (-n));
    end
    return (v + (64'sd1 <<< (n - 1))) >>> n;
  endfunction

  typedef struct {
    int re[AW][AW];
    int im[AW][AW];
  } cmat_t;

  typedef struct {
    cmat_t a;
    int    x [AW];
    int    e_t;
  } norm_t;

  function automatic longint col_scale(input int q);
    unique case (q)
      0: return 46341;
      1: return 20724;
      2: return 10112;
      default: return 5026;
    endcase
  endfunction

  function automatic norm_t ref_tone(input cmat_t h, input ctx_t c, input derived_t d);
    norm_t  out;
    longint a_re [AW] [AW];
    longint a_im [AW] [AW];
    longint x_raw[AW];
    longint mx;
    int     b;
    int     sh;
    mx = 0;
    for (int j = 0; j < AW; j++) begin
      bit active;
      active   = (j < int'(c.nstreams));
      x_raw[j] = active ? longint'(d.sqrt_n0) * col_scale(int'(c.qam[j])) : 0;
      if (x_raw[j] > mx) mx = x_raw[j];
      for (int r = 0; r < AW; r++) begin
        a_re[r][j] = (active && (r < DUT_ANT)) ?
            longint'(h.re[r][j]) * col_scale(int'(c.qam[j])) * 4 : 0;
        a_im[r][j] = (active && (r < DUT_ANT)) ?
            longint'(h.im[r][j]) * col_scale(int'(c.qam[j])) * 4 : 0;
        if (a_re[r][j] > mx) mx = a_re[r][j];
        if (-a_re[r][j] > mx) mx = -a_re[r][j];
        if (a_im[r][j] > mx) mx = a_im[r][j];
        if (-a_im[r][j] > mx) mx = -a_im[r][j];
      end
    end
    b = 0;
    while ((mx >> (b + 1)) != 0) b++;
    sh = NORM - b;
    out.e_t = E_BASE - b;
    for (int j = 0; j < AW; j++) begin
      out.x[j] = int'(ref_rnd(x_raw[j], -sh));
      for (int r = 0; r < AW; r++) begin
        out.a.re[r][j] = int'(ref_rnd(a_re[r][j], -sh));
        out.a.im[r][j] = int'(ref_rnd(a_im[r][j], -sh));
      end
    end
    return out;
  endfunction

  // One value of the model's file; N0 is written as a signed 32-bit value
  function automatic int next_int(input int fd, inout bit bad);
    int value;
    value = 0;
    if ($fscanf(fd, "%d", value) != 1) bad = 1'b1;
    return value;
  endfunction

  function automatic bit norm_equal(input norm_t a, input norm_t b);
    bit same;
    same = (a.e_t == b.e_t);
    for (int j = 0; j < AW; j++) begin
      same &= (a.x[j] == b.x[j]);
      for (int r = 0; r < AW; r++) begin
        same &= (a.a.re[r][j] == b.a.re[r][j]) && (a.a.im[r][j] == b.a.im[r][j]);
      end
    end
    return same;
  endfunction

  // Expected outputs
  typedef struct {
    norm_t    n;
    int       tone;
    bit       first;
    bit       last;
    bit       bank;
    ctx_t     cfg;
    derived_t d;
  } exp_qrd_t;

  typedef struct {
    int re[AW];
    int im[AW];
    int tone;
    int symbol;
    bit first;
    bit last;
    bit perr;
    bit apriori;
    bit pilot;
    logic [AW-1:0][3:0] codes;
  } exp_y_t;

  // Expected prior of one counted place: the kept bytes, or zero when padded
  typedef struct {
    prior_beat_t p;
    int          tone;
    int          symbol;
  } exp_p_t;

  // err marks a beat that the framing rules call faulty
  typedef struct {
    logic [H_W-1:0]       data;
    logic [H_TUSER_W-1:0] user;
    logic                 last;
    bit                   err;
  } h_beat_t;

  // paired marks a y beat whose prior beat a one-thread source sends next
  typedef struct {
    logic [Y_W-1:0]       data;
    logic [YU_W-1:0]      user;
    logic                 last;
    bit                   err;
    bit                   paired;
  } y_beat_t;

  typedef struct {
    logic [P_W-1:0]       data;
    logic [Y_TUSER_W-1:0] user;
    logic                 last;
    bit                   err;
  } p_beat_t;

  typedef enum {
    FR_CLEAN,
    FR_EARLY,
    FR_MISSING,
    FR_SURPLUS,
    FR_INDEX,
    FR_INDEX_ALL
  } fault_e;

  exp_qrd_t exp_qrd             [$];
  exp_y_t   exp_y               [$];
  exp_p_t   exp_p               [$];
  h_beat_t  h_beats             [$];
  y_beat_t  y_beats             [$];
  p_beat_t  p_beats             [$];
  ctx_t     ctx_list            [$];
  int       expected_errors = 0;
  int       seen_errors = 0;
  int       seen_taken = 0;
  int       packets_built = 0;

  function automatic logic signed [15:0] rand_iq(input int style);
    unique case (style)
      0: return 16'($urandom);
      1: return 16'($signed(4'($urandom)));
      2: return ($urandom_range(0, 1) != 0) ? 16'sh8000 : 16'sh7FFF;
      default: return '0;
    endcase
  endfunction

  function automatic ctx_t rand_ctx(input int tones, input int symbols, input longint unsigned n0);
    ctx_t c;
    c = '0;
    c.nstreams = STREAMS_W'($urandom_range(1, DUT_ANT));
    for (int j = 0; j < AW; j++) c.qam[j] = qam_e'($urandom_range(0, 3));
    c.kmode = kmode_e'($urandom_range(0, 2));
    c.n0 = 32'(n0);
    c.tones_m1 = 10'(tones - 1);
    c.symbols_m1 = 12'(symbols - 1);
    c.llr_std = llr_std_e'($urandom_range(0, 1));
    c.apriori = 1'b0;
    c.clip = 7'($urandom_range(1, 127));
    c.rank_thresh = 16'($urandom);
    c.pilot = 1'($urandom_range(0, 1));
    c.pilot_amp = 1'($urandom_range(0, 1));
    c.pilot_gain = 2'($urandom_range(0, 3));
    // Per-tone K settings, with values above 64 that only a fixed-K packet
    // may carry
    c.t16 = KSEL_W'($urandom_range(0, 127));
    c.t4 = KSEL_W'($urandom_range(0, 127));
    unique case ($urandom_range(0, 3))
      0: c.share16 = '0;
      1: c.share16 = KSEL_W'(KSEL_MAX);
      2: c.share16 = KSEL_W'($urandom_range(65, 127));
      default: c.share16 = KSEL_W'($urandom_range(1, 63));
    endcase
    return c;
  endfunction

  function automatic longint unsigned rand_n0();
    unique case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return $urandom_range(1, 64);
      2: return 64'd1 << $urandom_range(0, 31);
      3: return 64'hFFFF_FFFF;
      default: return longint'($urandom);
    endcase
  endfunction

  function automatic ctx_t prior_ctx(input int tones, input int symbols, input longint unsigned n0);
    ctx_t c;
    c = rand_ctx(tones, symbols, n0);
    c.apriori = 1'b1;
    return c;
  endfunction

  cmat_t no_channels[];
  norm_t no_norms   [];

  // One packet on both streams with an optional framing fault on each. The
  // channels and expected matrices are drawn here unless given.
  function automatic void build_packet(input ctx_t c, input fault_e h_fault, input fault_e y_fault,
                                       input int tone_style, input cmat_t given[] = no_channels,
                                       input norm_t given_exp[] = no_norms,
                                       input fault_e p_fault = FR_CLEAN);
    int       tones;
    int       symbols;
    int       beats;
    int       cut;
    derived_t d;
    cmat_t    h       [];
    bit       sent    [];
    tones = int'(c.tones_m1) + 1;
    symbols = int'(c.symbols_m1) + 1;
    d = ref_derive(c.n0);
    ctx_list.push_back(c);

    // H beats
    beats = BPT * tones;
    h = new[tones];
    sent = new[beats];
    cut = (beats > 1) ? $urandom_range(0, beats - 2) : 0;
    for (int t = 0; t < tones; t++) begin
      int style;
      if (given.size() != 0) begin
        h[t] = given[t];
        continue;
      end
      style = (tone_style >= 0) ? tone_style : $urandom_range(0, 3);
      for (int r = 0; r < AW; r++) begin
        for (int col = 0; col < AW; col++) begin
          h[t].re[r][col] = int'(rand_iq(style));
          h[t].im[r][col] = int'(rand_iq(style));
        end
      end
    end
    for (int b = 0; b < beats; b++) begin
      h_beat_t beat;
      int      t;
      t = b / BPT;
      if ((h_fault == FR_EARLY) && (b > cut)) begin
        sent[b] = 1'b0;
        continue;
      end
      sent[b] = 1'b1;
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < AW; r++) begin
          beat.data[32*(AW*k+r)+:16] = 16'(h[t].re[r][2*(b%BPT)+k]);
          beat.data[32*(AW*k+r)+16+:16] = 16'(h[t].im[r][2*(b%BPT)+k]);
        end
      end
      beat.user = 10'(t);
      beat.last = (b == beats - 1);
      if ((h_fault == FR_EARLY) && (b == cut)) beat.last = 1'b1;
      if ((h_fault == FR_MISSING) || (h_fault == FR_SURPLUS)) beat.last = 1'b0;
      if ((h_fault == FR_INDEX) && (b == cut)) beat.user = beat.user ^ 10'h2A5;
      if (h_fault == FR_INDEX_ALL) begin
        beat.user = beat.user ^ 10'h2A5;
        expected_errors++;
      end
      beat.err = (beat.user != 10'(t)) || (beat.last != (b == beats - 1));
      h_beats.push_back(beat);
    end
    if (h_fault == FR_SURPLUS) begin
      h_beat_t extra;
      extra.data = {(2 * AW) {32'hDEAD_BEEF}};
      extra.user = 10'(tones + 1);
      extra.last = 1'b1;
      extra.err  = 1'b0;
      h_beats.push_back(extra);
    end
    if ((h_fault != FR_CLEAN) && (h_fault != FR_INDEX_ALL)) expected_errors++;

    // Expected matrices, with padded beats at zero
    for (int t = 0; t < tones; t++) begin
      exp_qrd_t e;
      cmat_t    m;
      m = h[t];
      for (int half = 0; half < BPT; half++) begin
        if (!sent[BPT*t+half]) begin
          for (int r = 0; r < AW; r++) begin
            for (int k = 0; k < 2; k++) begin
              m.re[r][2*half+k] = 0;
              m.im[r][2*half+k] = 0;
            end
          end
        end
      end
      e.n = ref_tone(m, c, d);
      if (given_exp.size() != 0) begin
        check(norm_equal(e.n, given_exp[t]), $sformatf(
              "model tone %0d of packet %0d: the bench's reference agrees with the model",
              t,
              packets_built
              ));
        e.n = given_exp[t];
      end
      e.tone = t;
      e.first = (t == 0);
      e.last = (t == tones - 1);
      e.bank = packets_built[0];
      e.cfg = c;
      e.d = d;
      exp_qrd.push_back(e);
    end

    // y beats, symbol-major
    beats = tones * symbols;
    cut   = (beats > 1) ? $urandom_range(0, beats - 2) : 0;
    for (int b = 0; b < beats; b++) begin
      y_beat_t beat;
      exp_y_t  e;
      int      t;
      int      s;
      t = b % tones;
      s = b / tones;
      for (int r = 0; r < AW; r++) begin
        e.re[r] = int'(rand_iq(0));
        e.im[r] = int'(rand_iq(0));
        beat.data[32*r+:16] = 16'(e.re[r]);
        beat.data[32*r+16+:16] = 16'(e.im[r]);
        if (r >= DUT_ANT) begin
          e.re[r] = 0;
          e.im[r] = 0;
        end
      end
      // Pilot mark, codes and ignored bits 31:23, all random
      beat.user = {$urandom, $urandom, $urandom};
      beat.user[21:0] = {12'(s), 10'(t)};
      beat.user[PILOT_MARK_BIT] = ($urandom_range(0, 2) == 0);
      e.pilot = c.pilot && beat.user[PILOT_MARK_BIT];
      for (int r = 0; r < AW; r++) begin
        e.codes[r] = (e.pilot && (r < DUT_ANT)) ? beat.user[PILOT_CODE_BASE+4*r+:4] : 4'h0;
      end
      beat.last = (b == beats - 1);
      e.tone = t;
      e.symbol = s;
      e.first = (b == 0);
      e.last = (b == beats - 1);
      e.perr = 1'b0;
      e.apriori = c.apriori;
      beat.paired = c.apriori && (y_fault == FR_CLEAN) && (p_fault == FR_CLEAN);
      if ((y_fault == FR_EARLY) && (b == cut)) beat.last = 1'b1;
      if ((y_fault == FR_MISSING) || (y_fault == FR_SURPLUS)) beat.last = 1'b0;
      if (y_fault == FR_INDEX_ALL) begin
        beat.user[21:0] = beat.user[21:0] ^ 22'h15A5A5;
        e.perr = 1'b1;
        expected_errors++;
      end
      if ((y_fault == FR_INDEX) && (b == cut)) begin
        beat.user[21:0] = beat.user[21:0] ^ 22'h15A5A5;
        e.perr = 1'b1;
      end
      beat.err = (beat.user[21:0] != {12'(s), 10'(t)}) || (beat.last != (b == beats - 1));
      if ((y_fault == FR_EARLY) && (b > cut)) begin
        for (int r = 0; r < AW; r++) begin
          e.re[r] = 0;
          e.im[r] = 0;
        end
        e.perr  = 1'b1;
        e.pilot = 1'b0;
        e.codes = '0;
      end else begin
        y_beats.push_back(beat);
      end
      exp_y.push_back(e);
    end
    if (y_fault == FR_SURPLUS) begin
      y_beat_t extra;
      extra.data = {AW{32'hBAD0_0BAD}};
      extra.user = {12'd3, 10'd5};
      extra.last = 1'b0;
      extra.err = 1'b0;
      extra.paired = 1'b0;
      y_beats.push_back(extra);
      extra.user = {12'd0, 10'd9};
      extra.last = 1'b1;
      y_beats.push_back(extra);
    end
    if ((y_fault != FR_CLEAN) && (y_fault != FR_INDEX_ALL)) expected_errors++;

    // Prior beats, in y's order, for an APRIORI packet only
    if (c.apriori) begin
      cut = (beats > 1) ? $urandom_range(0, beats - 2) : 0;
      for (int b = 0; b < beats; b++) begin
        p_beat_t beat;
        exp_p_t  e;
        int      t;
        int      s;
        t = b % tones;
        s = b / tones;
        for (int w = 0; w < P_W / 32; w++) beat.data[32*w+:32] = $urandom;
        beat.user = {12'(s), 10'(t)};
        beat.last = (b == beats - 1);
        e.p = '0;
        e.tone = t;
        e.symbol = s;
        if ((p_fault == FR_EARLY) && (b == cut)) beat.last = 1'b1;
        if ((p_fault == FR_MISSING) || (p_fault == FR_SURPLUS)) beat.last = 1'b0;
        if (p_fault == FR_INDEX_ALL) begin
          beat.user = beat.user ^ 22'h2B4B4B;
          e.p.perr  = 1'b1;
          expected_errors++;
        end
        if ((p_fault == FR_INDEX) && (b == cut)) begin
          beat.user = beat.user ^ 22'h2B4B4B;
          e.p.perr  = 1'b1;
        end
        beat.err = (beat.user != {12'(s), 10'(t)}) || (beat.last != (b == beats - 1));
        if ((p_fault == FR_EARLY) && (b > cut)) begin
          e.p.perr = 1'b1;
        end else begin
          for (int j = 0; j < DUT_ANT; j++) begin
            for (int n = 0; n < KEEP_BYTES; n++) begin
              e.p.bytes[j][n] = beat.data[64*j+8*n+:8];
            end
          end
          p_beats.push_back(beat);
        end
        exp_p.push_back(e);
      end
      if (p_fault == FR_SURPLUS) begin
        p_beat_t extra;
        extra.data = {(2 * AW) {32'h5EED_F00D}};
        extra.user = {12'd2, 10'd7};
        extra.last = 1'b0;
        extra.err  = 1'b0;
        p_beats.push_back(extra);
        extra.user = {12'd0, 10'd3};
        extra.last = 1'b1;
        p_beats.push_back(extra);
      end
      if ((p_fault != FR_CLEAN) && (p_fault != FR_INDEX_ALL)) expected_errors++;
    end
    packets_built++;
  endfunction

  // Stream sources and sinks
  int unsigned h_gap_pct = 0;
  int unsigned y_gap_pct = 0;
  int unsigned qrd_stall_pct = 0;
  int unsigned qrd_period = 0;
  int unsigned qrd_phase = 0;
  int unsigned y_stall_pct = 0;
  int unsigned p_gap_pct = 0;
  bit          auto_push = 1'b1;
  bit          sources_on = 1'b1;

  // A stream switched off starts no beat; one already offered stays up. A
  // one-thread source offers a y beat, and once it is taken, its prior beat.
  bit          y_on = 1'b1;
  bit          p_on = 1'b1;
  bit          one_thread = 1'b0;
  bit          prior_turn = 1'b0;

  bit          h_hold = 1'b0;
  bit          y_hold = 1'b0;
  bit          p_hold = 1'b0;

  // Protocol errors of the beats taken in a clock are due in the next clock
  int          err_due = 0;
  int          clocks_with_two = 0;
  int          clocks_with_three = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      check(int'(ev_proto_err) == err_due, $sformatf(
            "protocol error event %0d, expected %0d for the beats of the clock before",
            ev_proto_err,
            err_due
            ));
      if (ev_proto_err == 2'd2) clocks_with_two++;
      if (ev_proto_err == 2'd3) clocks_with_three++;
    end
    err_due = 0;
    if (!rst_n || !sources_on) begin
      h_hold <= 1'b0;
      y_hold <= 1'b0;
      p_hold <= 1'b0;
      prior_turn <= 1'b0;
    end else begin
      h_hold <= h_tvalid && !h_tready;
      y_hold <= y_tvalid && !y_tready;
      p_hold <= prior_tvalid && !prior_tready;
      if (h_tvalid && h_tready) begin
        err_due += int'(h_beats[0].err);
        void'(h_beats.pop_front());
      end
      if (y_tvalid && y_tready) begin
        err_due += int'(y_beats[0].err);
        if (one_thread && y_beats[0].paired) prior_turn <= 1'b1;
        void'(y_beats.pop_front());
      end
      if (prior_tvalid && prior_tready) begin
        err_due += int'(p_beats[0].err);
        prior_turn <= 1'b0;
        void'(p_beats.pop_front());
      end
    end
  end

  // The rotator's join: a vector of an APRIORI packet leaves with its prior
  logic sink_ready;

  assign yv_ready = sink_ready && (!yv.apriori || pv_valid);
  assign pv_ready = yv_valid && yv_ready && yv.apriori;

  // A valid beat stays up until it is taken
  always @(negedge clk) begin
    if (!rst_n || !sources_on) begin
      h_tvalid <= 1'b0;
      y_tvalid <= 1'b0;
      prior_tvalid <= 1'b0;
    end else begin
      h_tvalid <= h_hold || ((h_beats.size() != 0) && ($urandom_range(0, 99) >= h_gap_pct));
      y_tvalid <= y_hold || (y_on && (y_beats.size() != 0) && (!one_thread || !prior_turn) &&
                             ($urandom_range(
          0, 99
      ) >= y_gap_pct));
      prior_tvalid <= p_hold || (p_on && (p_beats.size() != 0) && (!one_thread || prior_turn) &&
                                 ($urandom_range(
          0, 99
      ) >= p_gap_pct));
      if (qrd_period != 0) begin
        qrd_ready <= (qrd_phase % qrd_period) == 0;
        qrd_phase <= qrd_phase + 1;
      end else begin
        qrd_ready <= ($urandom_range(0, 99) >= qrd_stall_pct);
      end
      sink_ready <= ($urandom_range(0, 99) >= y_stall_pct);
    end
  end

  always_comb begin
    h_tdata = (h_beats.size() != 0) ? h_beats[0].data : '0;
    h_tuser = (h_beats.size() != 0) ? h_beats[0].user : '0;
    h_tlast = (h_beats.size() != 0) ? h_beats[0].last : 1'b0;
    y_tdata = (y_beats.size() != 0) ? y_beats[0].data : '0;
    y_tuser = (y_beats.size() != 0) ? y_beats[0].user : '0;
    y_tlast = (y_beats.size() != 0) ? y_beats[0].last : 1'b0;
    prior_tdata = (p_beats.size() != 0) ? p_beats[0].data : '0;
    prior_tuser = (p_beats.size() != 0) ? p_beats[0].user : '0;
    prior_tlast = (p_beats.size() != 0) ? p_beats[0].last : 1'b0;
  end

  // Context pushes, never into a full queue
  logic manual_push = 1'b0;
  ctx_t manual_ctx = '0;

  always @(negedge clk) begin
    if (auto_push) begin
      ctx_push <= 1'b0;
      if (rst_n && (ctx_list.size() != 0) && (ctx_level < 2'd2) && !ctx_push) begin
        ctx_push <= 1'b1;
        ctx_in   <= ctx_list.pop_front();
      end
    end else begin
      ctx_push <= manual_push;
      ctx_in   <= manual_ctx;
    end
  end

  // A pushed context is derived, so the unit is busy two clocks after a push
  logic [1:0] push_history = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_history <= '0;
    end else begin
      if (push_history[1]) check(busy, "busy while a context is derived");
      push_history <= {push_history[0], ctx_push};
    end
  end

  // Scoreboards
  int qrd_seen = 0;
  // Per-tone K cases seen: SHARE16 0, 64 and above, N0 0, a long root, 1,024 tones
  bit [5:0] k_cases = '0;
  localparam logic [KSEL_W-1:0] k_shares[2] = '{7'd64, 7'd100};
  int y_seen = 0;
  int p_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_errors += int'(ev_proto_err);
      if (ev_ctx_taken) seen_taken++;
      if (qrd_valid && qrd_ready) begin
        qrd_seen++;
        if (exp_qrd.size() == 0) begin
          check(1'b0, "matrix with none expected");
        end else begin
          exp_qrd_t e;
          bit       ok;
          e  = exp_qrd.pop_front();
          ok = 1'b1;
          for (int r = 0; r < AW; r++) begin
            for (int col = 0; col < AW; col++) begin
              ok &= (int'(qrd.h[r][col].re) == e.n.a.re[r][col]);
              ok &= (int'(qrd.h[r][col].im) == e.n.a.im[r][col]);
            end
          end
          check(ok, $sformatf("matrix %0d tone %0d: scaled H", qrd_seen, e.tone));
          ok = 1'b1;
          for (int j = 0; j < AW; j++) ok &= (int'(qrd.ext[j]) == e.n.x[j]);
          check(ok, $sformatf(
                "matrix %0d tone %0d: extension %p expected %p", qrd_seen, e.tone, qrd.ext, e.n.x));
          check(
              int'(qrd.e_t) == e.n.e_t, $sformatf(
              "matrix %0d tone %0d: e_t %0d expected %0d", qrd_seen, e.tone, int'(qrd.e_t), e.n.e_t
              ));
          check((int'(qrd.tone) == e.tone) && (qrd.first == e.first) && (qrd.last == e.last),
                $sformatf(
                "matrix %0d: tone %0d first %0b last %0b, expected %0d %0b %0b",
                qrd_seen,
                qrd.tone,
                qrd.first,
                qrd.last,
                e.tone,
                e.first,
                e.last
                ));
          check(qrd.bank == e.bank, $sformatf("matrix %0d: bank", qrd_seen));
          check(qrd.ctx.cfg == e.cfg, $sformatf("matrix %0d: context settings", qrd_seen));
          check(
              (int'(qrd.ctx.sqrt_n0) == int'(e.d.sqrt_n0)) &&
                (int'(qrd.ctx.inv_mant) == int'(e.d.inv_mant)) &&
                (int'(qrd.ctx.inv_exp) == e.d.inv_exp) && (qrd.ctx.n0_zero == e.d.n0_zero),
              $sformatf(
              "matrix %0d: N0 0x%08h derived %0d %0d %0d %0b, expected %0d %0d %0d %0b",
              qrd_seen,
              e.cfg.n0,
              qrd.ctx.sqrt_n0,
              qrd.ctx.inv_mant,
              int'(qrd.ctx.inv_exp),
              qrd.ctx.n0_zero,
              e.d.sqrt_n0,
              e.d.inv_mant,
              e.d.inv_exp,
              e.d.n0_zero
              ));
          check(
              int'(qrd.ctx.l_n0) == ref_lg4(e.d.sqrt_n0) && int'(qrd.ctx.limit) == ref_limit(e.cfg) &&
                qrd.ctx.cut == '0,
              $sformatf(
              "matrix %0d: L_N0 %0d LIMIT %0d CUT %0d, expected %0d %0d 0 (SQRT_N0 %0d, %0d tones, SHARE16 %0d)",
              qrd_seen,
              qrd.ctx.l_n0,
              qrd.ctx.limit,
              qrd.ctx.cut,
              ref_lg4(e.d.sqrt_n0),
              ref_limit(e.cfg),
              e.d.sqrt_n0,
              int'(e.cfg.tones_m1) + 1,
              e.cfg.share16
              ));
          if (e.first) begin
            if (e.cfg.share16 == '0) k_cases[0] = 1'b1;
            if (e.cfg.share16 == KSEL_W'(KSEL_MAX)) k_cases[1] = 1'b1;
            if (e.cfg.share16 > KSEL_W'(KSEL_MAX)) k_cases[2] = 1'b1;
            if (e.cfg.n0 == '0) k_cases[3] = 1'b1;
            if (e.d.sqrt_n0 > 511 && (e.d.sqrt_n0 & 1) != 0) k_cases[4] = 1'b1;
            if (e.cfg.tones_m1 == 10'(TONES_MAX - 1)) k_cases[5] = 1'b1;
          end
        end
      end
      if (yv_valid && yv_ready) begin
        y_seen++;
        if (exp_y.size() == 0) begin
          check(1'b0, "y vector with none expected");
        end else begin
          exp_y_t e;
          bit     ok;
          e  = exp_y.pop_front();
          ok = 1'b1;
          for (int r = 0; r < AW; r++) begin
            ok &= (int'(yv.y[r].re) == e.re[r]) && (int'(yv.y[r].im) == e.im[r]);
          end
          check(ok, $sformatf("y %0d: samples", y_seen));
          check(yv.apriori == e.apriori, $sformatf(
                "y %0d: APRIORI %0b, expected %0b", y_seen, yv.apriori, e.apriori));
          ok = (yv.pilot == e.pilot);
          for (int j = 0; j < ANT_MAX; j++) begin
            ok &= (yv.codes[j] == ((j < AW) ? e.codes[j] : 4'h0));
          end
          check(ok, $sformatf("y %0d: pilot %0b codes %h, expected %0b %h", y_seen, yv.pilot,
                              yv.codes, e.pilot, e.codes));
          check(
              (int'(yv.tone) == e.tone) && (int'(yv.symbol) == e.symbol) &&
                (yv.first == e.first) && (yv.last == e.last) && (yv.perr == e.perr),
              $sformatf(
              "y %0d: tone %0d symbol %0d first %0b last %0b perr %0b, expected %0d %0d %0b %0b %0b",
              y_seen,
              yv.tone,
              yv.symbol,
              yv.first,
              yv.last,
              yv.perr,
              e.tone,
              e.symbol,
              e.first,
              e.last,
              e.perr
              ));
        end
      end
      if (pv_valid && pv_ready) begin
        p_seen++;
        if (exp_p.size() == 0) begin
          check(1'b0, "prior with none expected");
        end else begin
          exp_p_t e;
          e = exp_p.pop_front();
          check(
              pv == e.p, $sformatf(
              "prior %0d of tone %0d symbol %0d: %p, expected %p", p_seen, e.tone, e.symbol, pv, e.p
              ));
          check((int'(yv.tone) == e.tone) && (int'(yv.symbol) == e.symbol), $sformatf(
                "prior %0d of tone %0d symbol %0d taken with y of tone %0d symbol %0d",
                p_seen,
                e.tone,
                e.symbol,
                yv.tone,
                yv.symbol
                ));
        end
      end
    end
  end

  // Helpers
  task automatic wait_drained(input int limit, input string what);
    int n;
    n = 0;
    while (((exp_qrd.size() != 0) || (exp_y.size() != 0) || (exp_p.size() != 0) ||
            (h_beats.size() != 0) || (y_beats.size() != 0) || (p_beats.size() != 0) ||
            (ctx_list.size() != 0)) && (n < limit)) begin
      @(posedge clk);
      n++;
    end
    repeat (8) @(posedge clk);
    check(
        (exp_qrd.size() == 0) && (exp_y.size() == 0) && (exp_p.size() == 0) &&
          (h_beats.size() == 0) && (y_beats.size() == 0) && (p_beats.size() == 0),
        $sformatf(
        "%s: drained (%0d matrices, %0d y, %0d priors left, %0d/%0d/%0d beats unsent)",
        what,
        exp_qrd.size(),
        exp_y.size(),
        exp_p.size(),
        h_beats.size(),
        y_beats.size(),
        p_beats.size()
        ));
  endtask

  task automatic check_errors(input string what);
    check(seen_errors == expected_errors, $sformatf(
          "%s: %0d protocol errors, expected %0d", what, seen_errors, expected_errors));
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tests
  initial begin
    qrd_ready  = 1'b1;
    sink_ready = 1'b1;
    void'($urandom(1));
    do_reset();
    check(ctx_level == 2'd0, "queue empty after reset");
    check(!busy, "idle after reset");

    // Noise terms at zero, small, large and powers of two
    begin
      automatic
      longint unsigned
      n0s[] = '{
          0,
          1,
          2,
          3,
          4,
          15,
          16,
          17,
          255,
          256,
          32767,
          32768,
          32769,
          65535,
          65536,
          65537,
          64'h7FFF_FFFF,
          64'h8000_0000,
          64'hFFFF_FFFF,
          64'h1234_5678,
          64'h0000_0400,
          64'hFFFE_0001
      };
      foreach (n0s[i]) build_packet(rand_ctx(1, 1, n0s[i]), FR_CLEAN, FR_CLEAN, 0);
      wait_drained(5000, "noise terms");
    end

    // LIMIT of the largest packet, SHARE16 at 64 and above it
    begin
      ctx_t c;
      foreach (k_shares[i]) begin
        c = rand_ctx(TONES_MAX, 1, rand_n0());
        c.share16 = k_shares[i];
        build_packet(c, FR_CLEAN, FR_CLEAN, 0);
      end
      wait_drained(12000, "LIMIT of the largest packet");
    end

    // Tones of the bit-true model: per packet the tone count, stream count,
    // constellations and N0, then per tone H and the model's A, X and e_t
    if (MODEL_VECTORS) begin
      string dir;
      int    fd;
      int    packets;
      bit    bad;
      dir = ".";
      bad = 1'b0;
      void'($value$plusargs("vecdir=%s", dir));
      fd = $fopen({dir, "/ingest_model.txt"}, "r");
      check(fd != 0, $sformatf("model vectors in %s/ingest_model.txt", dir));
      packets = (fd != 0) ? next_int(fd, bad) : 0;
      check(packets > 0, "model vector file names its packets");
      for (int p = 0; p < packets; p++) begin
        int    tones;
        ctx_t  c;
        cmat_t given[];
        norm_t given_exp[];
        tones = next_int(fd, bad);
        c = rand_ctx(tones, $urandom_range(1, 2), 0);
        c.nstreams = STREAMS_W'(next_int(fd, bad));
        for (int j = 0; j < AW; j++) c.qam[j] = qam_e'(next_int(fd, bad));
        c.n0 = 32'(next_int(fd, bad));
        given = new[tones];
        given_exp = new[tones];
        for (int t = 0; t < tones; t++) begin
          for (int r = 0; r < AW; r++) begin
            for (int col = 0; col < AW; col++) begin
              given[t].re[r][col] = next_int(fd, bad);
              given[t].im[r][col] = next_int(fd, bad);
            end
          end
          for (int r = 0; r < AW; r++) begin
            for (int col = 0; col < AW; col++) begin
              given_exp[t].a.re[r][col] = next_int(fd, bad);
              given_exp[t].a.im[r][col] = next_int(fd, bad);
            end
          end
          for (int j = 0; j < AW; j++) given_exp[t].x[j] = next_int(fd, bad);
          given_exp[t].e_t = next_int(fd, bad);
        end
        check(!bad, $sformatf("model packet %0d read whole", p));
        build_packet(c, FR_CLEAN, FR_CLEAN, -1, given, given_exp);
      end
      if (fd != 0) $fclose(fd);
      wait_drained(20000, "model tones");
    end

    // Random packets on clean streams, then with gaps and back pressure
    for (int p = 0; p < 12; p++) begin
      build_packet(rand_ctx($urandom_range(1, 9), $urandom_range(1, 3), rand_n0()), FR_CLEAN,
                   FR_CLEAN, -1);
    end
    wait_drained(5000, "clean packets");
    h_gap_pct = 30;
    y_gap_pct = 30;
    qrd_stall_pct = 40;
    y_stall_pct = 40;
    for (int p = 0; p < 12; p++) begin
      build_packet(rand_ctx($urandom_range(1, 9), $urandom_range(1, 3), rand_n0()), FR_CLEAN,
                   FR_CLEAN, -1);
    end
    wait_drained(10000, "back pressure");
    check_errors("clean traffic");

    // Framing faults on each stream, each followed by a clean packet
    for (int f = 1; f < 5; f++) begin
      build_packet(rand_ctx($urandom_range(2, 6), $urandom_range(1, 3), rand_n0()), fault_e'(f),
                   FR_CLEAN, -1);
      build_packet(rand_ctx($urandom_range(1, 4), $urandom_range(1, 2), rand_n0()), FR_CLEAN,
                   FR_CLEAN, -1);
      build_packet(rand_ctx($urandom_range(2, 6), $urandom_range(1, 3), rand_n0()), FR_CLEAN,
                   fault_e'(f), -1);
      build_packet(rand_ctx($urandom_range(1, 4), $urandom_range(1, 2), rand_n0()), FR_CLEAN,
                   FR_CLEAN, -1);
      wait_drained(10000, $sformatf("framing fault %s", fault_e'(f)));
      check_errors($sformatf("framing fault %s", fault_e'(f)));
    end

    // Missing tlast followed at once by the next packet's first beat
    h_gap_pct = 0;
    y_gap_pct = 0;
    qrd_stall_pct = 0;
    y_stall_pct = 0;
    build_packet(rand_ctx(3, 2, rand_n0()), FR_MISSING, FR_MISSING, -1);
    build_packet(rand_ctx(2, 2, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
    build_packet(rand_ctx(1, 1, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
    wait_drained(5000, "missing tlast then next packet");
    check_errors("missing tlast then next packet");

    // Errors on both streams in the same clocks are all counted
    build_packet(rand_ctx(2, 2, rand_n0()), FR_INDEX_ALL, FR_INDEX_ALL, -1);
    build_packet(rand_ctx(3, 1, rand_n0()), FR_INDEX_ALL, FR_INDEX_ALL, -1);
    wait_drained(2000, "errors on both streams");
    check_errors("errors on both streams");
    check(seen_taken == packets_built, $sformatf(
          "%0d contexts taken for %0d packets", seen_taken, packets_built));

    // Both streams faulty in the same clocks for several hundred clocks, far
    // past any backlog a one-a-clock event could hide
    begin
      int mark;
      mark = clocks_with_two;
      for (int p = 0; p < 4; p++) begin
        build_packet(rand_ctx(32, 4, rand_n0()), FR_INDEX_ALL, FR_INDEX_ALL, -1);
      end
      wait_drained(4000, "long run of errors on both streams");
      check_errors("long run of errors on both streams");
      check(clocks_with_two - mark >= 200, $sformatf(
            "%0d clocks with errors on both streams", clocks_with_two - mark));
    end

    // APRIORI packets between ordinary ones, the prior stream idle in between,
    // with gaps on every stream and a stalling rotator
    h_gap_pct   = 20;
    y_gap_pct   = 20;
    p_gap_pct   = 30;
    y_stall_pct = 30;
    for (int p = 0; p < 12; p++) begin
      ctx_t c;
      c = rand_ctx($urandom_range(1, 7), $urandom_range(1, 3), rand_n0());
      c.apriori = (p % 3) != 1;
      build_packet(c, FR_CLEAN, FR_CLEAN, -1);
    end
    wait_drained(10000, "APRIORI and ordinary packets");
    check_errors("APRIORI and ordinary packets");

    // Framing faults on the prior stream, each followed by an ordinary packet
    // and a clean APRIORI one
    for (int f = 1; f < 5; f++) begin
      build_packet(prior_ctx($urandom_range(2, 6), $urandom_range(1, 3), rand_n0()), FR_CLEAN,
                   FR_CLEAN, -1, no_channels, no_norms, fault_e'(f));
      build_packet(rand_ctx($urandom_range(1, 4), $urandom_range(1, 2), rand_n0()), FR_CLEAN,
                   FR_CLEAN, -1);
      build_packet(prior_ctx($urandom_range(1, 4), $urandom_range(1, 2), rand_n0()), FR_CLEAN,
                   FR_CLEAN, -1);
      wait_drained(10000, $sformatf("prior framing fault %s", fault_e'(f)));
      check_errors($sformatf("prior framing fault %s", fault_e'(f)));
    end

    // Faults on y and on the prior stream of one packet stay on their own stream
    build_packet(prior_ctx(4, 2, rand_n0()), FR_CLEAN, FR_EARLY, -1, no_channels, no_norms,
                 FR_SURPLUS);
    build_packet(prior_ctx(3, 2, rand_n0()), FR_CLEAN, FR_SURPLUS, -1, no_channels, no_norms,
                 FR_EARLY);
    build_packet(prior_ctx(2, 2, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
    wait_drained(10000, "faults on both y and priors");
    check_errors("faults on both y and priors");

    // Missing prior tlast followed at once by the next APRIORI packet
    h_gap_pct   = 0;
    y_gap_pct   = 0;
    p_gap_pct   = 0;
    y_stall_pct = 0;
    build_packet(prior_ctx(3, 2, rand_n0()), FR_CLEAN, FR_CLEAN, -1, no_channels, no_norms,
                 FR_MISSING);
    build_packet(prior_ctx(2, 2, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
    wait_drained(5000, "missing prior tlast then next packet");
    check_errors("missing prior tlast then next packet");

    // Faulty beats on all three streams in the same clocks are all counted
    begin
      int mark;
      mark = clocks_with_three;
      for (int p = 0; p < 4; p++) begin
        build_packet(prior_ctx(32, 4, rand_n0()), FR_INDEX_ALL, FR_INDEX_ALL, -1, no_channels,
                     no_norms, FR_INDEX_ALL);
      end
      wait_drained(4000, "errors on three streams");
      check_errors("errors on three streams");
      check(clocks_with_three - mark >= 200, $sformatf(
            "%0d clocks with errors on three streams", clocks_with_three - mark));
    end

    // A source with one thread offers a y beat, waits for it to be taken and
    // then offers its prior beat (DR22)
    begin
      int y_mark;
      y_mark = y_seen;
      one_thread = 1'b1;
      for (int p = 0; p < 6; p++) begin
        ctx_t c;
        c = rand_ctx($urandom_range(1, 6), $urandom_range(1, 3), rand_n0());
        c.apriori = (p != 3);
        build_packet(c, FR_CLEAN, FR_CLEAN, -1);
      end
      wait_drained(10000, "one-thread source");
      check_errors("one-thread source");
      y_gap_pct   = 20;
      p_gap_pct   = 20;
      y_stall_pct = 20;
      for (int p = 0; p < 4; p++) begin
        build_packet(prior_ctx($urandom_range(1, 6), $urandom_range(1, 3), rand_n0()), FR_CLEAN,
                     FR_CLEAN, -1);
      end
      wait_drained(10000, "one-thread source with gaps");
      check_errors("one-thread source with gaps");
      one_thread  = 1'b0;
      y_gap_pct   = 0;
      p_gap_pct   = 0;
      y_stall_pct = 0;
      check(y_seen > y_mark, "one-thread source delivered vectors");
    end

    // The prior stream idle and then late: y stops at its first vector, H and
    // the QRD side go on (DR22)
    begin
      int y_mark;
      int q_mark;
      int y_left;
      p_on   = 1'b0;
      y_mark = y_seen;
      q_mark = qrd_seen;
      build_packet(prior_ctx(3, 2, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
      y_left = y_beats.size();
      repeat (200) @(posedge clk);
      check(qrd_seen - q_mark == 3, $sformatf("%0d matrices while priors wait", qrd_seen - q_mark));
      check(y_seen == y_mark, "no y vector leaves without its prior");
      check(yv_valid && yv.apriori && !pv_valid, "first vector waits at the join");
      check(y_left - y_beats.size() == 1, $sformatf(
            "%0d y beats taken while priors wait", y_left - y_beats.size()));
      check(y_tvalid && !y_tready, "y held off by the full output register");
      p_on = 1'b1;
      wait_drained(2000, "late priors");
      check_errors("late priors");
    end

    // y idle and priors early: the prior FIFO fills and holds the stream off
    begin
      int p_left;
      y_on = 1'b0;
      build_packet(prior_ctx(4, 2, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
      p_left = p_beats.size();
      repeat (100) @(posedge clk);
      check(p_left - p_beats.size() == 2, $sformatf(
            "%0d prior beats taken while y is idle", p_left - p_beats.size()));
      check(pv_valid && !yv_valid, "prior waits at the join");
      check(prior_tvalid && !prior_tready, "priors held off by the full FIFO");
      y_on = 1'b1;
      wait_drained(2000, "early priors");
      check_errors("early priors");
    end

    // H waits at its first beat for a late commit (DR1)
    begin
      int   waited;
      int   mark;
      ctx_t c;
      auto_push = 1'b0;
      c = rand_ctx(2, 1, 64'h0003_1415);
      build_packet(c, FR_CLEAN, FR_CLEAN, -1);
      void'(ctx_list.pop_back());
      mark = qrd_seen;
      repeat (20) @(posedge clk);
      check(h_tvalid && !h_tready, "H beat waits without a context");
      check(qrd_seen == mark, "no matrix while waiting");
      @(posedge clk);
      manual_ctx  = c;
      manual_push = 1'b1;
      @(posedge clk);
      manual_push = 1'b0;
      waited = 0;
      while (!(h_tvalid && h_tready)) begin
        @(posedge clk);
        waited++;
      end
      check(waited <= DERIVE_LIMIT, $sformatf("late context derived in %0d clocks", waited));
      $display("late context: H taken %0d clocks after the commit, limit %0d", waited, DERIVE_LIMIT);
      check(waited > 1, "H did not take the context before its derivation");
      wait_drained(2000, "late commit");
    end

    // Two commits on consecutive clocks, one-tone packets (DR1)
    begin
      ctx_t c0;
      ctx_t c1;
      c0 = rand_ctx(1, 1, 64'h0000_0001);
      c1 = rand_ctx(1, 2, 64'hFFFF_FFFF);
      build_packet(c0, FR_CLEAN, FR_CLEAN, 2);
      build_packet(c1, FR_CLEAN, FR_CLEAN, 2);
      void'(ctx_list.pop_back());
      void'(ctx_list.pop_back());
      @(posedge clk);
      manual_ctx  = c0;
      manual_push = 1'b1;
      @(posedge clk);
      manual_ctx = c1;
      @(posedge clk);
      manual_push = 1'b0;
      @(negedge clk);
      check(ctx_level == 2'd2, "both contexts queued");
      wait_drained(2000, "back-to-back commits");
      auto_push = 1'b1;
    end
    check_errors("directed context cases");

    // Sustained rate of matrices and vectors
    begin
      int   first_clock;
      int   last_clock;
      int   count;
      int   clock;
      ctx_t c;
      c = rand_ctx(RATE_TONES, 1, 64'h100);
      build_packet(c, FR_CLEAN, FR_CLEAN, 0);
      first_clock = -1;
      last_clock = 0;
      count = 0;
      clock = 0;
      while ((count < RATE_TONES) && (clock < 4000)) begin
        @(posedge clk);
        clock++;
        if (qrd_valid && qrd_ready) begin
          if (first_clock < 0) first_clock = clock;
          last_clock = clock;
          count++;
        end
      end
      check(last_clock - first_clock == BPT * (RATE_TONES - 1), $sformatf(
            "H rate: %0d matrices over %0d clocks", count, last_clock - first_clock + 1));
      wait_drained(4000, "rate");
    end
    begin
      int   first_clock;
      int   last_clock;
      int   count;
      ctx_t c;
      c = rand_ctx(RATE_Y / 4, 4, 64'h100);
      y_stall_pct = 0;
      auto_push = 1'b1;
      build_packet(c, FR_CLEAN, FR_CLEAN, 0);
      first_clock = -1;
      last_clock = 0;
      count = 0;
      for (int clock = 0; (count < RATE_Y) && (clock < 4000); clock++) begin
        @(posedge clk);
        if (yv_valid && yv_ready) begin
          if (first_clock < 0) first_clock = clock;
          last_clock = clock;
          count++;
        end
      end
      check(last_clock - first_clock == RATE_Y - 1, $sformatf(
            "y rate: %0d vectors over %0d clocks", count, last_clock - first_clock + 1));
      wait_drained(4000, "y rate");
    end
    begin
      int   first_clock;
      int   last_clock;
      int   count;
      ctx_t c;
      c = prior_ctx(RATE_Y / 4, 4, 64'h100);
      build_packet(c, FR_CLEAN, FR_CLEAN, 0);
      first_clock = -1;
      last_clock = 0;
      count = 0;
      for (int clock = 0; (count < RATE_Y) && (clock < 4000); clock++) begin
        @(posedge clk);
        if (pv_valid && pv_ready) begin
          if (first_clock < 0) first_clock = clock;
          last_clock = clock;
          count++;
        end
      end
      check(last_clock - first_clock == RATE_Y - 1, $sformatf(
            "y with priors: %0d vectors over %0d clocks", count, last_clock - first_clock + 1));
      wait_drained(4000, "y rate with priors");
    end
    check_errors("rate");

    // Reset in mid-traffic, then a clean start
    begin
      bit ready_low;
      h_gap_pct = 10;
      y_gap_pct = 10;
      build_packet(prior_ctx(16, 4, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
      repeat (30) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      ready_low = 1'b1;
      for (int i = 0; i < 4; i++) begin
        #1;
        ready_low &= !h_tready && !y_tready && !prior_tready;
        @(negedge clk);
      end
      check(ready_low, "readies low in every clock of reset");
      check(!qrd_valid && !yv_valid && !pv_valid, "outputs invalid in reset");
      h_beats.delete();
      y_beats.delete();
      p_beats.delete();
      exp_qrd.delete();
      exp_y.delete();
      exp_p.delete();
      ctx_list.delete();
      packets_built = 0;
      rst_n = 1'b1;
      check(!pv_valid, "no prior left after reset");
      check(ctx_level == 2'd0, "queue emptied by reset");
      build_packet(rand_ctx(3, 2, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
      build_packet(rand_ctx(2, 1, rand_n0()), FR_CLEAN, FR_CLEAN, -1);
      wait_drained(4000, "after reset");
    end

    // A QRD that takes one matrix in every BPT clocks, as the QRD does, still
    // takes an H beat in every clock
    begin
      int   first_clock;
      int   last_clock;
      int   count;
      int   beats;
      ctx_t c;
      h_gap_pct = 0;
      y_gap_pct = 0;
      y_stall_pct = 0;
      qrd_period = BPT;
      c = rand_ctx(RATE_TONES, 1, 64'h100);
      build_packet(c, FR_CLEAN, FR_CLEAN, 0);
      first_clock = -1;
      last_clock = 0;
      count = 0;
      beats = 0;
      for (int clock = 0; (count < RATE_TONES) && (clock < 4000); clock++) begin
        @(posedge clk);
        if (h_tvalid && h_tready) beats++;
        if (qrd_valid && qrd_ready) begin
          if (first_clock < 0) first_clock = clock;
          last_clock = clock;
          count++;
        end
      end
      check(last_clock - first_clock == BPT * (RATE_TONES - 1), $sformatf(
            "paced QRD: %0d matrices over %0d clocks", count, last_clock - first_clock + 1));
      check(beats == BPT * RATE_TONES, $sformatf("paced QRD: %0d H beats taken", beats));
      wait_drained(4000, "paced QRD");
      qrd_period = 0;
    end

    repeat (10) @(posedge clk);
    check(!busy, "idle at the end");
    check(&k_cases, $sformatf("per-tone K cases %b, not all seen", k_cases));
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
