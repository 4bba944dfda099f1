// Unit testbench of the register file, full and small builds side by side
module tb_regs;
  import ank_pkg::*;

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
  localparam int unsigned COUNTERS = 9;

  localparam logic [31:0] MODE_RESET = 32'h007F_0014;
  localparam logic [31:0] QAM_RESET = 32'h0000_2222;
  localparam logic [31:0] SIZE_RESET = 32'h0007_03FF;

  // Writable bits of each RW register, from the field tables
  localparam logic [31:0] MODE_MASK = 32'h007F_0137;
  localparam logic [31:0] QAM_MASK = 32'h0000_3333;
  localparam logic [31:0] SIZE_MASK = 32'h0FFF_03FF;
  localparam logic [31:0] RANK_MASK = 32'h0000_FFFF;
  localparam logic [31:0] INT_MASK = 32'h0000_000F;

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

  ank_regs #(
      .N_ANT  (4),
      .QAM_MAX(3),
      .KMAX   (16),
      .BUILD_J(1'b0)
  ) u_full (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel[FULL]),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .o_prdata    (prdata[FULL]),
      .o_pready    (pready[FULL]),
      .o_pslverr   (pslverr[FULL]),
      .o_ctx_push  (ctx_push[FULL]),
      .o_ctx       (ctx[FULL]),
      .i_ctx_level (ctx_level[FULL]),
      .o_soft_rst  (soft_rst[FULL]),
      .i_bank_state(bank_state),
      .i_idle      (idle),
      .i_events    (events),
      .o_irq       (irq[FULL])
  );

  ank_regs #(
      .N_ANT  (2),
      .QAM_MAX(1),
      .KMAX   (4),
      .BUILD_J(1'b0)
  ) u_small (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel[SMALL]),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .o_prdata    (prdata[SMALL]),
      .o_pready    (pready[SMALL]),
      .o_pslverr   (pslverr[SMALL]),
      .o_ctx_push  (ctx_push[SMALL]),
      .o_ctx       (ctx[SMALL]),
      .i_ctx_level (ctx_level[SMALL]),
      .o_soft_rst  (soft_rst[SMALL]),
      .i_bank_state(bank_state),
      .i_idle      (idle),
      .i_events    (events),
      .o_irq       (irq[SMALL])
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
  logic    [DUTS-1:0] pop_access;
  int                 target;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err);
    psel = '0;
    psel[target] = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    events = ev_setup;
    @(negedge clk);
    penable = 1'b1;
    events = ev_access;
    pop = pop_access;
    check(pready[target] === 1'b1, $sformatf("PREADY in the access phase of 0x%03h", addr));
    rdata = prdata[target];
    err   = pslverr[target];
    @(negedge clk);
    psel = '0;
    penable = 1'b0;
    events = '0;
    pop = '0;
    ev_setup = '0;
    ev_access = '0;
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
    return 32'(ant) | (32'(qam) << 4) | (32'(kmax) << 8);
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
  logic [31:0] refused_before;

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
      expect_rd(A_COMMIT, 32'h0, "COMMIT reads zero");
      for (int c = 0; c < COUNTERS; c++) begin
        expect_rd(A_CNT0 + 12'(4 * c), 32'h0, $sformatf("counter %0d reset", c));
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
    for (int i = 0; i < 9; i++) begin
      logic [11:0] bad;
      bad = (i == 0) ? 12'h018 : (i == 1) ? 12'h01C : (i == 2) ? 12'h038 : (i == 3) ? 12'h03C :
            (i == 4) ? 12'h064 : (i == 5) ? 12'h100 : (i == 6) ? 12'hFFC : (i == 7) ? 12'h001 : 12'h042;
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
      rd(A_CNT0 + 12'(4 * c), data);
    end
    for (int c = 0; c < COUNTERS; c++) begin
      if (c != 7) begin
        repeat (c + 2) pulse(one_event(c));
        expect_rd(A_CNT0 + 12'(4 * c), 32'(c + 2), $sformatf("counter %0d value", c));
        expect_rd(A_CNT0 + 12'(4 * c), 32'h0, $sformatf("counter %0d cleared by read", c));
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
    check(ctx_level[FULL] == 2'd1, "queue holds one context");

    // Second commit fills the queue, the third is refused as full
    expect_rd(A_CNT0 + 12'h1C, 32'h0, "no refusal yet");
    commit_expect(0, "second commit");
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
      wr(A_CFG_MODE, mode);
      commit_expect(1, $sformatf("illegal CFG_MODE 0x%08h", mode));
    end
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
      wr(A_CFG_MODE, mode);
      commit_expect(1, $sformatf("small build: illegal CFG_MODE 0x%08h", mode));
    end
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

    // A commit in the first access clock after the reset ends is taken
    wr(A_CTRL, 32'h1);
    while (!dp_rst_n[FULL] || soft_rst[FULL]) begin
      rd(A_CTRL, data);
      check(data[0] == 1'b1 || dp_rst_n[FULL], "CTRL.SOFT_RESET reads 1 during the reset");
    end
    commit_expect(0, "commit right after soft reset");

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
    expect_rd(A_ID, 32'h414E_4B01, "first access after reset");
    expect_rd(A_CFG_MODE, MODE_RESET, "CFG_MODE back to reset");
    expect_rd(A_INT_ENABLE, 32'h0, "INT_ENABLE back to reset");
    expect_rd(A_STATUS, 32'h40, "STATUS back to reset");
    expect_rd(A_CNT0 + 12'h1C, 32'h0, "counter back to reset");

    idle_clocks(4);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
