// Testbench of ank_llr against independently computed LLRs
/* verilator lint_off BLKSEQ */
// The scoreboard updates its own model in order within each clock
/* verilator lint_off PROCASSINIT */
// Bench state starts from its declared value and the reset task sets it again
/* verilator lint_off UNUSEDSIGNAL */
// Vector file fields are read as 32-bit integers
module tb_llr #(
    parameter int unsigned N_ANT = 4
);
  import ank_pkg::*;

  localparam int unsigned LLR_LAT = 8;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned LLR_COUNT = N_ANT * 2 * BITS_PER_DIM_MAX;
  localparam int unsigned HIST_W = 2 * N_ANT * PAM_IDX_W;
  // perr, llr_clip, ped_sat, zsat, rank_def and extr
  localparam int unsigned FLAG_COUNT = 6;
  localparam int unsigned NOISE_W = 2048;

  logic           clk;
  logic           rst_n;
  logic           in_valid;
  logic           in_half;
  vec_sb_t        in_sb;
  list_t          in_list;
  ctx_der_t [1:0] bank_ctx;
  llr_vec_t       in_prior;
  logic           out_valid;
  llr_vec_t       out_llr;
  llr_sb_t        out_sb;

  ank_llr #(
      .N_ANT(N_ANT)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (in_valid),
      .i_half    (in_half),
      .i_sb      (in_sb),
      .i_list    (in_list),
      .i_bank_ctx(bank_ctx),
      .i_prior   (in_prior),
      .o_valid   (out_valid),
      .o_llr     (out_llr),
      .o_sb      (out_sb)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Expected results in order
  typedef struct {
    int                 llr[LLR_COUNT];
    int                 flags[FLAG_COUNT];
    vec_sb_t            sb;
    qam_e [ANT_MAX-1:0] qam;
    llr_std_e           std;
    longint             due;
  } expect_t;

  expect_t expect_q   [$];
  int      passed = 0;
  int      failed = 0;
  longint  cycle = 0;
  int      in_flight  [2];

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "tb_llr: watchdog expired at cycle %0d", cycle);
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_llr: %s", what);
    end
  endfunction

  // Monitor
  logic rst_n_past = 1'b1;

  always @(posedge clk) rst_n_past <= rst_n;

  always @(posedge clk) begin
    if (!rst_n && !rst_n_past) begin
      check(!out_valid, "o_valid high during reset");
    end else
    if (!rst_n) begin
    end else if (out_valid) begin
      if (expect_q.size() == 0) begin
        check(1'b0, "output with nothing expected");
      end else begin
        expect_t exp;
        bit ok;
        string diffs;
        exp   = expect_q.pop_front();
        ok    = 1'b1;
        diffs = "";
        for (int j = 0; j < ANT_MAX; j++) begin
          for (int d = 0; d < 2; d++) begin
            for (int b = 0; b < BITS_PER_DIM_MAX; b++) begin
              int seen;
              int want;
              seen = (d == 0) ? int'($signed(out_llr.llr_i[j][b])) :
                  int'($signed(out_llr.llr_q[j][b]));
              want = (j < N_ANT) ? exp.llr[j*8+d*4+b] : 0;
              if (seen != want) begin
                ok = 1'b0;
                diffs = {
                  diffs, $sformatf(" s%0d%s%0d=%0d/%0d", j, (d != 0) ? "Q" : "I", b, seen, want)
                };
              end
            end
          end
        end
        if ({out_sb.flags.perr, out_sb.flags.llr_clip, out_sb.flags.ped_sat,
             out_sb.flags.zsat, out_sb.flags.rank_def, out_sb.extr} !=
            {exp.flags[0][0], exp.flags[1][0], exp.flags[2][0], exp.flags[3][0],
             exp.flags[4][0], exp.flags[5][0]}) begin
          ok = 1'b0;
          diffs = {diffs, " flags"};
        end
        if (out_sb.pilot != exp.sb.pilot.mark) begin
          ok = 1'b0;
          diffs = {diffs, " pilot"};
        end
        // Per-tone K: the K code of an AUTO packet's vector, zero otherwise
        if (out_sb.kauto != exp.sb.kauto ||
            out_sb.kfield != (exp.sb.kauto ? 2'(exp.sb.kmode) : 2'd0)) begin
          ok = 1'b0;
          diffs = {diffs, $sformatf(" kfield %0d/%0d", out_sb.kfield,
                                    exp.sb.kauto ? int'(exp.sb.kmode) : 0)};
        end
        if (out_sb.tone != exp.sb.tone || out_sb.symbol != exp.sb.symbol ||
            out_sb.last != exp.sb.last || out_sb.bank != exp.sb.bank ||
            out_sb.nstreams != exp.sb.nstreams || out_sb.qam != exp.qam ||
            out_sb.llr_std != exp.std) begin
          ok = 1'b0;
          diffs = {diffs, " sideband"};
        end
        check(ok, $sformatf(
              "tone %0d symbol %0d mismatch (seen/expected):%s", exp.sb.tone, exp.sb.symbol, diffs
              ));
        check(cycle == exp.due, $sformatf(
              "tone %0d latency %0d, expected %0d",
              exp.sb.tone,
              cycle - exp.due + longint'(LLR_LAT),
              LLR_LAT
              ));
        in_flight[exp.sb.bank]--;
      end
    end
  end

  // Stimulus
  int fd;
  string vecdir;
  string tag;
  qam_e [ANT_MAX-1:0] qam_now[2];
  llr_std_e std_now[2];
  bit auto_now[2];
  int auto_vectors[3];
  int bank_now;

  function automatic logic [NOISE_W-1:0] noise();
    logic [NOISE_W-1:0] value;
    for (int i = 0; i < NOISE_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  task automatic idle();
    in_valid <= 1'b0;
    in_half  <= 1'b0;
    in_sb    <= $bits(vec_sb_t)'(noise());
    in_list  <= $bits(list_t)'(noise());
    in_prior <= $bits(llr_vec_t)'(noise());
    @(posedge clk);
  endtask

  task automatic read_ctx();
    int bank, nstreams, kmode, n0, standard, clip, inv_mant, inv_exp, n0_zero, root;
    int qam[N_ANT];
    ctx_der_t ctx;
    void'($fscanf(fd, "%d %d", bank, nstreams));
    for (int j = 0; j < N_ANT; j++) void'($fscanf(fd, "%d", qam[j]));
    void'($fscanf(
        fd, "%d %d %d %d %d %d %d %d", kmode, n0, standard, clip, inv_mant, inv_exp, n0_zero, root
    ));
    ctx              = $bits(ctx_der_t)'(noise());
    ctx.cfg.nstreams = STREAMS_W'(nstreams);
    ctx.cfg.qam      = '0;
    for (int j = 0; j < N_ANT; j++) ctx.cfg.qam[j] = qam_e'(qam[j]);
    ctx.cfg.kmode   = kmode_e'(kmode);
    // Every other packet, at random, is an AUTO packet with K per vector
    if ($urandom_range(0, 1) == 1) ctx.cfg.kmode = KMODE_AUTO;
    ctx.cfg.n0      = 32'(n0);
    ctx.cfg.llr_std = llr_std_e'(standard);
    ctx.cfg.clip    = 7'(clip);
    ctx.sqrt_n0     = 16'(root);
    ctx.inv_mant    = 16'(inv_mant);
    ctx.inv_exp     = 6'(inv_exp);
    ctx.n0_zero     = 1'(n0_zero);
    // a bank's context is only rewritten once its vectors have left
    while (in_flight[bank] != 0) idle();
    bank_ctx[bank] <= ctx;
    qam_now[bank] = ctx.cfg.qam;
    std_now[bank] = ctx.cfg.llr_std;
    auto_now[bank] = (ctx.cfg.kmode == KMODE_AUTO);
    bank_now      = bank;
    repeat (SETTLE_CYCLES) idle();
  endtask

  task automatic read_vector();
    int tone, symbol, last, nstreams, kmode, e_t, rank, zsat, perr, lanes, apriori;
    int perm[N_ANT];
    int valid, ped, upend, value;
    llr_vec_t prior;
    logic [HIST_W-1:0] hist;
    vec_sb_t sb;
    list_t halves[2];
    expect_t exp;
    void'($fscanf(fd, "%d %d %d %d %d", tone, symbol, last, nstreams, kmode));
    for (int m = 0; m < N_ANT; m++) void'($fscanf(fd, "%d", perm[m]));
    void'($fscanf(fd, "%d %d %d %d %d %d", e_t, rank, zsat, perr, lanes, apriori));
    sb          = $bits(vec_sb_t)'(noise());
    sb.bank     = 1'(bank_now);
    sb.tone     = 10'(tone);
    sb.symbol   = 12'(symbol);
    sb.last     = 1'(last);
    sb.nstreams = STREAMS_W'(nstreams);
    sb.kmode    = kmode_e'(kmode);
    sb.kauto    = auto_now[bank_now];
    if (sb.kauto) auto_vectors[kmode]++;
    for (int m = 0; m < N_ANT; m++) sb.meta.perm[m] = ANT_IDX_W'(perm[m]);
    sb.meta.e_t      = 6'(e_t);
    sb.meta.rank_def = 1'(rank);
    sb.zsat          = 1'(zsat);
    sb.perr          = 1'(perr);
    sb.apriori       = 1'(apriori);
    for (int lane = 0; lane < lanes; lane++) begin
      void'($fscanf(fd, "%s %d %d %h %d", tag, valid, ped, hist, upend));
      halves[lane/LANES][lane%LANES].valid  = 1'(valid);
      halves[lane/LANES][lane%LANES].ped    = 20'(ped);
      halves[lane/LANES][lane%LANES].hist   = hist;
      halves[lane/LANES][lane%LANES].u_pend = 24'(upend);
    end
    // Priors of the file's streams, noise on the streams beyond the build
    prior = $bits(llr_vec_t)'(noise());
    void'($fscanf(fd, "%s", tag));
    for (int j = 0; j < N_ANT; j++) begin
      for (int d = 0; d < 2; d++) begin
        for (int b = 0; b < BITS_PER_DIM_MAX; b++) begin
          void'($fscanf(fd, "%d", value));
          if (d == 0) prior.llr_i[j][b] = LLR_W'(value);
          else prior.llr_q[j][b] = LLR_W'(value);
        end
      end
    end
    void'($fscanf(fd, "%s", tag));
    for (int i = 0; i < LLR_COUNT; i++) void'($fscanf(fd, "%d", exp.llr[i]));
    for (int i = 0; i < FLAG_COUNT; i++) void'($fscanf(fd, "%d", exp.flags[i]));
    exp.sb  = sb;
    exp.qam = qam_now[bank_now];
    exp.std = std_now[bank_now];
    for (int h = 0; h < lanes / LANES; h++) begin
      in_valid <= 1'b1;
      in_half  <= 1'(h);
      in_sb    <= sb;
      in_list  <= halves[h];
      in_prior <= prior;
      @(posedge clk);
    end
    exp.due = cycle + longint'(LLR_LAT);
    in_flight[bank_now]++;
    expect_q.push_back(exp);
  endtask

  task automatic pulse_reset(int cycles);
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    expect_q.delete();
    in_flight[0] = 0;
    in_flight[1] = 0;
  endtask

  initial begin
    int cycles;
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_half   = 1'b0;
    in_sb     = '0;
    in_list   = '0;
    in_prior  = '0;
    bank_ctx  = '0;
    in_flight = '{0, 0};
    bank_now  = 0;
    auto_now  = '{0, 0};
    auto_vectors = '{0, 0, 0};
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = "build/test/llr";
    fd = $fopen({vecdir, "/llr_vectors.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_llr: cannot open %s/llr_vectors.txt", vecdir);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    forever begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "C") begin
        read_ctx();
      end else if (tag == "V") begin
        read_vector();
      end else if (tag == "G") begin
        void'($fscanf(fd, "%d", cycles));
        repeat (cycles) idle();
      end else if (tag == "R") begin
        void'($fscanf(fd, "%d", cycles));
        pulse_reset(cycles);
      end else begin
        break;
      end
    end
    idle();
    repeat (LLR_LAT + 4) idle();
    check(expect_q.size() == 0, $sformatf("%0d vectors never came out", expect_q.size()));
    check(auto_vectors[0] > 0 && auto_vectors[1] > 0 && auto_vectors[2] > 0, $sformatf(
          "AUTO vectors at K=4, 8 and 16: %0d, %0d and %0d", auto_vectors[0], auto_vectors[1],
          auto_vectors[2]));
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
