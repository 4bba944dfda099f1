// LLR writer of the DMA: records into beats, the write buffer and LLR bursts.
//
// Each LLR beat of the core is one 32-byte record, and we pack two records a
// beat in job order, the last beat of an odd job holding one. Beats are
// grouped into bursts as they are written, and a burst is queued for its
// write address only once its last beat is in the buffer, so a started burst
// never waits for data. Per job we count the bursts waiting for a response,
// and a job is done for the retire unit when its last burst was issued and
// every response is back.
module ank_job_llrwr
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH = LLR_BUF_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_req,

    // Job table
    input logic [JOB_PTR_W-1:0] i_alloc_ptr,
    input logic                 i_alloc,
    input logic [JOB_SLOTS-1:0] i_job_ready,
    input logic [JOB_SLOTS-1:0] i_job_legal,
    input job_t [JOB_SLOTS-1:0] i_jobs,

    // LLR stream
    input  logic                 i_llr_tvalid,
    output logic                 o_llr_tready,
    input  logic [O_TDATA_W-1:0] i_llr_tdata,
    input  logic [O_TKEEP_W-1:0] i_llr_tkeep,
    input  logic [O_TUSER_W-1:0] i_llr_tuser,
    input  logic                 i_llr_tlast,

    // Flags of the job's vectors
    output logic                    o_flags_set,
    output logic       [SLOT_W-1:0] o_flags_slot,
    output vec_flags_t              o_flags,

    // Write address
    output logic                o_aw_req,
    output burst_t              o_aw_burst,
    output logic                o_aw_half,
    output logic   [SLOT_W-1:0] o_aw_slot,
    input  logic                i_aw_grant,

    // Write data
    output logic                  o_w_valid,
    output logic [AXI_DATA_W-1:0] o_w_data,
    input  logic                  i_w_ready,

    // Write responses
    input  logic              i_b_valid,
    input  logic [SLOT_W-1:0] i_b_slot,
    input  logic              i_b_err,
    output logic              o_err_set,
    output logic [SLOT_W-1:0] o_err_slot,

    output logic [JOB_SLOTS-1:0] o_job_done,
    output logic [JOB_PTR_W-1:0] o_ptr
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 4);
  localparam int unsigned REC_W = O_TDATA_W;
  localparam int unsigned BURST_FIFO_DEPTH = 16;
  localparam int unsigned BFIFO_PTR_W = $clog2(BURST_FIFO_DEPTH);
  localparam int unsigned OUT_W = $clog2(WRITES_OUT_MAX + 1);

  typedef struct packed {
    burst_t            burst;
    logic              half;
    logic              job_last;
    logic [SLOT_W-1:0] slot;
  } llr_burst_t;

  // Job walk
  logic [  JOB_PTR_W-1:0] ptr_r;
  logic [     SLOT_W-1:0] slot;
  logic                   avail;
  logic                   loaded_r;
  logic [     SLOT_W-1:0] job_slot_r;
  logic [VEC_COUNT_W-1:0] vec_left_r;

  // Burst being assembled
  logic [BEAT_ADDR_W-1:0] bur_addr_r;
  logic [JOB_BEATS_W-1:0] bur_remain_r;
  logic [BURST_LEN_W-1:0] bur_len_r;
  logic                   len_ok_r;
  logic [BURST_LEN_W-1:0] bur_count_r;

  assign slot  = ptr_r[SLOT_W-1:0];
  assign avail = job_waiting(ptr_r, i_alloc_ptr, i_job_ready);
  assign o_ptr = ptr_r;

  // Write buffer and burst queue
  logic                        buf_push;
  logic       [AXI_DATA_W-1:0] buf_data;
  logic       [   COUNT_W-1:0] buf_count;
  llr_burst_t                  bfifo_r     [BURST_FIFO_DEPTH];
  logic       [ BFIFO_PTR_W:0] bfifo_wr_r;
  logic       [ BFIFO_PTR_W:0] bfifo_rd_r;
  logic       [ BFIFO_PTR_W:0] bfifo_count;
  logic                        bfifo_push;
  llr_burst_t                  bfifo_in;

  assign bfifo_count = bfifo_wr_r - bfifo_rd_r;

  // Record intake
  logic             pend_valid_r;
  logic [REC_W-1:0] pend_r;
  logic [REC_W-1:0] record;
  logic             vector_last;
  logic             writes_beat;
  logic             accept;
  logic             burst_done;

  always_comb begin
    for (int b = 0; b < O_TKEEP_W; b++) begin
      record[8*b+:8] = i_llr_tkeep[b] ? i_llr_tdata[8*b+:8] : 8'd0;
    end
  end

  assign vector_last = (vec_left_r == VEC_COUNT_W'(1));
  assign writes_beat = pend_valid_r || vector_last;

  // A record that completes a beat needs the burst length and room for the beat
  assign o_llr_tready = loaded_r && !i_soft_req &&
                        (!writes_beat || (len_ok_r && (32'(buf_count) < DEPTH) &&
                                          (32'(bfifo_count) < BURST_FIFO_DEPTH)));
  assign accept = i_llr_tvalid && o_llr_tready;
  assign buf_push = accept && writes_beat;
  assign buf_data = pend_valid_r ? {record, pend_r} : {REC_W'(0), record};
  assign burst_done = buf_push && (bur_count_r + BURST_LEN_W'(1) == bur_len_r);

  assign bfifo_push = burst_done;
  assign bfifo_in = '{
          burst: '{addr: bur_addr_r, len: bur_len_r},
          half: !pend_valid_r,
          job_last: (bur_remain_r == JOB_BEATS_W'(bur_len_r)),
          slot: job_slot_r
      };

  assign o_flags_set = accept;
  assign o_flags_slot = job_slot_r;
  assign o_flags = vec_flags_t'(i_llr_tuser[LLR_FLAGS_LSB+:$bits(vec_flags_t)]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r        <= '0;
      loaded_r     <= 1'b0;
      job_slot_r   <= '0;
      vec_left_r   <= '0;
      bur_addr_r   <= '0;
      bur_remain_r <= '0;
      bur_len_r    <= '0;
      len_ok_r     <= 1'b0;
      bur_count_r  <= '0;
      pend_valid_r <= 1'b0;
    end else begin
      if (!loaded_r && avail) begin
        if (i_job_legal[slot]) begin
          loaded_r     <= 1'b1;
          job_slot_r   <= slot;
          vec_left_r   <= i_jobs[slot].vectors;
          bur_addr_r   <= i_jobs[slot].llr_addr;
          bur_remain_r <= i_jobs[slot].llr_beats;
          bur_count_r  <= '0;
          len_ok_r     <= 1'b0;
        end
        ptr_r <= ptr_r + JOB_PTR_W'(1);
      end

      if (loaded_r && !len_ok_r) begin
        bur_len_r <= burst_len(bur_addr_r[PAGE_OFF_W-1:0], bur_remain_r);
        len_ok_r  <= 1'b1;
      end

      if (accept) begin
        vec_left_r   <= vec_left_r - VEC_COUNT_W'(1);
        pend_valid_r <= !writes_beat;
        if (vector_last) begin
          loaded_r <= 1'b0;
        end
      end

      if (buf_push) begin
        if (burst_done) begin
          bur_count_r  <= '0;
          bur_addr_r   <= bur_addr_r + BEAT_ADDR_W'(bur_len_r);
          bur_remain_r <= bur_remain_r - JOB_BEATS_W'(bur_len_r);
          len_ok_r     <= 1'b0;
        end else begin
          bur_count_r <= bur_count_r + BURST_LEN_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && !writes_beat) begin
      pend_r <= record;
    end
  end

  ank_job_land #(
      .DEPTH(DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (buf_push),
      .i_data (buf_data),
      .o_valid(o_w_valid),
      .o_data (o_w_data),
      .i_pop  (o_w_valid && i_w_ready),
      .o_count(buf_count)
  );

  // Bursts waiting for their write address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bfifo_wr_r <= '0;
      bfifo_rd_r <= '0;
    end else begin
      if (bfifo_push) begin
        bfifo_wr_r <= bfifo_wr_r + (BFIFO_PTR_W + 1)'(1);
      end
      if (i_aw_grant) begin
        bfifo_rd_r <= bfifo_rd_r + (BFIFO_PTR_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bfifo_push) begin
      bfifo_r[bfifo_wr_r[BFIFO_PTR_W-1:0]] <= bfifo_in;
    end
  end

  llr_burst_t bfifo_head;

  assign bfifo_head = bfifo_r[bfifo_rd_r[BFIFO_PTR_W-1:0]];
  assign o_aw_req   = (bfifo_count != '0);
  assign o_aw_burst = bfifo_head.burst;
  assign o_aw_half  = bfifo_head.half;
  assign o_aw_slot  = bfifo_head.slot;

  // Responses per job
  logic [JOB_SLOTS-1:0][OUT_W-1:0] out_r;
  logic [JOB_SLOTS-1:0]            issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r    <= '0;
      issued_r <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        out_r[s] <= out_r[s] +
                    OUT_W'(i_aw_grant && (bfifo_head.slot == SLOT_W'(s))) -
                    OUT_W'(i_b_valid && (i_b_slot == SLOT_W'(s)));
        if (i_alloc && (i_alloc_ptr[SLOT_W-1:0] == SLOT_W'(s))) begin
          issued_r[s] <= 1'b0;
        end else if (i_aw_grant && bfifo_head.job_last && (bfifo_head.slot == SLOT_W'(s))) begin
          issued_r[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      o_job_done[s] = issued_r[s] && (out_r[s] == '0);
    end
  end

  assign o_err_set  = i_b_valid && i_b_err;
  assign o_err_slot = i_b_slot;

`ifndef SYNTHESIS
  a_grant_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_grant |-> o_aw_req);

  a_buffer_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(buf_count) <= DEPTH);

  a_burst_queue_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bfifo_count) <= BURST_FIFO_DEPTH);

  a_burst_length_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_push |-> len_ok_r);

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bfifo_push |-> (32'(bur_addr_r[PAGE_OFF_W-1:0]) + 32'(bur_len_r) <= PAGE_BEATS));

  a_half_beat_ends_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bfifo_push && !pend_valid_r |-> vector_last && (bur_remain_r == JOB_BEATS_W'(bur_len_r)));

  a_job_ends_with_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && vector_last |-> burst_done && (bur_remain_r == JOB_BEATS_W'(bur_len_r)));

  a_no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> (out_r[i_b_slot] != '0));

  // The core frames by count, so its tlast falls on the job's last vector
  a_tlast_on_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_llr_tlast == vector_last));

  a_no_input_in_soft_reset :
  assert property (@(posedge i_clk) i_soft_req |-> !o_llr_tready);
`endif

endmodule
