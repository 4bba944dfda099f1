// Unit testbench of the register file, full and small builds side by side.
// With REGS_BUILD_J defined it runs both as build J.
`ifdef REGS_BUILD_J
`define TB_REGS_NAME tb_regs_j
`else
`define TB_REGS_NAME tb_regs
`endif

module `TB_REGS_NAME;
  import ank_pkg::*;

`ifdef REGS_BUILD_J
  localparam bit BUILD_J = 1'b1;
`else
  localparam bit BUILD_J = 1'b0;
`endif

  localparam int unsigned WATCHDOG_CLOCKS = 100000;
  localparam int unsigned DUTS = 2;
  localparam int unsigned FULL = 0;
  localparam int unsigned SMALL = 1;

  // Register map and reset values as the interface gives them
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_INT_STATUS = 12'h010;
  localparam logic [11:0] A_INT_ENABLE = 12'h014;
  localparam logic [11:0] A_CFG_MODE = 12'h020;
  localparam logic [11:0] A_CFG_QAM = 12'h024;
  localparam logic [11:0] A_CFG_N0 = 12'h028;
  localparam logic [11:0] A_CFG_SIZE = 12'h02C;
  localparam logic [11:0] A_CFG_RANK = 12'h030;
  localparam logic [11:0] A_COMMIT = 12'h034;
  localparam logic [11:0] A_CNT0 = 12'h040;
  localparam logic [11:0] A_RING0 = 12'h080;
  localparam logic [11:0] A_RING_END = 12'h0BC;
  localparam logic [11:0] A_PHASE0 = 12'h0C0;
  localparam logic [11:0] A_CNT_K4 = 12'h068;
  localparam logic [11:0] A_CNT_K16 = 12'h06C;
  localparam logic [11:0] A_CFG_KSEL = 12'h070;
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned CNT_K4 = 9;
  localparam int unsigned CNT_K16 = 10;
  localparam int unsigned CNT_PROTO = 6;
  localparam int unsigned INT_PROTO = 3;

  localparam logic [31:0] MODE_RESET = 32'h007F_0014;
  localparam logic [31:0] QAM_RESET = 32'h0000_2222;
  localparam logic [31:0] SIZE_RESET = 32'h0007_03FF;
  localparam logic [31:0] KSEL_RESET = 32'h0010_1240;

  // Writable bits of each RW register, from the field tables
  localparam logic [31:0] MODE_MASK = 32'h007F_3F37;
  localparam logic [31:0] QAM_MASK = 32'h0000_3333;
  localparam logic [31:0] SIZE_MASK = 32'h0FFF_03FF;
  localparam logic [31:0] RANK_MASK = 32'h0000_FFFF;
  localparam logic [31:0] KSEL_MASK = 32'h007F_7F7F;
  localparam logic [31:0] INT_MASK = BUILD_J ? 32'h0000_007F : 32'h0000_000F;
  localparam logic [31:0] BUILD_J_BIT = 32'(BUILD_J) << 16;
  localparam logic [31:0] BUILD_KAUTO_BIT = 32'h0002_0000;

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

  // Clock number: cycle is n during the clock that ends at the n+1th edge
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // APB bus and side inputs
  logic        [DUTS-1:0]       psel;
  logic                         penable;
  logic                         pwrite;
  logic        [    11:0]       paddr;
  logic        [    31:0]       pwdata;
  logic        [DUTS-1:0][31:0] prdata;
  logic        [DUTS-1:0]       pready;
  logic        [DUTS-1:0]       pslverr;
  logic        [DUTS-1:0]       ctx_push;
  ctx_t        [DUTS-1:0]       ctx;
  logic        [DUTS-1:0][ 1:0] ctx_level;
  logic        [DUTS-1:0]       soft_rst;
  bank_state_e [     1:0]       bank_state;
  logic                         idle;
  events_t                      events;
  logic        [DUTS-1:0]       irq;
  logic        [    31:0]       ext_rdata;
  logic                         ext_err;
  logic        [     2:0]       job_events;
  logic                         dma_drained;
  logic        [DUTS-1:0]       soft_req;
  pilot_phase_wr_t [DUTS-1:0]   phase_wr = '0;

  // Random event traffic replaces the directed events while stress_on is set
  bit                           stress_on = 1'b0;
  events_t                      stress_events;
  logic        [     2:0]       stress_job;
  events_t                      dut_events;
  logic        [     2:0]       dut_job;

  assign dut_events = stress_on ? stress_events : events;
  assign dut_job    = stress_on ? stress_job : job_events;

  // Ring registers as the DMA answers them: from the address in the setup
  // clock, and garbage in the access clock, which must never be used
  function automatic logic [31:0] ring_value(input logic [11:0] addr);
    return {8'hC3, ~addr[7:0], 4'h5, addr};
  endfunction

  function automatic logic ring_fault(input logic [11:0] addr);
    return addr[2] ^ addr[4] ^ (addr[1:0] != 2'b00);
  endfunction

  always_comb begin
    ext_rdata = ring_value(paddr);
    ext_err   = ring_fault(paddr);
    if (penable) begin
      ext_rdata = 32'hDEAD_BEEF;
      ext_err   = !ext_err;
    end
  end

  // DMA drained from drain_from to drain_to
  int drain_from = 0;
  int drain_to = 32'h7FFF_FFFF;

  assign dma_drained = !BUILD_J || ((cycle >= drain_from) && (cycle <= drain_to));

  ank_regs #(
      .N_ANT  (4),
      .QAM_MAX(3),
      .KMAX   (16),
      .BUILD_J(BUILD_J)
  ) u_full (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel[FULL]),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .o_prdata     (prdata[FULL]),
      .o_pready     (pready[FULL]),
      .o_pslverr    (pslverr[FULL]),
      .o_ctx_push   (ctx_push[FULL]),
      .o_ctx        (ctx[FULL]),
      .i_ctx_level  (ctx_level[FULL]),
      .o_soft_rst   (soft_rst[FULL]),
      .i_bank_state (bank_state),
      .i_idle       (idle),
      .i_events     (dut_events),
      .o_irq        (irq[FULL]),
      .i_ext_rdata  (ext_rdata),
      .i_ext_err    (ext_err),
      .i_job_events (dut_job),
      .i_dma_drained(dma_drained),
      .o_soft_req   (soft_req[FULL]),
      .i_phase_wr   (phase_wr[FULL])
  );

  ank_regs #(
      .N_ANT  (2),
      .QAM_MAX(1),
      .KMAX   (4),
      .BUILD_J(BUILD_J)
  ) u_small (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel[SMALL]),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .o_prdata     (prdata[SMALL]),
      .o_pready     (pready[SMALL]),
      .o_pslverr    (pslverr[SMALL]),
      .o_ctx_push   (ctx_push[SMALL]),
      .o_ctx        (ctx[SMALL]),
      .i_ctx_level  (ctx_level[SMALL]),
      .o_soft_rst   (soft_rst[SMALL]),
      .i_bank_state (bank_state),
      .i_idle       (idle),
      .i_events     (dut_events),
      .o_irq        (irq[SMALL]),
      .i_ext_rdata  (ext_rdata),
      .i_ext_err    (ext_err),
      .i_job_events (dut_job),
      .i_dma_drained(dma_drained),
      .o_soft_req   (soft_req[SMALL]),
      .i_phase_wr   (phase_wr[SMALL])
  );

  // Context queue and data path reset, modelled as the core connects them
  logic [DUTS-1:0] pop;
  logic [DUTS-1:0] dp_rst_n;
  int              pushes   [DUTS];
  int              soft_high[DUTS];
  ctx_t            last_ctx [DUTS];

  always @(posedge clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (!rst_n) begin
        dp_rst_n[d] <= 1'b0;
      end else begin
        dp_rst_n[d] <= !soft_rst[d];
      end
      if (!rst_n || !dp_rst_n[d]) begin
        ctx_level[d] <= 2'd0;
      end else begin
        ctx_level[d] <= ctx_level[d] + 2'(ctx_push[d]) - 2'(pop[d] && (ctx_level[d] != 0));
      end
      if (ctx_push[d]) begin
        pushes[d]   <= pushes[d] + 1;
        last_ctx[d] <= ctx[d];
        if (!dp_rst_n[d] && rst_n) begin
          failed++;
          $error("%0t: context pushed while the data path is in reset", $time);
        end
      end
      if (soft_rst[d]) begin
        soft_high[d] <= soft_high[d] + 1;
      end
    end
  end

  // APB transfers, started just after a falling edge
  events_t            ev_setup;
  events_t            ev_access;
  logic    [     2:0] job_setup;
  logic    [     2:0] job_access;
  logic    [DUTS-1:0] pop_access;
  int                 target;
  int                 setup_cycle;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err);
    psel = '0;
    psel[target] = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    events = ev_setup;
    job_events = job_setup;
    setup_cycle = cycle;
    @(negedge clk);
    penable = 1'b1;
    events = ev_access;
    job_events = job_access;
    pop = pop_access;
    check(pready[target] === 1'b1, $sformatf("PREADY in the access phase of 0x%03h", addr));
    rdata = prdata[target];
    err   = pslverr[target];
    @(negedge clk);
    psel = '0;
    penable = 1'b0;
    events = '0;
    job_events = '0;
    pop = '0;
    ev_setup = '0;
    ev_access = '0;
    job_setup = '0;
    job_access = '0;
    pop_access = '0;
    check(pready[target] === 1'b0, "PREADY low after the access");
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, data, err);
    check(err === 1'b0, $sformatf("no PSLVERR on read of 0x%03h", addr));
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic        err;
    apb(1'b1, addr, data, unused, err);
    check(err === 1'b0, $sformatf("no PSLVERR on write of 0x%03h", addr));
  endtask

  task automatic expect_rd(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data, expected, what);
  endtask

  task automatic idle_clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse(input events_t ev);
    events = ev;
    @(negedge clk);
    events = '0;
  endtask

  function automatic logic [31:0] build_word(input int ant, input int qam, input int kmax);
    return 32'(ant) | (32'(qam) << 4) | (32'(kmax) << 8) | BUILD_J_BIT | BUILD_KAUTO_BIT;
  endfunction

  // Counter addresses: 0x040 to 0x060, then CNT_K4 and CNT_K16 past 0x064
  function automatic logic [11:0] cnt_addr(input int counter);
    if (counter == CNT_K4) return A_CNT_K4;
    if (counter == CNT_K16) return A_CNT_K16;
    return A_CNT0 + 12'(4 * counter);
  endfunction

  function automatic events_t one_event(input int counter);
    events_t ev;
    ev = '0;
    unique case (counter)
      0: ev.vector_out = 1'b1;
      1: ev.packet_done = 1'b1;
      2: ev.rank_def_tone = 1'b1;
      3: ev.ped_sat = 1'b1;
      4: ev.llr_clip = 1'b1;
      5: ev.zsat = 1'b1;
      6: ev.proto_err = 1'b1;
      8: ev.stall_cycle = 1'b1;
      9: ev.auto_k4 = 1'b1;
      10: ev.auto_k16 = 1'b1;
      default: ev = '0;
    endcase
    return ev;
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    idle_clocks(3);
    rst_n = 1'b1;
  endtask

  // Commit and its recorded result
  task automatic commit_expect(input int code, input string what);
    int          push_mark;
    logic [31:0] status;
    push_mark = pushes[target];
    wr(A_COMMIT, 32'h1);
    idle_clocks(1);
    check((pushes[target] - push_mark) == ((code == 0) ? 1 : 0), $sformatf(
          "%s: context pushed %0d times", what, pushes[target] - push_mark));
    rd(A_STATUS, status);
    check_eq(32'(status[9:8]), 32'(code), {what, ": COMMIT_RESULT"});
  endtask

  // Tests
  logic [31:0] data;
  logic        err;
  int          push_mark;
  int          soft_before;
  int          soft_end;
  logic [31:0] refused_before;

  // Build S: the register map with its settings and commits
  task automatic test_build_s();
    // Reset values of both builds, first access right after reset
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      expect_rd(A_ID, 32'h414E_4B01, "ID");
      expect_rd(A_BUILD, (d == FULL) ? build_word(4, 3, 16) : build_word(2, 1, 4), "BUILD");
      expect_rd(A_CTRL, 32'h0, "CTRL reset");
      expect_rd(A_STATUS, 32'h40, "STATUS reset");
      expect_rd(A_INT_STATUS, 32'h0, "INT_STATUS reset");
      expect_rd(A_INT_ENABLE, 32'h0, "INT_ENABLE reset");
      expect_rd(A_CFG_MODE, MODE_RESET, "CFG_MODE reset");
      expect_rd(A_CFG_QAM, QAM_RESET, "CFG_QAM reset");
      expect_rd(A_CFG_N0, 32'h0, "CFG_N0 reset");
      expect_rd(A_CFG_SIZE, SIZE_RESET, "CFG_SIZE reset");
      expect_rd(A_CFG_RANK, 32'h0, "CFG_RANK_THRESH reset");
      expect_rd(A_CFG_KSEL, KSEL_RESET, "CFG_KSEL reset");
      expect_rd(A_COMMIT, 32'h0, "COMMIT reads zero");
      for (int c = 0; c < COUNTERS; c++) begin
        expect_rd(cnt_addr(c), 32'h0, $sformatf("counter %0d reset", c));
      end
      check(irq[d] === 1'b0, "IRQ low after reset");
    end
    target = FULL;

    // RW registers keep exactly their fields
    wr(A_CFG_MODE, 32'hFFFF_FFFF);
    expect_rd(A_CFG_MODE, MODE_MASK, "CFG_MODE ones");
    wr(A_CFG_QAM, 32'hFFFF_FFFF);
    expect_rd(A_CFG_QAM, QAM_MASK, "CFG_QAM ones");
    wr(A_CFG_N0, 32'hDEAD_BEEF);
    expect_rd(A_CFG_N0, 32'hDEAD_BEEF, "CFG_N0");
    wr(A_CFG_SIZE, 32'hFFFF_FFFF);
    expect_rd(A_CFG_SIZE, SIZE_MASK, "CFG_SIZE ones");
    wr(A_CFG_RANK, 32'hFFFF_FFFF);
    expect_rd(A_CFG_RANK, RANK_MASK, "CFG_RANK_THRESH ones");
    wr(A_CFG_KSEL, 32'hFFFF_FFFF);
    expect_rd(A_CFG_KSEL, KSEL_MASK, "CFG_KSEL ones");
    wr(A_CFG_KSEL, KSEL_RESET);
    wr(A_INT_ENABLE, 32'hFFFF_FFFF);
    expect_rd(A_INT_ENABLE, INT_MASK, "INT_ENABLE ones");
    wr(A_INT_ENABLE, 32'h0);
    expect_rd(A_INT_ENABLE, 32'h0, "INT_ENABLE zero");
    wr(A_CFG_MODE, 32'h0);
    expect_rd(A_CFG_MODE, 32'h0, "CFG_MODE zero");

    // RO registers and counters ignore writes
    wr(A_ID, 32'h0);
    expect_rd(A_ID, 32'h414E_4B01, "ID after write");
    wr(A_BUILD, 32'h0);
    expect_rd(A_BUILD, build_word(4, 3, 16), "BUILD after write");
    wr(A_STATUS, 32'hFFFF_FFFF);
    expect_rd(A_STATUS, 32'h40, "STATUS after write");
    pulse(one_event(0));
    wr(A_CNT0, 32'h1234_5678);
    expect_rd(A_CNT0, 32'h1, "CNT_VECTORS after write");

    // Unmapped addresses
    for (int i = 0; i < 15; i++) begin
      logic [11:0] bad;
      logic [11:0] unmapped[15] = '{
          12'h018, 12'h01C, 12'h038, 12'h03C, 12'h064, 12'h100, 12'hFFC, 12'h001, 12'h042,
          12'h07C, 12'h0E0, 12'h0FC, 12'h800, 12'h06A, 12'h071
      };
      bad = unmapped[i];
      apb(1'b0, bad, '0, data, err);
      check(err === 1'b1, $sformatf("PSLVERR on read of 0x%03h", bad));
      check_eq(data, 32'h0, $sformatf("unmapped read of 0x%03h", bad));
      apb(1'b1, bad, 32'hFFFF_FFFF, data, err);
      check(err === 1'b1, $sformatf("PSLVERR on write of 0x%03h", bad));
    end
    expect_rd(A_CFG_MODE, 32'h0, "CFG_MODE untouched by unmapped writes");
    expect_rd(A_INT_ENABLE, 32'h0, "INT_ENABLE untouched by unmapped writes");

    // STATUS fields from the core
    bank_state = {BANK_READY, BANK_FILLING};
    idle = 1'b0;
    expect_rd(A_STATUS, 32'h0000_0009, "STATUS banks");
    bank_state = {BANK_ACTIVE, BANK_FREE};
    expect_rd(A_STATUS, 32'h0000_000C, "STATUS bank 1 active");
    bank_state = {BANK_FREE, BANK_FREE};
    idle = 1'b1;

    // Interrupt events, W1C, event against clear in one clock, IRQ mask
    begin
      events_t ev;
      ev = '0;
      ev.packet_done = 1'b1;
      ev.ctx_taken = 1'b1;
      ev.proto_err = 1'b1;
      pulse(ev);
    end
    expect_rd(A_INT_STATUS, 32'hB, "INT_STATUS after events");
    check(irq[FULL] === 1'b0, "IRQ masked");
    wr(A_INT_ENABLE, 32'h2);
    check(irq[FULL] === 1'b1, "IRQ on enabled CTX_TAKEN");
    ev_access = '0;
    ev_access.packet_done = 1'b1;
    wr(A_INT_STATUS, 32'h3);
    expect_rd(A_INT_STATUS, 32'h9, "W1C clears CTX_TAKEN, PACKET_DONE kept by its event");
    check(irq[FULL] === 1'b0, "IRQ drops when the enabled bit clears");
    ev_setup = '0;
    ev_setup.ctx_taken = 1'b1;
    wr(A_INT_STATUS, 32'h2);
    expect_rd(A_INT_STATUS, 32'h9, "event in the setup clock is cleared by the write");
    wr(A_INT_STATUS, 32'h0);
    expect_rd(A_INT_STATUS, 32'h9, "W1C with zero keeps bits");
    wr(A_INT_STATUS, 32'hF);
    expect_rd(A_INT_STATUS, 32'h0, "W1C clears all");
    wr(A_INT_ENABLE, 32'h0);

    // Every counter counts its own event and clears on read
    for (int c = 0; c < COUNTERS; c++) begin
      rd(cnt_addr(c), data);
    end
    for (int c = 0; c < COUNTERS; c++) begin
      if (c != 7) begin
        repeat (c + 2) pulse(one_event(c));
        expect_rd(cnt_addr(c), 32'(c + 2), $sformatf("counter %0d value", c));
        expect_rd(cnt_addr(c), 32'h0, $sformatf("counter %0d cleared by read", c));
      end
    end
    expect_rd(A_INT_STATUS, 32'h9, "counter events also raise their interrupts");
    wr(A_INT_STATUS, 32'hF);

    // Counter read against an event in either clock of the read
    repeat (5) pulse(one_event(0));
    ev_setup = one_event(0);
    expect_rd(A_CNT0, 32'd5, "read with an event in the setup clock");
    expect_rd(A_CNT0, 32'd1, "event in the setup clock is kept");
    repeat (3) pulse(one_event(0));
    ev_access = one_event(0);
    expect_rd(A_CNT0, 32'd3, "read with an event in the access clock");
    expect_rd(A_CNT0, 32'd1, "event in the access clock is kept");
    expect_rd(A_CNT0, 32'd0, "counter empty");

    // Saturation
    force u_full.cnt_r[8] = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_full.cnt_r[8];
    repeat (4) pulse(one_event(8));
    expect_rd(A_CNT0 + 12'h20, 32'hFFFF_FFFF, "counter stops at its largest value");
    expect_rd(A_CNT0 + 12'h20, 32'h0, "saturated counter clears on read");

    // A legal commit carries every field
    wr(A_CFG_MODE, 32'h0033_0113);
    wr(A_CFG_QAM, 32'h0000_3210);
    wr(A_CFG_N0, 32'h0001_2345);
    wr(A_CFG_SIZE, 32'h0ABC_0155);
    wr(A_CFG_RANK, 32'h0000_0777);
    commit_expect(0, "legal commit");
    check(last_ctx[FULL].nstreams == 3'd3, "ctx nstreams");
    check(last_ctx[FULL].kmode == KMODE_8, "ctx kmode");
    check(last_ctx[FULL].llr_std == LLR_STD_38211, "ctx llr_std");
    check(last_ctx[FULL].clip == 7'h33, "ctx clip");
    check(last_ctx[FULL].qam == {QAM256, QAM64, QAM16, QAM4}, "ctx qam");
    check(last_ctx[FULL].n0 == 32'h0001_2345, "ctx n0");
    check(last_ctx[FULL].tones_m1 == 10'h155, "ctx tones_m1");
    check(last_ctx[FULL].symbols_m1 == 12'hABC, "ctx symbols_m1");
    check(last_ctx[FULL].rank_thresh == 16'h0777, "ctx rank_thresh");
    check(!last_ctx[FULL].apriori, "ctx apriori clear");
    check(ctx_level[FULL] == 2'd1, "queue holds one context");

    // Second commit fills the queue with APRIORI set, the third is refused as full
    expect_rd(A_CNT0 + 12'h1C, 32'h0, "no refusal yet");
    wr(A_CFG_MODE, 32'h0033_0313);
    expect_rd(A_CFG_MODE, 32'h0033_0313, "CFG_MODE with APRIORI");
    commit_expect(0, "second commit");
    check(last_ctx[FULL].apriori, "ctx apriori set");
    check(
        (last_ctx[FULL].nstreams == 3'd3) && (last_ctx[FULL].kmode == KMODE_8) &&
          (last_ctx[FULL].llr_std == LLR_STD_38211) && (last_ctx[FULL].clip == 7'h33),
        "APRIORI leaves the other fields");
    commit_expect(2, "commit into a full queue");
    expect_rd(A_INT_STATUS, 32'h4, "COMMIT_REFUSED raised");
    expect_rd(A_CNT0 + 12'h1C, 32'h1, "CNT_REFUSED counts the refusal");
    wr(A_INT_STATUS, 32'hF);

    // Commit and pop in one clock
    pop_access[FULL] = 1'b1;
    commit_expect(2, "commit with a pop from a full queue");
    check(ctx_level[FULL] == 2'd1, "the pop went ahead");
    pop_access[FULL] = 1'b1;
    commit_expect(0, "commit with a pop from a queue of one");
    check(ctx_level[FULL] == 2'd1, "push and pop in one clock keep the level");
    expect_rd(A_STATUS, 32'h0000_0050, "STATUS.QUEUE shows one context");

    // Illegal fields, full build
    pop[FULL] = 1'b1;
    idle_clocks(2);
    pop[FULL] = 1'b0;
    for (int i = 0; i < 5; i++) begin
      logic [31:0] mode;
      unique case (i)
        0: mode = 32'h007F_0010;
        1: mode = 32'h007F_0015;
        2: mode = 32'h007F_0034;
        3: mode = 32'h0000_0014;
        default: mode = 32'h007F_0017;
      endcase
      // K code 3 is AUTO, illegal here by its T16 of 65
      wr(A_CFG_KSEL, (i == 2) ? 32'h0010_2841 : KSEL_RESET);
      wr(A_CFG_MODE, mode);
      commit_expect(1, $sformatf("illegal CFG_MODE 0x%08h", mode));
    end
    wr(A_CFG_KSEL, KSEL_RESET);
    wr(A_CFG_MODE, 32'h0001_0024);
    commit_expect(0, "K=16 with clip 1 is legal in the full build");
    pop[FULL] = 1'b1;
    idle_clocks(2);
    pop[FULL] = 1'b0;

    // Illegal fields, small build
    target = SMALL;
    wr(A_CFG_QAM, 32'h0000_0011);
    for (int i = 0; i < 4; i++) begin
      logic [31:0] mode;
      unique case (i)
        0: mode = 32'h007F_0003;
        1: mode = 32'h007F_0012;
        2: mode = 32'h007F_0022;
        default: mode = 32'h007F_0032;
      endcase
      // AUTO is legal in the small build, illegal here by its SHARE16 of 127
      wr(A_CFG_KSEL, (i == 3) ? 32'h007F_2840 : KSEL_RESET);
      wr(A_CFG_MODE, mode);
      commit_expect(1, $sformatf("small build: illegal CFG_MODE 0x%08h", mode));
    end
    wr(A_CFG_KSEL, KSEL_RESET);
    wr(A_CFG_MODE, 32'h007F_0002);
    wr(A_CFG_QAM, 32'h0000_0021);
    commit_expect(1, "small build: 64-QAM on an active stream");
    wr(A_CFG_QAM, 32'h0000_3311);
    commit_expect(0, "small build: codes of absent streams are not checked");
    check(last_ctx[SMALL].nstreams == 3'd2 && last_ctx[SMALL].kmode == KMODE_4,
          "small build context");
    expect_rd(A_CNT0 + 12'h1C, 32'd5, "small build counts its refusals");
    target = FULL;

    // Soft reset length, STATUS and commits around it
    wr(A_CFG_MODE, 32'h0001_0014);
    wr(A_CFG_QAM, 32'h0000_2222);
    wr(A_INT_ENABLE, 32'h4);
    wr(A_INT_STATUS, 32'hF);
    check(irq[FULL] === 1'b0, "IRQ clear push_mark the soft reset tests");
    for (int gap = 0; gap < 8; gap++) begin
      logic        status_bit;
      logic        dp_low_in_setup;
      logic [31:0] ctrl;
      soft_before = soft_high[FULL];
      wr(A_CTRL, 32'h1);
      idle_clocks(gap);
      dp_low_in_setup = !dp_rst_n[FULL];
      rd(A_STATUS, data);
      status_bit = data[7];
      check(status_bit == dp_low_in_setup, $sformatf(
            "gap %0d: STATUS.SOFT_RESET %0b while the data path reset is %0b",
            gap,
            status_bit,
            dp_low_in_setup
            ));
      dp_low_in_setup = !dp_rst_n[FULL];
      rd(A_CTRL, ctrl);
      check(ctrl[0] == dp_low_in_setup, $sformatf(
            "gap %0d: CTRL.SOFT_RESET %0b while the data path reset is %0b",
            gap,
            ctrl[0],
            dp_low_in_setup
            ));
      idle_clocks(6);
      check(soft_high[FULL] - soft_before == SOFT_RESET_CYCLES, $sformatf(
            "soft reset lasts %0d clocks", soft_high[FULL] - soft_before));
      expect_rd(A_CTRL, 32'h0, "SOFT_RESET clears itself");
    end
    for (int gap = 0; gap < 8; gap++) begin
      logic in_reset;
      wr(A_CTRL, 32'h1);
      idle_clocks(gap);
      in_reset  = soft_rst[FULL];
      push_mark = pushes[FULL];
      wr(A_COMMIT, 32'h1);
      if ((pushes[FULL] - push_mark) == 1) begin
        check(!in_reset, $sformatf("gap %0d: commit taken only after the reset", gap));
      end else begin
        rd(A_STATUS, data);
        check(data[9:8] == 2'd3, $sformatf("gap %0d: refused with result 3", gap));
        check(in_reset, $sformatf("gap %0d: refused only during the reset", gap));
      end
      pop[FULL] = 1'b1;
      idle_clocks(8);
      pop[FULL] = 1'b0;
    end
    check(irq[FULL] === 1'b1, "refused commits during soft reset raise the interrupt");
    expect_rd(A_CFG_MODE, 32'h0001_0014, "settings kept by soft reset");
    expect_rd(A_INT_ENABLE, 32'h4, "interrupt state kept by soft reset");

    // A commit set up in the first clock after the reset ends is taken. The
    // write's access clock is A, the data path is reset in A+1 to A+4.
    wr(A_CTRL, 32'h1);
    soft_end = setup_cycle + 2 + SOFT_RESET_CYCLES;
    while (cycle < soft_end) begin
      rd(A_CTRL, data);
      check(data[0] == 1'b1, $sformatf(
            "CTRL.SOFT_RESET reads 1 during the reset, read set up in clock %0d", setup_cycle));
    end
    check(cycle == soft_end, $sformatf(
          "commit set up in clock %0d, the first clock after the soft reset is %0d", cycle, soft_end));
    commit_expect(0, "commit in the first clock after soft reset");

    // Hard reset in mid-access, then an access in the first clock after it
    psel = '0;
    psel[FULL] = 1'b1;
    pwrite = 1'b0;
    paddr = A_ID;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    check(pready[FULL] === 1'b0, "PREADY low while reset is asserted");
    @(negedge clk);
    psel = '0;
    penable = 1'b0;
    idle_clocks(2);
    rst_n = 1'b1;
    expect_rd(A_CFG_MODE, MODE_RESET, "CFG_MODE back to reset in the first access after reset");
    expect_rd(A_ID, 32'h414E_4B01, "ID after reset");
    expect_rd(A_INT_ENABLE, 32'h0, "INT_ENABLE back to reset");
    expect_rd(A_STATUS, 32'h40, "STATUS back to reset");
    expect_rd(A_CNT0 + 12'h1C, 32'h0, "counter back to reset");

  endtask

  // Counter and interrupt model, written from the interface's rules: a read
  // returns the value at the start of its setup clock and leaves the events of
  // that clock, and a W1C in its access clock clears before that clock's events
  bit          model_on = 1'b0;
  logic [31:0] cnt_model       [DUTS] [COUNTERS];
  logic [31:0] int_model       [DUTS];
  logic [31:0] enable_model    [DUTS];
  logic [31:0] read_expected   [DUTS];
  bit          read_modelled   [DUTS];
  int          model_reads = 0;

  function automatic int event_count(input events_t ev, input int counter);
    unique case (counter)
      0: return int'(ev.vector_out);
      1: return int'(ev.packet_done);
      2: return int'(ev.rank_def_tone);
      3: return int'(ev.ped_sat);
      4: return int'(ev.llr_clip);
      5: return int'(ev.zsat);
      6: return int'(ev.proto_err);
      8: return int'(ev.stall_cycle);
      9: return int'(ev.auto_k4);
      10: return int'(ev.auto_k16);
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] int_bits(input events_t ev, input logic [2:0] job);
    logic [31:0] bits;
    bits = '0;
    bits[0] = ev.packet_done;
    bits[1] = ev.ctx_taken;
    bits[3] = (ev.proto_err != '0);
    if (BUILD_J) bits[6:4] = job;
    return bits;
  endfunction

  always @(posedge clk) begin
    if (model_on && rst_n) begin
      for (int d = 0; d < DUTS; d++) begin
        logic        setup_d;
        logic        access_d;
        logic [32:0] sum;
        logic [31:0] clear;
        setup_d  = psel[d] && !penable;
        access_d = psel[d] && penable;
        check(
            irq[d] === |(int_model[d] & enable_model[d]), $sformatf(
            "dut %0d clock %0d: o_irq %0b against INT_STATUS 0x%02h", d, cycle, irq[d], int_model[d]
            ));
        if (access_d && !pwrite && read_modelled[d]) begin
          check_eq(prdata[d], read_expected[d], $sformatf(
                   "dut %0d clock %0d: read of 0x%03h", d, cycle, paddr));
          model_reads++;
        end
        if (setup_d) begin
          read_modelled[d] = 1'b0;
          if (!pwrite && (paddr == A_INT_STATUS)) begin
            read_expected[d] = int_model[d];
            read_modelled[d] = 1'b1;
          end
        end
        for (int c = 0; c < COUNTERS; c++) begin
          if (setup_d && !pwrite && (paddr == cnt_addr(c))) begin
            read_expected[d] = cnt_model[d][c];
            read_modelled[d] = 1'b1;
            cnt_model[d][c]  = 32'(event_count(dut_events, c));
          end else begin
            sum = {1'b0, cnt_model[d][c]} + 33'(event_count(dut_events, c));
            cnt_model[d][c] = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
          end
        end
        clear = (access_d && pwrite && (paddr == A_INT_STATUS)) ? (pwdata & INT_MASK) : '0;
        int_model[d] = (int_model[d] & ~clear) | int_bits(dut_events, dut_job);
      end
    end
  end

  // Random events in every clock, or every event at once with three protocol
  // errors when stress_full is set
  bit stress_full = 1'b0;

  always @(negedge clk) begin
    if (stress_full) begin
      stress_events <= '1;
      stress_events.proto_err <= PROTO_ERR_W'(3);
      stress_job <= '1;
    end else begin
      stress_events <= events_t'($urandom);
      stress_events.proto_err <= PROTO_ERR_W'($urandom_range(0, 3));
      stress_job <= 3'($urandom);
    end
  end

  // Reads racing increments in every clock, with W1C writes among them
  task automatic test_counter_stress();
    int          reads_before;
    logic [31:0] enable;
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      for (int c = 0; c < COUNTERS; c++) begin
        rd(cnt_addr(c), data);
      end
      enable = (d == FULL) ? (32'h1 << INT_PROTO) : INT_MASK;
      wr(A_INT_ENABLE, enable);
      wr(A_INT_STATUS, INT_MASK);
      enable_model[d]  = enable;
      int_model[d]     = '0;
      read_modelled[d] = 1'b0;
      for (int c = 0; c < COUNTERS; c++) begin
        cnt_model[d][c] = '0;
      end
    end
    reads_before = model_reads;
    model_on = 1'b1;
    for (int phase = 0; phase < 2; phase++) begin
      stress_full = (phase == 0);
      @(negedge clk);
      stress_on = 1'b1;
      for (int n = 0; n < 400; n++) begin
        int pick;
        target = $urandom_range(0, DUTS - 1);
        pick   = $urandom_range(0, 99);
        if (pick < 70) begin
          rd(cnt_addr($urandom_range(0, COUNTERS - 1)), data);
        end else if (pick < 85) begin
          rd(A_INT_STATUS, data);
        end else begin
          wr(A_INT_STATUS, $urandom);
        end
        if ($urandom_range(0, 3) == 0) idle_clocks($urandom_range(1, 3));
      end
      stress_on = 1'b0;
      idle_clocks(2);
      for (int d = 0; d < DUTS; d++) begin
        target = d;
        for (int c = 0; c < COUNTERS; c++) begin
          rd(cnt_addr(c), data);
        end
        rd(A_INT_STATUS, data);
      end
    end
    check(model_reads - reads_before >= 600, $sformatf(
          "%0d reads compared with the model", model_reads - reads_before));
    model_on = 1'b0;
    target   = FULL;
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      wr(A_INT_ENABLE, 32'h0);
      wr(A_INT_STATUS, INT_MASK);
    end
    target = FULL;
  endtask

  // Two and three protocol errors in one clock: count, saturation and interrupt timing
  task automatic test_two_errors();
    events_t two;
    events_t three;
    two = '0;
    two.proto_err = PROTO_ERR_W'(2);
    target = FULL;
    rd(cnt_addr(CNT_PROTO), data);
    repeat (5) pulse(two);
    ev_setup  = two;
    ev_access = two;
    expect_rd(cnt_addr(CNT_PROTO), 32'd10, "ten errors before a read racing two pairs");
    expect_rd(cnt_addr(CNT_PROTO), 32'd4, "both pairs of the read's clocks kept");
    expect_rd(cnt_addr(CNT_PROTO), 32'd0, "protocol error counter empty");

    force u_full.cnt_r[CNT_PROTO] = 32'hFFFF_FFFC;
    @(negedge clk);
    release u_full.cnt_r[CNT_PROTO];
    pulse(two);
    expect_rd(cnt_addr(CNT_PROTO), 32'hFFFF_FFFE, "two errors below the top");
    force u_full.cnt_r[CNT_PROTO] = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_full.cnt_r[CNT_PROTO];
    pulse(two);
    expect_rd(cnt_addr(CNT_PROTO), 32'hFFFF_FFFF,
              "two errors one below the top stop there");
    force u_full.cnt_r[CNT_PROTO] = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_full.cnt_r[CNT_PROTO];
    pulse(two);
    pulse(two);
    expect_rd(cnt_addr(CNT_PROTO), 32'hFFFF_FFFF, "errors at the top are held");

    // Three streams faulty in one clock add three
    three = '0;
    three.proto_err = PROTO_ERR_W'(3);
    rd(cnt_addr(CNT_PROTO), data);
    repeat (5) pulse(three);
    ev_setup  = three;
    ev_access = three;
    expect_rd(cnt_addr(CNT_PROTO), 32'd15, "fifteen errors before a read racing two");
    expect_rd(cnt_addr(CNT_PROTO), 32'd6, "both triples of the read's clocks kept");
    expect_rd(cnt_addr(CNT_PROTO), 32'd0, "protocol error counter empty");
    force u_full.cnt_r[CNT_PROTO] = 32'hFFFF_FFFC;
    @(negedge clk);
    release u_full.cnt_r[CNT_PROTO];
    pulse(three);
    expect_rd(cnt_addr(CNT_PROTO), 32'hFFFF_FFFF, "three errors reach the top exactly");
    force u_full.cnt_r[CNT_PROTO] = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_full.cnt_r[CNT_PROTO];
    pulse(three);
    expect_rd(cnt_addr(CNT_PROTO), 32'hFFFF_FFFF, "three errors stop at the top");

    // PROTO_ERR is raised at the end of the clock of its event
    wr(A_INT_STATUS, INT_MASK);
    wr(A_INT_ENABLE, 32'h1 << INT_PROTO);
    for (int n = 1; n <= 3; n++) begin
      events = '0;
      events.proto_err = PROTO_ERR_W'(n);
      #1;
      check(irq[FULL] === 1'b0, $sformatf("%0d errors: o_irq low in the clock of the event", n));
      @(negedge clk);
      events = '0;
      check(irq[FULL] === 1'b1, $sformatf("%0d errors: o_irq high in the next clock", n));
      expect_rd(A_INT_STATUS, 32'h1 << INT_PROTO, "PROTO_ERR read in the next clock");
      expect_rd(cnt_addr(CNT_PROTO), 32'(n), "count read in the next clock");
      wr(A_INT_STATUS, 32'h1 << INT_PROTO);
      check(irq[FULL] === 1'b0, "o_irq low after the clear");
    end
    wr(A_INT_ENABLE, 32'h0);
  endtask

  // Soft reset windows by clock number, checked in every clock while watched
  bit soft_watch = 1'b0;
  int req_from;
  int req_to;
  int dp_from;
  int dp_to;

  always @(posedge clk) begin
    if (soft_watch && rst_n) begin
      check(soft_req[FULL] === ((cycle >= req_from) && (cycle <= req_to)), $sformatf(
            "clock %0d: o_soft_req %0b, expected high in clocks %0d to %0d",
            cycle,
            soft_req[FULL],
            req_from,
            req_to
            ));
      check(dp_rst_n[FULL] === !((cycle >= dp_from) && (cycle <= dp_to)), $sformatf(
            "clock %0d: data path reset %0b, expected in clocks %0d to %0d",
            cycle,
            !dp_rst_n[FULL],
            dp_from,
            dp_to
            ));
    end
  end

  // Wait until the clock before the one given, so a transfer started now has
  // its access clock there
  task automatic wait_access_at(input int access);
    while (cycle < access - 1) @(negedge clk);
    check(cycle == access - 1, $sformatf("transfer placed at clock %0d", access));
  endtask

  // One build J soft reset. The DMA is drained from clock delay after the
  // write's access clock A. A second write has its access clock at second,
  // or none when second is 0. With reads set, CTRL and STATUS are read back
  // to back throughout.
  task automatic soft_case_j(input int delay, input int second, input bit reads, input string what);
    int access;
    int drained_at;
    int start;
    int soft_before;
    int restart;
    soft_before = soft_high[FULL];
    access = cycle + 1;
    drained_at = access + delay;
    start = (drained_at > access) ? drained_at : access + 1;
    drain_from = drained_at;
    drain_to = 32'h7FFF_FFFF;
    restart = 0;
    if (second > start) begin
      restart  = second;
      drain_to = start;
    end
    req_from = access + 1;
    dp_from = start + 1;
    dp_to = ((restart > 0) ? restart : start) + SOFT_RESET_CYCLES;
    req_to = dp_to;
    soft_watch = 1'b1;
    wr(A_CTRL, 32'h1);
    check(setup_cycle + 1 == access, {what, ": write placed"});
    if (second > 0) begin
      wait_access_at(second);
      wr(A_CTRL, 32'h1);
    end
    if (reads) begin
      int n;
      n = 0;
      while (cycle <= req_to + 2) begin
        logic [31:0] value;
        logic        expected;
        rd(((n % 2) == 0) ? A_CTRL : A_STATUS, value);
        expected = (setup_cycle >= req_from) && (setup_cycle <= req_to);
        check(((n % 2) == 0) ? (value[0] == expected) : (value[7] == expected), $sformatf(
              "%s: SOFT_RESET bit in a read set up in clock %0d, expected %0b",
              what,
              setup_cycle,
              expected
              ));
        n++;
      end
    end
    while (cycle <= req_to + 3) @(negedge clk);
    soft_watch = 1'b0;
    check(soft_high[FULL] - soft_before == dp_to - dp_from + 1, $sformatf(
          "%s: data path reset for %0d clocks", what, soft_high[FULL] - soft_before));
    expect_rd(A_CTRL, 32'h0, {what, ": SOFT_RESET clear at the end"});
    drain_from = 0;
    drain_to   = 32'h7FFF_FFFF;
  endtask

  // Build S ignores the build J hooks
  task automatic test_s_without_j();
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      wr(A_INT_STATUS, INT_MASK);
      for (logic [11:0] a = A_RING0; a <= A_RING_END; a += 12'h4) begin
        apb(1'b0, a, '0, data, err);
        check(err === 1'b1, $sformatf("build S: PSLVERR on read of 0x%03h", a));
        check_eq(data, 32'h0, $sformatf("build S: read of 0x%03h", a));
        apb(1'b1, a, 32'hFFFF_FFFF, data, err);
        check(err === 1'b1, $sformatf("build S: PSLVERR on write of 0x%03h", a));
      end
      job_events = '1;
      @(negedge clk);
      job_events = '0;
      wr(A_INT_ENABLE, 32'hFFFF_FFFF);
      expect_rd(A_INT_ENABLE, 32'hF, "build S: INT_ENABLE has bits 3:0");
      expect_rd(A_INT_STATUS, 32'h0, "build S: job events raise nothing");
      check(irq[d] === 1'b0, "build S: no IRQ from job events");
      wr(A_INT_ENABLE, 32'h0);
      check(soft_req[d] === 1'b0, "build S: no soft reset request at rest");
      wr(A_CTRL, 32'h1);
      check(soft_req[d] === 1'b1 && !dp_rst_n[d], "build S: request with the data path reset");
      idle_clocks(SOFT_RESET_CYCLES);
      check(soft_req[d] === 1'b0 && dp_rst_n[d], "build S: request ends with the reset");
    end
    target = FULL;
  endtask

  // Build J: ring window, fixed settings, job interrupts, soft reset after drain
  task automatic test_build_j();
    ctx_t ctx_reset[DUTS];

    for (int d = 0; d < DUTS; d++) begin
      target = d;
      expect_rd(A_ID, 32'h414E_4B01, "ID");
      expect_rd(A_BUILD, (d == FULL) ? build_word(4, 3, 16) : build_word(2, 1, 4), "BUILD");
      expect_rd(A_CTRL, 32'h0, "CTRL reset");
      expect_rd(A_STATUS, 32'h40, "STATUS reset");
      expect_rd(A_INT_STATUS, 32'h0, "INT_STATUS reset");
      expect_rd(A_INT_ENABLE, 32'h0, "INT_ENABLE reset");
      for (int c = 0; c < COUNTERS; c++) begin
        expect_rd(cnt_addr(c), 32'h0, $sformatf("counter %0d reset", c));
      end
      check(irq[d] === 1'b0, "IRQ low after reset");
      check(soft_req[d] === 1'b0, "no soft reset request after reset");
      ctx_reset[d] = ctx[d];
    end

    // Settings and COMMIT are unmapped and have no effect
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      push_mark = pushes[d];
      for (logic [11:0] a = A_CFG_MODE; a <= A_CFG_KSEL; a += 12'h4) begin
        if (a > A_COMMIT && a < A_CFG_KSEL) continue;
        apb(1'b0, a, '0, data, err);
        check(err === 1'b1, $sformatf("PSLVERR on read of 0x%03h", a));
        check_eq(data, 32'h0, $sformatf("read of 0x%03h", a));
        apb(1'b1, a, 32'hFFFF_FFFF, data, err);
        check(err === 1'b1, $sformatf("PSLVERR on write of 0x%03h", a));
      end
      apb(1'b1, A_COMMIT, 32'h1, data, err);
      idle_clocks(2);
      check(pushes[d] == push_mark, "no context pushed by COMMIT");
      check(ctx[d] == ctx_reset[d], "context output unchanged by settings writes");
      expect_rd(A_STATUS, 32'h40, "STATUS unchanged by COMMIT");
      expect_rd(A_INT_STATUS, 32'h0, "no COMMIT_REFUSED");
      expect_rd(A_CNT0 + 12'h1C, 32'h0, "no refused commit counted");
    end

    // Ring window: read value and PSLVERR from the DMA in the setup clock
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      wr(A_INT_ENABLE, 32'h5);
      for (logic [11:0] a = A_RING0; a <= A_RING_END + 12'h3; a += 12'h1) begin
        if ((a[1:0] != 2'b00) && (a[3:2] != 2'b11)) continue;
        apb(1'b0, a, '0, data, err);
        check(err === ring_fault(a), $sformatf("PSLVERR %0b on read of ring address 0x%03h", err, a
              ));
        check_eq(data, ring_value(a), $sformatf("read of ring address 0x%03h", a));
        apb(1'b1, a, 32'hFFFF_FFFF, data, err);
        check(err === ring_fault(a), $sformatf("PSLVERR %0b on write of ring address 0x%03h", err, a
              ));
      end
      for (int i = 0; i < 10; i++) begin
        logic [11:0] bad;
        logic [11:0] unmapped[10] = '{
            12'h07C, 12'h0E0, 12'h0FC, 12'h100, 12'h018, 12'h01C, 12'h03C, 12'h064, 12'h800, 12'hFFC
        };
        bad = unmapped[i];
        apb(1'b0, bad, '0, data, err);
        check(err === 1'b1, $sformatf("PSLVERR on read of 0x%03h outside the ring", bad));
        check_eq(data, 32'h0, $sformatf("read of 0x%03h outside the ring", bad));
        apb(1'b1, bad, 32'hFFFF_FFFF, data, err);
        check(err === 1'b1, $sformatf("PSLVERR on write of 0x%03h outside the ring", bad));
      end
      expect_rd(A_INT_ENABLE, 32'h5, "ring writes leave the register file alone");
      expect_rd(A_CTRL, 32'h0, "ring writes start no soft reset");
      wr(A_INT_ENABLE, 32'h0);
    end
    target = FULL;

    // Job interrupts: bits 4 to 6, W1C against an event in either clock
    wr(A_INT_ENABLE, 32'hFFFF_FFFF);
    expect_rd(A_INT_ENABLE, 32'h7F, "INT_ENABLE has bits 6:0");
    wr(A_INT_ENABLE, 32'h0);
    for (int k = 0; k < 3; k++) begin
      logic [31:0] bit_k;
      bit_k = 32'h10 << k;
      job_events = 3'(1 << k);
      @(negedge clk);
      job_events = '0;
      expect_rd(A_INT_STATUS, bit_k, $sformatf("job event %0d", k));
      check(irq[FULL] === 1'b0, "job interrupt masked");
      wr(A_INT_ENABLE, bit_k);
      check(irq[FULL] === 1'b1, $sformatf("IRQ on job bit %0d", k));
      job_access = 3'(1 << k);
      wr(A_INT_STATUS, bit_k);
      expect_rd(A_INT_STATUS, bit_k, $sformatf("job event %0d in the clearing clock is kept", k));
      job_setup = 3'(1 << k);
      wr(A_INT_STATUS, bit_k);
      expect_rd(A_INT_STATUS, 32'h0, $sformatf("job event %0d in the setup clock is cleared", k));
      check(irq[FULL] === 1'b0, "IRQ low after the clear");
      job_access = 3'(1 << k);
      ev_access = '0;
      ev_access.packet_done = 1'b1;
      wr(A_INT_STATUS, INT_MASK);
      expect_rd(A_INT_STATUS, bit_k | 32'h1, "job and packet events in the clearing clock kept");
      wr(A_INT_STATUS, INT_MASK);
      wr(A_INT_ENABLE, 32'h0);
    end

    // Soft reset: the data path reset waits for the drain
    soft_case_j(0, 0, 1'b0, "drained already at the write");
    soft_case_j(-3, 0, 1'b0, "drained before the write");
    soft_case_j(1, 0, 1'b0, "drained in the first pending clock");
    for (int delay = 2; delay < 12; delay += 3) begin
      soft_case_j(delay, 0, 1'b0, $sformatf("drained after %0d clocks", delay));
    end
    soft_case_j(0, 0, 1'b1, "read back, drained at once");
    soft_case_j(7, 0, 1'b1, "read back, drained after 7 clocks");
    soft_case_j(8, cycle + 5, 1'b0, "second write while pending");
    soft_case_j(6, cycle + 7, 1'b0, "second write in the drained clock");
    for (int k = 1; k <= SOFT_RESET_CYCLES; k++) begin
      soft_case_j(3, cycle + 4 + k, 1'b0, $sformatf("second write in reset clock %0d", k));
    end
    soft_case_j(0, cycle + 3, 1'b0, "second write in the first reset clock after no wait");

    // Soft reset keeps the register file
    wr(A_INT_ENABLE, 32'h51);
    job_events = 3'b101;
    @(negedge clk);
    job_events = '0;
    soft_case_j(2, 0, 1'b0, "with interrupt state");
    expect_rd(A_INT_ENABLE, 32'h51, "INT_ENABLE kept by soft reset");
    expect_rd(A_INT_STATUS, 32'h50, "INT_STATUS kept by soft reset");
    wr(A_INT_STATUS, INT_MASK);
    wr(A_INT_ENABLE, 32'h0);
  endtask

  // PILOT_PHASE: written by the tracking unit, read-only on APB, mapped in
  // every build with the streams from the build's antenna count reading zero
  function automatic logic [15:0] phase_value(input int d, input int k, input int round);
    return 16'(32'h9E37 * (k + 1) + 32'h4F1B * round + 32'h0101 * d);
  endfunction

  task automatic phase_write(input int d, input int k, input logic [15:0] theta);
    phase_wr[d] = '{we: 1'b1, stream: ANT_IDX_W'(k), theta: theta};
    @(negedge clk);
    phase_wr[d] = '0;
  endtask

  task automatic expect_phases(input int d, input int round, input string what);
    int ant;
    ant = (d == FULL) ? 4 : 2;
    for (int k = 0; k < 8; k++) begin
      expect_rd(A_PHASE0 + 12'(4 * k), (k < ant && round >= 0) ? 32'(phase_value(d, k, round)) :
                32'h0, $sformatf("%s: PILOT_PHASE%0d of the %0d-antenna build", what, k, ant));
    end
  endtask

  task automatic test_pilot_phase();
    logic [31:0] seen;
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      expect_phases(d, -1, "reset");
      for (int k = 0; k < ((d == FULL) ? 4 : 2); k++) phase_write(d, k, phase_value(d, k, 0));
      expect_phases(d, 0, "written");

      // Writes are ignored without an error
      for (int k = 0; k < 8; k++) begin
        apb(1'b1, A_PHASE0 + 12'(4 * k), 32'hFFFF_FFFF, seen, err);
        check(err === 1'b0, $sformatf("no PSLVERR on write of PILOT_PHASE%0d", k));
      end
      expect_phases(d, 0, "after APB writes");

      // A read returns the value held in its setup clock
      phase_wr[d] = '{we: 1'b1, stream: ANT_IDX_W'(1), theta: phase_value(d, 1, 1)};
      fork
        rd(A_PHASE0 + 12'h4, seen);
        begin
          @(negedge clk);
          phase_wr[d] = '0;
        end
      join
      check_eq(seen, 32'(phase_value(d, 1, 0)), "PILOT_PHASE1 read in the clock of its write");
      expect_rd(A_PHASE0 + 12'h4, 32'(phase_value(d, 1, 1)), "PILOT_PHASE1 after its write");
      phase_write(d, 1, phase_value(d, 1, 0));
      expect_phases(d, 0, "written back");
    end

    // Soft reset keeps the estimates and the block reset clears them
    target = FULL;
    wr(A_CTRL, 32'h1);
    idle_clocks(4 * SOFT_RESET_CYCLES);
    expect_rd(A_CTRL, 32'h0, "soft reset over");
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      expect_phases(d, 0, "after soft reset");
    end
    do_reset();
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      expect_phases(d, -1, "after block reset");
    end
    target = FULL;
  endtask

  // CFG_MODE's pilot fields reach the context
  task automatic test_pilot_settings();
    target = FULL;
    do_reset();
    wr(A_CFG_MODE, 32'h007F_2C14);
    expect_rd(A_CFG_MODE, 32'h007F_2C14, "CFG_MODE with PILOT, PILOT_AMP and PILOT_GAIN 2");
    commit_expect(0, "commit with PILOT");
    check(last_ctx[FULL].pilot && last_ctx[FULL].pilot_amp && (last_ctx[FULL].pilot_gain == 2'd2),
          "ctx pilot fields");
    check((last_ctx[FULL].nstreams == 3'd4) && (last_ctx[FULL].kmode == KMODE_8) &&
          (last_ctx[FULL].clip == 7'h7F) && !last_ctx[FULL].apriori,
          "PILOT leaves the other fields");
    wr(A_CFG_MODE, 32'h007F_1614);
    commit_expect(0, "commit with PILOT, APRIORI and PILOT_GAIN 1");
    check(last_ctx[FULL].pilot && !last_ctx[FULL].pilot_amp && (last_ctx[FULL].pilot_gain == 2'd1)
          && last_ctx[FULL].apriori, "ctx pilot fields beside APRIORI");
    target = SMALL;
    wr(A_CFG_MODE, 32'hFFFF_FFFF);
    expect_rd(A_CFG_MODE, MODE_MASK, "small build CFG_MODE ones");
    target = FULL;
    do_reset();
  endtask

  // Per-tone K settings: CFG_KSEL fields, the AUTO commit check at the field
  // boundaries and fixed-K commits that ignore CFG_KSEL
  function automatic logic [31:0] ksel_word(input int t16, input int t4, input int share16);
    return 32'(t16) | (32'(t4) << 8) | (32'(share16) << 16);
  endfunction

  task automatic drain_queue(input int d);
    pop[d] = 1'b1;
    idle_clocks(3);
    pop[d] = 1'b0;
  endtask

  task automatic test_ksel();
    int values[4] = '{0, 64, 65, 127};
    int field_value[3];
    logic [31:0] word;

    do_reset();
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      expect_rd(A_CFG_KSEL, KSEL_RESET, "CFG_KSEL reset");
      wr(A_CFG_KSEL, 32'hFFFF_FFFF);
      expect_rd(A_CFG_KSEL, KSEL_MASK, "CFG_KSEL ones");
      wr(A_CFG_KSEL, 32'h8080_8080);
      expect_rd(A_CFG_KSEL, 32'h0, "CFG_KSEL bits 7, 15 and 23 to 31 read zero");
      wr(A_CFG_KSEL, 32'h0012_3456);
      expect_rd(A_CFG_KSEL, 32'h0012_3456, "CFG_KSEL reads back as written");
      wr(A_CFG_QAM, (d == FULL) ? 32'h0000_3210 : 32'h0000_0011);
    end

    // Each field at 0, 64, 65 and 127 beside legal values of the others
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      wr(A_CFG_MODE, (d == FULL) ? 32'h0055_0134 : 32'h0021_0032);
      for (int field = 0; field < 3; field++) begin
        for (int v = 0; v < 4; v++) begin
          int code;
          for (int f = 0; f < 3; f++) field_value[f] = $urandom_range(0, 64);
          field_value[field] = values[v];
          word = ksel_word(field_value[0], field_value[1], field_value[2]);
          wr(A_CFG_KSEL, word);
          code = (values[v] > 64) ? 1 : 0;
          commit_expect(code, $sformatf("dut %0d: AUTO with CFG_KSEL 0x%08h", d, word));
          if (code == 0) begin
            check(last_ctx[d].kmode == KMODE_AUTO, "AUTO context: K code 3");
            check(int'(last_ctx[d].t16) == field_value[0] && int'(last_ctx[d].t4) == field_value[1]
                  && int'(last_ctx[d].share16) == field_value[2], $sformatf(
                  "dut %0d: context T16 %0d, T4 %0d, SHARE16 %0d from CFG_KSEL 0x%08h",
                  d, last_ctx[d].t16, last_ctx[d].t4, last_ctx[d].share16, word));
            check(last_ctx[d].clip == ((d == FULL) ? 7'h55 : 7'h21), "AUTO context: clip");
          end
          drain_queue(d);
        end
      end

      // Every field above 64 at once, and the reset settings
      wr(A_CFG_KSEL, 32'h0041_4141);
      commit_expect(1, "AUTO with every CFG_KSEL field at 65");
      wr(A_CFG_KSEL, KSEL_RESET);
      commit_expect(0, "AUTO with the reset CFG_KSEL");
      check(last_ctx[d].t16 == 7'd64 && last_ctx[d].t4 == 7'd18 && last_ctx[d].share16 == 7'd16,
            "AUTO context with the reset settings");
      drain_queue(d);

      // A fixed K ignores CFG_KSEL, whatever it holds
      for (int k = 0; k < ((d == FULL) ? 3 : 1); k++) begin
        wr(A_CFG_MODE, ((d == FULL) ? 32'h0055_0104 : 32'h0021_0002) | (32'(k) << 4));
        wr(A_CFG_KSEL, (k == 1) ? 32'h0041_4141 : 32'h007F_7F7F);
        commit_expect(0, $sformatf("dut %0d: K code %0d with CFG_KSEL above 64", d, k));
        check(last_ctx[d].kmode == kmode_e'(k), "fixed-K context keeps its K code");
        drain_queue(d);
      end

      // The small build refuses K=8 and K=16 with any CFG_KSEL
      if (d == SMALL) begin
        wr(A_CFG_KSEL, KSEL_RESET);
        wr(A_CFG_MODE, 32'h0021_0012);
        commit_expect(1, "small build: K=8 with the reset CFG_KSEL");
      end
    end

    // An illegal CFG_KSEL ranks ahead of a full queue, behind a soft reset
    target = FULL;
    wr(A_CFG_MODE, 32'h0055_0134);
    wr(A_CFG_KSEL, KSEL_RESET);
    commit_expect(0, "queue of one");
    commit_expect(0, "queue of two");
    wr(A_CFG_KSEL, 32'h0010_4140);
    commit_expect(1, "AUTO with T4 65 into a full queue");
    wr(A_CFG_KSEL, 32'h0010_4040);
    commit_expect(2, "AUTO with T4 64 into a full queue");
    drain_queue(FULL);
    wr(A_CFG_KSEL, 32'h0010_4140);
    wr(A_CTRL, 32'h1);
    commit_expect(3, "AUTO with T4 65 during a soft reset");
    idle_clocks(2 * SOFT_RESET_CYCLES);

    // The commit takes CFG_KSEL as it stands at the commit
    wr(A_CFG_KSEL, ksel_word(3, 50, 20));
    commit_expect(0, "AUTO before a CFG_KSEL rewrite");
    wr(A_CFG_KSEL, ksel_word(9, 10, 11));
    check(last_ctx[FULL].t16 == 7'd3 && last_ctx[FULL].t4 == 7'd50 && last_ctx[FULL].share16 == 7'd20,
          "committed settings kept by the queue");
    commit_expect(0, "AUTO after the rewrite");
    check(last_ctx[FULL].t16 == 7'd9 && last_ctx[FULL].t4 == 7'd10 && last_ctx[FULL].share16 == 7'd11,
          "rewritten settings in the next context");
    drain_queue(FULL);

    // Soft reset keeps CFG_KSEL and the block reset restores it
    wr(A_CTRL, 32'h1);
    idle_clocks(2 * SOFT_RESET_CYCLES);
    expect_rd(A_CFG_KSEL, ksel_word(9, 10, 11), "CFG_KSEL kept by soft reset");
    do_reset();
    expect_rd(A_CFG_KSEL, KSEL_RESET, "CFG_KSEL back to reset");
    target = SMALL;
    expect_rd(A_CFG_KSEL, KSEL_RESET, "small build: CFG_KSEL back to reset");
    target = FULL;
  endtask

  // CNT_K4 and CNT_K16 in both builds: counting, read against an event in
  // either clock, saturation, writes ignored and no interrupt
  task automatic test_k_counters();
    int counters[2] = '{CNT_K4, CNT_K16};
    do_reset();
    for (int d = 0; d < DUTS; d++) begin
      target = d;
      // Both builds see every event, so the second starts from the first one's counts
      for (int i = 0; i < 2; i++) begin
        if (d == FULL) expect_rd(cnt_addr(counters[i]), 32'h0, "K counter reset");
        else rd(cnt_addr(counters[i]), data);
      end
      for (int i = 0; i < 2; i++) begin
        int c;
        c = counters[i];
        repeat (7) pulse(one_event(c));
        pulse(one_event(counters[1-i]));
        begin
          events_t both;
          both = one_event(c);
          both.vector_out = 1'b1;
          pulse(both);
        end
        wr(cnt_addr(c), 32'hFFFF_FFFF);
        expect_rd(cnt_addr(c), 32'd8, $sformatf("counter %0d counts its own events only", c));
        expect_rd(cnt_addr(c), 32'd0, $sformatf("counter %0d cleared by read", c));
        repeat (4) pulse(one_event(c));
        ev_setup = one_event(c);
        expect_rd(cnt_addr(c), 32'd4, $sformatf("counter %0d read with an event in the setup clock", c));
        expect_rd(cnt_addr(c), 32'd1, $sformatf("counter %0d keeps the setup clock's event", c));
        repeat (2) pulse(one_event(c));
        ev_access = one_event(c);
        expect_rd(cnt_addr(c), 32'd2, $sformatf("counter %0d read with an event in the access clock", c));
        expect_rd(cnt_addr(c), 32'd1, $sformatf("counter %0d keeps the access clock's event", c));
        ev_setup  = one_event(c);
        ev_access = one_event(c);
        expect_rd(cnt_addr(c), 32'd0, $sformatf("counter %0d read with events in both clocks", c));
        expect_rd(cnt_addr(c), 32'd2, $sformatf("counter %0d keeps both events", c));
        expect_rd(cnt_addr(counters[1-i]), 32'd1, "the other K counter took its one event");
      end
      expect_rd(A_INT_STATUS, 32'h0, "K counts raise no interrupt");
    end

    // Saturation of either counter
    target = FULL;
    for (int i = 0; i < 2; i++) begin
      rd(cnt_addr(counters[i]), data);
      if (i == 0) force u_full.cnt_r[CNT_K4] = 32'hFFFF_FFFD;
      else force u_full.cnt_r[CNT_K16] = 32'hFFFF_FFFD;
      @(negedge clk);
      if (i == 0) release u_full.cnt_r[CNT_K4];
      else release u_full.cnt_r[CNT_K16];
      repeat (2) pulse(one_event(counters[i]));
      expect_rd(cnt_addr(counters[i]), 32'hFFFF_FFFF, "K counter reaches its largest value");
      repeat (3) pulse(one_event(counters[i]));
      ev_setup = one_event(counters[i]);
      expect_rd(cnt_addr(counters[i]), 32'd3, "K counter counts again after its read");
      expect_rd(cnt_addr(counters[i]), 32'd1, "setup clock's event after the saturated read");
      if (i == 0) force u_full.cnt_r[CNT_K4] = 32'hFFFF_FFFF;
      else force u_full.cnt_r[CNT_K16] = 32'hFFFF_FFFF;
      @(negedge clk);
      if (i == 0) release u_full.cnt_r[CNT_K4];
      else release u_full.cnt_r[CNT_K16];
      repeat (5) pulse(one_event(counters[i]));
      expect_rd(cnt_addr(counters[i]), 32'hFFFF_FFFF, "K counter stops at its largest value");
      expect_rd(cnt_addr(counters[i]), 32'h0, "saturated K counter clears on read");
    end
  endtask

  initial begin
    psel = '0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    events = '0;
    pop = '0;
    ev_setup = '0;
    ev_access = '0;
    job_events = '0;
    job_setup = '0;
    job_access = '0;
    pop_access = '0;
    bank_state = {BANK_FREE, BANK_FREE};
    idle = 1'b1;
    target = FULL;
    for (int d = 0; d < DUTS; d++) begin
      pushes[d] = 0;
      soft_high[d] = 0;
    end

    @(negedge clk);
    check(pready === '0, "PREADY low in reset");
    do_reset();

    if (BUILD_J) begin
      test_build_j();
    end else begin
      test_build_s();
      test_s_without_j();
      test_pilot_settings();
      test_ksel();
    end
    test_k_counters();
    test_pilot_phase();
    test_two_errors();
    test_counter_stress();

    idle_clocks(4);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

`undef TB_REGS_NAME
