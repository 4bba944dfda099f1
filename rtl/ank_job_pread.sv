// Prior reader of the DMA: prior bursts into the landing buffer, one stream beat per vector.
//
// Only legal jobs with APRIORI set have a prior buffer, so both sides walk the
// table and pass over every other job. While i_hold is high the issue side
// does not start its next job. The issue side reads the buffer in
// bursts ahead of use. The stream side sends the two 32-byte records of each
// beat in buffer order, counting tone and symbol, and drops the unused record
// of an odd job's last beat. A failed beat lands as zeros and marks its job.
module ank_job_pread
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH = P_LAND_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_req,

    // Job table
    input logic [JOB_PTR_W-1:0] i_alloc_ptr,
    input logic [JOB_SLOTS-1:0] i_job_ready,
    input logic [JOB_SLOTS-1:0] i_job_legal,
    input job_t [JOB_SLOTS-1:0] i_jobs,

    // Read address and data
    output logic                    o_req,
    output burst_t                  o_burst,
    input  logic                    i_grant,
    input  logic                    i_hold,
    input  logic                    i_r_valid,
    input  logic   [AXI_DATA_W-1:0] i_r_data,
    input  logic                    i_r_err,
    input  logic                    i_r_last,

    // Job error
    output logic              o_err_set,
    output logic [SLOT_W-1:0] o_err_slot,

    // Job pointers of the issue and the stream side
    output logic [JOB_PTR_W-1:0] o_issue_ptr,
    output logic [JOB_PTR_W-1:0] o_stream_ptr,

    // Prior stream, in the LLR beat's format
    output logic                 o_prior_tvalid,
    input  logic                 i_prior_tready,
    output logic [O_TDATA_W-1:0] o_prior_tdata,
    output logic [Y_TUSER_W-1:0] o_prior_tuser,
    output logic                 o_prior_tlast
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 4);
  localparam int unsigned RECORDS_PER_BEAT = AXI_DATA_W / O_TDATA_W;
  localparam int unsigned RECORD_W = $clog2(RECORDS_PER_BEAT);

  // Jobs that take priors
  logic [JOB_SLOTS-1:0] prior_job;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      prior_job[s] = i_job_legal[s] && i_jobs[s].ctx.apriori;
    end
  end

  // Burst issue
  logic [JOB_SLOTS-1:0][BEAT_ADDR_W-1:0] job_addr;
  logic [JOB_SLOTS-1:0][JOB_BEATS_W-1:0] job_beats;
  logic                                  beat_done;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      job_addr[s]  = i_jobs[s].prior_addr;
      job_beats[s] = i_jobs[s].prior_beats;
    end
  end

  ank_job_rdissue #(
      .DEPTH(DEPTH)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_ptr  (i_alloc_ptr),
      .i_job_ready  (i_job_ready),
      .i_job_legal  (prior_job),
      .i_job_addr   (job_addr),
      .i_job_beats  (job_beats),
      .o_req        (o_req),
      .o_burst      (o_burst),
      .i_grant      (i_grant),
      .i_allow      (1'b1),
      .i_hold       (i_hold),
      .i_rlast      (i_r_valid && i_r_last),
      .o_head_slot  (o_err_slot),
      .i_beat_done  (beat_done),
      .o_ptr        (o_issue_ptr),
      .o_granted_ptr()
  );

  assign o_err_set = i_r_valid && i_r_err;

  // Landing buffer
  logic                  land_valid;
  logic [AXI_DATA_W-1:0] land_data;
  logic [   COUNT_W-1:0] land_count;

  ank_job_land #(
      .DEPTH(DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_land (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_r_valid),
      .i_data (i_r_err ? '0 : i_r_data),
      .o_valid(land_valid),
      .o_data (land_data),
      .i_pop  (beat_done),
      .o_count(land_count)
  );

  // Stream side
  logic [JOB_PTR_W-1:0] ptr_r;
  logic [   SLOT_W-1:0] slot;
  logic                 avail;
  logic                 loaded_r;
  logic [   TONE_W-1:0] tones_m1_r;
  logic [ SYMBOL_W-1:0] symbols_m1_r;
  logic [   TONE_W-1:0] tone_r;
  logic [ SYMBOL_W-1:0] symbol_r;
  logic [ RECORD_W-1:0] record_r;
  logic                 accept;
  logic                 tone_last;
  logic                 vector_last;

  assign slot = ptr_r[SLOT_W-1:0];
  assign avail = job_waiting(ptr_r, i_alloc_ptr, i_job_ready);
  assign o_stream_ptr = ptr_r;

  assign tone_last = (tone_r == tones_m1_r);
  assign vector_last = tone_last && (symbol_r == symbols_m1_r);

  assign o_prior_tvalid = loaded_r && land_valid && !i_soft_req;
  assign o_prior_tdata = land_data[O_TDATA_W*record_r+:O_TDATA_W];
  assign o_prior_tuser = {symbol_r, tone_r};
  assign o_prior_tlast = vector_last;

  assign accept = o_prior_tvalid && i_prior_tready;
  assign beat_done = accept && (vector_last || (record_r == RECORD_W'(RECORDS_PER_BEAT - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r        <= '0;
      loaded_r     <= 1'b0;
      tones_m1_r   <= '0;
      symbols_m1_r <= '0;
      tone_r       <= '0;
      symbol_r     <= '0;
      record_r     <= '0;
    end else begin
      if (!loaded_r && avail) begin
        if (prior_job[slot]) begin
          loaded_r     <= 1'b1;
          tones_m1_r   <= i_jobs[slot].ctx.tones_m1;
          symbols_m1_r <= i_jobs[slot].ctx.symbols_m1;
          tone_r       <= '0;
          symbol_r     <= '0;
          record_r     <= '0;
        end else begin
          ptr_r <= ptr_r + JOB_PTR_W'(1);
        end
      end

      if (accept) begin
        record_r <= record_r + RECORD_W'(1);
        if (tone_last) begin
          tone_r   <= '0;
          symbol_r <= symbol_r + SYMBOL_W'(1);
        end else begin
          tone_r <= tone_r + TONE_W'(1);
        end
        if (vector_last) begin
          loaded_r <= 1'b0;
          ptr_r    <= ptr_r + JOB_PTR_W'(1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_req)
                   o_prior_tvalid && !i_prior_tready |=> o_prior_tvalid && $stable(
      o_prior_tdata
  ) && $stable(
      o_prior_tuser
  ) && $stable(
      o_prior_tlast
  ));

  a_landing_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(land_count) <= DEPTH);

  a_no_stream_in_soft_reset :
  assert property (@(posedge i_clk) i_soft_req |-> !o_prior_tvalid);

  // Records only of jobs with priors
  a_stream_only_prior_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prior_tvalid |-> prior_job[slot]);
`endif

endmodule
