// Proof harness of the pilot list reader: marks on exactly the listed vectors, and reads within the count
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs outside the properties are left open
module fv_jobdma_list
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table: a slot taken, a descriptor in, the oldest job retired
    input logic       i_alloc,
    input logic       i_desc_in,
    input logic       i_desc_legal,
    input logic [3:0] i_desc_vectors_m1,
    input logic [3:0] i_desc_entries,
    input logic [7:0] i_desc_addr,
    input logic       i_retire,

    // Port grant, read data beats, the y reader taking a vector
    input logic                  i_grant,
    input logic                  i_rbeat,
    input logic                  i_rerr,
    input logic [LIST_PER_BEAT-1:0][4:0] i_rvector,
    input logic [LIST_PER_BEAT-1:0]      i_rhuge,
    input logic [LIST_PER_BEAT-1:0][3:0] i_rcode,
    input logic                  i_rspare,
    input logic                  i_y_take
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned QUEUE = 4;

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Entry values: small indices that lie below, at and above the vector
  // counts, indices with every upper bit set, any codes and a spare field
  logic [AXI_DATA_W-1:0] rdata;

  always_comb begin
    for (int e = 0; e < LIST_PER_BEAT; e++) begin
      rdata[LIST_ENTRY_W*e+:LIST_ENTRY_W] = {
        {16{i_rspare}}, {4{i_rcode[e]}}, {27{i_rhuge[e]}}, i_rvector[e]
      };
    end
  end

  // Job table of small jobs: 1 to 16 vectors and up to 15 list entries
  logic [JOB_PTR_W-1:0] alloc_ptr_r = '0;
  logic [JOB_PTR_W-1:0] desc_ptr_r = '0;
  logic [JOB_PTR_W-1:0] retire_ptr_r = '0;
  logic [JOB_SLOTS-1:0] ready_r = '0;
  logic [JOB_SLOTS-1:0] legal_r = '0;
  // Packed, so that the proof flow keeps them as registers
  logic [JOB_SLOTS-1:0][3:0] vectors_m1_r = '0;
  logic [JOB_SLOTS-1:0][3:0] entries_r = '0;
  logic [JOB_SLOTS-1:0][7:0] addr_r = '0;
  logic [JOB_PTR_W-1:0] jobs;
  logic                 alloc;
  logic                 desc_in;
  logic                 retire;
  job_t [JOB_SLOTS-1:0] table_jobs;

  assign jobs = alloc_ptr_r - retire_ptr_r;
  assign alloc = i_alloc && (32'(jobs) < JOB_SLOTS);
  assign desc_in = i_desc_in && (desc_ptr_r != alloc_ptr_r);

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      table_jobs[s] = '0;
      table_jobs[s].vectors = VEC_COUNT_W'(vectors_m1_r[s]) + VEC_COUNT_W'(1);
      table_jobs[s].list_addr = BEAT_ADDR_W'(addr_r[s]);
      table_jobs[s].list_entries = VEC_COUNT_W'(entries_r[s]);
      table_jobs[s].list_beats = JOB_BEATS_W'((5'(entries_r[s]) + 5'd7) >> 3);
      table_jobs[s].ctx.pilot = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r  <= '0;
      desc_ptr_r   <= '0;
      retire_ptr_r <= '0;
      ready_r      <= '0;
    end else begin
      if (alloc) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
        ready_r[alloc_ptr_r[SLOT_W-1:0]] <= 1'b0;
      end
      if (desc_in) begin
        desc_ptr_r <= desc_ptr_r + 1'b1;
        ready_r[desc_ptr_r[SLOT_W-1:0]] <= 1'b1;
        legal_r[desc_ptr_r[SLOT_W-1:0]] <= i_desc_legal;
        vectors_m1_r[desc_ptr_r[SLOT_W-1:0]] <= i_desc_vectors_m1;
        entries_r[desc_ptr_r[SLOT_W-1:0]] <= i_desc_entries;
        addr_r[desc_ptr_r[SLOT_W-1:0]] <= i_desc_addr;
      end
      if (retire) begin
        retire_ptr_r <= retire_ptr_r + 1'b1;
      end
    end
  end

  // y reader: walks the legal jobs and takes their vectors in order, a
  // vector only once the list reader knows whether it is a pilot
  logic [  JOB_PTR_W-1:0] y_ptr_r = '0;
  logic [VEC_COUNT_W-1:0] y_vector_r = '0;
  logic [     SLOT_W-1:0] y_slot;
  logic                   y_avail;
  logic                   y_accept;
  logic                   y_last;
  logic                   known;
  logic                   pilot;
  logic [LIST_CODES_W-1:0] codes;

  assign y_slot = y_ptr_r[SLOT_W-1:0];
  assign y_avail = job_waiting(y_ptr_r, alloc_ptr_r, ready_r);
  assign y_accept = i_y_take && y_avail && legal_r[y_slot] && known;
  assign y_last = (y_vector_r == VEC_COUNT_W'(vectors_m1_r[y_slot]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y_ptr_r    <= '0;
      y_vector_r <= '0;
    end else if (y_avail && !legal_r[y_slot]) begin
      y_ptr_r <= y_ptr_r + 1'b1;
    end else if (y_accept) begin
      y_vector_r <= y_last ? '0 : y_vector_r + 1'b1;
      if (y_last) begin
        y_ptr_r <= y_ptr_r + 1'b1;
      end
    end
  end

  // Reader under proof
  logic                   req;
  burst_t                 burst;
  logic                   grant;
  logic                   rlast;
  logic   [JOB_PTR_W-1:0] issue_ptr;
  logic   [JOB_PTR_W-1:0] stream_ptr;

  assign grant = i_grant && req;

  ank_job_lread #(
      .DEPTH(DEPTH)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_ptr  (alloc_ptr_r),
      .i_retire_ptr (retire_ptr_r),
      .i_job_ready  (ready_r),
      .i_job_legal  (legal_r & ready_r),
      .i_jobs       (table_jobs),
      .o_req        (req),
      .o_burst      (burst),
      .i_grant      (grant),
      .i_r_valid    (i_rbeat),
      .i_r_data     (rdata),
      .i_r_err      (i_rerr),
      .i_r_last     (rlast),
      .o_err_set    (),
      .o_err_slot   (),
      .o_skip_set   (),
      .o_skip_slot  (),
      .o_issue_ptr  (issue_ptr),
      .o_stream_ptr (stream_ptr),
      .i_y_ptr      (y_ptr_r),
      .i_y_vector   (y_vector_r),
      .i_y_accept   (y_accept),
      .o_y_known    (known),
      .o_y_pilot    (pilot),
      .o_y_codes    (codes)
  );

  assign retire = i_retire && (jobs != '0) && ready_r[retire_ptr_r[SLOT_W-1:0]] &&
                  (issue_ptr != retire_ptr_r) && (stream_ptr != retire_ptr_r) &&
                  (y_ptr_r != retire_ptr_r);

  // Memory: the beats of granted bursts return in order, the last one with RLAST
  logic [COUNT_W-1:0] beats_r = '0;
  logic [COUNT_W-1:0] first_len_r = '0;
  logic [COUNT_W-1:0] second_len_r = '0;
  logic [        1:0] bursts_r = '0;
  logic [COUNT_W-1:0] sent_r = '0;

  assign rlast = i_rbeat && (sent_r + 1'b1 == first_len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bursts_r <= '0;
      sent_r   <= '0;
    end else begin
      if (i_rbeat) begin
        sent_r <= rlast ? '0 : sent_r + 1'b1;
      end
      case ({grant, rlast})
        2'b10: begin
          if (bursts_r == 2'd0) first_len_r <= COUNT_W'(burst.len);
          else second_len_r <= COUNT_W'(burst.len);
          bursts_r <= bursts_r + 1'b1;
        end
        2'b01: begin
          first_len_r <= second_len_r;
          bursts_r    <= bursts_r - 1'b1;
        end
        2'b11: begin
          if (bursts_r == 2'd1) first_len_r <= COUNT_W'(burst.len);
          else begin
            first_len_r  <= second_len_r;
            second_len_r <= COUNT_W'(burst.len);
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rbeat) begin
      assume (bursts_r != '0);
    end
  end

  // Reference walk of the lists, fed by its own copy of the beats in the
  // order they came and stepped once for each entry the reader examines
  typedef struct packed {
    logic                     err;
    logic [LIST_PER_BEAT-1:0][LIST_ENTRY_W-1:0] entries;
  } beat_t;

  beat_t [QUEUE-1:0]       beats_q = '0;
  logic [2:0]              q_count_r = '0;
  logic [2:0]              ref_entry_r = '0;
  logic [4:0]              ref_left_r = '0;
  logic                    ref_any_r = 1'b0;
  logic [LIST_VECTOR_W-1:0] ref_last_r = '0;
  logic                    ref_ended_r = 1'b0;
  logic                    ref_valid_r = 1'b0;
  logic [LIST_VECTOR_W-1:0] ref_vector_r = '0;
  logic [LIST_CODES_W-1:0] ref_codes_r = '0;
  logic                    ref_extra_r = 1'b0;
  logic [LIST_ENTRY_W-1:0] ref_next;
  logic                    ref_err;
  logic                    ref_take;
  logic                    ref_pop;
  logic                    ref_step;
  logic [VEC_COUNT_W-1:0]  list_vectors;

  assign ref_step = dut.examine;
  always_comb begin
    ref_next = '0;
    for (int e = 0; e < LIST_PER_BEAT; e++) begin
      if (ref_entry_r == 3'(e)) ref_next = beats_q[0].entries[e];
    end
  end
  assign ref_err = beats_q[0].err;
  assign list_vectors = table_jobs[dut.slot].vectors;
  assign ref_take = ref_step && !ref_ended_r && !ref_err &&
                    (ref_next[LIST_VECTOR_W-1:0] < LIST_VECTOR_W'(list_vectors)) &&
                    (!ref_any_r || (ref_next[LIST_VECTOR_W-1:0] > ref_last_r));
  assign ref_pop = ref_step && ((ref_left_r == 5'd1) || (ref_entry_r == 3'd7));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_count_r   <= '0;
      ref_entry_r <= '0;
      ref_valid_r <= 1'b0;
      ref_extra_r <= 1'b0;
    end else begin
      // the copy of the landing buffer
      if (ref_pop) begin
        for (int k = 0; k + 1 < QUEUE; k++) beats_q[k] <= beats_q[k+1];
      end
      for (int k = 0; k < QUEUE; k++) begin
        if (i_rbeat && (q_count_r - 3'(ref_pop) == 3'(k))) begin
          beats_q[k] <= '{err: i_rerr, entries: rdata};
        end
      end
      q_count_r <= q_count_r + 3'(i_rbeat) - 3'(ref_pop);

      // a new job of the walk starts with its own count
      if (!dut.loaded_r) begin
        ref_left_r  <= 5'(entries_r[dut.slot]);
        ref_any_r   <= 1'b0;
        ref_ended_r <= 1'b0;
        ref_entry_r <= '0;
      end else if (ref_step) begin
        ref_left_r  <= ref_left_r - 1'b1;
        ref_entry_r <= ref_pop ? '0 : ref_entry_r + 1'b1;
        if (ref_err) ref_ended_r <= 1'b1;
      end

      // the entry the reference walk has taken and the y reader not yet used
      if (ref_take) begin
        ref_any_r    <= 1'b1;
        ref_last_r   <= ref_next[LIST_VECTOR_W-1:0];
        ref_valid_r  <= 1'b1;
        ref_vector_r <= ref_next[LIST_VECTOR_W-1:0];
        ref_codes_r  <= ref_next[LIST_VECTOR_W+:LIST_CODES_W];
        ref_extra_r  <= ref_valid_r && !(y_accept && pilot);
      end else if (y_accept && pilot) begin
        ref_valid_r <= 1'b0;
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // a vector of a job with a list carries the mark exactly when the
      // reference walk has taken an entry of its index, with that entry's codes
      assert (!ref_extra_r);
      if (y_accept) begin
        assert (pilot == (ref_valid_r && (ref_vector_r == LIST_VECTOR_W'(y_vector_r)) &&
                          (dut.ptr_r == y_ptr_r) && dut.loaded_r));
        assert (!pilot || (codes == ref_codes_r));
      end

      // a job's last vector leaves no taken entry behind
      if (y_accept && y_last && (entries_r[y_slot] != '0)) begin
        assert (!ref_valid_r || pilot);
      end

      // the reader examines at most the job's count of entries, reads only
      // inside the list, and its landing buffer matches the copy
      assert (!ref_step || (ref_left_r != '0));
      assert (!grant || ((burst.addr >= table_jobs[dut.u_issue.req_ptr_r[SLOT_W-1:0]].list_addr) &&
                         (32'(burst.addr) + 32'(burst.len) <=
                          32'(table_jobs[dut.u_issue.req_ptr_r[SLOT_W-1:0]].list_addr) +
                          32'(table_jobs[dut.u_issue.req_ptr_r[SLOT_W-1:0]].list_beats))));
      assert (!ref_step || (q_count_r != '0));
      assert (32'(q_count_r) <= QUEUE);
    end
  end

  // Reached: a marked vector after a skipped entry, a list that ends in an
  // error, and a marked vector of a later job
  logic skipped_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!dut.loaded_r) begin
      skipped_r <= 1'b0;
    end else if (ref_step && !ref_take && !ref_ended_r && !ref_err) begin
      skipped_r <= 1'b1;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      cover (y_accept && pilot && skipped_r);
      cover (y_accept && y_last && ref_ended_r);
      cover (y_accept && pilot && (y_ptr_r != '0));
    end
  end

endmodule
