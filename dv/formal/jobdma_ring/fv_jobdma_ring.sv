// Proof harness of the ring registers and the retire unit with a job table and soft resets
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs outside the properties are left open
module fv_jobdma_ring
  import ank_pkg::*;
#(
    // Pointers of the context push, the H, y, prior and list readers' issue
    // and stream sides and the LLR writer
    parameter int unsigned UNITS = 10,
    parameter int unsigned PRIOR_STREAM = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // Software
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic                  i_soft_start,

    // Fetcher, descriptor data, unit pointers, prior errors and LLR writer
    input logic              i_fetch_try,
    input logic              i_desc_in,
    input logic              i_desc_illegal,
    input logic              i_desc_err,
    input logic              i_desc_apriori,
    input logic [ UNITS-1:0] i_unit_step,
    input logic              i_prior_err_set,
    input logic [SLOT_W-1:0] i_prior_err_slot,
    input logic              i_llr_finish,
    input logic [SLOT_W-1:0] i_llr_slot,

    // Memory
    input logic i_aw_grant,
    input logic i_b_in,
    input logic i_drain_done
);

  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_SIZE = 12'h088;
  // Rings of up to 8 slots at base 0: a larger ring or another base only
  // renames the slots and shifts the status addresses
  localparam int unsigned RING_SLOTS_MAX = 8;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_HEAD = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_TAIL = 12'h090;
  localparam int unsigned RESET_W = $clog2(SOFT_RESET_CYCLES + 1);

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Soft reset as the register file runs it: pending until the DMA has
  // drained, then the data path reset for SOFT_RESET_CYCLES clocks, and the
  // request held one clock past the reset
  logic               pending_r = 1'b0;
  logic               soft_pending_r = 1'b0;
  logic [RESET_W-1:0] reset_count_r = '0;
  logic               dp_rst_n_r = 1'b0;
  logic               dp_rst_n;
  logic               soft_go;
  logic               soft_rst;
  logic               soft_req;
  logic               soft_end;

  assign soft_go  = soft_pending_r && i_drain_done && !pending_r;
  assign soft_rst = soft_go || (reset_count_r > RESET_W'(1));
  assign soft_req = soft_pending_r || (reset_count_r != '0);
  assign soft_end = (reset_count_r == RESET_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_pending_r <= 1'b0;
      reset_count_r  <= '0;
      dp_rst_n_r     <= 1'b0;
    end else begin
      dp_rst_n_r     <= !soft_rst;
      soft_pending_r <= (soft_pending_r || (i_soft_start && !soft_req)) && !soft_go;
      if (soft_go) begin
        reset_count_r <= RESET_W'(SOFT_RESET_CYCLES);
      end else if (reset_count_r != '0) begin
        reset_count_r <= reset_count_r - 1'b1;
      end
    end
  end

  assign dp_rst_n = i_rst_n && dp_rst_n_r;

  // Ring registers
  logic [ APB_DATA_W-1:0] ext_rdata;
  logic                   ext_err;
  logic                   enable;
  logic [BEAT_ADDR_W-1:0] base;
  logic [ RING_IDX_W-1:0] head;
  logic [ RING_IDX_W-1:0] fetch;
  logic                   ring_empty;
  logic                   issue_stop;
  logic                   alloc;
  logic                   retire;
  logic [  JOB_PTR_W-1:0] jobs;
  logic                   busy;

  ank_job_regs regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .o_ext_rdata    (ext_rdata),
      .o_ext_err      (ext_err),
      .i_soft_req     (soft_req),
      .i_soft_rst     (soft_rst),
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

  // Job table as the DMA keeps it
  logic [JOB_PTR_W-1:0] alloc_ptr_r = '0;
  logic [JOB_PTR_W-1:0] desc_ptr_r = '0;
  logic [JOB_PTR_W-1:0] retire_ptr;
  job_t [JOB_SLOTS-1:0] jobs_r;
  logic [JOB_SLOTS-1:0] ready_r = '0;
  logic [JOB_SLOTS-1:0] llr_done_r = '0;
  logic [   SLOT_W-1:0] desc_slot;

  assign jobs = alloc_ptr_r - retire_ptr;
  assign alloc = i_fetch_try && enable && !soft_req && (fetch != head) && (32'(jobs) < JOB_SLOTS);
  assign desc_slot = desc_ptr_r[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      alloc_ptr_r <= '0;
      desc_ptr_r  <= '0;
      ready_r     <= '0;
      llr_done_r  <= '0;
      jobs_r      <= '0;
    end else begin
      if (alloc) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
        jobs_r[alloc_ptr_r[SLOT_W-1:0]] <= '0;
        jobs_r[alloc_ptr_r[SLOT_W-1:0]].ring_idx <= fetch;
        ready_r[alloc_ptr_r[SLOT_W-1:0]] <= 1'b0;
        llr_done_r[alloc_ptr_r[SLOT_W-1:0]] <= 1'b0;
      end
      if (i_desc_in && (desc_ptr_r != alloc_ptr_r)) begin
        desc_ptr_r <= desc_ptr_r + 1'b1;
        ready_r[desc_slot] <= 1'b1;
        jobs_r[desc_slot].illegal <= i_desc_illegal;
        jobs_r[desc_slot].desc_err <= i_desc_err;
        jobs_r[desc_slot].ctx.apriori <= i_desc_apriori;
      end
      if (i_llr_finish && (32'(SLOT_W'(i_llr_slot - retire_ptr[SLOT_W-1:0])) < 32'(jobs)) &&
          ready_r[i_llr_slot] && !jobs_r[i_llr_slot].illegal && !jobs_r[i_llr_slot].desc_err) begin
        llr_done_r[i_llr_slot] <= 1'b1;
      end
    end
  end

  // Unit pointers, each walking the jobs whose descriptors are in, as the
  // DMA's units do. The retire unit's own gate must keep every job until all
  // of them are past it.
  logic [JOB_PTR_W-1:0] unit_ptr_r [UNITS];
  logic                 units_past;

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < UNITS; u++) begin
      if (!dp_rst_n) begin
        unit_ptr_r[u] <= '0;
      end else if (i_unit_step[u] && job_waiting(unit_ptr_r[u], alloc_ptr_r, ready_r)) begin
        unit_ptr_r[u] <= unit_ptr_r[u] + 1'b1;
      end
    end
  end

  always_comb begin
    units_past = 1'b1;
    for (int u = 0; u < UNITS; u++) begin
      if (unit_ptr_r[u] == retire_ptr) begin
        units_past = 1'b0;
      end
    end
  end

  // Prior read errors mark a job of the table that the prior stream has not
  // passed, because a job's records leave the landing buffer only after its
  // last read has returned
  logic [JOB_SLOTS-1:0] prior_err_r;
  logic                 prior_err_set;

  assign prior_err_set = i_prior_err_set &&
                         (JOB_PTR_W'(SLOT_W'(i_prior_err_slot - retire_ptr[SLOT_W-1:0])) < jobs) &&
                         (SLOT_W'(unit_ptr_r[PRIOR_STREAM] - retire_ptr) <=
                          SLOT_W'(i_prior_err_slot - retire_ptr[SLOT_W-1:0])) &&
                         (JOB_PTR_W'(unit_ptr_r[PRIOR_STREAM] - retire_ptr) < jobs);

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      prior_err_r <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (alloc && (alloc_ptr_r[SLOT_W-1:0] == SLOT_W'(s))) begin
          prior_err_r[s] <= 1'b0;
        end else if (prior_err_set && (i_prior_err_slot == SLOT_W'(s))) begin
          prior_err_r[s] <= 1'b1;
        end
      end
    end
  end

  // Retire unit
  logic                          status_req;
  logic        [BEAT_ADDR_W-1:0] status_addr;
  job_status_t                   status_word;
  logic                          grant;
  logic                          b_valid;

  ank_job_retire retire_unit (
      .i_clk         (i_clk),
      .i_rst_n       (dp_rst_n),
      .i_alloc_ptr   (alloc_ptr_r),
      .i_job_ready   (ready_r),
      .i_jobs        (jobs_r),
      .i_h_err       ('0),
      .i_y_err       ('0),
      .i_llr_err     ('0),
      .i_prior_err   (prior_err_r),
      .i_list_err    ('0),
      .i_pilot_err   ('0),
      .i_pilot       ('0),
      .i_flags       ('0),
      .i_llr_done    (llr_done_r),
      .i_base        (base),
      .i_push_ptr    (unit_ptr_r[0]),
      .i_h_issue_ptr (unit_ptr_r[1]),
      .i_h_stream_ptr(unit_ptr_r[2]),
      .i_y_issue_ptr (unit_ptr_r[3]),
      .i_y_stream_ptr(unit_ptr_r[4]),
      .i_p_issue_ptr (unit_ptr_r[5]),
      .i_p_stream_ptr(unit_ptr_r[6]),
      .i_l_issue_ptr (unit_ptr_r[8]),
      .i_l_stream_ptr(unit_ptr_r[9]),
      .i_llr_ptr     (unit_ptr_r[7]),
      .o_req         (status_req),
      .o_addr        (status_addr),
      .o_status      (status_word),
      .i_grant       (grant),
      .i_b_valid     (b_valid),
      .o_retire      (retire),
      .o_retire_ptr  (retire_ptr)
  );

  // Status writes: no address during a soft reset, one response per write
  assign grant = i_aw_grant && status_req && !soft_req;
  assign b_valid = i_b_in && pending_r;
  assign busy = (jobs != '0) || pending_r || grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (grant) begin
      pending_r <= 1'b1;
    end else if (b_valid) begin
      pending_r <= 1'b0;
    end
  end

  // Expected ring state from the specification: RING_TAIL advances by one
  // slot with every status response and takes RING_HEAD, with the writes of
  // its last clock, when the soft reset ends
  logic [RING_IDX_W-1:0] size_r = '0;
  logic [RING_IDX_W-1:0] tail_r = '0;
  logic [RING_IDX_W-1:0] tail_next;
  logic [RING_IDX_W-1:0] head_next;
  logic                  setup;
  logic                  setup_r = 1'b0;
  logic                  write_head;
  logic                  write_size;
  logic [APB_ADDR_W-1:0] paddr_r = '0;
  logic                  pwrite_r = 1'b0;
  logic [APB_DATA_W-1:0] pwdata_r = '0;

  assign setup = i_psel && !i_penable;
  assign tail_next = (tail_r == size_r) ? '0 : tail_r + 1'b1;
  assign write_size = setup && i_pwrite && (i_paddr == ADDR_RING_SIZE);
  assign write_head = setup && i_pwrite && (i_paddr == ADDR_RING_HEAD) &&
                      (i_pwdata[RING_IDX_W-1:0] <= size_r);
  assign head_next = (i_psel && i_penable && i_pwrite && (i_paddr == ADDR_RING_HEAD) &&
                      (i_pwdata[RING_IDX_W-1:0] <= size_r)) ? i_pwdata[RING_IDX_W-1:0] : head;

  function automatic logic [RING_IDX_W:0] ring_distance(
      logic [RING_IDX_W-1:0] from, logic [RING_IDX_W-1:0] to, logic [RING_IDX_W-1:0] size);
    return (to >= from) ? {1'b0, to} - {1'b0, from} : {1'b0, to} + {1'b0, size} + 1'b1 - {1'b0, from};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_r  <= '0;
      tail_r  <= '0;
      setup_r <= 1'b0;
    end else begin
      setup_r  <= setup;
      paddr_r  <= i_paddr;
      pwrite_r <= i_pwrite;
      pwdata_r <= i_pwdata;
      if (i_psel && i_penable && i_pwrite && (i_paddr == ADDR_RING_SIZE)) begin
        size_r <= i_pwdata[RING_IDX_W-1:0];
      end
      if (soft_end) begin
        tail_r <= head_next;
      end else if (retire) begin
        tail_r <= tail_next;
      end
    end
  end

  // Software keeps APB timing, moves RING_HEAD only forward, and sets the size
  // only while the ring is idle at slot 0
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_penable || setup_r) begin
      assume (i_psel && i_penable && setup_r && (i_paddr == paddr_r) &&
              (i_pwrite == pwrite_r) && (i_pwdata == pwdata_r));
    end
    if (write_head) begin
      assume (ring_distance(tail_r, i_pwdata[RING_IDX_W-1:0], size_r) >=
              ring_distance(tail_r, head, size_r));
    end
    if (write_size || (i_psel && i_penable && i_pwrite && (i_paddr == ADDR_RING_SIZE))) begin
      assume (!enable && !busy && !soft_req && (head == '0) && (tail_r == '0));
      assume (i_pwdata[RING_IDX_W-1:0] < RING_SLOTS_MAX);
    end
    if (i_psel && i_pwrite && ((i_paddr == ADDR_RING_BASE_LO) || (i_paddr == ADDR_RING_BASE_HI))) begin
      assume (i_pwdata == '0);
    end
  end

  // Properties, outside the soft reset where RING_TAIL may follow RING_HEAD early
  always_comb begin
    if (started_r && i_rst_n) begin
      if (!soft_req) begin
        assert (!(setup && !i_pwrite && (i_paddr == ADDR_RING_TAIL)) ||
                (ext_rdata == APB_DATA_W'(tail_r)));
        assert (ring_distance(tail_r, fetch, size_r) <= ring_distance(tail_r, head, size_r));
      end
      assert (!retire || b_valid);
      assert (!grant || (status_addr == base + BEAT_ADDR_W'(tail_r)));
      assert (!grant || !pending_r);
      assert (!grant || ready_r[retire_ptr[SLOT_W-1:0]] && (jobs != '0));
      assert (!grant || jobs_r[retire_ptr[SLOT_W-1:0]].illegal ||
              jobs_r[retire_ptr[SLOT_W-1:0]].desc_err || llr_done_r[retire_ptr[SLOT_W-1:0]]);

      // a status write only once every unit pointer is past the job, so none
      // is left behind RING_TAIL, and it carries the job's PRIOR_ERR and EXTR
      assert (!grant || units_past);
      assert (!grant || (status_word.prior_err == prior_err_r[retire_ptr[SLOT_W-1:0]]));
      assert (!grant || (status_word.extr == (jobs_r[retire_ptr[SLOT_W-1:0]].ctx.apriori &&
                                              !jobs_r[retire_ptr[SLOT_W-1:0]].illegal &&
                                              !jobs_r[retire_ptr[SLOT_W-1:0]].desc_err)));
      for (int u = 0; u < UNITS; u++) begin
        assert (JOB_PTR_W'(unit_ptr_r[u] - retire_ptr) <= jobs);
      end
    end
  end

  // Lemmas that make the properties inductive: the table holds the jobs from
  // RING_TAIL on in ring order, and the retire unit's state is the status
  // write in flight. They hold outside the reset clocks of a soft reset.
  function automatic logic [RING_IDX_W-1:0] ring_add(
      logic [RING_IDX_W-1:0] from, logic [JOB_PTR_W:0] count, logic [RING_IDX_W-1:0] size);
    logic [RING_IDX_W:0] sum;
    sum = {1'b0, from} + (RING_IDX_W + 1)'(count);
    return (sum > {1'b0, size}) ? RING_IDX_W'(sum - {1'b0, size} - 1'b1) : sum[RING_IDX_W-1:0];
  endfunction

  logic [SLOT_W-1:0] oldest;

  assign oldest = retire_ptr[SLOT_W-1:0];

  always_comb begin
    if (started_r && i_rst_n && dp_rst_n && (reset_count_r == '0)) begin
      assert (regs.tail_r == tail_r);
      assert (regs.size_r == size_r);
      assert (!(soft_req && regs.cancelled_r));
      assert ((tail_r <= size_r) && (head <= size_r));
      assert (32'(jobs) <= JOB_SLOTS);
      assert (32'(jobs) <= 32'(size_r));
      assert (ring_distance(tail_r, fetch, size_r) <= ring_distance(tail_r, head, size_r));
      assert (fetch == ring_add(tail_r, (JOB_PTR_W + 1)'(jobs), size_r));
      for (int k = 0; k < JOB_SLOTS; k++) begin
        if (k < 32'(jobs)) begin
          assert (jobs_r[SLOT_W'(retire_ptr+JOB_PTR_W'(k))].ring_idx ==
                  ring_add(tail_r, (JOB_PTR_W + 1)'(k), size_r));
        end
      end
      assert (JOB_PTR_W'(desc_ptr_r - retire_ptr) <= jobs);
      for (int k = 0; k < JOB_SLOTS; k++) begin
        if (k < 32'(JOB_PTR_W'(desc_ptr_r - retire_ptr))) begin
          assert (ready_r[SLOT_W'(retire_ptr+JOB_PTR_W'(k))]);
        end else if (k < 32'(jobs)) begin
          assert (!ready_r[SLOT_W'(retire_ptr+JOB_PTR_W'(k))]);
          assert (!llr_done_r[SLOT_W'(retire_ptr+JOB_PTR_W'(k))]);
        end
      end
      assert (retire_unit.wait_b_r == pending_r);
      assert (!(retire_unit.req_r && pending_r));
      assert (!(retire_unit.req_r || pending_r) || (jobs != '0));
      // RING_BASE writes take effect during a soft reset, when no status
      // write can be granted
      assert (soft_req || !(retire_unit.req_r || pending_r) ||
              (retire_unit.addr_r == base + BEAT_ADDR_W'(tail_r)));
      assert (!(retire_unit.req_r || pending_r) || ((desc_ptr_r != retire_ptr) && ready_r[oldest] &&
              (jobs_r[oldest].illegal || jobs_r[oldest].desc_err || llr_done_r[oldest])));
      assert (!retire_unit.req_r || (ready_r[oldest] && (jobs_r[oldest].illegal ||
              jobs_r[oldest].desc_err || llr_done_r[oldest])));
      for (int u = 0; u < UNITS; u++) begin
        assert (JOB_PTR_W'(unit_ptr_r[u] - retire_ptr) <= JOB_PTR_W'(desc_ptr_r - retire_ptr));
      end
      assert (!(retire_unit.req_r || pending_r) || units_past);
      assert (!(retire_unit.req_r || pending_r) ||
              ((retire_unit.status_r.prior_err == prior_err_r[oldest]) &&
               (retire_unit.status_r.extr == (jobs_r[oldest].ctx.apriori &&
                                              !jobs_r[oldest].illegal &&
                                              !jobs_r[oldest].desc_err))));
    end
  end

  // Lemmas of the reset clocks. The data path reset starts with the soft
  // reset's count at SOFT_RESET_CYCLES and has emptied the job table one clock
  // later. A data path reset with the count at zero is the clock after a block
  // reset, where every register holds its reset value.
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (reset_count_r <= RESET_W'(SOFT_RESET_CYCLES));
      assert (!(soft_pending_r && (reset_count_r != '0)));
      assert (regs.base_r == '0);
      assert (regs.size_r == size_r);
      assert (32'(size_r) < RING_SLOTS_MAX);
      assert ((tail_r <= size_r) && (head <= size_r));
      if (reset_count_r != '0) begin
        assert (!dp_rst_n_r && !pending_r && !enable);
        assert (regs.cancelled_r);
        assert ((regs.tail_r == head) && (fetch == head));
        assert (!retire_unit.wait_b_r);
      end
      if ((reset_count_r != '0) && (reset_count_r < RESET_W'(SOFT_RESET_CYCLES))) begin
        assert ((alloc_ptr_r == '0) && (desc_ptr_r == '0) && (retire_ptr == '0));
        assert ((ready_r == '0) && (llr_done_r == '0) && (prior_err_r == '0));
        assert (!retire_unit.req_r);
        for (int u = 0; u < UNITS; u++) begin
          assert (unit_ptr_r[u] == '0);
        end
      end
      if ((reset_count_r == '0) && !dp_rst_n_r) begin
        assert (!soft_pending_r && !pending_r && !enable && !regs.cancelled_r);
        assert ((size_r == '0) && (tail_r == '0) && (head == '0) && (regs.tail_r == '0));
        assert (fetch == '0);
        assert ((alloc_ptr_r == '0) && (desc_ptr_r == '0) && (retire_ptr == '0));
        assert ((ready_r == '0) && (llr_done_r == '0) && (prior_err_r == '0));
        assert (!retire_unit.req_r && !retire_unit.wait_b_r);
        for (int u = 0; u < UNITS; u++) begin
          assert (unit_ptr_r[u] == '0);
        end
      end
    end
  end

  // Reached: a wrap of a three-slot ring, a retire during the drain, and a
  // status write with PRIOR_ERR and EXTR
  logic wrapped_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (retire && (tail_r == size_r) && (size_r == 12'd2)) begin
      wrapped_r <= 1'b1;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      cover (wrapped_r && retire);
      cover (soft_req && retire);
      cover (grant && status_word.prior_err && status_word.extr);
    end
  end

endmodule
