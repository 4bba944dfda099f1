// Job DMA of build J: descriptor ring, H, y, prior and pilot list readers, LLR writer and status write-back.
//
// Jobs live in a table of eight slots from the descriptor read to the status
// write's response, in ring order. Each unit walks the table with its own
// pointer and takes the slot under it once the descriptor is in, so the k-th
// legal job is the k-th context, H packet, y packet and LLR run of the core,
// and the k-th legal job with APRIORI the k-th prior packet. The prior reader
// starts a job's reads only behind that job's H reads. A PILOT job's y vectors
// take their marks from the list reader, which stays on the job until the y
// reader has passed it.
// A soft reset first drains the AXI port, then the data path reset clears the
// table and every unit while the ring registers cancel the unretired jobs.
module ank_jobdma
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB, observed
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_ext_rdata,
    output logic                  o_ext_err,

    // Soft reset handshake
    input  logic i_soft_req,
    input  logic i_soft_rst,
    output logic o_drained,

    output logic [2:0] o_job_events,

    // Context queue of the core
    output logic       o_ctx_push,
    output ctx_t       o_ctx,
    input  logic [1:0] i_ctx_level,

    // H stream
    output logic                 o_h_tvalid,
    input  logic                 i_h_tready,
    output logic [H_TDATA_W-1:0] o_h_tdata,
    output logic [H_TUSER_W-1:0] o_h_tuser,
    output logic                 o_h_tlast,

    // y stream
    output logic                          o_y_tvalid,
    input  logic                          i_y_tready,
    output logic [         Y_TDATA_W-1:0] o_y_tdata,
    output logic [y_tuser_w(N_ANT)-1:0] o_y_tuser,
    output logic                          o_y_tlast,

    // Prior stream
    output logic                 o_prior_tvalid,
    input  logic                 i_prior_tready,
    output logic [O_TDATA_W-1:0] o_prior_tdata,
    output logic [Y_TUSER_W-1:0] o_prior_tuser,
    output logic                 o_prior_tlast,

    // LLR stream
    input  logic                 i_llr_tvalid,
    output logic                 o_llr_tready,
    input  logic [O_TDATA_W-1:0] i_llr_tdata,
    input  logic [O_TKEEP_W-1:0] i_llr_tkeep,
    input  logic [O_TUSER_W-1:0] i_llr_tuser,
    input  logic                 i_llr_tlast,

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

  localparam int unsigned EV_JOB_DONE = 0;
  localparam int unsigned EV_RING_EMPTY = 1;
  localparam int unsigned EV_BUS_ERR = 2;

  // Data path reset, registered for its fan-out like the core's
  logic dp_rst_n_r;
  logic dp_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= !i_soft_rst;
    end
  end

  assign dp_rst_n = i_rst_n && dp_rst_n_r;

  // Ring registers
  logic                          enable;
  logic        [BEAT_ADDR_W-1:0] base;
  logic        [ RING_IDX_W-1:0] head;
  logic        [ RING_IDX_W-1:0] fetch;
  logic                          ring_empty;
  logic                          issue_stop;
  logic                          busy;
  logic                          outstanding;
  logic        [  JOB_PTR_W-1:0] jobs;

  // Job table
  logic        [  JOB_PTR_W-1:0] alloc_ptr_r;
  logic        [  JOB_PTR_W-1:0] retire_ptr;
  job_t        [  JOB_SLOTS-1:0] jobs_r;
  logic        [  JOB_SLOTS-1:0] ready_r;
  logic        [  JOB_SLOTS-1:0] legal;
  logic        [  JOB_SLOTS-1:0] h_err_r;
  logic        [  JOB_SLOTS-1:0] y_err_r;
  logic        [  JOB_SLOTS-1:0] llr_err_r;
  logic        [  JOB_SLOTS-1:0] prior_err_r;
  logic        [  JOB_SLOTS-1:0] list_err_r;
  logic        [  JOB_SLOTS-1:0] pilot_err_r;
  logic        [  JOB_SLOTS-1:0] pilot_r;
  vec_flags_t  [  JOB_SLOTS-1:0] flags_r;
  logic        [  JOB_SLOTS-1:0] llr_done;
  logic                          alloc;
  logic        [ RING_IDX_W-1:0] alloc_idx;
  logic                          desc_write;
  logic        [     SLOT_W-1:0] desc_slot;
  job_t                          desc;
  logic                          retire;
  logic        [  JOB_PTR_W-1:0] push_ptr;
  logic        [  JOB_PTR_W-1:0] h_issue_ptr;
  logic        [  JOB_PTR_W-1:0] h_stream_ptr;
  logic        [  JOB_PTR_W-1:0] y_issue_ptr;
  logic        [  JOB_PTR_W-1:0] y_stream_ptr;
  logic        [  JOB_PTR_W-1:0] p_issue_ptr;
  logic        [  JOB_PTR_W-1:0] p_stream_ptr;
  logic        [  JOB_PTR_W-1:0] l_issue_ptr;
  logic        [  JOB_PTR_W-1:0] l_stream_ptr;
  logic        [  JOB_PTR_W-1:0] llr_ptr;
  logic        [  JOB_PTR_W-1:0] h_granted_ptr;
  logic                          p_hold;

  // Unit requests and responses
  logic                          desc_req;
  logic        [BEAT_ADDR_W-1:0] desc_addr;
  logic                          desc_grant;
  logic                          h_req;
  burst_t                        h_burst;
  logic                          h_grant;
  logic                          y_req;
  burst_t                        y_burst;
  logic                          y_grant;
  logic                          p_req;
  burst_t                        p_burst;
  logic                          p_grant;
  logic                          l_req;
  burst_t                        l_burst;
  logic                          l_grant;
  logic                          r_desc_valid;
  logic                          r_h_valid;
  logic                          r_y_valid;
  logic                          r_p_valid;
  logic                          r_l_valid;
  logic        [ AXI_DATA_W-1:0] r_data;
  logic                          r_err;
  logic                          r_last;
  logic                          status_req;
  logic        [BEAT_ADDR_W-1:0] status_addr;
  job_status_t                   status_word;
  logic                          status_grant;
  logic                          llr_req;
  burst_t                        llr_burst;
  logic                          llr_half;
  logic        [     SLOT_W-1:0] llr_slot;
  logic                          llr_grant;
  logic                          llr_w_valid;
  logic        [ AXI_DATA_W-1:0] llr_w_data;
  logic                          llr_w_ready;
  logic                          b_llr_valid;
  logic        [     SLOT_W-1:0] b_llr_slot;
  logic                          b_status_valid;
  logic                          b_err;
  logic                          bus_err;

  // Error and flag updates
  logic                          h_err_set;
  logic        [     SLOT_W-1:0] h_err_slot;
  logic                          y_err_set;
  logic        [     SLOT_W-1:0] y_err_slot;
  logic                          prior_err_set;
  logic        [     SLOT_W-1:0] prior_err_slot;
  logic                          list_err_set;
  logic        [     SLOT_W-1:0] list_err_slot;
  logic                          pilot_err_set;
  logic        [     SLOT_W-1:0] pilot_err_slot;
  logic                          llr_err_set;
  logic        [     SLOT_W-1:0] llr_err_slot;
  logic                          flags_set;
  logic        [     SLOT_W-1:0] flags_slot;
  vec_flags_t                    flags;

  assign jobs = alloc_ptr_r - retire_ptr;
  assign busy = (jobs != '0) || outstanding;

  ank_job_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .o_ext_rdata    (o_ext_rdata),
      .o_ext_err      (o_ext_err),
      .i_soft_req     (i_soft_req),
      .i_soft_rst     (i_soft_rst),
      .i_fetch_advance(alloc),
      .i_retire       (retire),
      .i_jobs         (jobs),
      .i_busy         (busy),
      .o_enable       (enable),
      .o_base         (base),
      .o_head         (head),
      .o_fetch        (fetch),
      .o_ring_empty   (ring_empty),
      .o_issue_stop   (issue_stop)
  );

  // Table entries: the ring index at the read, the descriptor at its return
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      legal[s] = ready_r[s] && !jobs_r[s].illegal && !jobs_r[s].desc_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      alloc_ptr_r <= '0;
      jobs_r      <= '0;
      ready_r     <= '0;
      h_err_r     <= '0;
      y_err_r     <= '0;
      llr_err_r   <= '0;
      prior_err_r <= '0;
      list_err_r  <= '0;
      pilot_err_r <= '0;
      pilot_r     <= '0;
      flags_r     <= '0;
    end else begin
      if (alloc) begin
        alloc_ptr_r <= alloc_ptr_r + JOB_PTR_W'(1);
      end
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (alloc && (alloc_ptr_r[SLOT_W-1:0] == SLOT_W'(s))) begin
          jobs_r[s].ring_idx <= alloc_idx;
          ready_r[s]         <= 1'b0;
          h_err_r[s]         <= 1'b0;
          y_err_r[s]         <= 1'b0;
          llr_err_r[s]       <= 1'b0;
          prior_err_r[s]     <= 1'b0;
          list_err_r[s]      <= 1'b0;
          pilot_err_r[s]     <= 1'b0;
          pilot_r[s]         <= 1'b0;
          flags_r[s]         <= '0;
        end else begin
          if (desc_write && (desc_slot == SLOT_W'(s))) begin
            jobs_r[s]          <= desc;
            jobs_r[s].ring_idx <= jobs_r[s].ring_idx;
            ready_r[s]         <= 1'b1;
          end
          if (h_err_set && (h_err_slot == SLOT_W'(s))) begin
            h_err_r[s] <= 1'b1;
          end
          if (y_err_set && (y_err_slot == SLOT_W'(s))) begin
            y_err_r[s] <= 1'b1;
          end
          if (llr_err_set && (llr_err_slot == SLOT_W'(s))) begin
            llr_err_r[s] <= 1'b1;
          end
          if (prior_err_set && (prior_err_slot == SLOT_W'(s))) begin
            prior_err_r[s] <= 1'b1;
          end
          if (list_err_set && (list_err_slot == SLOT_W'(s))) begin
            list_err_r[s] <= 1'b1;
          end
          if (pilot_err_set && (pilot_err_slot == SLOT_W'(s))) begin
            pilot_err_r[s] <= 1'b1;
          end
          if (flags_set && (flags_slot == SLOT_W'(s))) begin
            flags_r[s] <= flags_r[s] | flags;
            pilot_r[s] <= pilot_r[s] | i_llr_tuser[O_TUSER_PILOT];
          end
        end
      end
    end
  end

  ank_job_fetch #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_soft_req  (i_soft_req),
      .i_enable    (enable),
      .i_fetch     (fetch),
      .i_head      (head),
      .i_base      (base),
      .i_alloc_ptr (alloc_ptr_r),
      .i_retire_ptr(retire_ptr),
      .i_job_ready (ready_r),
      .i_job_legal (legal),
      .i_jobs      (jobs_r),
      .o_alloc     (alloc),
      .o_alloc_idx (alloc_idx),
      .o_desc_write(desc_write),
      .o_desc_slot (desc_slot),
      .o_desc      (desc),
      .o_req       (desc_req),
      .o_addr      (desc_addr),
      .i_grant     (desc_grant),
      .i_r_valid   (r_desc_valid),
      .i_r_data    (r_data),
      .i_r_err     (r_err),
      .o_ctx_push  (o_ctx_push),
      .o_ctx       (o_ctx),
      .i_ctx_level (i_ctx_level),
      .o_push_ptr  (push_ptr)
  );

  // H read pacing
  // The memory may serve the due bursts of every ID in turn, so while an
  // APRIORI job's y streams, H of a later job earns its bursts from the y
  // vectors that the core takes. A vector earns the H job's beat count and a
  // burst costs H_PACE_COST times the y job's vector count, so H runs at
  // 16/H_PACE_COST times the rate that would end it with the y job. The credit
  // starts with the y job's first vector, and a stalled core stops it.
  localparam int unsigned H_PACE_COST = 12;
  localparam int unsigned PACE_W = VEC_COUNT_W + 6;

  logic        [VEC_COUNT_W-1:0] y_vector;
  logic                          y_accept;
  logic        [     SLOT_W-1:0] y_stream_slot;
  logic        [     SLOT_W-1:0] h_granted_slot;
  logic        [  JOB_PTR_W-1:0] h_granted_lead;
  logic        [  JOB_PTR_W-1:0] y_stream_lead;
  logic                          h_pace_nxt;
  logic                          h_pace_r;
  logic                          y_accept_r;
  logic                          h_grant_r;
  logic        [     PACE_W-1:0] pace_earn_r;
  logic        [     PACE_W-1:0] pace_cost_r;
  logic        [     PACE_W-1:0] pace_net_r;
  logic                          pace_debt;
  logic        [     PACE_W-1:0] pace_step;
  logic signed [     PACE_W-1:0] pace_credit_r;
  logic                          h_pace_ok_r;

  assign y_stream_slot = y_stream_ptr[SLOT_W-1:0];
  assign h_granted_slot = h_granted_ptr[SLOT_W-1:0];
  assign h_granted_lead = h_granted_ptr - retire_ptr;
  assign y_stream_lead = y_stream_ptr - retire_ptr;

  assign h_pace_nxt = (y_stream_ptr != alloc_ptr_r) && legal[y_stream_slot] &&
      jobs_r[y_stream_slot].ctx.apriori && (y_vector != '0) && (h_granted_lead > y_stream_lead);

  // Earn, cost and their difference, registered ahead of the credit's adder
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      pace_earn_r <= '0;
      pace_cost_r <= '0;
      pace_net_r  <= '0;
    end else begin
      pace_earn_r <= PACE_W'(jobs_r[h_granted_slot].h_beats);
      pace_cost_r <= PACE_W'(H_PACE_COST) * PACE_W'(jobs_r[y_stream_slot].vectors);
      pace_net_r  <= pace_earn_r - pace_cost_r;
    end
  end

  // Credit
  assign pace_debt = pace_credit_r < 0;

  always_comb begin
    unique case ({
      y_accept_r && pace_debt, h_grant_r
    })
      2'b10:   pace_step = pace_earn_r;
      2'b01:   pace_step = -pace_cost_r;
      2'b11:   pace_step = pace_net_r;
      default: pace_step = '0;
    endcase
  end

  // A grant reaches the credit two clocks later, so while pacing no burst
  // goes out in the two clocks after a grant
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      h_pace_r      <= 1'b0;
      y_accept_r    <= 1'b0;
      h_grant_r     <= 1'b0;
      pace_credit_r <= '0;
      h_pace_ok_r   <= 1'b1;
    end else begin
      h_pace_r      <= h_pace_nxt;
      y_accept_r    <= y_accept;
      h_grant_r     <= h_grant;
      pace_credit_r <= h_pace_r ? pace_credit_r + signed'(pace_step) : '0;
      h_pace_ok_r   <= !h_pace_r || (!pace_debt && !h_grant && !h_grant_r);
    end
  end

  ank_job_hread u_hread (
      .i_clk              (i_clk),
      .i_rst_n            (dp_rst_n),
      .i_soft_req         (i_soft_req),
      .i_alloc_ptr        (alloc_ptr_r),
      .i_job_ready        (ready_r),
      .i_job_legal        (legal),
      .i_jobs             (jobs_r),
      .o_req              (h_req),
      .o_burst            (h_burst),
      .i_grant            (h_grant),
      .i_pace_ok          (h_pace_ok_r),
      .i_r_valid          (r_h_valid),
      .i_r_data           (r_data),
      .i_r_err            (r_err),
      .i_r_last           (r_last),
      .o_err_set          (h_err_set),
      .o_err_slot         (h_err_slot),
      .o_issue_ptr        (h_issue_ptr),
      .o_stream_ptr       (h_stream_ptr),
      .o_issue_granted_ptr(h_granted_ptr),
      .o_h_tvalid         (o_h_tvalid),
      .i_h_tready         (i_h_tready),
      .o_h_tdata          (o_h_tdata),
      .o_h_tuser          (o_h_tuser),
      .o_h_tlast          (o_h_tlast)
  );

  // Pilot marks between the list and the y reader
  logic                    pilot_known;
  logic                    pilot;
  logic [LIST_CODES_W-1:0] pilot_codes;

  ank_job_lread u_lread (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_alloc_ptr  (alloc_ptr_r),
      .i_retire_ptr (retire_ptr),
      .i_job_ready  (ready_r),
      .i_job_legal  (legal),
      .i_jobs       (jobs_r),
      .o_req        (l_req),
      .o_burst      (l_burst),
      .i_grant      (l_grant),
      .i_r_valid    (r_l_valid),
      .i_r_data     (r_data),
      .i_r_err      (r_err),
      .i_r_last     (r_last),
      .o_err_set    (list_err_set),
      .o_err_slot   (list_err_slot),
      .o_skip_set   (pilot_err_set),
      .o_skip_slot  (pilot_err_slot),
      .o_issue_ptr  (l_issue_ptr),
      .o_stream_ptr (l_stream_ptr),
      .i_y_ptr      (y_stream_ptr),
      .i_y_vector   (y_vector),
      .i_y_accept   (y_accept),
      .o_y_known    (pilot_known),
      .o_y_pilot    (pilot),
      .o_y_codes    (pilot_codes)
  );

  ank_job_yread #(
      .N_ANT(N_ANT)
  ) u_yread (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_soft_req  (i_soft_req),
      .i_alloc_ptr (alloc_ptr_r),
      .i_job_ready (ready_r),
      .i_job_legal (legal),
      .i_jobs      (jobs_r),
      .o_req       (y_req),
      .o_burst     (y_burst),
      .i_grant     (y_grant),
      .i_r_valid   (r_y_valid),
      .i_r_data    (r_data),
      .i_r_err     (r_err),
      .i_r_last    (r_last),
      .o_err_set   (y_err_set),
      .o_err_slot  (y_err_slot),
      .o_issue_ptr (y_issue_ptr),
      .o_stream_ptr(y_stream_ptr),
      .o_vector     (y_vector),
      .o_accept     (y_accept),
      .i_pilot_known(pilot_known),
      .i_pilot      (pilot),
      .i_pilot_codes(pilot_codes),
      .o_y_tvalid  (o_y_tvalid),
      .i_y_tready  (i_y_tready),
      .o_y_tdata   (o_y_tdata),
      .o_y_tuser   (o_y_tuser),
      .o_y_tlast   (o_y_tlast)
  );

  // Prior hold
  // The prior reader starts a job only once H's issue side has every burst of
  // that job granted. At start-up this keeps the priors off the read slots
  // and out of the memory's turns while the first QRD waits for its H, and in
  // steady state H is jobs ahead. The hold waits only on H of the same job,
  // whose reads never wait on that job's priors, so it cannot close a loop.
  logic [JOB_PTR_W-1:0] p_issue_lead;

  assign p_issue_lead = p_issue_ptr - retire_ptr;
  assign p_hold = (h_granted_lead <= p_issue_lead);

  ank_job_pread u_pread (
      .i_clk         (i_clk),
      .i_rst_n       (dp_rst_n),
      .i_soft_req    (i_soft_req),
      .i_alloc_ptr   (alloc_ptr_r),
      .i_job_ready   (ready_r),
      .i_job_legal   (legal),
      .i_jobs        (jobs_r),
      .o_req         (p_req),
      .o_burst       (p_burst),
      .i_grant       (p_grant),
      .i_hold        (p_hold),
      .i_r_valid     (r_p_valid),
      .i_r_data      (r_data),
      .i_r_err       (r_err),
      .i_r_last      (r_last),
      .o_err_set     (prior_err_set),
      .o_err_slot    (prior_err_slot),
      .o_issue_ptr   (p_issue_ptr),
      .o_stream_ptr  (p_stream_ptr),
      .o_prior_tvalid(o_prior_tvalid),
      .i_prior_tready(i_prior_tready),
      .o_prior_tdata (o_prior_tdata),
      .o_prior_tuser (o_prior_tuser),
      .o_prior_tlast (o_prior_tlast)
  );

  ank_job_llrwr u_llrwr (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_soft_req  (i_soft_req),
      .i_alloc_ptr (alloc_ptr_r),
      .i_alloc     (alloc),
      .i_job_ready (ready_r),
      .i_job_legal (legal),
      .i_jobs      (jobs_r),
      .i_llr_tvalid(i_llr_tvalid),
      .o_llr_tready(o_llr_tready),
      .i_llr_tdata (i_llr_tdata),
      .i_llr_tkeep (i_llr_tkeep),
      .i_llr_tuser (i_llr_tuser),
      .i_llr_tlast (i_llr_tlast),
      .o_flags_set (flags_set),
      .o_flags_slot(flags_slot),
      .o_flags     (flags),
      .o_aw_req    (llr_req),
      .o_aw_burst  (llr_burst),
      .o_aw_half   (llr_half),
      .o_aw_slot   (llr_slot),
      .i_aw_grant  (llr_grant),
      .o_w_valid   (llr_w_valid),
      .o_w_data    (llr_w_data),
      .i_w_ready   (llr_w_ready),
      .i_b_valid   (b_llr_valid),
      .i_b_slot    (b_llr_slot),
      .i_b_err     (b_err),
      .o_err_set   (llr_err_set),
      .o_err_slot  (llr_err_slot),
      .o_job_done  (llr_done),
      .o_ptr       (llr_ptr)
  );

  ank_job_retire u_retire (
      .i_clk         (i_clk),
      .i_rst_n       (dp_rst_n),
      .i_alloc_ptr   (alloc_ptr_r),
      .i_job_ready   (ready_r),
      .i_jobs        (jobs_r),
      .i_h_err       (h_err_r),
      .i_y_err       (y_err_r),
      .i_llr_err     (llr_err_r),
      .i_prior_err   (prior_err_r),
      .i_list_err    (list_err_r),
      .i_pilot_err   (pilot_err_r),
      .i_pilot       (pilot_r),
      .i_flags       (flags_r),
      .i_llr_done    (llr_done),
      .i_base        (base),
      .i_push_ptr    (push_ptr),
      .i_h_issue_ptr (h_issue_ptr),
      .i_h_stream_ptr(h_stream_ptr),
      .i_y_issue_ptr (y_issue_ptr),
      .i_y_stream_ptr(y_stream_ptr),
      .i_p_issue_ptr (p_issue_ptr),
      .i_p_stream_ptr(p_stream_ptr),
      .i_l_issue_ptr (l_issue_ptr),
      .i_l_stream_ptr(l_stream_ptr),
      .i_llr_ptr     (llr_ptr),
      .o_req         (status_req),
      .o_addr        (status_addr),
      .o_status      (status_word),
      .i_grant       (status_grant),
      .i_b_valid     (b_status_valid),
      .o_retire      (retire),
      .o_retire_ptr  (retire_ptr)
  );

  // The port keeps its counts through a soft reset, which starts only once
  // they are zero
  ank_job_axi u_axi (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_req      (i_soft_req),
      .i_issue_stop    (issue_stop),
      .i_l_req         (l_req),
      .i_l_burst       (l_burst),
      .o_l_grant       (l_grant),
      .i_y_req         (y_req),
      .i_y_burst       (y_burst),
      .o_y_grant       (y_grant),
      .i_p_req         (p_req),
      .i_p_burst       (p_burst),
      .o_p_grant       (p_grant),
      .i_h_req         (h_req),
      .i_h_burst       (h_burst),
      .o_h_grant       (h_grant),
      .i_desc_req      (desc_req),
      .i_desc_addr     (desc_addr),
      .o_desc_grant    (desc_grant),
      .o_r_desc_valid  (r_desc_valid),
      .o_r_h_valid     (r_h_valid),
      .o_r_y_valid     (r_y_valid),
      .o_r_p_valid     (r_p_valid),
      .o_r_l_valid     (r_l_valid),
      .o_r_data        (r_data),
      .o_r_err         (r_err),
      .o_r_last        (r_last),
      .i_status_req    (status_req),
      .i_status_addr   (status_addr),
      .i_status_word   (status_word),
      .o_status_grant  (status_grant),
      .i_llr_req       (llr_req),
      .i_llr_burst     (llr_burst),
      .i_llr_half      (llr_half),
      .i_llr_slot      (llr_slot),
      .o_llr_grant     (llr_grant),
      .i_llr_w_valid   (llr_w_valid),
      .i_llr_w_data    (llr_w_data),
      .o_llr_w_ready   (llr_w_ready),
      .o_b_llr_valid   (b_llr_valid),
      .o_b_llr_slot    (b_llr_slot),
      .o_b_status_valid(b_status_valid),
      .o_b_err         (b_err),
      .o_outstanding   (outstanding),
      .o_drained       (o_drained),
      .o_bus_err       (bus_err),
      .o_axi_arvalid   (o_axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (o_axi_arid),
      .o_axi_araddr    (o_axi_araddr),
      .o_axi_arlen     (o_axi_arlen),
      .o_axi_arsize    (o_axi_arsize),
      .o_axi_arburst   (o_axi_arburst),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (o_axi_rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awid      (o_axi_awid),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_awsize    (o_axi_awsize),
      .o_axi_awburst   (o_axi_awburst),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (o_axi_bready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp)
  );

  // Events
  assign o_job_events[EV_JOB_DONE] = retire;
  assign o_job_events[EV_RING_EMPTY] = ring_empty;
  assign o_job_events[EV_BUS_ERR] = bus_err;

`ifndef SYNTHESIS
  a_table_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(jobs) <= JOB_SLOTS);

  a_no_alloc_when_full :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) alloc |-> (32'(jobs) < JOB_SLOTS));

  a_no_retire_when_empty :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) retire |-> (jobs != '0));

  a_drained_before_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rst |-> o_drained);

  a_paced_grant_earned :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) h_grant && $past(
      h_pace_r
  ) |-> $past(
      !pace_debt && !h_grant && !h_grant_r
  ));

  a_pace_credit_range :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
                   (longint'(pace_credit_r) >= -longint'(2 * H_PACE_COST) * (longint'(1) << VEC_COUNT_W)) &&
                   (longint'(pace_credit_r) < (longint'(1) << JOB_BEATS_W)));
`endif

endmodule
