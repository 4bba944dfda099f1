// y intake: framing against the sizes of the contexts that H packets have taken.
//
// Each H packet start pushes its tone and symbol counts into a small queue,
// and a y packet pops them at its first beat, so y frames against its packets
// in order. Vectors pass unscaled into one output register with their counted
// tone and symbol, the packet's first and last marks, the error flag and the
// packet's APRIORI bit, which makes the rotator wait for the vector's prior.
// A beat used in a PILOT packet also passes its pilot mark and codes.
module ank_ingest_y
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_y_tvalid,
    output logic                        o_y_tready,
    input  logic [y_tdata_w(N_ANT)-1:0] i_y_tdata,
    // Bits 31:23 are ignored, and so are the codes beyond the build's streams
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [y_tuser_w(N_ANT)-1:0] i_y_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_y_tlast,

    input  logic                i_size_push,
    input  logic [  TONE_W-1:0] i_tones_m1,
    input  logic [SYMBOL_W-1:0] i_symbols_m1,
    input  logic                i_apriori,
    input  logic                i_pilot,
    output logic                o_size_room,

    output logic   o_y_valid,
    input  logic   i_y_ready,
    output y_vec_t o_y,

    output logic o_proto_err,
    output logic o_busy
);

  // H may run one packet ahead and a further one may wait in the QRD, so four is ample
  localparam int unsigned SIZE_DEPTH = 4;
  localparam int unsigned SIZE_PTR_W = $clog2(SIZE_DEPTH);
  localparam int unsigned SIZE_LEVEL_W = $clog2(SIZE_DEPTH + 1);

  typedef struct packed {
    logic [TONE_W-1:0]   tones_m1;
    logic [SYMBOL_W-1:0] symbols_m1;
    logic                apriori;
    logic                pilot;
  } size_t;

  // Size queue
  size_t [  SIZE_DEPTH-1:0] size_r;
  logic  [  SIZE_PTR_W-1:0] size_head_r;
  logic  [SIZE_LEVEL_W-1:0] size_level_r;
  logic                     size_pop;
  logic                     size_push;
  size_t                    head_size;

  assign o_size_room = (size_level_r < SIZE_LEVEL_W'(SIZE_DEPTH));
  assign size_push   = i_size_push && o_size_room;
  assign head_size   = size_r[size_head_r];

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
            apriori: i_apriori,
            pilot: i_pilot
        };
      end
      if (size_pop) begin
        size_head_r <= size_head_r + SIZE_PTR_W'(1);
      end
      size_level_r <= size_level_r + SIZE_LEVEL_W'(size_push) - SIZE_LEVEL_W'(size_pop);
    end
  end

  // Framing
  logic                out_valid_r;
  logic                advance;
  logic                beat;
  logic                pad;
  logic                unused_sub;
  logic [  TONE_W-1:0] tone;
  logic [SYMBOL_W-1:0] symbol;
  logic                first;
  logic                last;
  logic                index_err;
  logic                frame_busy;
  logic                apriori_r;
  logic                apriori;
  logic                pilot_r;
  logic                pilot;
  logic                mark;

  assign advance = !out_valid_r || i_y_ready;
  assign apriori = size_pop ? head_size.apriori : apriori_r;
  assign pilot   = size_pop ? head_size.pilot : pilot_r;
  assign mark    = pilot && !pad && i_y_tuser[PILOT_MARK_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apriori_r <= 1'b0;
      pilot_r   <= 1'b0;
    end else if (size_pop) begin
      apriori_r <= head_size.apriori;
      pilot_r   <= head_size.pilot;
    end
  end

  ank_frame #(
      .SUB_BEATS(1),
      .INDEX_W  (Y_TUSER_W)
  ) u_frame (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_y_tvalid),
      .o_ready     (o_y_tready),
      .i_index     (i_y_tuser[Y_TUSER_W-1:0]),
      .i_last      (i_y_tlast),
      .i_ctx_valid (size_level_r != '0),
      .i_tones_m1  (head_size.tones_m1),
      .i_symbols_m1(head_size.symbols_m1),
      .o_start     (size_pop),
      .i_advance   (advance),
      .o_beat      (beat),
      .o_pad       (pad),
      .o_sub       (unused_sub),
      .o_tone      (tone),
      .o_symbol    (symbol),
      .o_first     (first),
      .o_last      (last),
      .o_index_err (index_err),
      .o_proto_err (o_proto_err),
      .o_busy      (frame_busy)
  );

  // Output register, with the samples of absent antennas at zero
  cplx16_t [   N_ANT-1:0]                   out_y_r;
  logic    [  TONE_W-1:0]                   out_tone_r;
  logic    [SYMBOL_W-1:0]                   out_symbol_r;
  logic                                     out_first_r;
  logic                                     out_last_r;
  logic                                     out_perr_r;
  logic                                     out_apriori_r;
  logic                                     out_pilot_r;
  logic    [   N_ANT-1:0][PILOT_CODE_W-1:0] out_codes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_y_r <= '0;
      out_tone_r <= '0;
      out_symbol_r <= '0;
      out_first_r <= 1'b0;
      out_last_r <= 1'b0;
      out_perr_r <= 1'b0;
      out_apriori_r <= 1'b0;
      out_pilot_r <= 1'b0;
      out_codes_r <= '0;
    end else if (advance) begin
      out_valid_r <= beat;
      if (beat) begin
        for (int r = 0; r < N_ANT; r++) begin
          out_y_r[r] <= pad ? '0 : i_y_tdata[32*r+:32];
        end
        out_tone_r <= tone;
        out_symbol_r <= symbol;
        out_first_r <= first;
        out_last_r <= last;
        out_perr_r <= pad || index_err;
        out_apriori_r <= apriori;
        out_pilot_r <= mark;
        for (int r = 0; r < N_ANT; r++) begin
          out_codes_r[r] <= mark ? i_y_tuser[PILOT_CODE_BASE+PILOT_CODE_W*r+:PILOT_CODE_W] : '0;
        end
      end
    end
  end

  always_comb begin
    o_y         = '0;
    o_y.tone    = out_tone_r;
    o_y.symbol  = out_symbol_r;
    o_y.first   = out_first_r;
    o_y.last    = out_last_r;
    o_y.perr    = out_perr_r;
    o_y.apriori = out_apriori_r;
    o_y.pilot   = out_pilot_r;
    for (int r = 0; r < N_ANT; r++) begin
      o_y.y[r]     = out_y_r[r];
      o_y.codes[r] = out_codes_r[r];
    end
  end

  assign o_y_valid = out_valid_r;
  assign o_busy = frame_busy || out_valid_r;

`ifndef SYNTHESIS
  a_out_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_y_valid && !i_y_ready |=> o_y_valid && $stable(
      o_y
  ));

  a_codes_of_pilots_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_y_valid && !o_y.pilot |-> (o_y.codes == '0));

  a_size_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_size_push |-> o_size_room);
`endif

endmodule
