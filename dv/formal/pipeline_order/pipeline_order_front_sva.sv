// Vector order from framing to the rotator, for simulation, bound into the y intake
module pipeline_order_front_sva
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_framed,
    input logic [  TONE_W-1:0] i_tone,
    input logic [SYMBOL_W-1:0] i_symbol,
    input logic                i_last,
    input logic                i_perr,
    input logic                        i_pilot,
    input logic                        i_pad,
    input logic [y_tuser_w(N_ANT)-1:0] i_tuser,

    input logic   i_valid,
    input logic   i_ready,
    input y_vec_t i_y
);

  // Framed vector waiting for admission
  logic                waiting_r;
  logic [  TONE_W-1:0] tone_r;
  logic [SYMBOL_W-1:0] symbol_r;
  logic                last_r;
  logic                perr_r;
  logic                mark_r;
  logic [ANT_MAX-1:0][PILOT_CODE_W-1:0] codes_r;

  // Pilot mark and codes of a counted beat of a PILOT packet
  logic                                 mark;
  logic [ANT_MAX-1:0][PILOT_CODE_W-1:0] codes;

  always_comb begin
    mark  = i_pilot && !i_pad && i_tuser[PILOT_MARK_BIT];
    codes = '0;
    for (int r = 0; r < N_ANT; r++) begin
      if (mark) begin
        codes[r] = i_tuser[PILOT_CODE_BASE+PILOT_CODE_W*r+:PILOT_CODE_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
    end else if (i_framed) begin
      waiting_r <= 1'b1;
    end else if (i_valid && i_ready) begin
      waiting_r <= 1'b0;
    end
    if (i_framed) begin
      tone_r   <= i_tone;
      symbol_r <= i_symbol;
      last_r   <= i_last;
      perr_r   <= i_perr;
      mark_r   <= mark;
      codes_r  <= codes;
    end
  end

  // The rotator is offered exactly the framed vector, once
  a_offered_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid == waiting_r)
  else $error("pipeline_order: y vector offered without one framed and waiting");

  a_offered_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_y.tone == tone_r) && (i_y.symbol == symbol_r) && (i_y.last == last_r) &&
                (i_y.perr == perr_r) && (i_y.pilot == mark_r) && (i_y.codes == codes_r))
  else $error("pipeline_order: y vector offered with a place unlike its framing");

endmodule
