// Framing by count for one input stream.
//
// A packet starts on a beat taken against an available context and then counts
// SUB_BEATS beats per tone, tones inside symbols, up to the context's sizes.
// Every beat is used in its counted place. An early tlast switches to padding
// up to the count, and a count that ends without tlast switches to discarding
// until a beat with first-beat indices (which starts the next packet) or a
// discarded tlast beat.
module ank_frame
  import ank_pkg::*;
#(
    parameter int unsigned SUB_BEATS = 1,
    parameter int unsigned SUB_W     = 1,
    parameter int unsigned INDEX_W   = Y_TUSER_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_valid,
    output logic               o_ready,
    input  logic [INDEX_W-1:0] i_index,
    input  logic               i_last,

    input  logic                i_ctx_valid,
    input  logic [  TONE_W-1:0] i_tones_m1,
    input  logic [SYMBOL_W-1:0] i_symbols_m1,
    output logic                o_start,

    input  logic                i_advance,
    output logic                o_beat,
    output logic                o_pad,
    output logic [   SUB_W-1:0] o_sub,
    output logic [  TONE_W-1:0] o_tone,
    output logic [SYMBOL_W-1:0] o_symbol,
    output logic                o_first,
    output logic                o_last,
    output logic                o_index_err,
    output logic                o_proto_err,
    output logic                o_busy
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_PAD,
    ST_DISCARD
  } state_e;

  localparam logic [SUB_W-1:0] LAST_SUB = SUB_W'(SUB_BEATS - 1);

  state_e                state_r;
  state_e                state_nxt;
  logic   [   SUB_W-1:0] sub_r;
  logic   [  TONE_W-1:0] tone_r;
  logic   [SYMBOL_W-1:0] symbol_r;
  logic   [  TONE_W-1:0] tones_m1_r;
  logic   [SYMBOL_W-1:0] symbols_m1_r;

  // Intake decision
  logic                  first_index;
  logic                  start_ok;
  logic                  take;
  logic                  discard;
  logic                  use_beat;
  logic                  pad_beat;

  assign first_index = (i_index == '0);
  assign start_ok = i_ctx_valid && i_advance;

  // Ready stays low for the whole reset, including its first clock
  always_comb begin
    unique case (state_r)
      ST_IDLE: o_ready = start_ok;
      ST_RUN: o_ready = i_advance;
      ST_PAD: o_ready = 1'b0;
      ST_DISCARD: o_ready = first_index ? start_ok : 1'b1;
      default: o_ready = 1'b0;
    endcase
    o_ready &= i_rst_n;
  end

  assign take = i_valid && o_ready;
  assign o_start = take && ((state_r == ST_IDLE) || ((state_r == ST_DISCARD) && first_index));
  assign discard = take && (state_r == ST_DISCARD) && !first_index;
  assign use_beat = take && !discard;
  assign pad_beat = (state_r == ST_PAD) && i_advance;

  // Counted place of this beat
  logic [   SUB_W-1:0] cur_sub;
  logic [  TONE_W-1:0] cur_tone;
  logic [SYMBOL_W-1:0] cur_symbol;
  logic [  TONE_W-1:0] lim_tones;
  logic [SYMBOL_W-1:0] lim_symbols;
  logic                at_end;
  logic [ INDEX_W-1:0] expected;

  assign cur_sub = o_start ? '0 : sub_r;
  assign cur_tone = o_start ? '0 : tone_r;
  assign cur_symbol = o_start ? '0 : symbol_r;
  assign lim_tones = o_start ? i_tones_m1 : tones_m1_r;
  assign lim_symbols = o_start ? i_symbols_m1 : symbols_m1_r;
  assign at_end = (cur_sub == LAST_SUB) && (cur_tone == lim_tones) && (cur_symbol == lim_symbols);
  assign expected = INDEX_W'({cur_symbol, cur_tone});

  assign o_beat = use_beat || pad_beat;
  assign o_pad = pad_beat;
  assign o_sub = cur_sub;
  assign o_tone = cur_tone;
  assign o_symbol = cur_symbol;
  assign o_first = (cur_sub == '0) && (cur_tone == '0) && (cur_symbol == '0);
  assign o_last = at_end;
  assign o_index_err = use_beat && (i_index != expected);
  assign o_proto_err = o_index_err || (use_beat && (i_last != at_end));
  assign o_busy = (state_r == ST_RUN) || (state_r == ST_PAD);

  // Next place and state
  always_comb begin
    state_nxt = state_r;
    if (use_beat) begin
      if (at_end) begin
        state_nxt = i_last ? ST_IDLE : ST_DISCARD;
      end else begin
        state_nxt = i_last ? ST_PAD : ST_RUN;
      end
    end else if (pad_beat && at_end) begin
      state_nxt = ST_IDLE;
    end else if (discard && i_last) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      sub_r <= '0;
      tone_r <= '0;
      symbol_r <= '0;
      tones_m1_r <= '0;
      symbols_m1_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (o_start) begin
        tones_m1_r   <= i_tones_m1;
        symbols_m1_r <= i_symbols_m1;
      end
      if (o_beat) begin
        if (cur_sub != LAST_SUB) begin
          sub_r <= cur_sub + SUB_W'(1);
          tone_r <= cur_tone;
          symbol_r <= cur_symbol;
        end else if (cur_tone != lim_tones) begin
          sub_r <= '0;
          tone_r <= cur_tone + TONE_W'(1);
          symbol_r <= cur_symbol;
        end else begin
          sub_r <= '0;
          tone_r <= '0;
          symbol_r <= cur_symbol + SYMBOL_W'(1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (SUB_BEATS >= 1 && (SUB_BEATS - 1) < (1 << SUB_W))
    else $fatal(1, "SUB_BEATS %0d does not fit SUB_W %0d", SUB_BEATS, SUB_W);
  end

  a_no_intake_while_padding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_PAD) |-> !o_ready);

  a_start_needs_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> i_ctx_valid);

  a_place_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_RUN) |-> (tone_r <= tones_m1_r) && (symbol_r <= symbols_m1_r));
`endif

endmodule
