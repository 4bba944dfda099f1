// Ring, AXI and soft reset properties of the DMA for simulation, bound into ank_jobdma
module jobdma_sva
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_soft_req,
    input logic i_drained,

    // AXI handshakes and the fields the properties need
    input logic                 i_arvalid,
    input logic                 i_arready,
    input logic                 i_rvalid,
    input logic                 i_rready,
    input logic                 i_rlast,
    input logic                 i_awvalid,
    input logic                 i_awready,
    input logic [AXI_LEN_W-1:0] i_awlen,
    input logic                 i_wvalid,
    input logic                 i_wready,
    input logic                 i_wlast,
    input logic                 i_bvalid,
    input logic                 i_bready,

    // Ring registers and the job table
    input logic [BEAT_ADDR_W-1:0] i_base,
    input logic [ RING_IDX_W-1:0] i_size,
    input logic [ RING_IDX_W-1:0] i_head,
    input logic [ RING_IDX_W-1:0] i_tail,
    input logic [ RING_IDX_W-1:0] i_fetch,
    input job_t [  JOB_SLOTS-1:0] i_jobs,
    input logic [  JOB_SLOTS-1:0] i_legal,
    input logic [     SLOT_W-1:0] i_oldest,
    input logic [  JOB_PTR_W-1:0] i_alloc_ptr,
    input logic [  JOB_PTR_W-1:0] i_retire_ptr,
    input logic [  JOB_PTR_W-1:0] i_push_ptr,
    input logic [  JOB_PTR_W-1:0] i_h_issue_ptr,
    input logic [  JOB_PTR_W-1:0] i_h_stream_ptr,
    input logic [  JOB_PTR_W-1:0] i_y_issue_ptr,
    input logic [  JOB_PTR_W-1:0] i_y_stream_ptr,
    input logic [  JOB_PTR_W-1:0] i_p_issue_ptr,
    input logic [  JOB_PTR_W-1:0] i_p_stream_ptr,
    input logic [  JOB_PTR_W-1:0] i_llr_ptr,
    input logic [  JOB_PTR_W-1:0] i_l_issue_ptr,
    input logic [  JOB_PTR_W-1:0] i_l_stream_ptr,

    // Writes: grants, the LLR bursts' jobs and lengths, routed responses, retirement
    input logic                   i_status_grant,
    input logic [BEAT_ADDR_W-1:0] i_status_addr,
    input logic                   i_llr_grant,
    input logic [     SLOT_W-1:0] i_llr_slot,
    input logic [BURST_LEN_W-1:0] i_llr_len,
    input logic                   i_b_llr_valid,
    input logic [     SLOT_W-1:0] i_b_llr_slot,
    input logic                   i_b_status_valid,
    input logic                   i_retire,
    input logic                   i_size_write,

    // Readers: grants with their lengths and the beats leaving each landing buffer
    input logic                   i_h_grant,
    input logic [BURST_LEN_W-1:0] i_h_len,
    input logic                   i_h_done,
    input logic                   i_y_grant,
    input logic [BURST_LEN_W-1:0] i_y_len,
    input logic                   i_y_done,
    input logic                   i_p_grant,
    input logic [BURST_LEN_W-1:0] i_p_len,
    input logic                   i_p_done,
    input logic [  JOB_PTR_W-1:0] i_h_granted_ptr,
    input logic                   i_p_active,

    // Read requests and the ends of each reader's bursts
    input logic i_l_req,
    input logic i_l_grant,
    input logic i_y_req,
    input logic i_p_req,
    input logic i_h_req,
    input logic i_desc_req,
    input logic i_desc_grant,
    input logic i_p_rlast,
    input logic i_h_rlast,
    input logic i_y_rlast,

    // Read IDs and the read data passed to each reader
    input logic [AXI_ID_W-1:0] i_arid,
    input logic [AXI_ID_W-1:0] i_rid,
    input logic                i_r_desc_valid,
    input logic                i_r_h_valid,
    input logic                i_r_y_valid,
    input logic                i_r_p_valid,
    input logic                i_r_l_valid,

    // Status word of the status write and the jobs' prior errors
    input job_status_t                 i_status_word,
    input logic        [JOB_SLOTS-1:0] i_prior_err
);

  localparam int unsigned READER_BURSTS_MAX = 8;
  localparam int unsigned UNITS = 10;

  // Job pointers of the units that walk the table
  logic [JOB_PTR_W-1:0] unit_ptrs[UNITS];

  assign unit_ptrs = '{
          i_push_ptr,
          i_h_issue_ptr,
          i_h_stream_ptr,
          i_y_issue_ptr,
          i_y_stream_ptr,
          i_p_issue_ptr,
          i_p_stream_ptr,
          i_l_issue_ptr,
          i_l_stream_ptr,
          i_llr_ptr
      };

  logic ar_done;
  logic r_end;
  logic aw_done;
  logic w_done;
  logic b_done;

  assign ar_done = i_arvalid && i_arready;
  assign r_end   = i_rvalid && i_rready && i_rlast;
  assign aw_done = i_awvalid && i_awready;
  assign w_done  = i_wvalid && i_wready;
  assign b_done  = i_bvalid && i_bready;

  // Port counts, W lengths in address order, LLR bursts per job, landing beats
  int unsigned                 reads;
  int unsigned                 writes;
  int unsigned                 statuses;
  int unsigned                 w_beat;
  logic                        aw_shown_r;
  logic                        ar_shown_r;
  logic        [AXI_LEN_W-1:0] w_lens     [        $];
  int unsigned                 llr_open   [JOB_SLOTS];
  int unsigned                 llr_beats  [JOB_SLOTS];
  int unsigned                 h_reserved;
  int unsigned                 y_reserved;
  int unsigned                 p_reserved;
  int unsigned                 h_bursts;
  int unsigned                 y_bursts;
  int unsigned                 p_bursts;
  logic                        aw_new;
  logic        [AXI_LEN_W-1:0] w_len;

  assign aw_new = i_awvalid && !aw_shown_r;

  always_comb begin
    w_len = i_awlen;
    if (w_lens.size() > 0) begin
      w_len = w_lens[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads      <= 0;
      writes     <= 0;
      statuses   <= 0;
      w_beat     <= 0;
      aw_shown_r <= 1'b0;
      ar_shown_r <= 1'b0;
      w_lens.delete();
    end else begin
      reads      <= reads + int'(ar_done) - int'(r_end);
      writes     <= writes + int'(aw_done) - int'(b_done);
      statuses   <= statuses + int'(i_status_grant) - int'(i_b_status_valid);
      aw_shown_r <= i_awvalid && !i_awready;
      ar_shown_r <= i_arvalid && !i_arready;
      if (aw_new) begin
        w_lens.push_back(i_awlen);
      end
      if (w_done) begin
        w_beat <= i_wlast ? 0 : w_beat + 1;
        if (i_wlast) begin
          void'(w_lens.pop_front());
        end
      end
    end
  end

  // The readers and the job table are reset with the data path
  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      h_reserved <= 0;
      y_reserved <= 0;
      p_reserved <= 0;
      h_bursts   <= 0;
      y_bursts   <= 0;
      p_bursts   <= 0;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        llr_open[s]  <= 0;
        llr_beats[s] <= 0;
      end
    end else begin
      h_reserved <= h_reserved + (i_h_grant ? int'(i_h_len) : 0) - int'(i_h_done);
      y_reserved <= y_reserved + (i_y_grant ? int'(i_y_len) : 0) - int'(i_y_done);
      p_reserved <= p_reserved + (i_p_grant ? int'(i_p_len) : 0) - int'(i_p_done);
      h_bursts   <= h_bursts + int'(i_h_grant) - int'(i_h_rlast);
      y_bursts   <= y_bursts + int'(i_y_grant) - int'(i_y_rlast);
      p_bursts   <= p_bursts + int'(i_p_grant) - int'(i_p_rlast);
      for (int s = 0; s < JOB_SLOTS; s++) begin
        llr_open[s] <= llr_open[s] + int'(i_llr_grant && (i_llr_slot == SLOT_W'(s))) -
                       int'(i_b_llr_valid && (i_b_llr_slot == SLOT_W'(s)));
        if (i_status_grant && (i_oldest == SLOT_W'(s))) begin
          llr_beats[s] <= 0;
        end else if (i_llr_grant && (i_llr_slot == SLOT_W'(s))) begin
          llr_beats[s] <= llr_beats[s] + int'(i_llr_len);
        end
      end
    end
  end

  // Write kinds in grant order. Every write carries the one write ID, so the
  // responses come back in this order.
  typedef struct packed {
    logic              status;
    logic [SLOT_W-1:0] slot;
  } write_kind_t;

  write_kind_t kinds[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kinds.delete();
    end else begin
      if (b_done && (kinds.size() > 0)) begin
        void'(kinds.pop_front());
      end
      if (i_status_grant) begin
        kinds.push_back('{status: 1'b1, slot: '0});
      end else if (i_llr_grant) begin
        kinds.push_back('{status: 1'b0, slot: i_llr_slot});
      end
    end
  end

  function automatic int unsigned ring_distance(
      logic [RING_IDX_W-1:0] from, logic [RING_IDX_W-1:0] to, logic [RING_IDX_W-1:0] size);
    return (to >= from) ? int'(to) - int'(from) : int'(to) + int'(size) + 1 - int'(from);
  endfunction

  // Outstanding limits and the landing buffers
  a_reads_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads + int'(i_arvalid) <= READS_OUT_MAX);

  a_writes_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writes + int'(i_awvalid) <= WRITES_OUT_MAX);

  a_h_landing :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) h_reserved <= H_LAND_BEATS);

  a_y_landing :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) y_reserved <= Y_LAND_BEATS);

  a_p_landing :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) p_reserved <= P_LAND_BEATS);

  // At most 8 bursts of one reader in flight, counted from the grant
  a_reader_bursts :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   (h_bursts <= READER_BURSTS_MAX) && (y_bursts <= READER_BURSTS_MAX) &&
                   (p_bursts <= READER_BURSTS_MAX));

  // A new read address carries the ID of the reader granted
  a_ar_id_of_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_arvalid && !ar_shown_r |-> (i_l_grant && (i_arid == AXI_ID_LIST)) ||
                   (i_y_grant && (i_arid == AXI_ID_Y)) ||
                   (i_p_grant && (i_arid == AXI_ID_PRIOR)) || (i_h_grant && (i_arid == AXI_ID_H)) ||
                   (i_desc_grant && (i_arid == AXI_ID_DESC)));

  // Each read beat reaches the reader of its ID in the next clock, none
  // during a soft reset
  a_read_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ##1 ({i_r_desc_valid, i_r_h_valid, i_r_y_valid, i_r_p_valid, i_r_l_valid} ==
                        ({5{$past(i_rvalid && i_rready && !i_soft_req) && !i_soft_req}} &
                         {$past(i_rid) == AXI_ID_DESC, $past(i_rid) == AXI_ID_H,
                          $past(i_rid) == AXI_ID_Y, $past(i_rid) == AXI_ID_PRIOR,
                          $past(i_rid) == AXI_ID_LIST})));

  // Fixed read priority: pilot list, y, priors, H, descriptors
  a_read_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !((i_y_grant || i_p_grant || i_h_grant || i_desc_grant) && i_l_req) &&
                   !(i_p_grant && i_y_req) && !(i_h_grant && (i_y_req || i_p_req)) &&
                   !(i_desc_grant && (i_y_req || i_p_req || i_h_req)));

  // W behind its address, WLAST on exactly the last beat
  a_w_after_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> (w_lens.size() > 0) || aw_new);

  a_wlast_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_done |-> (i_wlast == (w_beat == int'(w_len))));

  // Status writes in ring order, after every LLR response of the job and the previous status response
  a_status_in_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_status_grant |-> (i_status_addr == i_base + BEAT_ADDR_W'(i_tail)));

  a_status_after_llr_responses :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   i_status_grant |-> (llr_open[i_oldest] == 0) &&
                   (!i_legal[i_oldest] || (llr_beats[i_oldest] == int'(i_jobs[i_oldest].llr_beats))));

  a_one_status_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_status_grant |-> (statuses == 0));

  // Each write response reaches the unit of its write, and only a response does
  a_response_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_done |-> (kinds.size() > 0) && (i_b_status_valid == kinds[0].status) &&
                   (i_b_llr_valid == !kinds[0].status) &&
                   (kinds[0].status || (i_b_llr_slot == kinds[0].slot)));

  a_no_response_routed_unasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !b_done |-> !i_b_status_valid && !i_b_llr_valid);

  // RING_TAIL moves with a status response only, and stays behind RING_FETCH and RING_HEAD
  a_retire_on_status_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> i_b_status_valid);

  a_tail_moves_on_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_req)
                   ##1 !i_soft_req && (i_tail != $past(
      i_tail
  )) && !$past(
      i_size_write
  ) |-> $past(
      i_retire
  ));

  a_tail_behind_fetch_and_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_req) ring_distance(
      i_tail, i_fetch, i_size
  ) <= ring_distance(
      i_tail, i_head, i_size
  ));

  logic [RING_IDX_W-1:0] tail_next;

  assign tail_next = (i_tail == i_size) ? '0 : i_tail + 1'b1;

  a_tail_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_req)
                   i_retire && !i_size_write |=> (i_tail == $past(tail_next)));

  // A soft reset ends with RING_TAIL and RING_FETCH at RING_HEAD
  a_tail_at_head_after_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   $fell(i_soft_req) |-> (i_tail == i_head) && (i_fetch == i_head));

  // Every unit pointer stays between the oldest job and the next free entry
  function automatic logic units_in_table(
      logic [JOB_PTR_W-1:0] ptrs[UNITS], logic [JOB_PTR_W-1:0] oldest,
      logic [JOB_PTR_W-1:0] next_free);
    units_in_table = 1'b1;
    for (int u = 0; u < UNITS; u++) begin
      if (JOB_PTR_W'(ptrs[u] - oldest) > JOB_PTR_W'(next_free - oldest)) begin
        units_in_table = 1'b0;
      end
    end
  endfunction

  a_units_not_behind_tail :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) units_in_table(
      unit_ptrs, i_retire_ptr, i_alloc_ptr
  ));

  // A status write only once every unit pointer is past the job, with the
  // job's PRIOR_ERR and EXTR
  function automatic logic units_past(logic [JOB_PTR_W-1:0] ptrs[UNITS],
                                      logic [JOB_PTR_W-1:0] oldest);
    units_past = 1'b1;
    for (int u = 0; u < UNITS; u++) begin
      if (ptrs[u] == oldest) begin
        units_past = 1'b0;
      end
    end
  endfunction

  a_status_after_units :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   i_status_grant |-> units_past(unit_ptrs, i_retire_ptr));

  // A job's priors start only once its H reads are all granted
  a_prior_behind_h :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   $rose(i_p_active) |-> $past(
                       JOB_PTR_W'(i_h_granted_ptr - i_retire_ptr) >
                       JOB_PTR_W'(i_p_issue_ptr - i_retire_ptr)));

  a_status_prior_bits :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
                   i_status_grant |-> (i_status_word.prior_err == i_prior_err[i_oldest]) &&
                   (i_status_word.extr == (i_jobs[i_oldest].ctx.apriori &&
                                           !i_jobs[i_oldest].illegal &&
                                           !i_jobs[i_oldest].desc_err)));

  // No new address during a soft reset, and drained in the clock after the last response
  a_no_address_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_soft_req |-> !(i_arvalid && !ar_shown_r) && !aw_new);

  a_drained_after_last_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_soft_req && (reads == 0) && (writes == 0) && !i_arvalid && !i_awvalid
                   |-> i_drained);

  a_drained_means_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_drained |-> (reads == 0) && (writes == 0) && !i_arvalid && !i_awvalid &&
                   (w_lens.size() == 0));

endmodule
