// Proof harness of the prior reader: bursts, landing room, bursts in flight and jobs without priors
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs outside the properties are left open
module fv_jobdma_pread
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_req,

    // Job table: a slot taken, a descriptor in, the oldest job retired
    input logic       i_alloc,
    input logic       i_desc_in,
    input logic       i_desc_legal,
    input logic       i_desc_apriori,
    input logic [3:0] i_desc_tones_m1,
    input logic [1:0] i_desc_symbols_m1,
    input logic [7:0] i_desc_addr,
    input logic       i_retire,

    // Port grant, the hold, read data beats and bursts ending, the core taking a record
    input logic                  i_grant,
    input logic                  i_hold,
    input logic                  i_rbeat,
    input logic                  i_rlast,
    input logic                  i_rerr,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic                  i_tready
);

  localparam int unsigned COUNT_W = 10;
  localparam int unsigned BURSTS_OUT_MAX = 8;

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Job table as the DMA keeps it, with small jobs: up to 16 tones, 4 symbols
  // and buffers in the first 256 beats, so a buffer may cross a 4 KB line
  logic [JOB_PTR_W-1:0] alloc_ptr_r = '0;
  logic [JOB_PTR_W-1:0] desc_ptr_r = '0;
  logic [JOB_PTR_W-1:0] retire_ptr_r = '0;
  logic [JOB_SLOTS-1:0] ready_r = '0;
  logic [JOB_SLOTS-1:0] legal_r = '0;
  logic [JOB_SLOTS-1:0] apriori_r = '0;
  logic [          3:0] tones_m1_r        [JOB_SLOTS];
  logic [          1:0] symbols_m1_r      [JOB_SLOTS];
  logic [          7:0] addr_r            [JOB_SLOTS];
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
      logic [6:0] vectors;
      vectors = 7'(tones_m1_r[s]) * 7'(symbols_m1_r[s]) + 7'(tones_m1_r[s]) +
                7'(symbols_m1_r[s]) + 7'd1;
      table_jobs[s] = '0;
      table_jobs[s].ctx.apriori = apriori_r[s];
      table_jobs[s].ctx.tones_m1 = TONE_W'(tones_m1_r[s]);
      table_jobs[s].ctx.symbols_m1 = SYMBOL_W'(symbols_m1_r[s]);
      table_jobs[s].prior_addr = BEAT_ADDR_W'(addr_r[s]);
      table_jobs[s].prior_beats = apriori_r[s] ? JOB_BEATS_W'((vectors + 7'd1) >> 1) : '0;
      table_jobs[s].vectors = VEC_COUNT_W'(vectors);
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
        apriori_r[desc_ptr_r[SLOT_W-1:0]] <= i_desc_apriori;
        tones_m1_r[desc_ptr_r[SLOT_W-1:0]] <= i_desc_tones_m1;
        symbols_m1_r[desc_ptr_r[SLOT_W-1:0]] <= i_desc_symbols_m1;
        addr_r[desc_ptr_r[SLOT_W-1:0]] <= i_desc_addr;
      end
      if (retire) begin
        retire_ptr_r <= retire_ptr_r + 1'b1;
      end
    end
  end

  // Reader under proof
  logic                   req;
  burst_t                 burst;
  logic                   grant;
  logic                   err_set;
  logic   [   SLOT_W-1:0] err_slot;
  logic   [JOB_PTR_W-1:0] issue_ptr;
  logic   [JOB_PTR_W-1:0] stream_ptr;
  logic                   tvalid;
  logic   [O_TDATA_W-1:0] tdata;
  logic   [Y_TUSER_W-1:0] tuser;
  logic                   tlast;

  assign grant = i_grant && req && !i_soft_req;

  ank_job_pread #(
      .DEPTH(DEPTH)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_req    (i_soft_req),
      .i_alloc_ptr   (alloc_ptr_r),
      .i_job_ready   (ready_r),
      .i_job_legal   (legal_r & ready_r),
      .i_jobs        (table_jobs),
      .o_req         (req),
      .o_burst       (burst),
      .i_grant       (grant),
      .i_hold        (i_hold),
      .i_r_valid     (i_rbeat),
      .i_r_data      (i_rdata),
      .i_r_err       (i_rerr),
      .i_r_last      (i_rlast),
      .o_err_set     (err_set),
      .o_err_slot    (err_slot),
      .o_issue_ptr   (issue_ptr),
      .o_stream_ptr  (stream_ptr),
      .o_prior_tvalid(tvalid),
      .i_prior_tready(i_tready),
      .o_prior_tdata (tdata),
      .o_prior_tuser (tuser),
      .o_prior_tlast (tlast)
  );

  // The oldest job retires once both of the reader's pointers are past it
  assign retire = i_retire && (jobs != '0) && ready_r[retire_ptr_r[SLOT_W-1:0]] &&
                  (issue_ptr != retire_ptr_r) && (stream_ptr != retire_ptr_r);

  // Beats granted and not yet returned, beats held in the landing buffer and
  // bursts in flight, all counted at the unit's ports
  logic [COUNT_W-1:0] outstanding_r = '0;
  logic [COUNT_W-1:0] held_r = '0;
  logic [COUNT_W-1:0] bursts_r = '0;
  logic               pop;

  assign pop = dut.beat_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      held_r        <= '0;
      bursts_r      <= '0;
    end else begin
      outstanding_r <= outstanding_r + (grant ? COUNT_W'(burst.len) : '0) - COUNT_W'(i_rbeat);
      held_r        <= held_r + COUNT_W'(i_rbeat) - COUNT_W'(pop);
      bursts_r      <= bursts_r + COUNT_W'(grant) - COUNT_W'(i_rbeat && i_rlast);
    end
  end

  // Data only for beats asked for, a burst ends on a beat, no data during a
  // soft reset, and the job table as the DMA keeps it: a slot taken only
  // while one is free, its descriptor in order, and every slot held until its
  // job retires
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rbeat) begin
      assume ((outstanding_r != '0) && !i_soft_req);
    end
    if (i_rlast) begin
      assume (i_rbeat && (bursts_r != '0));
    end
  end

  function automatic logic in_table(logic [JOB_PTR_W-1:0] ptr);
    return JOB_PTR_W'(ptr - retire_ptr_r) < jobs;
  endfunction


  always_comb begin
    if (started_r && i_rst_n) begin
      // the beats in flight and the beats held never exceed the landing buffer
      assert (32'(outstanding_r) + 32'(held_r) <= DEPTH);
      assert (!grant || (32'(outstanding_r) + 32'(held_r) + 32'(burst.len) <= DEPTH));

      // at most 8 bursts of the reader in flight
      assert (32'(bursts_r) <= BURSTS_OUT_MAX);

      // every burst is 1 to 16 beats and stays in its 4 KB page
      assert (!req || ((burst.len != '0) && (32'(burst.len) <= BURST_BEATS_MAX)));
      assert (!req || (32'(burst.addr[PAGE_OFF_W-1:0]) + 32'(burst.len) <= PAGE_BEATS));

      // records only of legal jobs with APRIORI, and only while the job is in
      // the table
      assert (!tvalid || (in_table(
          stream_ptr
      ) && legal_r[stream_ptr[SLOT_W-1:0]] && apriori_r[stream_ptr[SLOT_W-1:0]]));

      // lemmas: the unit's own counts are what the ports show, and its
      // pointers stay in the table
      assert (32'(dut.u_issue.reserved_r) == 32'(outstanding_r) + 32'(held_r));
      assert (32'(dut.u_issue.out_r) == 32'(bursts_r));
      assert (32'(dut.u_land.count_r) == 32'(held_r));
      assert ((32'(dut.u_land.wptr_r) < DEPTH) && (32'(dut.u_land.rptr_r) < DEPTH));
      assert (32'(dut.u_land.count_r) == 32'(dut.u_land.ram_count_r) +
              32'(dut.u_land.queue_count_r) + 32'(dut.u_land.inflight_r));
      assert (dut.u_land.queue_count_r <= 2'd2);
      assert (JOB_PTR_W'(desc_ptr_r - retire_ptr_r) <= jobs);
      assert (JOB_PTR_W'(issue_ptr - retire_ptr_r) <= JOB_PTR_W'(desc_ptr_r - retire_ptr_r));
      assert (JOB_PTR_W'(stream_ptr - retire_ptr_r) <= JOB_PTR_W'(desc_ptr_r - retire_ptr_r));
      for (int k = 0; k < JOB_SLOTS; k++) begin
        if (k < 32'(JOB_PTR_W'(desc_ptr_r - retire_ptr_r))) begin
          assert (ready_r[SLOT_W'(retire_ptr_r+JOB_PTR_W'(k))]);
        end else if (k < 32'(jobs)) begin
          assert (!ready_r[SLOT_W'(retire_ptr_r+JOB_PTR_W'(k))]);
        end
      end
      assert (!dut.loaded_r || ((stream_ptr != desc_ptr_r) && legal_r[stream_ptr[SLOT_W-1:0]] &&
                                apriori_r[stream_ptr[SLOT_W-1:0]]));
    end
  end

  // Reached: a full landing buffer, the burst limit, and a job's last record
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (32'(outstanding_r) + 32'(held_r) == DEPTH);
      cover (32'(bursts_r) == BURSTS_OUT_MAX);
      cover (tvalid && i_tready && tlast);
    end
  end

endmodule
