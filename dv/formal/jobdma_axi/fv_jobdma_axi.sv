// Proof harness of the DMA's AXI port: outstanding limits, read priority, WLAST, routing, drain
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Data outputs and free inputs outside the properties are left open
module fv_jobdma_axi
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_req,
    input logic i_issue_stop,

    input logic                          i_l_req,
    input burst_t                        i_l_burst,
    input logic                          i_y_req,
    input burst_t                        i_y_burst,
    input logic                          i_p_req,
    input burst_t                        i_p_burst,
    input logic                          i_h_req,
    input burst_t                        i_h_burst,
    input logic                          i_desc_req,
    input logic        [BEAT_ADDR_W-1:0] i_desc_addr,
    input logic                          i_status_req,
    input logic        [BEAT_ADDR_W-1:0] i_status_addr,
    input job_status_t                   i_status_word,
    input logic                          i_llr_req,
    input burst_t                        i_llr_burst,
    input logic                          i_llr_half,
    input logic        [     SLOT_W-1:0] i_llr_slot,
    input logic                          i_llr_w_valid,
    input logic        [ AXI_DATA_W-1:0] i_llr_w_data,

    input logic                  i_axi_arready,
    input logic                  i_axi_rvalid,
    input logic [  AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,
    input logic                  i_axi_awready,
    input logic                  i_axi_wready,
    input logic                  i_axi_bvalid,
    input logic [  AXI_ID_W-1:0] i_axi_bid,
    input logic [           1:0] i_axi_bresp,

    // Free choices of the burst and the write that the properties follow
    input logic i_pick_burst,
    input logic i_pick_write
);

  localparam int unsigned COUNT_W = 6;

  logic                  l_grant;
  logic                  y_grant;
  logic                  p_grant;
  logic                  h_grant;
  logic                  desc_grant;
  logic                  r_desc_valid;
  logic                  r_h_valid;
  logic                  r_y_valid;
  logic                  r_p_valid;
  logic                  r_l_valid;
  logic [AXI_DATA_W-1:0] r_data;
  logic                  r_err;
  logic                  r_last;
  logic                  status_grant;
  logic                  llr_grant;
  logic                  llr_w_ready;
  logic                  b_llr_valid;
  logic [    SLOT_W-1:0] b_llr_slot;
  logic                  b_status_valid;
  logic                  b_err;
  logic                  outstanding;
  logic                  drained;
  logic                  bus_err;
  logic                  arvalid;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  rready;
  logic                  awvalid;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bready;

  ank_job_axi dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_req      (i_soft_req),
      .i_issue_stop    (i_issue_stop),
      .i_l_req         (i_l_req),
      .i_l_burst       (i_l_burst),
      .o_l_grant       (l_grant),
      .i_y_req         (i_y_req),
      .i_y_burst       (i_y_burst),
      .o_y_grant       (y_grant),
      .i_p_req         (i_p_req),
      .i_p_burst       (i_p_burst),
      .o_p_grant       (p_grant),
      .i_h_req         (i_h_req),
      .i_h_burst       (i_h_burst),
      .o_h_grant       (h_grant),
      .i_desc_req      (i_desc_req),
      .i_desc_addr     (i_desc_addr),
      .o_desc_grant    (desc_grant),
      .o_r_desc_valid  (r_desc_valid),
      .o_r_h_valid     (r_h_valid),
      .o_r_y_valid     (r_y_valid),
      .o_r_p_valid     (r_p_valid),
      .o_r_l_valid     (r_l_valid),
      .o_r_data        (r_data),
      .o_r_err         (r_err),
      .o_r_last        (r_last),
      .i_status_req    (i_status_req),
      .i_status_addr   (i_status_addr),
      .i_status_word   (i_status_word),
      .o_status_grant  (status_grant),
      .i_llr_req       (i_llr_req),
      .i_llr_burst     (i_llr_burst),
      .i_llr_half      (i_llr_half),
      .i_llr_slot      (i_llr_slot),
      .o_llr_grant     (llr_grant),
      .i_llr_w_valid   (i_llr_w_valid),
      .i_llr_w_data    (i_llr_w_data),
      .o_llr_w_ready   (llr_w_ready),
      .o_b_llr_valid   (b_llr_valid),
      .o_b_llr_slot    (b_llr_slot),
      .o_b_status_valid(b_status_valid),
      .o_b_err         (b_err),
      .o_outstanding   (outstanding),
      .o_drained       (drained),
      .o_bus_err       (bus_err),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (araddr),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (arsize),
      .o_axi_arburst   (arburst),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (bready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp)
  );

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Port handshakes
  logic ar_done;
  logic r_end;
  logic aw_done;
  logic w_done;
  logic b_done;

  assign ar_done = arvalid && i_axi_arready;
  assign r_end   = i_axi_rvalid && rready && i_axi_rlast;
  assign aw_done = awvalid && i_axi_awready;
  assign w_done  = wvalid && i_axi_wready;
  assign b_done  = i_axi_bvalid && bready;

  // Counts seen on the port: reads taken and not ended, writes taken and not
  // answered, writes whose last beat is in and whose response is not, and
  // bursts whose address has shown and whose last beat has not gone
  logic [COUNT_W-1:0] reads_r = '0;
  logic [COUNT_W-1:0] writes_r = '0;
  logic [COUNT_W-1:0] answerable_r = '0;
  logic [COUNT_W-1:0] owed_r = '0;
  logic [COUNT_W-1:0] granted_r = '0;
  logic               aw_shown_r = 1'b0;
  logic               ar_shown_r = 1'b0;
  logic               aw_new;
  logic               w_end;

  assign aw_new = awvalid && !aw_shown_r;
  assign w_end  = w_done && wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r      <= '0;
      writes_r     <= '0;
      answerable_r <= '0;
      owed_r       <= '0;
      granted_r    <= '0;
      aw_shown_r   <= 1'b0;
      ar_shown_r   <= 1'b0;
    end else begin
      reads_r      <= reads_r + COUNT_W'(ar_done) - COUNT_W'(r_end);
      writes_r     <= writes_r + COUNT_W'(aw_done) - COUNT_W'(b_done);
      answerable_r <= answerable_r + COUNT_W'(w_end) - COUNT_W'(b_done);
      owed_r       <= owed_r + COUNT_W'(aw_new) - COUNT_W'(w_end);
      granted_r    <= granted_r + COUNT_W'(status_grant || llr_grant) - COUNT_W'(b_done);
      aw_shown_r   <= awvalid && !i_axi_awready;
      ar_shown_r   <= arvalid && !i_axi_arready;
    end
  end

  // One write burst, picked freely when its address first shows, is followed
  // to its last beat. Its beats go once every burst ahead of it has ended.
  logic                 track_r = 1'b0;
  logic [  COUNT_W-1:0] track_ahead_r = '0;
  logic [AXI_LEN_W-1:0] track_len_r = '0;
  logic [AXI_LEN_W-1:0] track_beat_r = '0;
  logic                 track;
  logic [  COUNT_W-1:0] track_ahead;
  logic [AXI_LEN_W-1:0] track_len;
  logic                 track_sending;

  assign track = track_r || (aw_new && i_pick_burst);
  assign track_ahead = track_r ? track_ahead_r : owed_r;
  assign track_len = track_r ? track_len_r : awlen;
  assign track_sending = track && (track_ahead == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r      <= 1'b0;
      track_beat_r <= '0;
    end else if (track) begin
      track_r       <= !(track_sending && w_end);
      track_len_r   <= track_len;
      track_ahead_r <= track_ahead - COUNT_W'(w_end && !track_sending);
      if (track_sending && w_done) begin
        track_beat_r <= wlast ? '0 : track_beat_r + 1'b1;
      end
    end else begin
      track_beat_r <= '0;
    end
  end

  // One granted write, picked freely, is followed to its response, which must
  // reach the unit of its kind in the same clock
  logic               pick_r = 1'b0;
  logic [COUNT_W-1:0] pick_ahead_r = '0;
  logic               pick_status_r = 1'b0;
  logic [ SLOT_W-1:0] pick_slot_r = '0;
  logic               answer;
  logic               pick;
  logic [COUNT_W-1:0] pick_ahead;

  assign pick = pick_r || ((status_grant || llr_grant) && i_pick_write);
  assign pick_ahead = pick_r ? pick_ahead_r : granted_r;
  assign answer = pick && (pick_ahead == '0) && b_done;

  logic              pick_kind_status;
  logic [SLOT_W-1:0] pick_kind_slot;

  assign pick_kind_status = pick_r ? pick_status_r : status_grant;
  assign pick_kind_slot   = pick_r ? pick_slot_r : i_llr_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= 1'b0;
    end else begin
      if (!pick_r && pick) begin
        pick_status_r <= status_grant;
        pick_slot_r   <= i_llr_slot;
      end
      if (pick) begin
        pick_r       <= !answer;
        pick_ahead_r <= pick_ahead - COUNT_W'(b_done && (pick_ahead != '0));
      end
    end
  end

  // Read beats as the port took them, one clock back
  logic                r_seen_r = 1'b0;
  logic [AXI_ID_W-1:0] r_seen_id_r = '0;
  logic                r_seen_last_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_seen_r <= 1'b0;
    end else begin
      r_seen_r      <= i_axi_rvalid && rready && !i_soft_req;
      r_seen_id_r   <= i_axi_rid;
      r_seen_last_r <= i_axi_rlast;
    end
  end

  // The ring registers stop issue during a soft reset. The slave answers only
  // what it was given, with the block's IDs, and the units ask for bursts of
  // 1 to 16 beats.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_soft_req) begin
      assume (i_issue_stop);
    end
    if (i_axi_rvalid) begin
      assume (reads_r != '0);
      assume ((i_axi_rid == AXI_ID_DESC) || (i_axi_rid == AXI_ID_H) || (i_axi_rid == AXI_ID_Y) ||
              (i_axi_rid == AXI_ID_PRIOR) || (i_axi_rid == AXI_ID_LIST));
    end
    if (i_axi_bvalid) begin
      assume ((writes_r != '0) && (answerable_r != '0));
      assume (i_axi_bid == AXI_ID_WRITE);
    end
    assume ((i_l_burst.len != '0) && (32'(i_l_burst.len) <= BURST_BEATS_MAX));
    assume ((i_y_burst.len != '0) && (32'(i_y_burst.len) <= BURST_BEATS_MAX));
    assume ((i_h_burst.len != '0) && (32'(i_h_burst.len) <= BURST_BEATS_MAX));
    assume ((i_p_burst.len != '0) && (32'(i_p_burst.len) <= BURST_BEATS_MAX));
    assume ((i_llr_burst.len != '0) && (32'(i_llr_burst.len) <= BURST_BEATS_MAX));
  end

  // Properties, in three groups so that each task proves a few at a time
  always_comb begin
    if (started_r && i_rst_n) begin
`ifdef CHECK_LIMITS
      // at most 16 read bursts and 16 write bursts outstanding, the presented one included
      assert (32'(reads_r) + 32'(arvalid) <= READS_OUT_MAX);
      assert (32'(writes_r) + 32'(awvalid) <= WRITES_OUT_MAX);

      // fixed read priority, pilot list, y, priors, H, descriptors, one grant a
      // clock, and a new read address carries the ID of the reader granted
      assert (!((y_grant || p_grant || h_grant || desc_grant) && i_l_req));
      assert (!(p_grant && i_y_req));
      assert (!(h_grant && (i_y_req || i_p_req)));
      assert (!(desc_grant && (i_y_req || i_p_req || i_h_req)));
      assert (32'(l_grant) + 32'(y_grant) + 32'(p_grant) + 32'(h_grant) + 32'(desc_grant) <= 1);
      assert (!(arvalid && !ar_shown_r) || (l_grant && (arid == AXI_ID_LIST)) ||
              (y_grant && (arid == AXI_ID_Y)) ||
              (p_grant && (arid == AXI_ID_PRIOR)) || (h_grant && (arid == AXI_ID_H)) ||
              (desc_grant && (arid == AXI_ID_DESC)));

      // no new address while a soft reset is pending
      assert (!(i_soft_req && arvalid && !ar_shown_r));
      assert (!(i_soft_req && aw_new));

      // drained means nothing outstanding and no beat owed, and a pending
      // soft reset sees it in the clock after the last response
      assert (!drained || ((reads_r == '0) && (writes_r == '0) && !arvalid && !awvalid &&
                           (owed_r == '0)));
      assert (!(i_soft_req && (reads_r == '0) && (writes_r == '0) && !arvalid && !awvalid)
              || drained);
`endif

      // lemmas on the port's own counts, which make every group inductive
      assert (32'(reads_r) + 32'(dut.ar_busy_r) == 32'(dut.rd_out_r));
      assert (32'(writes_r) + 32'(dut.aw_busy_r) == 32'(dut.wr_out_r));
      assert (32'(dut.wr_out_r) <= WRITES_OUT_MAX);
      assert (5'(dut.wq_push_r - dut.wq_b_r) == 5'(dut.wr_out_r));
      assert (owed_r == COUNT_W'(5'(dut.wq_push_r - dut.wq_w_r)));
      assert (answerable_r == COUNT_W'(5'(dut.wq_w_r - dut.wq_b_r)));
      assert (granted_r == COUNT_W'(5'(dut.wq_push_r - dut.wq_b_r)));
      assert (owed_r + answerable_r == granted_r);
      assert (32'(granted_r) <= WRITES_OUT_MAX);
`ifdef CHECK_WLAST
      assert ((dut.wq_w_r != dut.wq_push_r) || (dut.w_beat_r == '0));
      assert ((dut.wq_w_r == dut.wq_push_r) || (dut.w_beat_r <= dut.wq_r[4'(dut.wq_w_r)].len_m1));
      assert (!track_r || (track_ahead_r < owed_r));
      assert (!track_r || (track_len_r ==
              AXI_LEN_W'(dut.wq_r[4'(dut.wq_w_r + 5'(track_ahead_r))].len_m1)));
      assert (!(track_r && (track_ahead_r == '0)) || (track_beat_r == AXI_LEN_W'(dut.w_beat_r)));
      assert (!(track_r && (track_ahead_r != '0)) || (track_beat_r == '0));
      assert (track_r || (track_beat_r == '0));

      // W only behind a shown address, WLAST on exactly the last beat
      assert (!wvalid || (owed_r != '0) || aw_new);
      assert (!(track_sending && w_done) || (wlast == (track_beat_r == track_len)));
`endif
`ifdef CHECK_ROUTE
      assert (!pick_r || (pick_ahead_r < granted_r));
      assert (!pick_r || (dut.wq_r[4'(dut.wq_b_r+5'(pick_ahead_r))].status == pick_status_r));
      assert (!(pick_r && !pick_status_r) ||
              (dut.wq_r[4'(dut.wq_b_r + 5'(pick_ahead_r))].slot == pick_slot_r));

      // each response goes to the kind of write it answers, and only a response does
      assert (!answer || (b_status_valid == pick_kind_status));
      assert (!answer || (b_llr_valid == !pick_kind_status));
      assert (!(answer && b_llr_valid) || (b_llr_slot == pick_kind_slot));
      assert (!(b_status_valid || b_llr_valid) || b_done);

      // each read beat reaches the reader of its ID in the next clock, and
      // none is passed on during a soft reset
      assert (r_desc_valid == (r_seen_r && !i_soft_req && (r_seen_id_r == AXI_ID_DESC)));
      assert (r_h_valid == (r_seen_r && !i_soft_req && (r_seen_id_r == AXI_ID_H)));
      assert (r_y_valid == (r_seen_r && !i_soft_req && (r_seen_id_r == AXI_ID_Y)));
      assert (r_p_valid == (r_seen_r && !i_soft_req && (r_seen_id_r == AXI_ID_PRIOR)));
      assert (r_l_valid == (r_seen_r && !i_soft_req && (r_seen_id_r == AXI_ID_LIST)));
      assert (!(r_desc_valid || r_h_valid || r_y_valid || r_p_valid || r_l_valid) ||
              (r_last == r_seen_last_r));
`endif
    end
  end

  // Reached: 16 reads and 16 writes in flight, a status response during a
  // soft reset, a drained soft reset after traffic, a prior read granted over
  // H and a descriptor, a list read granted over y, and the last beat of a
  // prior and of a list burst
  logic traffic_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (aw_done) begin
      traffic_r <= 1'b1;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      cover (32'(reads_r) == READS_OUT_MAX);
      cover (32'(writes_r) == WRITES_OUT_MAX);
      cover (i_soft_req && b_status_valid);
      cover (i_soft_req && drained && traffic_r);
      cover (p_grant && i_h_req && i_desc_req);
      cover (r_p_valid && r_last);
      cover (l_grant && i_y_req);
      cover (r_l_valid && r_last);
    end
  end

endmodule
