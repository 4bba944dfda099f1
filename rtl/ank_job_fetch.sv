// Descriptor fetch of the DMA: descriptor reads, the legality check and the context push.
//
// While the ring is enabled and the table has a free slot, we read the
// descriptor at RING_FETCH into the next slot, one read every other clock.
// Descriptors return in order, so a pointer tells which slot each fills. The
// returned beat is checked and sized over three clocks and written into the
// table. A separate pointer pushes the contexts of the legal jobs into the
// core's queue in ring order.
module ank_job_fetch
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_req,

    // Ring state
    input logic                   i_enable,
    input logic [ RING_IDX_W-1:0] i_fetch,
    input logic [ RING_IDX_W-1:0] i_head,
    input logic [BEAT_ADDR_W-1:0] i_base,

    // Job table
    input  logic [ JOB_PTR_W-1:0] i_alloc_ptr,
    input  logic [ JOB_PTR_W-1:0] i_retire_ptr,
    input  logic [ JOB_SLOTS-1:0] i_job_ready,
    input  logic [ JOB_SLOTS-1:0] i_job_legal,
    input  job_t [ JOB_SLOTS-1:0] i_jobs,
    output logic                  o_alloc,
    output logic [RING_IDX_W-1:0] o_alloc_idx,
    output logic                  o_desc_write,
    output logic [    SLOT_W-1:0] o_desc_slot,
    output job_t                  o_desc,

    // Descriptor read
    output logic                   o_req,
    output logic [BEAT_ADDR_W-1:0] o_addr,
    input  logic                   i_grant,
    input  logic                   i_r_valid,
    input  logic [ AXI_DATA_W-1:0] i_r_data,
    input  logic                   i_r_err,

    // Context queue of the core
    output logic                 o_ctx_push,
    output ctx_t                 o_ctx,
    input  logic [          1:0] i_ctx_level,
    output logic [JOB_PTR_W-1:0] o_push_ptr
);

  localparam int unsigned ADDR_FIELD_W = 64;

  // Build J has at most four antennas, so the descriptor's MODE and QAM words
  // keep their four-stream fields and the bits above are ignored
  localparam int unsigned JOB_STREAMS = 4;

  // Read request
  logic [BEAT_ADDR_W-1:0] addr_r;
  logic                   granted_r;
  logic [  JOB_PTR_W-1:0] jobs;

  // The address is formed from RING_FETCH a clock later, so the clock after a
  // grant holds no request
  assign jobs = i_alloc_ptr - i_retire_ptr;
  assign o_req = i_enable && !i_soft_req && (i_fetch != i_head) && !granted_r &&
                 (32'(jobs) < JOB_SLOTS);
  assign o_addr = addr_r;
  assign o_alloc = i_grant;
  assign o_alloc_idx = i_fetch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r    <= '0;
      granted_r <= 1'b0;
    end else begin
      addr_r    <= i_base + BEAT_ADDR_W'(i_fetch);
      granted_r <= i_grant;
    end
  end

  // Returned descriptor
  typedef struct packed {
    logic [ADDR_FIELD_W-1:0] h_addr;
    logic [ADDR_FIELD_W-1:0] y_addr;
    logic [ADDR_FIELD_W-1:0] llr_addr;
    logic [31:0]             mode;
    logic [31:0]             qam;
    logic [31:0]             n0;
    logic [31:0]             size;
    logic [31:0]             rank_thresh;
    logic [31:0]             pilot_count;
    logic [ADDR_FIELD_W-1:0] prior_addr;
  } desc_raw_t;

  // An address must be 64-byte aligned and fit 40 bits
  localparam logic [ADDR_FIELD_W-1:0] ADDR_BAD_BITS = {
    {(ADDR_FIELD_W - AXI_ADDR_W) {1'b1}}, {BEAT_ADDR_W{1'b0}}, {BEAT_LOG2{1'b1}}
  };

  function automatic logic addr_bad(logic [ADDR_FIELD_W-1:0] addr);
    return (addr & ADDR_BAD_BITS) != '0;
  endfunction

  // Stage 1: fields of the beat
  logic      s1_valid_r;
  logic      s1_err_r;
  desc_raw_t s1_raw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_err_r   <= 1'b0;
    end else begin
      s1_valid_r <= i_r_valid;
      s1_err_r   <= i_r_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid) begin
      s1_raw_r.h_addr      <= i_r_data[8*DESC_H_ADDR+:ADDR_FIELD_W];
      s1_raw_r.y_addr      <= i_r_data[8*DESC_Y_ADDR+:ADDR_FIELD_W];
      s1_raw_r.llr_addr    <= i_r_data[8*DESC_LLR_ADDR+:ADDR_FIELD_W];
      s1_raw_r.mode        <= i_r_data[8*DESC_MODE+:32];
      s1_raw_r.qam         <= i_r_data[8*DESC_QAM+:32];
      s1_raw_r.n0          <= i_r_data[8*DESC_N0+:32];
      s1_raw_r.size        <= i_r_data[8*DESC_SIZE+:32];
      s1_raw_r.rank_thresh <= i_r_data[8*DESC_RANK_THRESH+:32];
      s1_raw_r.pilot_count <= i_r_data[8*DESC_PILOT_COUNT+:32];
      s1_raw_r.prior_addr  <= i_r_data[8*DESC_PRIOR_ADDR+:ADDR_FIELD_W];
    end
  end

  // Stage 2: settings, legality and the vector count
  ctx_t s1_ctx;
  logic s1_illegal;

  always_comb begin
    s1_ctx          = '0;
    s1_ctx.nstreams = STREAMS_W'(s1_raw_r.mode[2:0]);
    s1_ctx.kmode    = kmode_e'(s1_raw_r.mode[5:4]);
    s1_ctx.llr_std  = llr_std_e'(s1_raw_r.mode[8]);
    s1_ctx.apriori  = s1_raw_r.mode[9];
    s1_ctx.clip     = s1_raw_r.mode[22:16];
    for (int j = 0; j < JOB_STREAMS; j++) begin
      s1_ctx.qam[j] = qam_e'(s1_raw_r.qam[4*j+:2]);
    end
    s1_ctx.n0          = s1_raw_r.n0;
    s1_ctx.tones_m1    = s1_raw_r.size[TONE_W-1:0];
    s1_ctx.symbols_m1  = s1_raw_r.size[16+:SYMBOL_W];
    s1_ctx.rank_thresh = s1_raw_r.rank_thresh[15:0];

    s1_ctx.pilot       = s1_raw_r.mode[10];
    s1_ctx.pilot_amp   = s1_raw_r.mode[11];
    s1_ctx.pilot_gain  = s1_raw_r.mode[13:12];

    // Per-tone K settings, checked only with K code 3
    s1_ctx.t16         = s1_raw_r.qam[DESC_T16_LSB+:KSEL_W];
    s1_ctx.t4          = s1_raw_r.qam[DESC_T4_LSB+:KSEL_W];
    s1_ctx.share16     = s1_raw_r.rank_thresh[DESC_SHARE16_LSB+:KSEL_W];
  end

  assign s1_illegal = ctx_illegal(
      s1_ctx, N_ANT, QAM_MAX, KMAX
  ) || addr_bad(
      s1_raw_r.h_addr
  ) || addr_bad(
      s1_raw_r.y_addr
  ) || addr_bad(
      s1_raw_r.llr_addr
  ) || (s1_ctx.apriori && addr_bad(
      s1_raw_r.prior_addr
  ));

  logic                   s2_valid_r;
  logic                   s2_err_r;
  logic                   s2_illegal_r;
  ctx_t                   s2_ctx_r;
  logic [BEAT_ADDR_W-1:0] s2_h_addr_r;
  logic [BEAT_ADDR_W-1:0] s2_y_addr_r;
  logic [BEAT_ADDR_W-1:0] s2_llr_addr_r;
  logic [BEAT_ADDR_W-1:0] s2_prior_addr_r;
  logic [VEC_COUNT_W-1:0] s2_vectors_r;
  logic [           31:0] s2_pilot_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_err_r <= s1_err_r;
      s2_illegal_r <= s1_illegal && !s1_err_r;
      s2_ctx_r <= s1_ctx;
      s2_h_addr_r <= s1_raw_r.h_addr[BEAT_LOG2+:BEAT_ADDR_W];
      s2_y_addr_r <= s1_raw_r.y_addr[BEAT_LOG2+:BEAT_ADDR_W];
      s2_llr_addr_r <= s1_raw_r.llr_addr[BEAT_LOG2+:BEAT_ADDR_W];
      s2_prior_addr_r <= s1_raw_r.prior_addr[BEAT_LOG2+:BEAT_ADDR_W];
      s2_pilot_count_r <= s1_ctx.pilot ? s1_raw_r.pilot_count : '0;
      s2_vectors_r  <= VEC_COUNT_W'((TONE_W + 1)'(s1_ctx.tones_m1) + (TONE_W + 1)'(1)) *
                       VEC_COUNT_W'((SYMBOL_W + 1)'(s1_ctx.symbols_m1) + (SYMBOL_W + 1)'(1));
    end
  end

  // Stage 3: beat counts into the table, in order of return. A job without
  // APRIORI has no prior beats, so the prior reader passes over it.
  logic [JOB_PTR_W-1:0] desc_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_ptr_r <= '0;
    end else if (s2_valid_r) begin
      desc_ptr_r <= desc_ptr_r + JOB_PTR_W'(1);
    end
  end

  assign o_desc_write = s2_valid_r;
  assign o_desc_slot  = desc_ptr_r[SLOT_W-1:0];

  logic [JOB_BEATS_W-1:0] record_beats;
  logic [JOB_BEATS_W-1:0] y_beats;
  logic                   list_over;
  logic [VEC_COUNT_W-1:0] list_entries;

  assign record_beats = JOB_BEATS_W'((s2_vectors_r + VEC_COUNT_W'(1)) >> 1);
  assign y_beats = JOB_BEATS_W'((s2_vectors_r + VEC_COUNT_W'(3)) >> 2);

  // A pilot list longer than the job makes it illegal, so a legal count fits the vector count
  assign list_over = (s2_pilot_count_r > 32'(s2_vectors_r));
  assign list_entries = (s2_err_r || s2_illegal_r || list_over) ? '0 :
                        VEC_COUNT_W'(s2_pilot_count_r);

  always_comb begin
    o_desc             = '0;
    o_desc.desc_err    = s2_err_r;
    o_desc.illegal     = (s2_illegal_r || list_over) && !s2_err_r;
    o_desc.ctx         = s2_ctx_r;
    o_desc.h_addr      = s2_h_addr_r;
    o_desc.y_addr      = s2_y_addr_r;
    o_desc.llr_addr    = s2_llr_addr_r;
    o_desc.prior_addr  = s2_prior_addr_r;
    o_desc.list_addr   = s2_y_addr_r + BEAT_ADDR_W'(y_beats);
    o_desc.h_beats     = JOB_BEATS_W'(s2_ctx_r.tones_m1) + JOB_BEATS_W'(1);
    o_desc.y_beats     = y_beats;
    o_desc.llr_beats   = record_beats;
    o_desc.prior_beats = s2_ctx_r.apriori ? record_beats : '0;
    o_desc.list_beats  = JOB_BEATS_W'((list_entries + VEC_COUNT_W'(LIST_PER_BEAT - 1)) >>
                                      $clog2(LIST_PER_BEAT));
    o_desc.list_entries = list_entries;
    o_desc.vectors     = s2_vectors_r;
  end

  // Context push in ring order
  logic [JOB_PTR_W-1:0] push_ptr_r;
  logic [   SLOT_W-1:0] push_slot;
  logic                 push_avail;

  assign push_slot = push_ptr_r[SLOT_W-1:0];
  assign push_avail = job_waiting(push_ptr_r, i_alloc_ptr, i_job_ready);
  assign o_ctx_push = push_avail && i_job_legal[push_slot] && !i_soft_req &&
                      (i_ctx_level < 2'(CTX_QUEUE_DEPTH));
  assign o_ctx = i_jobs[push_slot].ctx;
  assign o_push_ptr = push_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_ptr_r <= '0;
    end else if (push_avail && (o_ctx_push || !i_job_legal[push_slot])) begin
      push_ptr_r <= push_ptr_r + JOB_PTR_W'(1);
    end
  end

`ifndef SYNTHESIS
  a_grant_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req);

  a_return_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> (desc_ptr_r != i_alloc_ptr));

  a_push_only_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ctx_push |-> (i_ctx_level < 2'(CTX_QUEUE_DEPTH)) && !i_soft_req);

  a_prior_beats_with_apriori :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_write |-> ((o_desc.prior_beats != '0) == o_desc.ctx.apriori));

  a_list_only_with_pilot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_write |-> (o_desc.list_beats == '0) || o_desc.ctx.pilot);

  // Per-tone K: an AUTO job is pushed only with every setting up to 64
  a_auto_settings_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ctx_push && (o_ctx.kmode == KMODE_AUTO) |->
                   (32'(o_ctx.t16) <= KSEL_MAX) && (32'(o_ctx.t4) <= KSEL_MAX) &&
                   (32'(o_ctx.share16) <= KSEL_MAX));

  a_table_never_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(jobs) <= JOB_SLOTS);
`endif

endmodule
