// H reader of the DMA: H bursts into the landing buffer, two stream beats per tone.
//
// The issue side reads every legal job's H buffer in bursts ahead of use. The
// stream side walks the same jobs with its own pointer and sends each 64-byte
// beat as the tone's two 256-bit H beats, low half first. A failed beat lands
// as zeros and marks its job. The issue side sends a burst only while
// i_pace_ok is high, which leaves the read data to y and priors.
// Every job before o_issue_granted_ptr has all its H bursts granted.
module ank_job_hread
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH = H_LAND_BEATS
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
    input  logic                    i_pace_ok,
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
    output logic [JOB_PTR_W-1:0] o_issue_granted_ptr,

    // H stream
    output logic                 o_h_tvalid,
    input  logic                 i_h_tready,
    output logic [H_TDATA_W-1:0] o_h_tdata,
    output logic [H_TUSER_W-1:0] o_h_tuser,
    output logic                 o_h_tlast
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 4);

  // Burst issue
  logic [JOB_SLOTS-1:0][BEAT_ADDR_W-1:0] job_addr;
  logic [JOB_SLOTS-1:0][JOB_BEATS_W-1:0] job_beats;
  logic                                  beat_done;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      job_addr[s]  = i_jobs[s].h_addr;
      job_beats[s] = i_jobs[s].h_beats;
    end
  end

  ank_job_rdissue #(
      .DEPTH(DEPTH)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_ptr  (i_alloc_ptr),
      .i_job_ready  (i_job_ready),
      .i_job_legal  (i_job_legal),
      .i_job_addr   (job_addr),
      .i_job_beats  (job_beats),
      .o_req        (o_req),
      .o_burst      (o_burst),
      .i_grant      (i_grant),
      .i_allow      (i_pace_ok),
      .i_hold       (1'b0),
      .i_rlast      (i_r_valid && i_r_last),
      .o_head_slot  (o_err_slot),
      .i_beat_done  (beat_done),
      .o_ptr        (o_issue_ptr),
      .o_granted_ptr(o_issue_granted_ptr)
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
  logic [   TONE_W-1:0] tone_r;
  logic                 phase_r;
  logic                 accept;
  logic                 tone_last;

  assign slot = ptr_r[SLOT_W-1:0];
  assign avail = job_waiting(ptr_r, i_alloc_ptr, i_job_ready);
  assign o_stream_ptr = ptr_r;

  assign o_h_tvalid = loaded_r && land_valid && !i_soft_req;
  assign o_h_tdata = phase_r ? land_data[AXI_DATA_W-1:H_TDATA_W] : land_data[H_TDATA_W-1:0];
  assign o_h_tuser = tone_r;
  assign tone_last = (tone_r == tones_m1_r);
  assign o_h_tlast = phase_r && tone_last;

  assign accept = o_h_tvalid && i_h_tready;
  assign beat_done = accept && phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r      <= '0;
      loaded_r   <= 1'b0;
      tones_m1_r <= '0;
      tone_r     <= '0;
      phase_r    <= 1'b0;
    end else begin
      if (!loaded_r && avail) begin
        if (i_job_legal[slot]) begin
          loaded_r   <= 1'b1;
          tones_m1_r <= i_jobs[slot].ctx.tones_m1;
          tone_r     <= '0;
          phase_r    <= 1'b0;
        end else begin
          ptr_r <= ptr_r + JOB_PTR_W'(1);
        end
      end

      if (accept) begin
        phase_r <= !phase_r;
        if (phase_r) begin
          tone_r <= tone_r + TONE_W'(1);
          if (tone_last) begin
            loaded_r <= 1'b0;
            ptr_r    <= ptr_r + JOB_PTR_W'(1);
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_req)
                   o_h_tvalid && !i_h_tready |=> o_h_tvalid && $stable(
      o_h_tdata
  ) && $stable(
      o_h_tuser
  ) && $stable(
      o_h_tlast
  ));

  a_landing_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(land_count) <= DEPTH);

  a_no_stream_in_soft_reset :
  assert property (@(posedge i_clk) i_soft_req |-> !o_h_tvalid);
`endif

endmodule
