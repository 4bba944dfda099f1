// Pilot list properties of the DMA for simulation, bound into ank_jobdma
module jobdma_list_sva
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_dp_rst_n,

    input job_t [JOB_SLOTS-1:0] i_jobs,

    // List bursts as granted, with the job they belong to
    input logic                   i_l_grant,
    input burst_t                 i_l_burst,
    input logic [  JOB_PTR_W-1:0] i_l_burst_ptr,

    // Entries as the list reader examines and takes them
    input logic                     i_examine,
    input logic                     i_take,
    input logic [ LIST_VECTOR_W-1:0] i_entry_vector,
    input logic [  LIST_CODES_W-1:0] i_entry_codes,
    input logic                     i_loaded,
    input logic [      SLOT_W-1:0] i_list_slot,

    // y vectors as the core takes them
    input logic                          i_y_accept,
    input logic [        SLOT_W-1:0]     i_y_slot,
    input logic [   VEC_COUNT_W-1:0]     i_y_vector,
    input logic                          i_y_last,
    input logic [y_tuser_w(4)-1:0]       i_y_tuser
);

  // Every list burst lies inside its job's list
  a_list_burst_in_list :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   i_l_grant |-> (i_l_burst.addr >= i_jobs[i_l_burst_ptr[SLOT_W-1:0]].list_addr) &&
                   (64'(i_l_burst.addr) + 64'(i_l_burst.len) <=
                    64'(i_jobs[i_l_burst_ptr[SLOT_W-1:0]].list_addr) +
                    64'(i_jobs[i_l_burst_ptr[SLOT_W-1:0]].list_beats)));

  // The reader examines at most the job's count of entries
  int unsigned examined;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n || !i_loaded) begin
      examined <= 0;
    end else begin
      examined <= examined + int'(i_examine);
    end
  end

  a_list_within_count :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   i_examine |-> i_loaded && (examined < int'(i_jobs[i_list_slot].list_entries)));

  // Entries taken but not yet used, in order. A y vector carries the mark
  // exactly when its index is the oldest of them, with that entry's codes,
  // and a job's last vector leaves none behind.
  typedef struct packed {
    logic [LIST_VECTOR_W-1:0] vector;
    logic [LIST_CODES_W-1:0]  codes;
  } taken_t;

  taken_t taken[$];
  logic   mark;
  logic   y_list;
  logic   due;

  // The list reader can run ahead onto a later job while y is still on a job without a list
  assign mark   = i_y_tuser[PILOT_MARK_BIT];
  assign y_list = (i_jobs[i_y_slot].list_beats != '0);

  always_comb begin
    due = 1'b0;
    if (y_list && (taken.size() > 0)) begin
      due = (taken[0].vector == LIST_VECTOR_W'(i_y_vector));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      taken.delete();
    end else begin
      if (i_y_accept && mark && (taken.size() > 0)) begin
        void'(taken.pop_front());
      end
      if (i_take) begin
        taken.push_back('{vector: i_entry_vector, codes: i_entry_codes});
      end
    end
  end

  a_mark_exactly_at_entry :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) i_y_accept |-> (mark == due));

  a_mark_codes :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   i_y_accept && mark |-> (i_y_tuser[PILOT_CODE_BASE+:LIST_CODES_W] == taken[0].codes));

  a_no_entry_left_at_last :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   i_y_accept && i_y_last && y_list |-> (taken.size() == int'(mark)));

  a_taken_below_count :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   i_take |-> (32'(i_entry_vector) < 32'(i_jobs[i_list_slot].vectors)));

endmodule
