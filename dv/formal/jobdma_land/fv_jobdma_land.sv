// Proof harness of a DMA reader's burst issue against its landing buffer and the read limit
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs outside the properties are left open
module fv_jobdma_land
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH          = 20,
    parameter int unsigned BURSTS_OUT_MAX = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [JOB_PTR_W-1:0]                  i_alloc_ptr,
    input logic [JOB_SLOTS-1:0]                  i_job_ready,
    input logic [JOB_SLOTS-1:0]                  i_job_legal,
    input logic [JOB_SLOTS-1:0][BEAT_ADDR_W-1:0] i_job_addr,
    input logic [JOB_SLOTS-1:0][JOB_BEATS_W-1:0] i_job_beats,

    // Issue permit, hold, port grant, read data beats and bursts ending,
    // beats leaving the buffer
    input logic i_allow,
    input logic i_hold,
    input logic i_grant,
    input logic i_rbeat,
    input logic i_rlast,
    input logic i_beat_done
);

  localparam int unsigned COUNT_W = 10;

  logic                   req;
  burst_t                 burst;
  logic   [   SLOT_W-1:0] head_slot;
  logic   [JOB_PTR_W-1:0] issue_ptr;
  logic   [JOB_PTR_W-1:0] granted_ptr;
  logic                   grant;

  assign grant = i_grant && req;

  ank_job_rdissue #(
      .DEPTH         (DEPTH),
      .BURSTS_OUT_MAX(BURSTS_OUT_MAX)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_ptr  (i_alloc_ptr),
      .i_job_ready  (i_job_ready),
      .i_job_legal  (i_job_legal),
      .i_job_addr   (i_job_addr),
      .i_job_beats  (i_job_beats),
      .o_req        (req),
      .o_burst      (burst),
      .i_grant      (grant),
      .i_allow      (i_allow),
      .i_hold       (i_hold),
      .i_rlast      (i_rlast),
      .o_head_slot  (head_slot),
      .i_beat_done  (i_beat_done),
      .o_ptr        (issue_ptr),
      .o_granted_ptr(granted_ptr)
  );

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Beats granted and not yet returned, beats held in the landing buffer and
  // bursts in flight, all counted at the unit's ports
  logic [COUNT_W-1:0] outstanding_r = '0;
  logic [COUNT_W-1:0] held_r = '0;
  logic [COUNT_W-1:0] bursts_r = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      held_r        <= '0;
      bursts_r      <= '0;
    end else begin
      outstanding_r <= outstanding_r + (grant ? COUNT_W'(burst.len) : '0) - COUNT_W'(i_rbeat);
      held_r        <= held_r + COUNT_W'(i_rbeat) - COUNT_W'(i_beat_done);
      bursts_r      <= bursts_r + COUNT_W'(grant) - COUNT_W'(i_rlast);
    end
  end

  // Issue permit of the last clock
  logic allow_r = 1'b0;

  always_ff @(posedge i_clk) begin
    allow_r <= i_allow;
  end

  // A legal job waiting under the hold, and the pointer in that clock
  logic                 waiting_r = 1'b0;
  logic [JOB_PTR_W-1:0] ptr_r = '0;

  always_ff @(posedge i_clk) begin
    waiting_r <= i_rst_n && i_hold && !dut.active_r && job_waiting(
        issue_ptr, i_alloc_ptr, i_job_ready
    ) && i_job_legal[issue_ptr[SLOT_W-1:0]];
    ptr_r <= issue_ptr;
  end

  // Data only for beats asked for, a burst ends on a beat, only held beats
  // leave, and a legal job has at least one beat
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rbeat) begin
      assume (outstanding_r != '0);
    end
    if (i_rlast) begin
      assume (i_rbeat && (bursts_r != '0));
    end
    if (i_beat_done) begin
      assume (held_r != '0);
    end
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (i_job_ready[s] && i_job_legal[s]) begin
        assume (i_job_beats[s] != '0);
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // the beats in flight and the beats held never exceed the landing buffer
      assert (32'(outstanding_r) + 32'(held_r) <= DEPTH);
      assert (!grant || (32'(outstanding_r) + 32'(held_r) + 32'(burst.len) <= DEPTH));
      assert (32'(bursts_r) <= BURSTS_OUT_MAX);

      // a burst goes out only while the issue is allowed
      assert (!req || i_allow);

      // every burst is 1 to 16 beats and stays in its 4 KB page
      assert (!req || ((burst.len != '0) && (32'(burst.len) <= BURST_BEATS_MAX)));
      assert (!req || (32'(burst.addr[PAGE_OFF_W-1:0]) + 32'(burst.len) <= PAGE_BEATS));

      // a held legal job is not taken, and the granted pointer rests on the
      // job being cut or, with no burst left, on the walk
      assert (!waiting_r || (issue_ptr == ptr_r));
      assert ((dut.active_r || dut.req_r) || (granted_ptr == issue_ptr));
      assert (!(dut.active_r && !dut.req_r) || (granted_ptr == issue_ptr - 1'b1));

      // lemma: the unit's own reservation is what the ports show
      assert (32'(dut.reserved_r) == 32'(outstanding_r) + 32'(held_r));
      assert (32'(dut.out_r) == 32'(bursts_r));
    end
  end

  // Reached: a full landing buffer, the burst limit and a grant right after a
  // clock without the permit
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (32'(outstanding_r) + 32'(held_r) == DEPTH);
      cover (32'(bursts_r) == BURSTS_OUT_MAX);
      cover (grant && !allow_r);
      cover (waiting_r && (JOB_PTR_W'(issue_ptr - granted_ptr) >= JOB_PTR_W'(2)));
    end
  end

endmodule
