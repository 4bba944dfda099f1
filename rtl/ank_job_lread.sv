// Pilot list reader of the DMA: list bursts into the landing buffer, one entry a clock to the y reader.
//
// Only legal PILOT jobs with a nonzero count have a list, so both sides walk
// the table and pass over every other job. The stream side examines the
// entries of its job in order and keeps the last one taken in a head register,
// which the y reader compares with the index of its next vector. An entry is
// taken only if it lies above the last one taken and below the vector count,
// so the head is never behind the y reader. A failed beat ends the list.
module ank_job_lread
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH = L_LAND_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    input logic [JOB_PTR_W-1:0] i_alloc_ptr,
    input logic [JOB_PTR_W-1:0] i_retire_ptr,
    input logic [JOB_SLOTS-1:0] i_job_ready,
    input logic [JOB_SLOTS-1:0] i_job_legal,
    input job_t [JOB_SLOTS-1:0] i_jobs,

    // Read address and data
    output logic                    o_req,
    output burst_t                  o_burst,
    input  logic                    i_grant,
    input  logic                    i_r_valid,
    input  logic   [AXI_DATA_W-1:0] i_r_data,
    input  logic                    i_r_err,
    input  logic                    i_r_last,

    // Job errors: a failed list read and a skipped entry
    output logic              o_err_set,
    output logic [SLOT_W-1:0] o_err_slot,
    output logic              o_skip_set,
    output logic [SLOT_W-1:0] o_skip_slot,

    // Job pointers of the issue and the stream side
    output logic [JOB_PTR_W-1:0] o_issue_ptr,
    output logic [JOB_PTR_W-1:0] o_stream_ptr,

    // The y reader's next vector, and whether it is a pilot
    input  logic [   JOB_PTR_W-1:0] i_y_ptr,
    input  logic [ VEC_COUNT_W-1:0] i_y_vector,
    input  logic                    i_y_accept,
    output logic                    o_y_known,
    output logic                    o_y_pilot,
    output logic [LIST_CODES_W-1:0] o_y_codes
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 4);
  localparam int unsigned ENTRY_W = $clog2(LIST_PER_BEAT);
  localparam int unsigned KEPT_W = LIST_VECTOR_W + LIST_CODES_W;
  localparam int unsigned LAND_W = LIST_PER_BEAT * KEPT_W + 1;

  // Jobs that read a list
  logic [JOB_SLOTS-1:0] list_job;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      list_job[s] = i_job_legal[s] && (i_jobs[s].list_beats != '0);
    end
  end

  // Burst issue
  logic [JOB_SLOTS-1:0][BEAT_ADDR_W-1:0] job_addr;
  logic [JOB_SLOTS-1:0][JOB_BEATS_W-1:0] job_beats;
  logic                                  beat_done;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      job_addr[s]  = i_jobs[s].list_addr;
      job_beats[s] = i_jobs[s].list_beats;
    end
  end

  // Two bursts in flight cover the list's pace, one entry a clock at most
  ank_job_rdissue #(
      .DEPTH         (DEPTH),
      .BURSTS_OUT_MAX(2)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_ptr  (i_alloc_ptr),
      .i_job_ready  (i_job_ready),
      .i_job_legal  (list_job),
      .i_job_addr   (job_addr),
      .i_job_beats  (job_beats),
      .o_req        (o_req),
      .o_burst      (o_burst),
      .i_grant      (i_grant),
      .i_allow      (1'b1),
      .i_hold       (1'b0),
      .i_rlast      (i_r_valid && i_r_last),
      .o_head_slot  (o_err_slot),
      .i_beat_done  (beat_done),
      .o_ptr        (o_issue_ptr),
      .o_granted_ptr()
  );

  assign o_err_set = i_r_valid && i_r_err;

  // Landing buffer, each beat with its error bit. Bits 63:48 of an entry are
  // ignored, so we keep only the vector and the codes of each.
  logic                      land_valid;
  logic [      LAND_W-1:0] land_data;
  logic [     COUNT_W-1:0] land_count;
  logic                      land_err;
  logic [LAND_W-2:0] kept;

  always_comb begin
    for (int e = 0; e < LIST_PER_BEAT; e++) begin
      kept[KEPT_W*e+:KEPT_W] = i_r_data[LIST_ENTRY_W*e+:KEPT_W];
    end
  end

  ank_job_land #(
      .DEPTH(DEPTH),
      .WIDTH(LAND_W)
  ) u_land (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_r_valid),
      .i_data ({i_r_err, kept}),
      .o_valid(land_valid),
      .o_data (land_data),
      .i_pop  (beat_done),
      .o_count(land_count)
  );

  assign land_err = land_data[LAND_W-1];

  // Stream side
  logic [    JOB_PTR_W-1:0] ptr_r;
  logic [       SLOT_W-1:0] slot;
  logic                     avail;
  logic                     loaded_r;
  logic [  VEC_COUNT_W-1:0] left_r;
  logic [  VEC_COUNT_W-1:0] vectors_r;
  logic [       ENTRY_W-1:0] entry_r;
  logic                     ended_r;
  logic                     taken_any_r;
  logic [  VEC_COUNT_W-1:0] last_r;
  logic                     head_valid_r;
  logic [  VEC_COUNT_W-1:0] head_vector_r;
  logic [ LIST_CODES_W-1:0] head_codes_r;

  logic [       KEPT_W-1:0] entry;
  logic [LIST_VECTOR_W-1:0] entry_vector;
  logic                     in_range;
  logic                     above_last;
  logic                     pop;
  logic                     examine;
  logic                     take;
  logic                     drained;
  logic [    JOB_PTR_W-1:0] y_lead;
  logic [    JOB_PTR_W-1:0] own_lead;

  assign slot = ptr_r[SLOT_W-1:0];
  assign avail = job_waiting(ptr_r, i_alloc_ptr, i_job_ready);
  assign o_stream_ptr = ptr_r;

  always_comb begin
    entry = '0;
    for (int e = 0; e < LIST_PER_BEAT; e++) begin
      if (entry_r == ENTRY_W'(e)) begin
        entry = land_data[KEPT_W*e+:KEPT_W];
      end
    end
  end
  assign entry_vector = entry[LIST_VECTOR_W-1:0];
  assign in_range = (entry_vector < LIST_VECTOR_W'(vectors_r));
  assign above_last = !taken_any_r || (entry_vector > LIST_VECTOR_W'(last_r));

  // After an error the rest of the list is still popped, but nothing is taken
  assign examine = loaded_r && (left_r != '0) && land_valid && (ended_r || !head_valid_r || pop);
  assign take = examine && !ended_r && !land_err && in_range && above_last;
  assign beat_done = examine && ((left_r == VEC_COUNT_W'(1)) ||
                                 (entry_r == ENTRY_W'(LIST_PER_BEAT - 1)));

  assign o_skip_set = examine && !ended_r && !land_err && !take;
  assign o_skip_slot = slot;

  // The job is left only once the y reader has passed it, both counted from the oldest job
  assign y_lead = i_y_ptr - i_retire_ptr;
  assign own_lead = ptr_r - i_retire_ptr;
  assign drained = loaded_r && (left_r == '0) && !head_valid_r && (y_lead > own_lead);

  // y side: the job under the y reader has no list, or the head decides its next vector
  logic [SLOT_W-1:0] y_slot;
  logic              y_list;
  logic              y_here;

  assign y_slot = i_y_ptr[SLOT_W-1:0];
  assign y_list = list_job[y_slot];
  assign y_here = loaded_r && (ptr_r == i_y_ptr);
  assign o_y_known = !y_list || (y_here && (head_valid_r || ended_r || (left_r == '0)));
  assign o_y_pilot = y_list && y_here && head_valid_r && (head_vector_r == i_y_vector);
  assign o_y_codes = head_codes_r;
  assign pop = i_y_accept && o_y_pilot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r         <= '0;
      loaded_r      <= 1'b0;
      left_r        <= '0;
      vectors_r     <= '0;
      entry_r       <= '0;
      ended_r       <= 1'b0;
      taken_any_r   <= 1'b0;
      last_r        <= '0;
      head_valid_r  <= 1'b0;
      head_vector_r <= '0;
      head_codes_r  <= '0;
    end else begin
      if (!loaded_r && avail) begin
        if (list_job[slot]) begin
          loaded_r    <= 1'b1;
          left_r      <= i_jobs[slot].list_entries;
          vectors_r   <= i_jobs[slot].vectors;
          entry_r     <= '0;
          ended_r     <= 1'b0;
          taken_any_r <= 1'b0;
        end else begin
          ptr_r <= ptr_r + JOB_PTR_W'(1);
        end
      end

      if (examine) begin
        left_r  <= left_r - VEC_COUNT_W'(1);
        entry_r <= beat_done ? '0 : entry_r + ENTRY_W'(1);
        if (land_err) begin
          ended_r <= 1'b1;
        end
      end

      if (take) begin
        taken_any_r   <= 1'b1;
        last_r        <= VEC_COUNT_W'(entry_vector);
        head_valid_r  <= 1'b1;
        head_vector_r <= VEC_COUNT_W'(entry_vector);
        head_codes_r  <= entry[LIST_VECTOR_W+:LIST_CODES_W];
      end else if (pop) begin
        head_valid_r <= 1'b0;
      end

      if (drained) begin
        loaded_r <= 1'b0;
        ptr_r    <= ptr_r + JOB_PTR_W'(1);
      end
    end
  end

`ifndef SYNTHESIS
  a_landing_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(land_count) <= DEPTH);

  // Taken entries rise, so the head is never behind the y reader's vector
  a_head_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   y_here && head_valid_r |-> (head_vector_r >= i_y_vector));

  a_head_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   head_valid_r |-> (head_vector_r < vectors_r));

  a_take_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take && taken_any_r |-> (VEC_COUNT_W'(entry_vector) > last_r));

  a_no_pop_of_empty_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid_r);

  a_no_take_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ended_r |-> !take);

  a_pilot_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_y_pilot |-> o_y_known);

  a_examine_within_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) examine |-> (left_r != '0));
`endif

endmodule
