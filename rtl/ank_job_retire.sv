// Retire unit of the DMA: status writes in ring order, the tail advance and job events.
//
// We take the oldest job of the table once every unit pointer has moved past
// it. A legal job also waits until the LLR writer reports all its bursts
// issued and answered, while an illegal job or a descriptor error goes at
// once. Only one status write is in flight, and its response frees the slot
// and advances RING_TAIL.
module ank_job_retire
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    input logic       [  JOB_PTR_W-1:0] i_alloc_ptr,
    input logic       [  JOB_SLOTS-1:0] i_job_ready,
    input job_t       [  JOB_SLOTS-1:0] i_jobs,
    input logic       [  JOB_SLOTS-1:0] i_h_err,
    input logic       [  JOB_SLOTS-1:0] i_y_err,
    input logic       [  JOB_SLOTS-1:0] i_llr_err,
    input logic       [  JOB_SLOTS-1:0] i_prior_err,
    input logic       [  JOB_SLOTS-1:0] i_list_err,
    input logic       [  JOB_SLOTS-1:0] i_pilot_err,
    input logic       [  JOB_SLOTS-1:0] i_pilot,
    input vec_flags_t [  JOB_SLOTS-1:0] i_flags,
    input logic       [  JOB_SLOTS-1:0] i_llr_done,
    input logic       [BEAT_ADDR_W-1:0] i_base,

    // Unit pointers
    input logic [JOB_PTR_W-1:0] i_push_ptr,
    input logic [JOB_PTR_W-1:0] i_h_issue_ptr,
    input logic [JOB_PTR_W-1:0] i_h_stream_ptr,
    input logic [JOB_PTR_W-1:0] i_y_issue_ptr,
    input logic [JOB_PTR_W-1:0] i_y_stream_ptr,
    input logic [JOB_PTR_W-1:0] i_p_issue_ptr,
    input logic [JOB_PTR_W-1:0] i_p_stream_ptr,
    input logic [JOB_PTR_W-1:0] i_l_issue_ptr,
    input logic [JOB_PTR_W-1:0] i_l_stream_ptr,
    input logic [JOB_PTR_W-1:0] i_llr_ptr,

    // Status write
    output logic                          o_req,
    output logic        [BEAT_ADDR_W-1:0] o_addr,
    output job_status_t                   o_status,
    input  logic                          i_grant,
    input  logic                          i_b_valid,

    // Retirement
    output logic                 o_retire,
    output logic [JOB_PTR_W-1:0] o_retire_ptr
);

  logic        [  JOB_PTR_W-1:0] ptr_r;
  logic        [     SLOT_W-1:0] slot;
  logic                          avail;
  logic                          no_data;
  logic                          units_past;
  logic                          finished;
  logic                          req_r;
  logic                          wait_b_r;
  logic        [BEAT_ADDR_W-1:0] addr_r;
  job_status_t                   status_r;
  job_status_t                   status;

  assign slot = ptr_r[SLOT_W-1:0];
  assign avail = job_waiting(ptr_r, i_alloc_ptr, i_job_ready);
  assign no_data = i_jobs[slot].illegal || i_jobs[slot].desc_err;
  assign finished = avail && units_past && (no_data || i_llr_done[slot]);

  // A job retires only once no unit pointer rests on it, so none is left
  // behind RING_TAIL
  assign units_past = (i_push_ptr != ptr_r) && (i_llr_ptr != ptr_r) &&
                      (i_h_issue_ptr != ptr_r) && (i_h_stream_ptr != ptr_r) &&
                      (i_y_issue_ptr != ptr_r) && (i_y_stream_ptr != ptr_r) &&
                      (i_p_issue_ptr != ptr_r) && (i_p_stream_ptr != ptr_r) &&
                      (i_l_issue_ptr != ptr_r) && (i_l_stream_ptr != ptr_r);

  always_comb begin
    status           = '0;
    status.done      = 1'b1;
    status.illegal   = i_jobs[slot].illegal;
    status.desc_err  = i_jobs[slot].desc_err;
    status.h_err     = i_h_err[slot];
    status.y_err     = i_y_err[slot];
    status.llr_err   = i_llr_err[slot];
    status.prior_err = i_prior_err[slot];
    status.list_err  = i_list_err[slot];
    status.pilot_err = i_pilot_err[slot];
    status.pilot     = i_pilot[slot];
    status.flags     = i_flags[slot];
    status.extr      = i_jobs[slot].ctx.apriori && !no_data;
    status.vectors   = no_data ? '0 : 32'(i_jobs[slot].vectors);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r    <= '0;
      req_r    <= 1'b0;
      wait_b_r <= 1'b0;
      addr_r   <= '0;
      status_r <= '0;
    end else begin
      if (!req_r && !wait_b_r && finished) begin
        req_r    <= 1'b1;
        addr_r   <= i_base + BEAT_ADDR_W'(i_jobs[slot].ring_idx);
        status_r <= status;
      end else if (i_grant) begin
        req_r    <= 1'b0;
        wait_b_r <= 1'b1;
      end

      if (i_b_valid) begin
        wait_b_r <= 1'b0;
        ptr_r    <= ptr_r + JOB_PTR_W'(1);
      end
    end
  end

  assign o_req = req_r;
  assign o_addr = addr_r;
  assign o_status = status_r;
  assign o_retire = i_b_valid;
  assign o_retire_ptr = ptr_r;

`ifndef SYNTHESIS
  // A status write only after the job's own writes and the previous status write
  a_status_after_llr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant |-> avail && units_past && (no_data || i_llr_done[slot]));

  a_one_status_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> req_r && !wait_b_r);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> wait_b_r);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r && !i_grant |=> req_r && $stable(
      addr_r
  ) && $stable(
      status_r
  ));

  a_status_held_to_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_b_r |-> $stable(status_r));

  a_tail_behind_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> (ptr_r != i_alloc_ptr));
`endif

endmodule
