// AXI4 master of the DMA: address arbitration, the W channel, response routing and counts.
//
// An address is granted in the clock it is first presented, the pilot list
// before y before priors before H before descriptors and status writes before
// LLR bursts, and is
// held in a register if the slave does not take it at once. Every granted
// write enters one queue that the W channel and then the B channel read in
// order, so the W beats follow the addresses and each response finds its job.
// Read data is registered before it is routed to the units.
module ank_job_axi
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_req,
    input logic i_issue_stop,

    // Read requests
    input  logic                     i_l_req,
    input  burst_t                   i_l_burst,
    output logic                     o_l_grant,
    input  logic                     i_y_req,
    input  burst_t                   i_y_burst,
    output logic                     o_y_grant,
    input  logic                     i_p_req,
    input  burst_t                   i_p_burst,
    output logic                     o_p_grant,
    input  logic                     i_h_req,
    input  burst_t                   i_h_burst,
    output logic                     o_h_grant,
    input  logic                     i_desc_req,
    input  logic   [BEAT_ADDR_W-1:0] i_desc_addr,
    output logic                     o_desc_grant,

    // Read data to the units
    output logic                  o_r_desc_valid,
    output logic                  o_r_h_valid,
    output logic                  o_r_y_valid,
    output logic                  o_r_p_valid,
    output logic                  o_r_l_valid,
    output logic [AXI_DATA_W-1:0] o_r_data,
    output logic                  o_r_err,
    output logic                  o_r_last,

    // Write requests and data
    input  logic                          i_status_req,
    input  logic        [BEAT_ADDR_W-1:0] i_status_addr,
    input  job_status_t                   i_status_word,
    output logic                          o_status_grant,
    input  logic                          i_llr_req,
    input  burst_t                        i_llr_burst,
    input  logic                          i_llr_half,
    input  logic        [     SLOT_W-1:0] i_llr_slot,
    output logic                          o_llr_grant,
    input  logic                          i_llr_w_valid,
    input  logic        [ AXI_DATA_W-1:0] i_llr_w_data,
    output logic                          o_llr_w_ready,

    // Write responses to the units
    output logic              o_b_llr_valid,
    output logic [SLOT_W-1:0] o_b_llr_slot,
    output logic              o_b_status_valid,
    output logic              o_b_err,

    output logic o_outstanding,
    output logic o_drained,
    output logic o_bus_err,

    // AXI4 master
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp
);

  localparam int unsigned RD_OUT_W = $clog2(READS_OUT_MAX + 1);
  localparam int unsigned WR_OUT_W = $clog2(WRITES_OUT_MAX + 1);
  localparam int unsigned WQ_PTR_W = $clog2(WRITES_OUT_MAX);
  localparam int unsigned LEN_M1_W = $clog2(BURST_BEATS_MAX);
  localparam int unsigned STATUS_BYTE = DESC_STATUS;
  localparam int unsigned STATUS_BYTES = $bits(job_status_t) / 8;
  localparam logic [AXI_STRB_W-1:0] STATUS_STRB = AXI_STRB_W'(((1 << STATUS_BYTES) - 1)) << STATUS_BYTE;
  localparam logic [AXI_STRB_W-1:0] HALF_STRB = {
    {(AXI_STRB_W / 2) {1'b0}}, {(AXI_STRB_W / 2) {1'b1}}
  };

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [LEN_M1_W-1:0]    len_m1;
  } addr_t;

  typedef struct packed {
    logic                status;
    logic [LEN_M1_W-1:0] len_m1;
    logic                half;
    logic [SLOT_W-1:0]   slot;
  } write_t;

  // Read address
  logic                 ar_busy_r;
  addr_t                ar_hold_r;
  addr_t                ar_grant;
  addr_t                ar_out;
  logic  [RD_OUT_W-1:0] rd_out_r;
  logic                 ar_open;
  logic                 ar_valid;
  logic                 ar_any;
  logic                 r_done;

  // The block reset gates only the port valids. Everything behind them is
  // reset in the same clock, so i_rst_n stays off the arbitration paths.
  assign ar_open = !ar_busy_r && !i_issue_stop && (32'(rd_out_r) < READS_OUT_MAX);
  assign o_l_grant = ar_open && i_l_req;
  assign o_y_grant = ar_open && !i_l_req && i_y_req;
  assign o_p_grant = ar_open && !i_l_req && !i_y_req && i_p_req;
  assign o_h_grant = ar_open && !i_l_req && !i_y_req && !i_p_req && i_h_req;
  assign o_desc_grant = ar_open && !i_l_req && !i_y_req && !i_p_req && !i_h_req && i_desc_req;
  assign ar_any = o_l_grant || o_y_grant || o_p_grant || o_h_grant || o_desc_grant;

  always_comb begin
    if (i_l_req) begin
      ar_grant = '{id: AXI_ID_LIST, addr: i_l_burst.addr, len_m1: LEN_M1_W'(i_l_burst.len - 1'b1)};
    end else if (i_y_req) begin
      ar_grant = '{id: AXI_ID_Y, addr: i_y_burst.addr, len_m1: LEN_M1_W'(i_y_burst.len - 1'b1)};
    end else if (i_p_req) begin
      ar_grant = '{
          id: AXI_ID_PRIOR,
          addr: i_p_burst.addr,
          len_m1: LEN_M1_W'(i_p_burst.len - 1'b1)
      };
    end else if (i_h_req) begin
      ar_grant = '{id: AXI_ID_H, addr: i_h_burst.addr, len_m1: LEN_M1_W'(i_h_burst.len - 1'b1)};
    end else begin
      ar_grant = '{id: AXI_ID_DESC, addr: i_desc_addr, len_m1: '0};
    end
  end

  assign ar_out = ar_busy_r ? ar_hold_r : ar_grant;
  assign ar_valid = ar_busy_r || ar_any;
  assign o_axi_arvalid = i_rst_n && ar_valid;
  assign o_axi_arid = ar_out.id;
  assign o_axi_araddr = {ar_out.addr, BEAT_LOG2'(0)};
  assign o_axi_arlen = AXI_LEN_W'(ar_out.len_m1);
  assign o_axi_arsize = AXI_SIZE_64B;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_rready = i_rst_n;
  assign r_done = i_axi_rvalid && i_axi_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_busy_r <= 1'b0;
      ar_hold_r <= '0;
      rd_out_r  <= '0;
    end else begin
      ar_busy_r <= ar_valid && !i_axi_arready;
      if (!ar_busy_r) begin
        ar_hold_r <= ar_grant;
      end
      rd_out_r <= rd_out_r + RD_OUT_W'(ar_any) - RD_OUT_W'(r_done);
    end
  end

  // Read data, dropped during a soft reset
  logic                  r_valid_r;
  logic [  AXI_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic                  r_err_r;
  logic                  r_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_id_r    <= '0;
      r_err_r   <= 1'b0;
      r_last_r  <= 1'b0;
    end else begin
      r_valid_r <= i_axi_rvalid && !i_soft_req;
      r_id_r    <= i_axi_rid;
      r_err_r   <= i_axi_rresp[1];
      r_last_r  <= i_axi_rlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      r_data_r <= i_axi_rdata;
    end
  end

  assign o_r_desc_valid = r_valid_r && !i_soft_req && (r_id_r == AXI_ID_DESC);
  assign o_r_h_valid = r_valid_r && !i_soft_req && (r_id_r == AXI_ID_H);
  assign o_r_y_valid = r_valid_r && !i_soft_req && (r_id_r == AXI_ID_Y);
  assign o_r_p_valid = r_valid_r && !i_soft_req && (r_id_r == AXI_ID_PRIOR);
  assign o_r_l_valid = r_valid_r && !i_soft_req && (r_id_r == AXI_ID_LIST);
  assign o_r_data = r_data_r;
  assign o_r_err = r_err_r;
  assign o_r_last = r_last_r;

  // Write address
  logic                  aw_busy_r;
  addr_t                 aw_hold_r;
  addr_t                 aw_grant;
  addr_t                 aw_out;
  write_t                wq_in;
  write_t                wq_r      [WRITES_OUT_MAX];
  logic   [  WQ_PTR_W:0] wq_push_r;
  logic   [  WQ_PTR_W:0] wq_w_r;
  logic   [  WQ_PTR_W:0] wq_b_r;
  logic   [WR_OUT_W-1:0] wr_out_r;
  logic                  w_pending;
  logic                  aw_open;
  logic                  aw_valid;
  logic                  aw_any;
  logic                  b_done;

  // An LLR burst is granted only when its first W beat can go in the same
  // clock or behind the beats of earlier bursts
  assign w_pending = (wq_w_r != wq_push_r);
  assign aw_open = !aw_busy_r && !i_issue_stop && (32'(wr_out_r) < WRITES_OUT_MAX) &&
                   (32'(WR_OUT_W'(wq_push_r - wq_b_r)) < WRITES_OUT_MAX);
  assign o_status_grant = aw_open && i_status_req;
  assign o_llr_grant = aw_open && !i_status_req && i_llr_req && (w_pending || i_llr_w_valid);
  assign aw_any = o_status_grant || o_llr_grant;

  always_comb begin
    if (i_status_req) begin
      aw_grant = '{id: AXI_ID_WRITE, addr: i_status_addr, len_m1: '0};
      wq_in = '{status: 1'b1, len_m1: '0, half: 1'b0, slot: '0};
    end else begin
      aw_grant = '{
          id: AXI_ID_WRITE,
          addr: i_llr_burst.addr,
          len_m1: LEN_M1_W'(i_llr_burst.len - 1'b1)
      };
      wq_in = '{
          status: 1'b0,
          len_m1: LEN_M1_W'(i_llr_burst.len - 1'b1),
          half: i_llr_half,
          slot: i_llr_slot
      };
    end
  end

  assign aw_out = aw_busy_r ? aw_hold_r : aw_grant;
  assign aw_valid = aw_busy_r || aw_any;
  assign o_axi_awvalid = i_rst_n && aw_valid;
  assign o_axi_awid = aw_out.id;
  assign o_axi_awaddr = {aw_out.addr, BEAT_LOG2'(0)};
  assign o_axi_awlen = AXI_LEN_W'(aw_out.len_m1);
  assign o_axi_awsize = AXI_SIZE_64B;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_bready = i_rst_n;
  assign b_done = i_axi_bvalid;

  // W channel: the oldest write whose beats are not all sent, or the write
  // granted in this clock when none is left
  logic                w_status;
  logic [LEN_M1_W-1:0] w_len_m1;
  logic                w_half;
  logic                w_active;
  logic                w_valid;
  logic [LEN_M1_W-1:0] w_beat_r;
  logic                w_last;
  logic                w_accept;

  assign w_status = w_pending ? wq_r[wq_w_r[WQ_PTR_W-1:0]].status : wq_in.status;
  assign w_len_m1 = w_pending ? wq_r[wq_w_r[WQ_PTR_W-1:0]].len_m1 : wq_in.len_m1;
  assign w_half = w_pending ? wq_r[wq_w_r[WQ_PTR_W-1:0]].half : wq_in.half;
  assign w_active = w_pending || aw_any;
  assign w_last = (w_beat_r == w_len_m1);
  assign w_valid = w_active && (w_status || i_llr_w_valid);
  assign o_axi_wvalid = i_rst_n && w_valid;
  assign o_axi_wlast = w_last;
  assign o_axi_wdata = w_status ? (AXI_DATA_W'(i_status_word) << (8 * STATUS_BYTE)) : i_llr_w_data;
  assign o_axi_wstrb = w_status ? STATUS_STRB : (w_last && w_half) ? HALF_STRB : '1;
  assign w_accept = w_valid && i_axi_wready;
  assign o_llr_w_ready = w_accept && !w_status;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_busy_r <= 1'b0;
      aw_hold_r <= '0;
      wq_push_r <= '0;
      wq_w_r    <= '0;
      wq_b_r    <= '0;
      wr_out_r  <= '0;
      w_beat_r  <= '0;
    end else begin
      aw_busy_r <= aw_valid && !i_axi_awready;
      if (!aw_busy_r) begin
        aw_hold_r <= aw_grant;
      end
      if (aw_any) begin
        wq_push_r <= wq_push_r + (WQ_PTR_W + 1)'(1);
      end
      if (w_accept) begin
        if (w_last) begin
          w_beat_r <= '0;
          wq_w_r   <= wq_w_r + (WQ_PTR_W + 1)'(1);
        end else begin
          w_beat_r <= w_beat_r + LEN_M1_W'(1);
        end
      end
      if (b_done) begin
        wq_b_r <= wq_b_r + (WQ_PTR_W + 1)'(1);
      end
      wr_out_r <= wr_out_r + WR_OUT_W'(aw_any) - WR_OUT_W'(b_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_any) begin
      wq_r[wq_push_r[WQ_PTR_W-1:0]] <= wq_in;
    end
  end

  // Write responses in the order of the addresses. They are routed in the
  // clock they arrive, because RING_TAIL must advance in the clock of a status
  // write's response.
  logic b_status;

  assign b_status = wq_r[wq_b_r[WQ_PTR_W-1:0]].status;
  assign o_b_llr_slot = wq_r[wq_b_r[WQ_PTR_W-1:0]].slot;
  assign o_b_llr_valid = b_done && !b_status;
  assign o_b_status_valid = b_done && b_status;
  assign o_b_err = i_axi_bresp[1];

  // Bus errors, one event a clock
  logic bus_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_err_r <= 1'b0;
    end else begin
      bus_err_r <= (i_axi_rvalid && i_axi_rresp[1]) || (b_done && i_axi_bresp[1]);
    end
  end

  assign o_bus_err = bus_err_r;
  assign o_outstanding = (rd_out_r != '0) || (wr_out_r != '0);
  assign o_drained = (rd_out_r == '0) && (wr_out_r == '0) && !ar_valid && !aw_valid;

`ifndef SYNTHESIS
  // Valid and payload held until accepted
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ));

  // WVALID stays high from the first beat of a burst to its last
  a_w_burst_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_accept && !o_axi_wlast |=> o_axi_wvalid);

  // No burst crosses a 4 KB boundary
  a_ar_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_arvalid |-> (32'(o_axi_araddr[11:BEAT_LOG2]) + 32'(o_axi_arlen) < PAGE_BEATS));

  a_aw_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid |-> (32'(o_axi_awaddr[11:BEAT_LOG2]) + 32'(o_axi_awlen) < PAGE_BEATS));

  a_reads_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd_out_r) <= READS_OUT_MAX);

  a_writes_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_out_r) <= WRITES_OUT_MAX);

  a_no_valid_in_reset :
  assert property (@(posedge i_clk)
                   !i_rst_n |-> !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid &&
                   !o_axi_rready && !o_axi_bready);

  // No new address while a soft reset is pending, seen at the port: a valid
  // that was not presented in the previous clock, or follows an accepted one
  logic ar_port_held_r;
  logic aw_port_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_port_held_r <= 1'b0;
      aw_port_held_r <= 1'b0;
    end else begin
      ar_port_held_r <= o_axi_arvalid && !i_axi_arready;
      aw_port_held_r <= o_axi_awvalid && !i_axi_awready;
    end
  end

  a_no_ar_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_soft_req |-> !(o_axi_arvalid && !ar_port_held_r));

  a_no_aw_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_soft_req |-> !(o_axi_awvalid && !aw_port_held_r));

  a_known_read_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_axi_rvalid |-> (i_axi_rid == AXI_ID_DESC) || (i_axi_rid == AXI_ID_H) ||
                   (i_axi_rid == AXI_ID_Y) || (i_axi_rid == AXI_ID_PRIOR) ||
                   (i_axi_rid == AXI_ID_LIST));

  // Fixed read priority: pilot list, y, priors, H, descriptors
  a_read_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !((o_y_grant || o_p_grant || o_h_grant || o_desc_grant) && i_l_req) &&
                   !(o_p_grant && i_y_req) && !(o_h_grant && (i_y_req || i_p_req)) &&
                   !(o_desc_grant && (i_y_req || i_p_req || i_h_req)));

  a_one_read_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_l_grant, o_y_grant, o_p_grant, o_h_grant, o_desc_grant}
  ));

  a_write_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_axi_bvalid |-> (i_axi_bid == AXI_ID_WRITE));

  a_no_stray_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_done |-> (rd_out_r != '0));

  a_no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> (wr_out_r != '0));

  // WLAST on the last beat of every burst and only there, against the AWLEN
  // values seen on the port
  logic [AXI_LEN_W-1:0] shadow_len_r  [WRITES_OUT_MAX];
  logic [   WQ_PTR_W:0] shadow_push_r;
  logic [   WQ_PTR_W:0] shadow_pop_r;
  logic [AXI_LEN_W-1:0] shadow_beat_r;
  logic                 aw_shown_r;
  logic                 aw_new;
  logic [AXI_LEN_W-1:0] shadow_len;

  assign aw_new = o_axi_awvalid && !aw_shown_r;
  assign shadow_len = (shadow_push_r != shadow_pop_r) ?
                      shadow_len_r[shadow_pop_r[WQ_PTR_W-1:0]] : o_axi_awlen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_push_r <= '0;
      shadow_pop_r  <= '0;
      shadow_beat_r <= '0;
      aw_shown_r    <= 1'b0;
    end else begin
      aw_shown_r <= o_axi_awvalid && !i_axi_awready;
      if (aw_new) begin
        shadow_len_r[shadow_push_r[WQ_PTR_W-1:0]] <= o_axi_awlen;
        shadow_push_r <= shadow_push_r + 1'b1;
      end
      if (w_accept) begin
        shadow_beat_r <= o_axi_wlast ? '0 : shadow_beat_r + 1'b1;
        if (o_axi_wlast) begin
          shadow_pop_r <= shadow_pop_r + 1'b1;
        end
      end
    end
  end

  a_w_after_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_wvalid |-> (shadow_push_r != shadow_pop_r) || aw_new);

  a_wlast_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_accept |-> (o_axi_wlast == (shadow_beat_r == shadow_len)));

  a_llr_beat_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_llr_grant && !w_pending |-> o_axi_wvalid);
`endif

endmodule
