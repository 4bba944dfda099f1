// LIMIT of per-tone K at the rotator, for simulation, bound into the rotator
module klimit_sva
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_admit,
    input logic                i_kauto,
    input kmode_e              i_kmode,
    input logic                i_tone_first,
    input logic [KLIMIT_W-1:0] i_limit
);

  // K=16 vectors of the symbol being admitted, this one included
  logic [KLIMIT_W-1:0] k16_r;
  logic [KLIMIT_W-1:0] k16_now;

  assign k16_now = (i_tone_first ? '0 : k16_r) + KLIMIT_W'(i_kauto && (i_kmode == KMODE_16));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k16_r <= '0;
    end else if (i_admit) begin
      k16_r <= k16_now;
    end
  end

  a_k16_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit && i_kauto |-> (k16_now <= i_limit))
  else $error("klimit: %0d vectors of a symbol at K=16, LIMIT %0d", k16_now, i_limit);

endmodule
