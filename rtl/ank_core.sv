// Detector core shared by both builds
//
// The core holds every unit of the data path and the register file. The
// stream-facing ports of ingest and the output are brought out unchanged, so
// build S connects them to its AXI4-Stream ports and build J to its DMA.
module ank_core
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16,
    parameter bit          BUILD_J = 1'b0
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

    output logic o_irq,

    // Build J: context push of the DMA, ring registers, job events and drain.
    // Build S ties these inputs off and leaves the outputs open.
    input  logic                  i_ctx_push,
    input  ctx_t                  i_ctx,
    output logic [           1:0] o_ctx_level,
    input  logic [APB_DATA_W-1:0] i_ext_rdata,
    input  logic                  i_ext_err,
    input  logic [           2:0] i_job_events,
    input  logic                  i_dma_drained,
    output logic                  o_soft_req,
    output logic                  o_soft_rst
);

  // Data path reset
  //
  // The block reset reaches the data path in its first clock, so no stream
  // port takes a beat while i_rst_n is low. The soft reset comes registered.
  logic soft_rst;
  logic dp_rst_n_r;
  logic dp_rst_n;
  logic out_tvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= !soft_rst;
    end
  end

  assign dp_rst_n = i_rst_n && dp_rst_n_r;
  assign o_llr_tvalid = out_tvalid && dp_rst_n;

  // Context queue, filled by commits in build S and by the DMA in build J
  logic                                   ctx_push;
  ctx_t                                   ctx_push_data;
  logic        [        1:0]              ctx_level;
  logic                                   commit_push;
  ctx_t                                   commit_ctx;

  // Ingest to QRD and rotator
  logic                                   qrd_in_valid;
  logic                                   qrd_in_ready;
  qrd_in_t                                qrd_in;
  logic                                   yv_valid;
  logic                                   yv_ready;
  y_vec_t                                 yv;
  logic                                   pv_valid;
  logic                                   pv_ready;
  prior_beat_t                            pv;
  logic                                   ingest_busy;

  // QRD to store
  logic                                   claim;
  logic                                   claim_bank;
  ctx_der_t                               claim_ctx;
  store_wr_t   [ANT_MAX-1:0]              qh_wr;
  cplx16_t     [ANT_MAX-1:0][ANT_MAX-1:0] qh_wdata;
  store_wr_t   [ANT_MAX-1:0]              r_wr;
  r_slice_t    [ANT_MAX-1:0]              r_wdata;
  store_wr_t                              meta_wr;
  meta_t                                  meta_wdata;
  logic                                   fill_done;
  logic                                   fill_done_bank;
  store_wr_t                              code_wr;
  logic        [KCODE_W-1:0]              code_wdata;
  logic        [ KSEL_W-1:0]              fill_done_cut;
  logic                                   qrd_busy;

  // Store state and readers
  bank_state_e [        1:0]              bank_state;
  ctx_der_t    [        1:0]              bank_ctx;
  logic                                   take;
  logic                                   take_bank;
  logic                                   release_bank_valid;
  logic                                   release_bank;
  store_rd_t                              qh_rd;
  cplx16_t     [ANT_MAX-1:0][ANT_MAX-1:0] qh_rdata;
  meta_t                                  meta_rdata;
  store_rd_t                              code_rd;
  logic        [KCODE_W-1:0]              code_rdata;
  store_rd_t   [ANT_MAX-1:0]              r_rd;
  // A build with fewer antennas has no stage pair for the upper slices
  /* verilator lint_off UNUSEDSIGNAL */
  r_slice_t    [ANT_MAX-1:0]              r_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Detection chain, two real layers per antenna
  localparam int unsigned LAYERS = 2 * N_ANT;

  logic            [       LAYERS:0] chain_valid;
  logic            [       LAYERS:0] chain_half;
  vec_sb_t         [       LAYERS:0] chain_sb;
  list_t           [       LAYERS:0] chain_list;
  // Second stages of a pair issue no R read, so half of these stay unread
  /* verilator lint_off UNUSEDSIGNAL */
  store_rd_t       [     LAYERS-1:0] layer_r_rd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Priors from the rotator, by row and by stream, and their delay lines. A
  // build with fewer antennas has no stage for the upper entries.
  prior_row_t      [    ANT_MAX-1:0] prior_rows;
  llr_vec_t                          prior_streams;
  /* verilator lint_off UNUSEDSIGNAL */
  prior_dim_t      [ LAYERS_MAX-1:0] prior_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  llr_vec_t                          prior_llr;

  // Pilot tracking: look-ahead along the chain, tap records of the pairs, the
  // phasor table and the phase register writes
  /* verilator lint_off UNUSEDSIGNAL */
  vec_ahead_t      [       LAYERS:0] chain_ahead;
  pilot_tap_t      [     LAYERS-1:0] layer_tap;
  /* verilator lint_on UNUSEDSIGNAL */
  pilot_tap_t      [    ANT_MAX-1:0] pilot_tap;
  pilot_entry_t    [            1:0] pilot_table;
  logic            [PILOT_CNT_W-1:0] pilot_updates;
  pilot_phase_wr_t                   phase_wr;
  logic                              pilot_busy;

  // Back end
  logic                              llr_valid;
  llr_vec_t                          llr;
  llr_sb_t                           llr_sb;
  logic                              credit_return;
  logic                              out_empty;

  // Events
  events_t                           events;
  logic            [PROTO_ERR_W-1:0] ev_proto_err;
  logic                              ev_ctx_taken;
  logic                              ev_rank_def;
  logic                              ev_zsat;
  logic                              ev_ped_sat;
  logic                              ev_llr_clip;
  logic                              ev_vector_out;
  logic                              ev_packet_done;
  logic                              ev_stall;
  logic                              ev_auto_k4;
  logic                              ev_auto_k16;
  logic                              idle;
  logic                              drained;

  ank_regs #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX),
      .BUILD_J(BUILD_J)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_ctx_push   (commit_push),
      .o_ctx        (commit_ctx),
      .i_ctx_level  (ctx_level),
      .o_soft_rst   (soft_rst),
      .i_bank_state (bank_state),
      .i_idle       (idle),
      .i_events     (events),
      .o_irq        (o_irq),
      .i_ext_rdata  (i_ext_rdata),
      .i_ext_err    (i_ext_err),
      .i_job_events (i_job_events),
      .i_dma_drained(i_dma_drained),
      .o_soft_req   (o_soft_req),
      .i_phase_wr   (phase_wr)
  );

  assign ctx_push      = BUILD_J ? i_ctx_push : commit_push;
  assign ctx_push_data = BUILD_J ? i_ctx : commit_ctx;
  assign o_ctx_level   = ctx_level;
  assign o_soft_rst    = soft_rst;

  ank_ingest #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX)
  ) u_ingest (
      .i_clk         (i_clk),
      .i_rst_n       (dp_rst_n),
      .i_ctx_push    (ctx_push),
      .i_ctx         (ctx_push_data),
      .o_ctx_level   (ctx_level),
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
      .o_qrd_valid   (qrd_in_valid),
      .i_qrd_ready   (qrd_in_ready),
      .o_qrd         (qrd_in),
      .o_y_valid     (yv_valid),
      .i_y_ready     (yv_ready),
      .o_y           (yv),
      .o_p_valid     (pv_valid),
      .i_p_ready     (pv_ready),
      .o_p           (pv),
      .o_ev_proto_err(ev_proto_err),
      .o_ev_ctx_taken(ev_ctx_taken),
      .o_busy        (ingest_busy)
  );

  ank_qrd #(
      .N_ANT(N_ANT)
  ) u_qrd (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_valid      (qrd_in_valid),
      .o_ready      (qrd_in_ready),
      .i_mat        (qrd_in),
      .i_bank_state (bank_state),
      .o_claim      (claim),
      .o_claim_bank (claim_bank),
      .o_claim_ctx  (claim_ctx),
      .o_qh_wr      (qh_wr),
      .o_qh_wdata   (qh_wdata),
      .o_r_wr       (r_wr),
      .o_r_wdata    (r_wdata),
      .o_meta_wr    (meta_wr),
      .o_meta_wdata (meta_wdata),
      .o_done       (fill_done),
      .o_done_bank  (fill_done_bank),
      .o_code_wr    (code_wr),
      .o_code_wdata (code_wdata),
      .o_done_cut   (fill_done_cut),
      .o_ev_rank_def(ev_rank_def),
      .o_busy       (qrd_busy)
  );

  ank_rstore #(
      .N_ANT(N_ANT)
  ) u_rstore (
      .i_clk         (i_clk),
      .i_rst_n       (dp_rst_n),
      .i_claim       (claim),
      .i_claim_bank  (claim_bank),
      .i_claim_ctx   (claim_ctx),
      .i_qh_wr       (qh_wr),
      .i_qh_wdata    (qh_wdata),
      .i_r_wr        (r_wr),
      .i_r_wdata     (r_wdata),
      .i_meta_wr     (meta_wr),
      .i_meta_wdata  (meta_wdata),
      .i_done        (fill_done),
      .i_done_bank   (fill_done_bank),
      .i_take        (take),
      .i_take_bank   (take_bank),
      .i_release     (release_bank_valid),
      .i_release_bank(release_bank),
      .i_qh_rd       (qh_rd),
      .o_qh_rdata    (qh_rdata),
      .o_meta_rdata  (meta_rdata),
      .i_r_rd        (r_rd),
      .o_r_rdata     (r_rdata),
      .i_code_wr     (code_wr),
      .i_code_wdata  (code_wdata),
      .i_done_cut    (fill_done_cut),
      .i_code_rd     (code_rd),
      .o_code_rdata  (code_rdata),
      .o_bank_state  (bank_state),
      .o_bank_ctx    (bank_ctx)
  );

  ank_rotate #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_rotate (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_y_valid      (yv_valid),
      .o_y_ready      (yv_ready),
      .i_y            (yv),
      .i_p_valid      (pv_valid),
      .o_p_ready      (pv_ready),
      .i_p            (pv),
      .i_bank_state   (bank_state),
      .i_bank_ctx     (bank_ctx),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_qh_rd        (qh_rd),
      .i_qh_rdata     (qh_rdata),
      .i_meta_rdata   (meta_rdata),
      .o_code_rd      (code_rd),
      .i_code_rdata   (code_rdata),
      .i_credit_return(credit_return),
      .i_pilot_table  (pilot_table),
      .i_pilot_updates(pilot_updates),
      .o_ahead        (chain_ahead[0]),
      .o_valid        (chain_valid[0]),
      .o_half         (chain_half[0]),
      .o_sb           (chain_sb[0]),
      .o_prior_rows   (prior_rows),
      .o_prior_streams(prior_streams),
      .o_ev_zsat      (ev_zsat),
      .o_drained      (drained)
  );

  assign chain_list[0] = '0;

  // Priors wait for their stages and the LLR unit at fixed offsets
  ank_prior_line #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_prior_line (
      .i_clk    (i_clk),
      .i_rst_n  (dp_rst_n),
      .i_rows   (prior_rows),
      .i_streams(prior_streams),
      .o_stage  (prior_stage),
      .o_llr    (prior_llr)
  );

  // Real layers; the first stage of each pair reads its R slice
  for (genvar s = 0; s < LAYERS; s++) begin : g_layer
    ank_layer #(
        .STAGE  (s + 1),
        .N_ANT  (N_ANT),
        .QAM_MAX(QAM_MAX),
        .KMAX   (KMAX)
    ) u_layer (
        .i_clk        (i_clk),
        .i_rst_n      (dp_rst_n),
        .i_valid      (chain_valid[s]),
        .i_half       (chain_half[s]),
        .i_sb         (chain_sb[s]),
        .i_list       (chain_list[s]),
        .i_prior      (prior_stage[s]),
        .o_r_rd       (layer_r_rd[s]),
        .i_r_rdata    (r_rdata[s/2]),
        .o_valid      (chain_valid[s+1]),
        .o_half       (chain_half[s+1]),
        .o_sb         (chain_sb[s+1]),
        .o_list       (chain_list[s+1]),
        .i_ahead      (chain_ahead[s]),
        .i_pilot_table(pilot_table),
        .o_ahead      (chain_ahead[s+1]),
        .o_tap        (layer_tap[s])
    );
  end

  for (genvar p = 0; p < ANT_MAX; p++) begin : g_r_rd
    if (p < N_ANT) begin : g_pair
      assign r_rd[p]      = layer_r_rd[2*p];
      assign pilot_tap[p] = layer_tap[2*p];
    end else begin : g_absent
      assign r_rd[p]      = '0;
      assign pilot_tap[p] = '0;
    end
  end

  ank_pilot #(
      .N_ANT(N_ANT)
  ) u_pilot (
      .i_clk     (i_clk),
      .i_rst_n   (dp_rst_n),
      .i_tap     (pilot_tap),
      .o_table   (pilot_table),
      .o_updates (pilot_updates),
      .o_phase_wr(phase_wr),
      .o_busy    (pilot_busy)
  );

  ank_llr #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_llr (
      .i_clk     (i_clk),
      .i_rst_n   (dp_rst_n),
      .i_valid   (chain_valid[LAYERS]),
      .i_half    (chain_half[LAYERS]),
      .i_sb      (chain_sb[LAYERS]),
      .i_list    (chain_list[LAYERS]),
      .i_prior   (prior_llr),
      .i_bank_ctx(bank_ctx),
      .o_valid   (llr_valid),
      .o_llr     (llr),
      .o_sb      (llr_sb)
  );

  ank_out #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX)
  ) u_out (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_valid         (llr_valid),
      .i_llr           (llr),
      .i_sb            (llr_sb),
      .o_llr_tvalid    (out_tvalid),
      .i_llr_tready    (i_llr_tready),
      .o_llr_tdata     (o_llr_tdata),
      .o_llr_tkeep     (o_llr_tkeep),
      .o_llr_tuser     (o_llr_tuser),
      .o_llr_tlast     (o_llr_tlast),
      .o_credit_return (credit_return),
      .o_release       (release_bank_valid),
      .o_release_bank  (release_bank),
      .o_ev_vector_out (ev_vector_out),
      .o_ev_packet_done(ev_packet_done),
      .o_ev_ped_sat    (ev_ped_sat),
      .o_ev_llr_clip   (ev_llr_clip),
      .o_ev_stall      (ev_stall),
      .o_ev_auto_k4    (ev_auto_k4),
      .o_ev_auto_k16   (ev_auto_k16),
      .o_empty         (out_empty)
  );

  // Status and events
  assign idle = (bank_state[0] == BANK_FREE) && (bank_state[1] == BANK_FREE) &&
                (ctx_level == 2'd0) && !ingest_busy && !qrd_busy && drained && out_empty &&
                !pilot_busy;

  assign events.vector_out = ev_vector_out;
  assign events.packet_done = ev_packet_done;
  assign events.rank_def_tone = ev_rank_def;
  assign events.ped_sat = ev_ped_sat;
  assign events.llr_clip = ev_llr_clip;
  assign events.zsat = ev_zsat;
  assign events.proto_err = ev_proto_err;
  assign events.ctx_taken = ev_ctx_taken;
  assign events.stall_cycle = ev_stall;
  assign events.auto_k4 = ev_auto_k4;
  assign events.auto_k16 = ev_auto_k16;

endmodule
