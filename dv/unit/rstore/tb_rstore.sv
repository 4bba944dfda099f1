// Store testbench: bank states, contents and read timing against a reference model
module tb_rstore #(
    parameter int N_ANT = 4
);
  import ank_pkg::*;

  localparam int BANKS = 2;
  localparam int WATCHDOG_CYCLES = 100000;

  // Rows, slices and meta entries that the build's words carry
  localparam int ANT_W = ant_w(N_ANT);

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_SCRIPT
  } mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  mode_e mode = MODE_IDLE;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic claim;
  logic claim_bank;
  ctx_der_t claim_ctx;
  logic done;
  logic done_bank;
  logic take;
  logic take_bank;
  logic release_valid;
  logic release_bank;
  store_wr_t [ANT_MAX-1:0] qh_wr;
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] qh_wdata;
  store_wr_t [ANT_MAX-1:0] r_wr;
  r_slice_t [ANT_MAX-1:0] r_wdata;
  store_wr_t meta_wr;
  meta_t meta_wdata;
  store_rd_t qh_rd;
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] qh_rdata;
  meta_t meta_rdata;
  store_rd_t [ANT_MAX-1:0] r_rd;
  r_slice_t [ANT_MAX-1:0] r_rdata;
  bank_state_e [1:0] bank_state;
  ctx_der_t [1:0] bank_ctx;
  store_wr_t code_wr;
  logic [KCODE_W-1:0] code_wdata;
  logic [KSEL_W-1:0] done_cut;
  store_rd_t code_rd;
  logic [KCODE_W-1:0] code_rdata;

  ank_rstore #(
      .N_ANT(N_ANT)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_claim       (claim),
      .i_claim_bank  (claim_bank),
      .i_claim_ctx   (claim_ctx),
      .i_done        (done),
      .i_done_bank   (done_bank),
      .i_take        (take),
      .i_take_bank   (take_bank),
      .i_release     (release_valid),
      .i_release_bank(release_bank),
      .i_qh_wr       (qh_wr),
      .i_qh_wdata    (qh_wdata),
      .i_r_wr        (r_wr),
      .i_r_wdata     (r_wdata),
      .i_meta_wr     (meta_wr),
      .i_meta_wdata  (meta_wdata),
      .i_qh_rd       (qh_rd),
      .o_qh_rdata    (qh_rdata),
      .o_meta_rdata  (meta_rdata),
      .i_r_rd        (r_rd),
      .o_r_rdata     (r_rdata),
      .i_code_wr     (code_wr),
      .i_code_wdata  (code_wdata),
      .i_done_cut    (done_cut),
      .i_code_rd     (code_rd),
      .o_code_rdata  (code_rdata),
      .o_bank_state  (bank_state),
      .o_bank_ctx    (bank_ctx)
  );

  // Checks
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Reference model: the store-ownership table and the contents
  bank_state_e model_state[BANKS];
  ctx_der_t model_ctx[BANKS];
  cplx16_t [ANT_MAX-1:0] shadow_qh[BANKS][TONES_MAX][ANT_MAX];
  r_slice_t shadow_r[BANKS][TONES_MAX][ANT_MAX];
  meta_t shadow_meta[BANKS][TONES_MAX];

  // Codes arrive in tone order from tone 0 of each packet, so a bank holds
  // the codes of its tones below code_count
  logic [KCODE_W-1:0] shadow_code[BANKS][TONES_MAX];
  int code_count[BANKS];
  logic last_take;

  // Slice p + 1 keeps R_mm and p off-diagonal entries; the rest reads as zero
  function automatic r_slice_t slice_kept(input r_slice_t value, input int p);
    r_slice_t kept;
    kept     = '0;
    kept.rmm = value.rmm;
    for (int k = 0; k < p; k++) begin
      kept.off[k] = value.off[k];
    end
    return kept;
  endfunction

  // The meta word keeps ANT_W perm entries of meta_perm_bits(N_ANT) bits
  function automatic meta_t meta_kept(input meta_t value);
    meta_t kept;
    kept          = '0;
    kept.e_t      = value.e_t;
    kept.rank_def = value.rank_def;
    for (int m = 0; m < ANT_W; m++) begin
      kept.perm[m] = value.perm[m] & ANT_IDX_W'((1 << meta_perm_bits(N_ANT)) - 1);
    end
    return kept;
  endfunction

  // A bank keeps the stream count and constellations of up to ANT_W streams
  function automatic ctx_der_t ctx_kept(input ctx_der_t value);
    ctx_der_t kept;
    kept = value;
    if (ANT_W < 8) begin
      kept.cfg.nstreams[STREAMS_W-1] = 1'b0;
    end
    for (int j = ANT_W; j < ANT_MAX; j++) begin
      kept.cfg.qam[j] = QAM4;
    end
    return kept;
  endfunction

  // Coverage of the corners
  int write_beside_read = 0;
  int take_with_read = 0;
  int both_active = 0;
  int every_slice_reads = 0;
  int releases = 0;
  int reads_checked = 0;
  int codes_checked = 0;
  int code_reads_ready = 0;
  int part_words = 0;

  logic pending_code;
  logic [KCODE_W-1:0] expected_code;
  logic pending_qh;
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] expected_qh;
  meta_t expected_meta;
  logic [ANT_MAX-1:0] pending_r;
  r_slice_t [ANT_MAX-1:0] expected_r;

  always @(posedge clk) begin
    int slice_reads;
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        model_state[b] = BANK_FREE;
        model_ctx[b]   = '0;
      end
      pending_qh   = 1'b0;
      pending_r    = '0;
      pending_code = 1'b0;
      last_take    = 1'b0;
    end else begin
      if (pending_code) begin
        check(code_rdata == expected_code, $sformatf(
              "code read data %0d, expected %0d", code_rdata, expected_code));
        codes_checked++;
      end
      pending_code = code_rd.re;
      if (code_rd.re) begin
        check(int'(code_rd.tone) < code_count[code_rd.bank], "bench reads a code never written");
        expected_code = shadow_code[code_rd.bank][code_rd.tone];
        if (model_state[code_rd.bank] == BANK_READY) code_reads_ready++;
      end
      if (code_wr.we) begin
        check(int'(code_wr.tone) == code_count[code_wr.bank], "bench writes codes out of order");
        shadow_code[code_wr.bank][code_wr.tone] = code_wdata;
        code_count[code_wr.bank] = int'(code_wr.tone) + 1;
      end

      // Read data of the previous clock's requests
      if (pending_qh) begin
        check(qh_rdata == expected_qh, "Q^H read data");
        check(meta_rdata == expected_meta, "meta read data");
        reads_checked++;
      end
      for (int p = 0; p < ANT_W; p++) begin
        if (pending_r[p]) begin
          check(r_rdata[p] == expected_r[p], $sformatf(
                "R slice %0d read data %h, expected %h", p + 1, r_rdata[p], expected_r[p]));
          reads_checked++;
        end
      end

      // State and context as the table gives them
      for (int b = 0; b < BANKS; b++) begin
        check(bank_state[b] == model_state[b], $sformatf(
              "bank %0d state %0d, expected %0d", b, bank_state[b], model_state[b]));
        check(bank_ctx[b] == model_ctx[b], $sformatf("bank %0d context", b));
      end

      // New reads
      pending_qh = qh_rd.re;
      if (qh_rd.re) begin
        expected_qh = '0;
        for (int i = 0; i < N_ANT; i++) begin
          for (int r = 0; r < N_ANT; r++) begin
            expected_qh[i][r] = shadow_qh[qh_rd.bank][qh_rd.tone][i][r];
          end
        end
        expected_meta = meta_kept(shadow_meta[qh_rd.bank][qh_rd.tone]);
      end
      slice_reads = 0;
      for (int p = 0; p < ANT_W; p++) begin
        pending_r[p] = r_rd[p].re;
        if (r_rd[p].re) begin
          expected_r[p] = (p < N_ANT) ? shadow_r[r_rd[p].bank][r_rd[p].tone][p] : '0;
          slice_reads++;
        end
      end
      if (slice_reads == ANT_W) begin
        every_slice_reads++;
      end

      // Writes
      for (int i = 0; i < ANT_W; i++) begin
        if (qh_wr[i].we) begin
          shadow_qh[qh_wr[i].bank][qh_wr[i].tone][i] = qh_wdata[i];
          if (qh_rd.re && (qh_rd.bank != qh_wr[i].bank)) begin
            write_beside_read++;
          end
        end
        if (r_wr[i].we) begin
          shadow_r[r_wr[i].bank][r_wr[i].tone][i] = slice_kept(r_wdata[i], i);
        end
      end
      if (meta_wr.we) begin
        shadow_meta[meta_wr.bank][meta_wr.tone] = meta_wdata;
      end

      // Events
      if (take && qh_rd.re && (qh_rd.bank == take_bank)) begin
        take_with_read++;
      end
      if ((model_state[0] == BANK_ACTIVE) && (model_state[1] == BANK_ACTIVE)) begin
        both_active++;
      end
      if (claim && (model_state[claim_bank] == BANK_FREE)) begin
        model_state[claim_bank] = BANK_FILLING;
        model_ctx[claim_bank]   = ctx_kept(claim_ctx);
        code_count[claim_bank]  = 0;
      end
      if (done && (model_state[done_bank] == BANK_FILLING)) begin
        model_state[done_bank]   = BANK_READY;
        model_ctx[done_bank].cut = done_cut;
        if (code_count[done_bank] % 4 != 0) part_words++;
      end
      if (take && (model_state[take_bank] == BANK_READY)) begin
        model_state[take_bank] = BANK_ACTIVE;
        last_take = take_bank;
      end
      if (release_valid && (model_state[release_bank] == BANK_ACTIVE)) begin
        model_state[release_bank] = BANK_FREE;
        releases++;
      end
    end
  end

  // RAM wrappers beside the store: the output FIFO's size on macros, and small flop arrays
  localparam int FIFO_DEPTH = 256;
  localparam int FIFO_WIDTH = 330;
  localparam int SMALL_DEPTH = 24;
  localparam int SMALL_WIDTH = 40;

  logic fifo_we;
  logic [7:0] fifo_waddr;
  logic [FIFO_WIDTH-1:0] fifo_wdata;
  logic fifo_re;
  logic [7:0] fifo_raddr;
  logic [FIFO_WIDTH-1:0] fifo_rdata;
  logic small_we;
  logic [4:0] small_waddr;
  logic [SMALL_WIDTH-1:0] small_wdata;
  logic small_re;
  logic [4:0] small_raddr;
  logic [SMALL_WIDTH-1:0] small_rdata;
  logic sp_en;
  logic sp_we;
  logic [4:0] sp_addr;
  logic [SMALL_WIDTH-1:0] sp_wdata;
  logic [SMALL_WIDTH-1:0] sp_rdata;

  ank_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_WIDTH)
  ) u_fifo_ram (
      .i_clk  (clk),
      .i_we   (fifo_we),
      .i_waddr(fifo_waddr),
      .i_wdata(fifo_wdata),
      .i_re   (fifo_re),
      .i_raddr(fifo_raddr),
      .o_rdata(fifo_rdata)
  );

  ank_ram_1r1w #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(SMALL_WIDTH)
  ) u_small_ram (
      .i_clk  (clk),
      .i_we   (small_we),
      .i_waddr(small_waddr),
      .i_wdata(small_wdata),
      .i_re   (small_re),
      .i_raddr(small_raddr),
      .o_rdata(small_rdata)
  );

  ank_ram_sp #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(SMALL_WIDTH)
  ) u_sp_ram (
      .i_clk  (clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (sp_addr),
      .i_wdata(sp_wdata),
      .o_rdata(sp_rdata)
  );

  logic [FIFO_WIDTH-1:0] fifo_shadow[FIFO_DEPTH];
  logic [FIFO_DEPTH-1:0] fifo_written = '0;
  logic [SMALL_WIDTH-1:0] small_shadow[SMALL_DEPTH];
  logic [SMALL_DEPTH-1:0] small_written = '0;
  logic [SMALL_WIDTH-1:0] sp_shadow[SMALL_DEPTH];
  logic [SMALL_DEPTH-1:0] sp_written = '0;
  logic fifo_pending = 1'b0;
  logic small_pending = 1'b0;
  logic sp_pending = 1'b0;
  logic [FIFO_WIDTH-1:0] fifo_expected;
  logic [SMALL_WIDTH-1:0] small_expected;
  logic [SMALL_WIDTH-1:0] sp_expected;
  int wrapper_reads = 0;

  function automatic logic [FIFO_WIDTH-1:0] random_wide();
    logic [FIFO_WIDTH-1:0] value;
    for (int w = 0; w < FIFO_WIDTH; w += 32) begin
      value = (value << 32) | FIFO_WIDTH'($urandom);
    end
    return value;
  endfunction

  // Read data one clock after the request, reads of written words only
  always @(posedge clk) begin
    if (fifo_pending) begin
      check(fifo_rdata == fifo_expected, "1R1W macro RAM read data");
      wrapper_reads++;
    end
    if (small_pending) begin
      check(small_rdata == small_expected, "1R1W flop RAM read data");
      wrapper_reads++;
    end
    if (sp_pending) begin
      check(sp_rdata == sp_expected, "one-port flop RAM read data");
      wrapper_reads++;
    end
    fifo_pending = fifo_re && fifo_written[fifo_raddr];
    fifo_expected = fifo_shadow[fifo_raddr];
    small_pending = small_re && small_written[small_raddr];
    small_expected = small_shadow[small_raddr];
    sp_pending = sp_en && !sp_we && sp_written[sp_addr];
    sp_expected = sp_shadow[sp_addr];
    if (fifo_we) begin
      fifo_shadow[fifo_waddr]  = fifo_wdata;
      fifo_written[fifo_waddr] = 1'b1;
    end
    if (small_we) begin
      small_shadow[small_waddr]  = small_wdata;
      small_written[small_waddr] = 1'b1;
    end
    if (sp_en && sp_we) begin
      sp_shadow[sp_addr]  = sp_wdata;
      sp_written[sp_addr] = 1'b1;
    end
  end

  always @(negedge clk) begin
    fifo_we    = 1'($urandom);
    fifo_waddr = 8'($urandom);
    fifo_wdata = random_wide();
    fifo_re    = 1'($urandom);
    fifo_raddr = 8'($urandom);
    if (fifo_we && fifo_re && (fifo_raddr == fifo_waddr)) begin
      fifo_raddr = fifo_raddr + 8'd1;
    end
    small_we    = 1'($urandom);
    small_waddr = 5'($urandom_range(SMALL_DEPTH - 1));
    small_wdata = SMALL_WIDTH'({$urandom, $urandom});
    small_re    = 1'($urandom);
    small_raddr = 5'($urandom_range(SMALL_DEPTH - 1));
    if (small_we && small_re && (small_raddr == small_waddr)) begin
      small_re = 1'b0;
    end
    sp_en    = 1'($urandom);
    sp_we    = 1'($urandom);
    sp_addr  = 5'($urandom_range(SMALL_DEPTH - 1));
    sp_wdata = SMALL_WIDTH'({$urandom, $urandom});
  end

  // Drivers
  task automatic idle_inputs();
    claim         = 1'b0;
    done          = 1'b0;
    take          = 1'b0;
    release_valid = 1'b0;
    qh_wr         = '0;
    r_wr          = '0;
    meta_wr       = '0;
    qh_rd         = '0;
    r_rd          = '0;
    code_wr       = '0;
    code_rd       = '0;
  endtask

  // Next code of a FILLING bank, in tone order
  int code_next[BANKS];

  task automatic write_code(input logic bank);
    if (code_next[bank] < TONES_MAX) begin
      code_wr    = '{we: 1'b1, bank: bank, tone: TONE_W'(code_next[bank])};
      code_wdata = KCODE_W'($urandom);
      code_next[bank]++;
    end
  endtask

  // A read of a tone whose code the bank holds
  task automatic read_code(input logic bank);
    if (code_next[bank] > 0) begin
      code_rd = '{re: 1'b1, bank: bank, tone: TONE_W'($urandom_range(code_next[bank] - 1))};
    end
  endtask

  function automatic cplx16_t [ANT_MAX-1:0] random_row();
    cplx16_t [ANT_MAX-1:0] row;
    for (int r = 0; r < ANT_W; r++) begin
      row[r] = $urandom;
    end
    return row;
  endfunction

  // Slices of up to four antennas fit in 128 bits
  function automatic r_slice_t random_slice();
    if (N_ANT > 4) begin
      return r_slice_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
    return r_slice_t'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  task automatic write_all(input logic bank, input int tone);
    for (int i = 0; i < ANT_W; i++) begin
      qh_wr[i]    = '{we: 1'b1, bank: bank, tone: TONE_W'(tone)};
      qh_wdata[i] = random_row();
      r_wr[i]     = '{we: 1'b1, bank: bank, tone: TONE_W'(tone)};
      r_wdata[i]  = random_slice();
    end
    meta_wr    = '{we: 1'b1, bank: bank, tone: TONE_W'(tone)};
    meta_wdata = meta_t'($urandom);
  endtask

  // One legal random clock of the QRD, the rotator, the layers and the output
  always @(negedge clk) begin
    logic bank;
    if (mode == MODE_RANDOM) begin
      idle_inputs();
      for (int k = 0; k < BANKS; k++) begin
        bank = 1'(k) ^ 1'(cycle);
        case (bank_state[bank])
          BANK_FREE: begin
            if (!claim && ($urandom_range(99) < 10)) begin
              claim           = 1'b1;
              claim_bank      = bank;
              claim_ctx       = ctx_der_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
              code_next[bank] = 0;
            end
          end
          BANK_FILLING: begin
            for (int i = 0; i < ANT_W; i++) begin
              if (!qh_wr[i].we && ($urandom_range(99) < 40)) begin
                qh_wr[i]    = '{we: 1'b1, bank: bank, tone: TONE_W'($urandom)};
                qh_wdata[i] = random_row();
              end
              if (!r_wr[i].we && ($urandom_range(99) < 40)) begin
                r_wr[i]    = '{we: 1'b1, bank: bank, tone: TONE_W'($urandom)};
                r_wdata[i] = random_slice();
              end
            end
            if (!meta_wr.we && ($urandom_range(99) < 40)) begin
              meta_wr    = '{we: 1'b1, bank: bank, tone: TONE_W'($urandom)};
              meta_wdata = meta_t'($urandom);
            end
            if (!done && ($urandom_range(99) < 4)) begin
              done      = 1'b1;
              done_bank = bank;
              done_cut  = KSEL_W'($urandom_range(KSEL_MAX));
            end else if (!code_wr.we && ($urandom_range(99) < 50)) begin
              write_code(bank);
            end
          end
          BANK_READY: begin
            if (!code_rd.re && ($urandom_range(99) < 50)) begin
              read_code(bank);
            end
            if (!take && ($urandom_range(99) < 10)) begin
              take      = 1'b1;
              take_bank = bank;
              if (!qh_rd.re && $urandom_range(1)) begin
                qh_rd = '{re: 1'b1, bank: bank, tone: TONE_W'($urandom)};
              end
            end
          end
          default: begin
            if (!code_rd.re && (bank == last_take) && ($urandom_range(99) < 50)) begin
              read_code(bank);
            end
            if (!qh_rd.re && ($urandom_range(99) < 60)) begin
              qh_rd = '{re: 1'b1, bank: bank, tone: TONE_W'($urandom)};
            end
            for (int p = 0; p < ANT_W; p++) begin
              if (!r_rd[p].re && ($urandom_range(99) < 60)) begin
                r_rd[p] = '{re: 1'b1, bank: bank, tone: TONE_W'($urandom)};
              end
            end
            if (!release_valid && ($urandom_range(99) < 3)) begin
              release_valid = 1'b1;
              release_bank  = bank;
            end
          end
        endcase
      end
    end
  end

  // Scripted clocks
  task automatic step();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic wait_clock();
    @(posedge clk);
    #1;
  endtask

  task automatic fill_bank(input logic bank, input int tones);
    step();
    claim           = 1'b1;
    claim_bank      = bank;
    claim_ctx       = ctx_der_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    code_next[bank] = 0;
    for (int t = 0; t < tones; t++) begin
      step();
      write_all(bank, t);
      write_code(bank);
    end
    step();
    done      = 1'b1;
    done_bank = bank;
    done_cut  = KSEL_W'($urandom_range(KSEL_MAX));
  endtask

  // Read every tone in a shuffled order, Q^H with the take in the first clock
  task automatic read_bank(input logic bank, input int tones);
    int order[];
    order = new[tones];
    foreach (order[t]) order[t] = t;
    order.shuffle();
    foreach (order[t]) begin
      step();
      if (t == 0) begin
        take      = 1'b1;
        take_bank = bank;
      end
      qh_rd   = '{re: 1'b1, bank: bank, tone: TONE_W'(order[t])};
      code_rd = '{re: 1'b1, bank: bank, tone: TONE_W'(order[(t+1)%tones])};
      if (t > 0) begin
        for (int p = 0; p < ANT_W; p++) begin
          r_rd[p] = '{re: 1'b1, bank: bank, tone: TONE_W'(order[(t+p)%tones])};
        end
      end
    end
  endtask

  task automatic release_now(input logic bank);
    step();
    release_valid = 1'b1;
    release_bank  = bank;
  endtask

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int illegal;
    void'($urandom(1));
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    step();
    rst_n = 1'b1;

    // Every tone of both banks, across every macro tile
    mode  = MODE_SCRIPT;
    fill_bank(1'b0, TONES_MAX);
    fill_bank(1'b1, TONES_MAX);
    read_bank(1'b0, TONES_MAX);
    read_bank(1'b1, TONES_MAX);
    release_now(1'b0);
    release_now(1'b1);
    step();
    wait_clock();

    // The bank stays ACTIVE until released while the other bank cycles (DR2),
    // and the next packet on it waits for READY (DR8)
    fill_bank(1'b0, 16);
    read_bank(1'b0, 16);
    fill_bank(1'b1, 2);
    read_bank(1'b1, 2);
    release_now(1'b1);
    fill_bank(1'b1, 3);
    repeat (20) step();
    check(bank_state[0] == BANK_ACTIVE, "bank 0 held until its release");
    check(bank_state[1] == BANK_READY, "bank 1 refilled beside the held bank");
    read_bank(1'b1, 3);
    repeat (10) step();
    check(bank_state[0] == BANK_ACTIVE && bank_state[1] == BANK_ACTIVE, "both banks in use");
    release_now(1'b0);
    fill_bank(1'b0, 4);
    step();
    wait_clock();
    check(bank_state[0] == BANK_READY, "bank 0 READY again only after its release");
    read_bank(1'b0, 4);
    release_now(1'b1);
    release_now(1'b0);
    step();

    // Random legal traffic on both banks
    mode = MODE_RANDOM;
    repeat (6000) @(posedge clk);

    // Reset in mid-traffic, then a claim in the first clock after it
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    mode  = MODE_SCRIPT;
    idle_inputs();
    claim        = 1'b1;
    claim_bank   = 1'b1;
    claim_ctx    = ctx_der_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    code_next[1] = 0;
    wait_clock();
    check(bank_state[1] == BANK_FILLING, "claim in the first clock after reset");
    for (int t = 0; t < 8; t++) begin
      step();
      write_all(1'b1, t);
      write_code(1'b1);
    end
    step();
    done      = 1'b1;
    done_bank = 1'b1;
    done_cut  = KSEL_W'(KSEL_MAX);
    read_bank(1'b1, 8);
    release_now(1'b1);
    mode = MODE_RANDOM;
    repeat (4000) @(posedge clk);
    mode = MODE_SCRIPT;
    step();

    // Optional illegal access, which must trip the store's own assertions
    if ($value$plusargs("illegal=%d", illegal)) begin
      $display("driving illegal access %0d, the run is expected to fail", illegal);
      rst_n = 1'b0;
      step();
      rst_n = 1'b1;
      fill_bank(1'b0, 2);
      step();
      case (illegal)
        1: begin
          claim      = 1'b1;
          claim_bank = 1'b0;
        end
        2: begin
          take      = 1'b1;
          take_bank = 1'b1;
        end
        3: qh_rd = '{re: 1'b1, bank: 1'b0, tone: '0};
        4: begin
          read_bank(1'b0, 2);
          step();
          write_all(1'b0, 1);
        end
        5: begin
          claim      = 1'b1;
          claim_bank = 1'b1;
          step();
          write_all(1'b1, 0);
          qh_rd = '{re: 1'b1, bank: 1'b1, tone: '0};
        end
        6: r_rd[2] = '{re: 1'b1, bank: 1'b1, tone: '0};
        default: begin
          release_valid = 1'b1;
          release_bank  = 1'b0;
        end
      endcase
      step();
      step();
    end

    check(write_beside_read > 0, "no write beside a read of the other bank");
    check(take_with_read > 0, "no Q^H read in a take clock");
    check(both_active > 0, "never both banks ACTIVE");
    check(every_slice_reads > 0, "never every slice read in one clock");
    check(releases > 10, $sformatf("only %0d releases", releases));
    check(codes_checked > 2 * TONES_MAX, $sformatf("only %0d code reads", codes_checked));
    check(code_reads_ready > 0, "no code read of a READY bank");
    check(part_words > 0, "no packet ending in a part word");
    check(wrapper_reads > 1000, $sformatf("only %0d wrapper reads", wrapper_reads));
    $display("reads checked %0d, releases %0d, writes beside reads %0d", reads_checked, releases,
             write_beside_read);
    $display("codes checked %0d, of READY banks %0d, part words %0d", codes_checked,
             code_reads_ready, part_words);
    $display("antennas %0d", N_ANT);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
