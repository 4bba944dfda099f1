// Proof harness of the rotator's code look-ahead against the store's bank states
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs outside the properties are left open
module fv_look
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 2,
    parameter int unsigned QAM_MAX = 1,
    parameter int unsigned KMAX    = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bank events of the QRD and the output, and the claimed context
    input logic     i_claim,
    input logic     i_claim_bank,
    input ctx_der_t i_claim_ctx,
    input logic     i_done,
    input logic     i_done_bank,
    input logic     i_release,
    input logic     i_release_bank,

    input logic                                 i_y_valid,
    input y_vec_t                               i_y,
    input cplx16_t      [ANT_MAX-1:0][ANT_MAX-1:0] i_qh_rdata,
    input meta_t                                i_meta_rdata,
    input logic         [KCODE_W-1:0]           i_code_rdata,
    input logic                                 i_credit_return,
    input pilot_entry_t [        1:0]           i_pilot_table,
    input logic         [PILOT_CNT_W-1:0]       i_pilot_updates
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned TONES = 2;
  localparam int unsigned SYMBOLS = 2;

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Bank states and contexts as the store keeps them
  bank_state_e [BANKS-1:0] state_r;
  ctx_der_t    [BANKS-1:0] ctx_r;
  logic                    take;
  logic                    take_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {BANKS{BANK_FREE}};
      ctx_r   <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_claim && (i_claim_bank == 1'(b)) && (state_r[b] == BANK_FREE)) begin
          state_r[b] <= BANK_FILLING;
          ctx_r[b]   <= i_claim_ctx;
        end
        if (i_done && (i_done_bank == 1'(b)) && (state_r[b] == BANK_FILLING)) begin
          state_r[b] <= BANK_READY;
        end
        if (take && (take_bank == 1'(b)) && (state_r[b] == BANK_READY)) begin
          state_r[b] <= BANK_ACTIVE;
        end
        if (i_release && (i_release_bank == 1'(b)) && (state_r[b] == BANK_ACTIVE)) begin
          state_r[b] <= BANK_FREE;
        end
      end
    end
  end

  // Small packets of any K mode, AUTO included
  always_comb begin
    if (i_claim) begin
      assume (32'(i_claim_ctx.cfg.tones_m1) < TONES);
      assume (32'(i_claim_ctx.cfg.symbols_m1) < SYMBOLS);
    end
  end

  // y in packet order: the tones of each symbol, by the context of the bank
  // that the packet takes, the packets taking banks alternately
  logic                packet_bank_r;
  logic [TONE_W-1:0]   tone_r;
  logic [SYMBOL_W-1:0] symbol_r;
  logic                y_last;
  logic                y_ready;
  logic                admit;
  ctx_der_t            y_ctx;

  assign y_ctx  = ctx_r[packet_bank_r];
  assign y_last = (tone_r == y_ctx.cfg.tones_m1) && (symbol_r == y_ctx.cfg.symbols_m1);
  assign admit  = i_y_valid && y_ready;

  always_comb begin
    assume (i_y.tone == tone_r);
    assume (i_y.symbol == symbol_r);
    assume (i_y.last == y_last);
    assume (!i_y.apriori);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_bank_r <= 1'b0;
      tone_r        <= '0;
      symbol_r      <= '0;
    end else if (admit) begin
      if (tone_r != y_ctx.cfg.tones_m1) begin
        tone_r <= tone_r + 1'b1;
      end else begin
        tone_r <= '0;
        if (!y_last) begin
          symbol_r <= symbol_r + 1'b1;
        end else begin
          symbol_r      <= '0;
          packet_bank_r <= !packet_bank_r;
        end
      end
    end
  end

  // A bank is released only after its packet's last vector is admitted, and
  // credits return only for vectors admitted
  logic [BANKS-1:0] admitted_r;
  logic [      7:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admitted_r    <= '0;
      outstanding_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (take && (take_bank == 1'(b))) begin
          admitted_r[b] <= 1'b0;
        end
        if (admit && y_last && (packet_bank_r == 1'(b))) begin
          admitted_r[b] <= 1'b1;
        end
      end
      outstanding_r <= outstanding_r + 8'(admit) - 8'(i_credit_return);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (i_release) begin
        assume (admitted_r[i_release_bank]);
      end
      if (i_credit_return) begin
        assume (outstanding_r != '0);
      end
    end
  end

  store_rd_t  code_rd;
  store_rd_t  qh_rd;

  ank_rotate #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_rotate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_y_valid      (i_y_valid),
      .o_y_ready      (y_ready),
      .i_y            (i_y),
      .i_p_valid      (1'b0),
      .o_p_ready      (),
      .i_p            ('0),
      .i_bank_state   (state_r),
      .i_bank_ctx     (ctx_r),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_qh_rd        (qh_rd),
      .i_qh_rdata     (i_qh_rdata),
      .i_meta_rdata   (i_meta_rdata),
      .o_code_rd      (code_rd),
      .i_code_rdata   (i_code_rdata),
      .i_credit_return(i_credit_return),
      .i_pilot_table  (i_pilot_table),
      .i_pilot_updates(i_pilot_updates),
      .o_ahead        (),
      .o_valid        (),
      .o_half         (),
      .o_sb           (),
      .o_prior_rows   (),
      .o_prior_streams(),
      .o_ev_zsat      (),
      .o_drained      ()
  );

  // A code read finds a READY bank, or the ACTIVE bank whose packet the
  // rotator is admitting
  logic rotator_holds;

  assign rotator_holds = u_rotate.hold_r && (u_rotate.bank_r == code_rd.bank);

  always_comb begin
    if (started_r && i_rst_n && code_rd.re) begin
      assert ((state_r[code_rd.bank] == BANK_READY) ||
              ((state_r[code_rd.bank] == BANK_ACTIVE) && rotator_holds));
    end
  end

  // Codes are read in the order of the AUTO vectors: each AUTO vector is
  // admitted with the code read for its own bank, tone and symbol
  typedef struct packed {
    logic                bank;
    logic [TONE_W-1:0]   tone;
    logic [SYMBOL_W-1:0] symbol;
  } place_t;

  localparam int unsigned READS = 4;

  place_t [READS-1:0] read_r;
  logic   [      2:0] reads_r;
  logic               admit_auto;
  place_t             admit_place;

  assign admit_auto  = admit && (y_ctx.cfg.kmode == KMODE_AUTO);
  assign admit_place = '{bank: packet_bank_r, tone: tone_r, symbol: symbol_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + 3'(code_rd.re) - 3'(admit_auto);
    end
    for (int e = 0; e < READS; e++) begin
      if (code_rd.re && (32'(reads_r) - 32'(admit_auto) == e)) begin
        read_r[e] <= '{bank: code_rd.bank, tone: code_rd.tone, symbol: u_rotate.look_symbol_r};
      end else if (admit_auto && (e < READS - 1)) begin
        read_r[e] <= read_r[e+1];
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (32'(reads_r) <= READS - 1);
      if (admit_auto) begin
        assert (reads_r != '0);
        assert (read_r[0] == admit_place);
      end
    end
  end

  // Reachability: a read of the next packet's READY bank while the rotator
  // admits the ACTIVE one, and an AUTO vector admitted after a fixed-K packet
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (code_rd.re && (state_r[code_rd.bank] == BANK_READY) &&
             (state_r[!code_rd.bank] == BANK_ACTIVE));
      cover (admit_auto && (ctx_r[!packet_bank_r].cfg.kmode != KMODE_AUTO) &&
             (tone_r == '0) && (symbol_r == '0) && (state_r[!packet_bank_r] == BANK_ACTIVE));
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
