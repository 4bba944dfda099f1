// Proof harness of the soft reset bound of build J on the register file
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs outside the property are left open
module fv_jobdma_soft
  import ank_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic                  i_dma_drained
);

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam int unsigned WAIT_W = 4;

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  ctx_push;
  ctx_t                  ctx;
  logic                  soft_rst;
  logic                  irq;
  logic                  soft_req;

  ank_regs #(
      .BUILD_J(1'b1)
  ) regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_ctx_push   (ctx_push),
      .o_ctx        (ctx),
      .i_ctx_level  (2'd0),
      .o_soft_rst   (soft_rst),
      .i_bank_state ('{BANK_FREE, BANK_FREE}),
      .i_idle       (1'b1),
      .i_events     ('0),
      .o_irq        (irq),
      .i_ext_rdata  ('0),
      .i_ext_err    (1'b0),
      .i_job_events (3'd0),
      .i_dma_drained(i_dma_drained),
      .o_soft_req   (soft_req),
      .i_phase_wr   ('0)
  );

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Clocks since the DMA first reported drained in this soft reset
  logic              drained_r = 1'b0;
  logic [WAIT_W-1:0] wait_r = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !soft_req) begin
      drained_r <= 1'b0;
      wait_r    <= '0;
    end else if (drained_r || i_dma_drained) begin
      drained_r <= 1'b1;
      wait_r    <= wait_r + WAIT_W'(1);
    end
  end

  // APB timing, no second SOFT_RESET write while one runs, and a DMA that
  // stays drained once it is, as jobdma_axi proves: no address is issued
  // during a soft reset
  logic                  setup_r = 1'b0;
  logic [APB_ADDR_W-1:0] paddr_r = '0;
  logic                  pwrite_r = 1'b0;
  logic [APB_DATA_W-1:0] pwdata_r = '0;

  always_ff @(posedge i_clk) begin
    setup_r  <= i_psel && !i_penable;
    paddr_r  <= i_paddr;
    pwrite_r <= i_pwrite;
    pwdata_r <= i_pwdata;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_penable || setup_r) begin
      assume (i_psel && i_penable && setup_r && (i_paddr == paddr_r) &&
              (i_pwrite == pwrite_r) && (i_pwdata == pwdata_r));
    end
    if (soft_req && i_psel && i_pwrite && (i_paddr == ADDR_CTRL)) begin
      assume (!i_pwdata[0]);
    end
    if (drained_r) begin
      assume (i_dma_drained);
    end
  end

  // The soft reset ends within SOFT_RESET_CYCLES + 1 clocks of the first
  // drained clock, which the DMA reports one clock after the memory's last
  // answer, so within SOFT_RESET_CYCLES + 2 of that answer
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (!(soft_req && (32'(wait_r) >= SOFT_RESET_CYCLES + 1)));

      // lemmas: no restart, and the reset clocks run down with the wait
      assert (!(soft_req && regs.soft_start_r && (regs.soft_cnt_r != '0)));
      assert (!(drained_r && soft_req) || (!regs.soft_pending_r &&
              (32'(regs.soft_cnt_r) + 32'(wait_r) <= SOFT_RESET_CYCLES + 1)));
    end
  end

  // Reached: a soft reset that waits for the DMA and then ends at the bound
  logic waited_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (soft_req && !i_dma_drained) begin
      waited_r <= 1'b1;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      cover (waited_r && soft_req && (32'(wait_r) == SOFT_RESET_CYCLES));
    end
  end

endmodule
