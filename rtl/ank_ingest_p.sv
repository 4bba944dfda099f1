// Prior intake: framing of the prior stream and a small FIFO in front of the rotator.
//
// Every H packet start pushes its sizes and APRIORI bit into a queue of our
// own, beside y's, and we drop the packets without APRIORI from its head at
// once, so the framer sees only the packets that carry priors, in order. Each
// counted place, a beat or a padded place, enters a two-entry FIFO. Its ready
// is the FIFO's room, so our tready never looks at the y stream or the
// rotator. Only the bytes that an LLR beat of the build can fill are kept.
module ank_ingest_p
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_prior_tvalid,
    output logic                        o_prior_tready,
    input  logic [o_tdata_w(N_ANT)-1:0] i_prior_tdata,
    input  logic [       Y_TUSER_W-1:0] i_prior_tuser,
    input  logic                        i_prior_tlast,

    input  logic                i_size_push,
    input  logic [  TONE_W-1:0] i_tones_m1,
    input  logic [SYMBOL_W-1:0] i_symbols_m1,
    input  logic                i_apriori,
    output logic                o_size_room,

    output logic        o_p_valid,
    input  logic        i_p_ready,
    output prior_beat_t o_p,

    output logic o_proto_err,
    output logic o_busy
);

  localparam int unsigned SIZE_DEPTH = 4;
  localparam int unsigned SIZE_PTR_W = $clog2(SIZE_DEPTH);
  localparam int unsigned SIZE_LEVEL_W = $clog2(SIZE_DEPTH + 1);

  // Two entries keep a full-rate stream moving with a registered ready
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_PTR_W = 1;
  localparam int unsigned FIFO_LEVEL_W = 2;
  localparam int unsigned KEEP_BYTES = 2 * (QAM_MAX + 1);

  typedef struct packed {
    logic [TONE_W-1:0]   tones_m1;
    logic [SYMBOL_W-1:0] symbols_m1;
    logic                apriori;
  } size_t;

  typedef struct packed {
    logic [N_ANT-1:0][KEEP_BYTES-1:0][LLR_W-1:0] bytes;
    logic                                        perr;
  } entry_t;

  // Size queue
  size_t [  SIZE_DEPTH-1:0] size_r;
  logic  [  SIZE_PTR_W-1:0] size_head_r;
  logic  [SIZE_LEVEL_W-1:0] size_level_r;
  logic                     size_push;
  logic                     size_start;
  logic                     size_skip;
  logic                     size_pop;
  logic                     head_valid;
  size_t                    head_size;

  assign o_size_room = (size_level_r < SIZE_LEVEL_W'(SIZE_DEPTH));
  assign size_push   = i_size_push && o_size_room;
  assign head_valid  = (size_level_r != '0);
  assign head_size   = size_r[size_head_r];
  assign size_skip   = head_valid && !head_size.apriori;
  assign size_pop    = size_start || size_skip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_r <= '0;
      size_head_r <= '0;
      size_level_r <= '0;
    end else begin
      if (size_push) begin
        size_r[SIZE_PTR_W'(size_head_r+SIZE_PTR_W'(size_level_r))] <= '{
            tones_m1: i_tones_m1,
            symbols_m1: i_symbols_m1,
            apriori: i_apriori
        };
      end
      if (size_pop) begin
        size_head_r <= size_head_r + SIZE_PTR_W'(1);
      end
      size_level_r <= size_level_r + SIZE_LEVEL_W'(size_push) - SIZE_LEVEL_W'(size_pop);
    end
  end

  // Framing
  logic                    advance;
  logic                    beat;
  logic                    pad;
  logic                    index_err;
  logic                    frame_busy;
  logic                    fifo_push;
  logic                    fifo_pop;
  logic [FIFO_LEVEL_W-1:0] fifo_level_r;

  // Counted place and marks, which the rotator takes from y. Only the order
  // checks look at them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    frame_sub;
  logic [      TONE_W-1:0] frame_tone;
  logic [    SYMBOL_W-1:0] frame_symbol;
  logic                    frame_first;
  logic                    frame_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign advance = (fifo_level_r < FIFO_LEVEL_W'(FIFO_DEPTH));

  ank_frame #(
      .SUB_BEATS(1),
      .INDEX_W  (Y_TUSER_W)
  ) u_frame (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_prior_tvalid),
      .o_ready     (o_prior_tready),
      .i_index     (i_prior_tuser),
      .i_last      (i_prior_tlast),
      .i_ctx_valid (head_valid && head_size.apriori),
      .i_tones_m1  (head_size.tones_m1),
      .i_symbols_m1(head_size.symbols_m1),
      .o_start     (size_start),
      .i_advance   (advance),
      .o_beat      (beat),
      .o_pad       (pad),
      .o_sub       (frame_sub),
      .o_tone      (frame_tone),
      .o_symbol    (frame_symbol),
      .o_first     (frame_first),
      .o_last      (frame_last),
      .o_index_err (index_err),
      .o_proto_err (o_proto_err),
      .o_busy      (frame_busy)
  );

  // FIFO of counted places, a padded one at zero
  entry_t [FIFO_DEPTH-1:0] fifo_r;
  logic   [FIFO_PTR_W-1:0] fifo_head_r;
  logic   [FIFO_PTR_W-1:0] fifo_tail_r;
  entry_t                  fifo_in;
  entry_t                  fifo_out;

  assign fifo_push = beat;
  assign fifo_pop  = o_p_valid && i_p_ready;

  always_comb begin
    fifo_in = '0;
    fifo_in.perr = pad || index_err;
    if (!pad) begin
      for (int j = 0; j < N_ANT; j++) begin
        for (int n = 0; n < KEEP_BYTES; n++) begin
          fifo_in.bytes[j][n] = i_prior_tdata[PRIOR_BYTES*LLR_W*j+LLR_W*n+:LLR_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_level_r <= '0;
    end else begin
      if (fifo_push) begin
        fifo_tail_r <= fifo_tail_r + FIFO_PTR_W'(1);
      end
      if (fifo_pop) begin
        fifo_head_r <= fifo_head_r + FIFO_PTR_W'(1);
      end
      fifo_level_r <= fifo_level_r + FIFO_LEVEL_W'(fifo_push) - FIFO_LEVEL_W'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_r[fifo_tail_r] <= fifo_in;
    end
  end

  assign fifo_out  = fifo_r[fifo_head_r];
  assign o_p_valid = (fifo_level_r != '0);

  always_comb begin
    o_p = '0;
    o_p.perr = fifo_out.perr;
    for (int j = 0; j < N_ANT; j++) begin
      for (int n = 0; n < KEEP_BYTES; n++) begin
        o_p.bytes[j][n] = fifo_out.bytes[j][n];
      end
    end
  end

  assign o_busy = frame_busy || o_p_valid;

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_prior_tready);

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fifo_push |-> (fifo_level_r < FIFO_LEVEL_W'(FIFO_DEPTH)));

  a_pop_only_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p_ready |-> o_p_valid);

  a_head_stable_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_p_valid && !i_p_ready |=> o_p_valid && $stable(
      o_p
  ));

  a_size_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_size_push |-> o_size_room);

  a_start_on_apriori :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) size_start |-> head_size.apriori);
`endif

endmodule
