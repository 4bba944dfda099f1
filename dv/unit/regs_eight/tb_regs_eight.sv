// Register file fields of the eight-antenna build against the four- and two-antenna
// builds: stream count, the QAM codes of streams 4 to 7, BUILD and the commit check
module tb_regs_eight;
  import ank_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 50000;
  localparam int unsigned DUTS = 4;

  // Builds under test: eight antennas, the full and small builds, and eight
  // antennas with 16-QAM and K=4 at most, which shows the codes of streams 4 to 7
  // are checked
  localparam int unsigned EIGHT = 0;
  localparam int unsigned FULL = 1;
  localparam int unsigned SMALL = 2;
  localparam int unsigned EIGHT_LOW = 3;
  localparam int DUT_ANT[DUTS] = '{8, 4, 2, 8};
  localparam int DUT_QAM[DUTS] = '{3, 3, 1, 1};
  localparam int DUT_KMAX[DUTS] = '{16, 16, 4, 4};

  // Register map and field values as the interface gives them
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_CFG_MODE = 12'h020;
  localparam logic [11:0] A_CFG_QAM = 12'h024;
  localparam logic [11:0] A_COMMIT = 12'h034;
  localparam logic [11:0] A_CNT_REFUSED = 12'h05C;
  localparam logic [11:0] A_CFG_KSEL = 12'h070;
  localparam logic [31:0] KSEL_RESET = 32'h0010_1240;
  localparam logic [31:0] KSEL_MASK = 32'h007F_7F7F;
  localparam logic [31:0] MODE_RESET = 32'h007F_0014;
  localparam logic [31:0] MODE_MASK_8 = 32'h007F_3F3F;
  localparam logic [31:0] MODE_MASK_4 = 32'h007F_3F37;
  localparam logic [31:0] QAM_RESET_8 = 32'h2222_2222;
  localparam logic [31:0] QAM_RESET_4 = 32'h0000_2222;
  localparam logic [31:0] QAM_MASK_8 = 32'h3333_3333;
  localparam logic [31:0] QAM_MASK_4 = 32'h0000_3333;

  // Clock, reset, checks
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = !clk;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%0t: %s", $time, what);
    end
  endtask

  task automatic check_eq(input logic [31:0] seen, input logic [31:0] expected, input string what);
    check(seen === expected, $sformatf("%s: expected 0x%08h, seen 0x%08h", what, expected, seen));
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: testbench did not finish in %0d clocks", WATCHDOG_CLOCKS);
  end

  // APB bus and side inputs
  logic [DUTS-1:0]       psel;
  logic                  penable;
  logic                  pwrite;
  logic [    11:0]       paddr;
  logic [    31:0]       pwdata;
  logic [DUTS-1:0][31:0] prdata;
  logic [DUTS-1:0]       pready;
  logic [DUTS-1:0]       pslverr;
  logic [DUTS-1:0]       ctx_push;
  ctx_t [DUTS-1:0]       ctx;
  logic [DUTS-1:0][ 1:0] ctx_level;
  logic [DUTS-1:0]       soft_rst;
  logic [DUTS-1:0]       irq;
  logic [DUTS-1:0]       soft_req;
  logic [DUTS-1:0]       unused_pop;
  pilot_phase_wr_t [DUTS-1:0] phase_wr = '0;

  for (genvar d = 0; d < DUTS; d++) begin : g_dut
    ank_regs #(
        .N_ANT  (DUT_ANT[d]),
        .QAM_MAX(DUT_QAM[d]),
        .KMAX   (DUT_KMAX[d]),
        .BUILD_J(1'b0)
    ) u_regs (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_psel       (psel[d]),
        .i_penable    (penable),
        .i_pwrite     (pwrite),
        .i_paddr      (paddr),
        .i_pwdata     (pwdata),
        .o_prdata     (prdata[d]),
        .o_pready     (pready[d]),
        .o_pslverr    (pslverr[d]),
        .o_ctx_push   (ctx_push[d]),
        .o_ctx        (ctx[d]),
        .i_ctx_level  (ctx_level[d]),
        .o_soft_rst   (soft_rst[d]),
        .i_bank_state ({BANK_FREE, BANK_FREE}),
        .i_idle       (1'b1),
        .i_events     ('0),
        .o_irq        (irq[d]),
        .i_ext_rdata  ('0),
        .i_ext_err    (1'b1),
        .i_job_events ('0),
        .i_dma_drained(1'b1),
        .o_soft_req   (soft_req[d]),
        .i_phase_wr   (phase_wr[d])
    );
  end

  // Context queue: every push is popped again two clocks later, so commits never
  // meet a full queue
  int   pushes  [DUTS];
  ctx_t last_ctx[DUTS];

  always @(posedge clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (!rst_n) begin
        ctx_level[d] <= 2'd0;
        pushes[d] <= 0;
      end else if (ctx_push[d]) begin
        ctx_level[d] <= 2'd1;
        pushes[d] <= pushes[d] + 1;
        last_ctx[d] <= ctx[d];
      end else begin
        ctx_level[d] <= 2'd0;
      end
    end
  end

  // APB transfers, started just after a falling edge
  int target = 0;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    psel = '0;
    psel[target] = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    check(pready[target] === 1'b1 && pslverr[target] === 1'b0, $sformatf(
          "dut %0d: PREADY without PSLVERR in the access phase of 0x%03h", target, addr));
    rdata = prdata[target];
    @(negedge clk);
    psel = '0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic expect_rd(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    apb(1'b0, addr, '0, data);
    check_eq(data, expected, $sformatf("dut %0d: %s", target, what));
  endtask

  // Commit and its recorded result, 0 taken and 1 illegal
  task automatic commit_expect(input int code, input string what);
    int          mark;
    logic [31:0] status;
    mark = pushes[target];
    wr(A_COMMIT, 32'h1);
    @(negedge clk);
    check((pushes[target] - mark) == ((code == 0) ? 1 : 0), $sformatf(
          "dut %0d: %s: context pushed %0d times", target, what, pushes[target] - mark));
    apb(1'b0, A_STATUS, '0, status);
    check_eq(32'(status[9:8]), 32'(code), $sformatf("dut %0d: %s: COMMIT_RESULT", target, what));
  endtask

  function automatic logic [31:0] build_word(input int d);
    return 32'(DUT_ANT[d]) | (32'(DUT_QAM[d]) << 4) | (32'(DUT_KMAX[d]) << 8) | 32'h0002_0000;
  endfunction

  function automatic bit is_eight(input int d);
    return DUT_ANT[d] > 4;
  endfunction

  // Tests
  initial begin
    psel = '0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values and BUILD
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      expect_rd(A_BUILD, build_word(d), "BUILD");
      expect_rd(A_CFG_MODE, MODE_RESET, "CFG_MODE reset");
      expect_rd(A_CFG_QAM, is_eight(d) ? QAM_RESET_8 : QAM_RESET_4, "CFG_QAM reset");
      expect_rd(A_CFG_KSEL, KSEL_RESET, "CFG_KSEL reset");
    end

    // Writable bits: the new fields only above four antennas
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      wr(A_CFG_MODE, 32'hFFFF_FFFF);
      expect_rd(A_CFG_MODE, is_eight(d) ? MODE_MASK_8 : MODE_MASK_4, "CFG_MODE ones");
      wr(A_CFG_QAM, 32'hFFFF_FFFF);
      expect_rd(A_CFG_QAM, is_eight(d) ? QAM_MASK_8 : QAM_MASK_4, "CFG_QAM ones");
      wr(A_CFG_MODE, 32'h0000_0008);
      expect_rd(A_CFG_MODE, is_eight(d) ? 32'h0000_0008 : 32'h0, "CFG_MODE stream count bit 3");
      wr(A_CFG_QAM, 32'h1230_0000);
      expect_rd(A_CFG_QAM, is_eight(d) ? 32'h1230_0000 : 32'h0, "CFG_QAM streams 4 to 7 alone");
      wr(A_BUILD, 32'hFFFF_FFFF);
      expect_rd(A_BUILD, build_word(d), "BUILD after a write");
    end

    // Stream counts from 0 to 15 with every stream at QPSK: legal from 1 to the
    // build's antennas. Bit 3 is dropped below eight antennas, so 12 commits as 4.
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      wr(A_CFG_QAM, 32'h0);
      for (int n = 0; n < 16; n++) begin
        int stored;
        stored = is_eight(d) ? n : (n % 8);
        wr(A_CFG_MODE, 32'h007F_0000 | 32'(n));
        expect_rd(A_CFG_MODE, 32'h007F_0000 | 32'(stored), $sformatf("stream count %0d", n));
        commit_expect(((stored >= 1) && (stored <= DUT_ANT[d])) ? 0 : 1, $sformatf(
                      "stream count %0d", n));
        if ((stored >= 1) && (stored <= DUT_ANT[d])) begin
          check(int'(last_ctx[d].nstreams) == stored, $sformatf(
                "dut %0d: context stream count %0d for %0d", d, last_ctx[d].nstreams, n));
        end
      end
    end

    // Every field of an eight-stream commit reaches the context
    target = EIGHT;
    wr(A_CFG_MODE, 32'h0042_0328);
    wr(A_CFG_QAM, 32'h1320_3102);
    commit_expect(0, "eight streams, mixed constellations");
    check(last_ctx[EIGHT].apriori, "eight-stream context: APRIORI");
    check(last_ctx[EIGHT].nstreams == 4'd8, "eight-stream context: stream count");
    check(last_ctx[EIGHT].qam == {QAM16, QAM256, QAM64, QAM4, QAM256, QAM16, QAM4, QAM64},
          "eight-stream context: constellations of streams 0 to 7");
    check(
        last_ctx[EIGHT].kmode == KMODE_16 && last_ctx[EIGHT].llr_std == LLR_STD_38211 &&
          last_ctx[EIGHT].clip == 7'h42,
        "eight-stream context: K, standard and clip");

    // Below eight antennas the codes of streams 4 to 7 never reach the context
    for (int d = FULL; d <= SMALL; d++) begin
      target = d;
      wr(A_CFG_MODE, 32'h007F_0002);
      wr(A_CFG_QAM, 32'h3333_0000);
      commit_expect(0, "written codes of streams 4 to 7");
      for (int j = 0; j < ANT_MAX; j++) begin
        check(last_ctx[d].qam[j] == QAM4, $sformatf(
              "dut %0d: context constellation of stream %0d", d, j));
      end
    end

    // The codes of streams 4 to 7 are checked when the stream is active, and
    // only then
    target = EIGHT_LOW;
    for (int j = 0; j < 8; j++) begin
      for (int n = 1; n <= 8; n++) begin
        wr(A_CFG_MODE, 32'h007F_0000 | 32'(n));
        wr(A_CFG_QAM, 32'h0000_0002 << (4 * j));
        commit_expect((j < n) ? 1 : 0, $sformatf("64-QAM on stream %0d of %0d", j, n));
      end
    end
    wr(A_CFG_MODE, 32'h007F_0008);
    wr(A_CFG_QAM, 32'h1111_1111);
    commit_expect(0, "eight streams at 16-QAM");
    wr(A_CFG_MODE, 32'h007F_0018);
    commit_expect(1, "K=8 above the build's K");

    // PILOT_PHASE4 to 7 exist above four antennas only
    for (int d = 0; d < DUTS; d++) begin
      for (int k = 0; k < DUT_ANT[d]; k++) begin
        phase_wr[d] = '{we: 1'b1, stream: ANT_IDX_W'(k), theta: 16'(32'hA001 + 32'h1111 * k)};
        @(negedge clk);
      end
      phase_wr[d] = '0;
      target = d;
      for (int k = 0; k < 8; k++) begin
        expect_rd(12'h0C0 + 12'(4 * k), (k < DUT_ANT[d]) ? 32'(16'(32'hA001 + 32'h1111 * k)) : 32'h0,
                  $sformatf("dut %0d: PILOT_PHASE%0d", d, k));
      end
    end

    // Refusals counted
    target = EIGHT;
    expect_rd(A_CNT_REFUSED, 32'd8, "refused stream counts 0 and 9 to 15");
    target = FULL;
    expect_rd(A_CNT_REFUSED, 32'd8, "refused stream counts 0, 5 to 8 and 13 to 15");

    // Per-tone K in every build: the same CFG_KSEL, AUTO legal at every largest
    // K, and T16, T4 or SHARE16 above 64 refused in AUTO only
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      begin
        logic [31:0] unused;
        apb(1'b0, A_CNT_REFUSED, '0, unused);
      end
      wr(A_CFG_KSEL, 32'hFFFF_FFFF);
      expect_rd(A_CFG_KSEL, KSEL_MASK, "CFG_KSEL ones");
      wr(A_CFG_QAM, 32'h0);
      wr(A_CFG_MODE, 32'h007F_0030 | 32'(DUT_ANT[d]));
      commit_expect(1, "AUTO with every CFG_KSEL field at 127");
      wr(A_CFG_MODE, 32'h007F_0000 | 32'(DUT_ANT[d]));
      commit_expect(0, "K=4 with every CFG_KSEL field at 127");
      wr(A_CFG_KSEL, 32'h0040_4000);
      wr(A_CFG_MODE, 32'h007F_0030 | 32'(DUT_ANT[d]));
      commit_expect(0, "AUTO with T16 0, T4 64 and SHARE16 64");
      check(last_ctx[d].kmode == KMODE_AUTO && last_ctx[d].t16 == 7'd0 && last_ctx[d].t4 == 7'd64 &&
            last_ctx[d].share16 == 7'd64 && int'(last_ctx[d].nstreams) == DUT_ANT[d],
            $sformatf("dut %0d: AUTO context", d));
      wr(A_CFG_KSEL, 32'h0041_4040);
      commit_expect(1, "AUTO with SHARE16 65");
      expect_rd(A_CNT_REFUSED, 32'd2, "AUTO refusals counted");
    end

    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
