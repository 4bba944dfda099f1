// Build J: the detector core fed from memory by the job DMA over one AXI4 master
module ank_mimo_j
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output logic o_irq,

    // AXI4 master
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp
);

  // Eight streams would need the whole 512-bit bus in each direction on
  // average, so build J stops at four antennas
  if (N_ANT > 4) begin : g_too_many_antennas
    $error(
        "ank_mimo_j: N_ANT = %0d, but build J takes 2 to 4 antennas. %s",
        N_ANT,
        "Its one 512-bit AXI4 port cannot carry eight streams at one vector per clock."
    );
  end

  // Streams between the DMA and the core
  logic                  h_tvalid;
  logic                  h_tready;
  logic [ H_TDATA_W-1:0] h_tdata;
  logic [ H_TUSER_W-1:0] h_tuser;
  logic                  h_tlast;
  logic                  y_tvalid;
  logic                  y_tready;
  logic [ Y_TDATA_W-1:0] y_tdata;
  logic [y_tuser_w(N_ANT)-1:0] y_tuser;
  logic                  y_tlast;
  logic                  prior_tvalid;
  logic                  prior_tready;
  logic [ O_TDATA_W-1:0] prior_tdata;
  logic [ Y_TUSER_W-1:0] prior_tuser;
  logic                  prior_tlast;
  logic                  llr_tvalid;
  logic                  llr_tready;
  logic [ O_TDATA_W-1:0] llr_tdata;
  logic [ O_TKEEP_W-1:0] llr_tkeep;
  logic [ O_TUSER_W-1:0] llr_tuser;
  logic                  llr_tlast;

  // Hooks
  logic                  ctx_push;
  ctx_t                  ctx;
  logic [           1:0] ctx_level;
  logic [APB_DATA_W-1:0] ext_rdata;
  logic                  ext_err;
  logic [           2:0] job_events;
  logic                  drained;
  logic                  soft_req;
  logic                  soft_rst;

  ank_core #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX),
      .BUILD_J(1'b1)
  ) u_core (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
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
      .o_llr_tvalid  (llr_tvalid),
      .i_llr_tready  (llr_tready),
      .o_llr_tdata   (llr_tdata),
      .o_llr_tkeep   (llr_tkeep),
      .o_llr_tuser   (llr_tuser),
      .o_llr_tlast   (llr_tlast),
      .o_irq         (o_irq),
      .i_ctx_push    (ctx_push),
      .i_ctx         (ctx),
      .o_ctx_level   (ctx_level),
      .i_ext_rdata   (ext_rdata),
      .i_ext_err     (ext_err),
      .i_job_events  (job_events),
      .i_dma_drained (drained),
      .o_soft_req    (soft_req),
      .o_soft_rst    (soft_rst)
  );

  ank_jobdma #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_jobdma (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .o_ext_rdata   (ext_rdata),
      .o_ext_err     (ext_err),
      .i_soft_req    (soft_req),
      .i_soft_rst    (soft_rst),
      .o_drained     (drained),
      .o_job_events  (job_events),
      .o_ctx_push    (ctx_push),
      .o_ctx         (ctx),
      .i_ctx_level   (ctx_level),
      .o_h_tvalid    (h_tvalid),
      .i_h_tready    (h_tready),
      .o_h_tdata     (h_tdata),
      .o_h_tuser     (h_tuser),
      .o_h_tlast     (h_tlast),
      .o_y_tvalid    (y_tvalid),
      .i_y_tready    (y_tready),
      .o_y_tdata     (y_tdata),
      .o_y_tuser     (y_tuser),
      .o_y_tlast     (y_tlast),
      .o_prior_tvalid(prior_tvalid),
      .i_prior_tready(prior_tready),
      .o_prior_tdata (prior_tdata),
      .o_prior_tuser (prior_tuser),
      .o_prior_tlast (prior_tlast),
      .i_llr_tvalid  (llr_tvalid),
      .o_llr_tready  (llr_tready),
      .i_llr_tdata   (llr_tdata),
      .i_llr_tkeep   (llr_tkeep),
      .i_llr_tuser   (llr_tuser),
      .i_llr_tlast   (llr_tlast),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp)
  );

endmodule
