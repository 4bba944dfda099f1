// Stream intake: context queue, H normalization, y framing and prior framing.
//
// Committed contexts wait in a two-entry queue until their noise terms are
// derived, and each H packet takes one at its first beat. The H side sends one
// normalized matrix per tone, as fast as its beats arrive, to the QRD, and the
// y side one vector per clock to the rotator, framed against the sizes that H
// packets have taken. The prior side frames the prior stream against the same
// packets, skipping those without APRIORI, and the rotator joins the two.
module ank_ingest
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_ctx_push,
    input  ctx_t       i_ctx,
    output logic [1:0] o_ctx_level,

    input  logic                        i_h_tvalid,
    output logic                        o_h_tready,
    input  logic [h_tdata_w(N_ANT)-1:0] i_h_tdata,
    input  logic [       H_TUSER_W-1:0] i_h_tuser,
    input  logic                        i_h_tlast,

    input  logic                        i_y_tvalid,
    output logic                        o_y_tready,
    input  logic [y_tdata_w(N_ANT)-1:0] i_y_tdata,
    input  logic [y_tuser_w(N_ANT)-1:0] i_y_tuser,
    input  logic                        i_y_tlast,

    input  logic                        i_prior_tvalid,
    output logic                        o_prior_tready,
    input  logic [o_tdata_w(N_ANT)-1:0] i_prior_tdata,
    input  logic [       Y_TUSER_W-1:0] i_prior_tuser,
    input  logic                        i_prior_tlast,

    output logic    o_qrd_valid,
    input  logic    i_qrd_ready,
    output qrd_in_t o_qrd,

    output logic   o_y_valid,
    input  logic   i_y_ready,
    output y_vec_t o_y,

    output logic        o_p_valid,
    input  logic        i_p_ready,
    output prior_beat_t o_p,

    output logic [PROTO_ERR_W-1:0] o_ev_proto_err,
    output logic                   o_ev_ctx_taken,
    output logic                   o_busy
);

  // Context queue
  logic     head_valid;
  ctx_der_t head;
  logic     ctx_take;
  logic     derive_busy;
  logic     size_room;
  logic     y_size_room;
  logic     p_size_room;

  ank_ctx_queue u_ctx_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_ctx_push),
      .i_ctx       (i_ctx),
      .i_pop       (ctx_take),
      .o_level     (o_ctx_level),
      .o_head_valid(head_valid),
      .o_head      (head),
      .o_busy      (derive_busy)
  );

  // H side
  logic h_proto_err;
  logic h_busy;

  ank_ingest_h #(
      .N_ANT(N_ANT)
  ) u_ingest_h (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_h_tvalid (i_h_tvalid),
      .o_h_tready (o_h_tready),
      .i_h_tdata  (i_h_tdata),
      .i_h_tuser  (i_h_tuser),
      .i_h_tlast  (i_h_tlast),
      .i_ctx_valid(head_valid && size_room),
      .i_ctx      (head),
      .o_ctx_take (ctx_take),
      .o_qrd_valid(o_qrd_valid),
      .i_qrd_ready(i_qrd_ready),
      .o_qrd      (o_qrd),
      .o_proto_err(h_proto_err),
      .o_busy     (h_busy)
  );

  assign o_ev_ctx_taken = ctx_take;

  // y side
  logic y_proto_err;
  logic y_busy;

  ank_ingest_y #(
      .N_ANT(N_ANT)
  ) u_ingest_y (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_y_tvalid  (i_y_tvalid),
      .o_y_tready  (o_y_tready),
      .i_y_tdata   (i_y_tdata),
      .i_y_tuser   (i_y_tuser),
      .i_y_tlast   (i_y_tlast),
      .i_size_push (ctx_take),
      .i_tones_m1  (head.cfg.tones_m1),
      .i_symbols_m1(head.cfg.symbols_m1),
      .i_apriori   (head.cfg.apriori),
      .i_pilot     (head.cfg.pilot),
      .o_size_room (y_size_room),
      .o_y_valid   (o_y_valid),
      .i_y_ready   (i_y_ready),
      .o_y         (o_y),
      .o_proto_err (y_proto_err),
      .o_busy      (y_busy)
  );

  // Prior side
  logic p_proto_err;
  logic p_busy;

  ank_ingest_p #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX)
  ) u_ingest_p (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_prior_tvalid(i_prior_tvalid),
      .o_prior_tready(o_prior_tready),
      .i_prior_tdata (i_prior_tdata),
      .i_prior_tuser (i_prior_tuser),
      .i_prior_tlast (i_prior_tlast),
      .i_size_push   (ctx_take),
      .i_tones_m1    (head.cfg.tones_m1),
      .i_symbols_m1  (head.cfg.symbols_m1),
      .i_apriori     (head.cfg.apriori),
      .o_size_room   (p_size_room),
      .o_p_valid     (o_p_valid),
      .i_p_ready     (i_p_ready),
      .o_p           (o_p),
      .o_proto_err   (p_proto_err),
      .o_busy        (p_busy)
  );

  assign size_room = y_size_room && p_size_room;

  // Protocol errors of the three streams, counted per clock
  logic [PROTO_ERR_W-1:0] proto_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proto_err_r <= '0;
    end else begin
      proto_err_r <= PROTO_ERR_W'(h_proto_err) + PROTO_ERR_W'(y_proto_err) +
                     PROTO_ERR_W'(p_proto_err);
    end
  end

  assign o_ev_proto_err = proto_err_r;
  assign o_busy = h_busy || y_busy || p_busy || derive_busy;

`ifndef SYNTHESIS
  a_take_only_derived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_take |-> head_valid);

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_h_tready && !o_y_tready && !o_prior_tready);

  a_qrd_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_qrd_valid && !o_y_valid && !o_p_valid);
`endif

endmodule
