// Read burst issue of one DMA reader.
//
// We walk the legal jobs of the table in ring order and cut each buffer into
// bursts of up to 16 beats that stop at 4 KB boundaries. A burst is offered
// once its beats fit the landing buffer beside the beats already reserved.
// The length of the next burst is registered ahead, so a new burst can be
// formed every other clock and several bursts are in flight at once. A burst
// goes out only while i_allow is high, and while i_hold is high the next legal
// job is not taken. The job slot of every outstanding burst is queued to tell
// which job an error response belongs to. Every job before o_granted_ptr has
// all its bursts granted.
module ank_job_rdissue
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned BURSTS_OUT_MAX = 8,
    localparam int unsigned RESERVE_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    input logic [JOB_PTR_W-1:0]                  i_alloc_ptr,
    input logic [JOB_SLOTS-1:0]                  i_job_ready,
    input logic [JOB_SLOTS-1:0]                  i_job_legal,
    input logic [JOB_SLOTS-1:0][BEAT_ADDR_W-1:0] i_job_addr,
    input logic [JOB_SLOTS-1:0][JOB_BEATS_W-1:0] i_job_beats,

    // Read address
    output logic   o_req,
    output burst_t o_burst,
    input  logic   i_grant,
    input  logic   i_allow,
    input  logic   i_hold,

    // Bursts coming back and beats leaving the landing buffer
    input  logic              i_rlast,
    output logic [SLOT_W-1:0] o_head_slot,
    input  logic              i_beat_done,

    output logic [JOB_PTR_W-1:0] o_ptr,
    output logic [JOB_PTR_W-1:0] o_granted_ptr
);

  localparam int unsigned OUT_W = $clog2(BURSTS_OUT_MAX + 1);
  localparam int unsigned FIFO_PTR_W = $clog2(BURSTS_OUT_MAX);

  // Job walk
  logic [  JOB_PTR_W-1:0] ptr_r;
  logic [     SLOT_W-1:0] slot;
  logic                   avail;
  logic                   active_r;
  logic [  JOB_PTR_W-1:0] active_ptr_r;
  logic [BEAT_ADDR_W-1:0] addr_r;
  logic [JOB_BEATS_W-1:0] remain_r;
  logic [BURST_LEN_W-1:0] len_r;
  logic                   len_ok_r;

  assign slot  = ptr_r[SLOT_W-1:0];
  assign avail = job_waiting(ptr_r, i_alloc_ptr, i_job_ready);
  assign o_ptr = ptr_r;

  // Offered burst
  logic                   req_r;
  burst_t                 burst_r;
  logic   [JOB_PTR_W-1:0] req_ptr_r;
  logic   [RESERVE_W-1:0] reserved_r;
  logic   [    OUT_W-1:0] out_r;
  logic                   room;
  logic                   form;

  assign room = (32'(reserved_r) + 32'(burst_r.len) <= DEPTH) && (32'(out_r) < BURSTS_OUT_MAX);
  assign o_req = req_r && room && i_allow;
  assign o_burst = burst_r;
  assign form = active_r && len_ok_r && (!req_r || i_grant);

  // Oldest job with a burst still to form or to be granted
  assign o_granted_ptr = req_r ? req_ptr_r : active_r ? active_ptr_r : ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r        <= '0;
      active_r     <= 1'b0;
      active_ptr_r <= '0;
      addr_r       <= '0;
      remain_r     <= '0;
      len_r        <= '0;
      len_ok_r     <= 1'b0;
      req_r        <= 1'b0;
      burst_r      <= '0;
      req_ptr_r    <= '0;
    end else begin
      if (!active_r && avail && !(i_hold && i_job_legal[slot])) begin
        if (i_job_legal[slot]) begin
          active_r     <= 1'b1;
          active_ptr_r <= ptr_r;
          addr_r       <= i_job_addr[slot];
          remain_r     <= i_job_beats[slot];
        end
        ptr_r <= ptr_r + JOB_PTR_W'(1);
      end

      if (active_r && !len_ok_r) begin
        len_r    <= burst_len(addr_r[PAGE_OFF_W-1:0], remain_r);
        len_ok_r <= 1'b1;
      end

      if (form) begin
        req_r     <= 1'b1;
        burst_r   <= '{addr: addr_r, len: len_r};
        req_ptr_r <= active_ptr_r;
        addr_r    <= addr_r + BEAT_ADDR_W'(len_r);
        remain_r  <= remain_r - JOB_BEATS_W'(len_r);
        len_ok_r  <= 1'b0;
        if (remain_r == JOB_BEATS_W'(len_r)) begin
          active_r <= 1'b0;
        end
      end else if (i_grant) begin
        req_r <= 1'b0;
      end
    end
  end

  // Landing room and bursts in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      out_r      <= '0;
    end else begin
      reserved_r <= reserved_r + (i_grant ? RESERVE_W'(burst_r.len) : '0) - RESERVE_W'(i_beat_done);
      out_r <= out_r + OUT_W'(i_grant) - OUT_W'(i_rlast);
    end
  end

  // Slots of the bursts in flight
  logic [    SLOT_W-1:0] slot_fifo_r[BURSTS_OUT_MAX];
  logic [FIFO_PTR_W-1:0] fifo_wr_r;
  logic [FIFO_PTR_W-1:0] fifo_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
    end else begin
      if (i_grant) begin
        fifo_wr_r <= fifo_wr_r + FIFO_PTR_W'(1);
      end
      if (i_rlast) begin
        fifo_rd_r <= fifo_rd_r + FIFO_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant) begin
      slot_fifo_r[fifo_wr_r] <= req_ptr_r[SLOT_W-1:0];
    end
  end

  assign o_head_slot = slot_fifo_r[fifo_rd_r];

`ifndef SYNTHESIS
  a_grant_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r && !i_grant |=> req_r && $stable(
      burst_r
  ));

  a_landing_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reserved_r) <= DEPTH);

  a_bursts_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_r) <= BURSTS_OUT_MAX);

  a_grant_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> i_allow);

  a_no_stray_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rlast |-> (out_r != '0));

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   req_r |-> (32'(burst_r.addr[PAGE_OFF_W-1:0]) + 32'(burst_r.len) <= PAGE_BEATS));

  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   req_r |-> (burst_r.len != '0) && (32'(burst_r.len) <= BURST_BEATS_MAX));

  a_held_job_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_hold && avail && i_job_legal[slot] |=> $stable(
      ptr_r
  ));

  a_no_release_unreserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_done |-> (reserved_r != '0));
`endif

endmodule
