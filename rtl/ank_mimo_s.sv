// Build S: AXI4-Stream in and out around the detector core
module ank_mimo_s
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

    // H stream
    input  logic                        i_h_tvalid,
    output logic                        o_h_tready,
    input  logic [h_tdata_w(N_ANT)-1:0] i_h_tdata,
    input  logic [       H_TUSER_W-1:0] i_h_tuser,
    input  logic                        i_h_tlast,

    // y stream
    input  logic                        i_y_tvalid,
    output logic                        o_y_tready,
    input  logic [y_tdata_w(N_ANT)-1:0] i_y_tdata,
    input  logic [y_tuser_w(N_ANT)-1:0] i_y_tuser,
    input  logic                        i_y_tlast,

    // Prior stream
    input  logic                        i_prior_tvalid,
    output logic                        o_prior_tready,
    input  logic [o_tdata_w(N_ANT)-1:0] i_prior_tdata,
    input  logic [       Y_TUSER_W-1:0] i_prior_tuser,
    input  logic                        i_prior_tlast,

    // LLR stream
    output logic                        o_llr_tvalid,
    input  logic                        i_llr_tready,
    output logic [o_tdata_w(N_ANT)-1:0] o_llr_tdata,
    output logic [o_tkeep_w(N_ANT)-1:0] o_llr_tkeep,
    output logic [       O_TUSER_W-1:0] o_llr_tuser,
    output logic                        o_llr_tlast,

    output logic o_irq
);

  // Hooks of build J, unused here
  logic [1:0] ctx_level;
  logic       soft_req;
  logic       soft_rst;

  ank_core #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX),
      .BUILD_J(1'b0)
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
      .i_h_tvalid    (i_h_tvalid),
      .o_h_tready    (o_h_tready),
      .i_h_tdata     (i_h_tdata),
      .i_h_tuser     (i_h_tuser),
      .i_h_tlast     (i_h_tlast),
      .i_y_tvalid    (i_y_tvalid),
      .o_y_tready    (o_y_tready),
      .i_y_tdata     (i_y_tdata),
      .i_y_tuser     (i_y_tuser),
      .i_y_tlast     (i_y_tlast),
      .i_prior_tvalid(i_prior_tvalid),
      .o_prior_tready(o_prior_tready),
      .i_prior_tdata (i_prior_tdata),
      .i_prior_tuser (i_prior_tuser),
      .i_prior_tlast (i_prior_tlast),
      .o_llr_tvalid  (o_llr_tvalid),
      .i_llr_tready  (i_llr_tready),
      .o_llr_tdata   (o_llr_tdata),
      .o_llr_tkeep   (o_llr_tkeep),
      .o_llr_tuser   (o_llr_tuser),
      .o_llr_tlast   (o_llr_tlast),
      .o_irq         (o_irq),
      .i_ctx_push    (1'b0),
      .i_ctx         ('0),
      .o_ctx_level   (ctx_level),
      .i_ext_rdata   ('0),
      .i_ext_err     (1'b1),
      .i_job_events  ('0),
      .i_dma_drained (1'b1),
      .o_soft_req    (soft_req),
      .o_soft_rst    (soft_rst)
  );

endmodule
