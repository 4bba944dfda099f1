// Pilot admission rule and entry parity at the rotator, for simulation, bound into the rotator
module pilot_admit_sva
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_admit,
    input logic                   i_tracked,
    input logic                   i_tone_first,
    input logic                   i_tone_last,
    input logic [PILOT_CNT_W-1:0] i_updates,

    input logic i_phase_valid,
    input logic i_phase_tracked,
    input logic i_phase_parity,
    input logic i_valid,
    input logic i_half,
    input logic i_out_tracked,
    input logic i_out_parity
);

  localparam int unsigned ROTATE_LAT = rot_lat(N_ANT);
  localparam int unsigned PHASE_AT = ROTATE_LAT - ROT_PILOT_LAT - 1;

  typedef logic [PILOT_CNT_W-1:0] count_t;

  // Tracked symbols admitted, as we count them
  count_t symbols_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbols_r <= '0;
    end else if (i_admit && i_tracked && i_tone_last) begin
      symbols_r <= symbols_r + 1'b1;
    end
  end

  // Tracked flag and G of the vectors admitted, by age
  logic   [ROTATE_LAT-1:0] tracked_r;
  count_t                  symbol_r [ROTATE_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= '0;
    end else begin
      tracked_r <= {tracked_r[ROTATE_LAT-2:0], i_admit && i_tracked};
    end
    symbol_r[0] <= symbols_r;
    for (int d = 1; d < ROTATE_LAT; d++) begin
      symbol_r[d] <= symbol_r[d-1];
    end
  end

  // The first vector of tracked symbol G waits for the update of G - 2
  a_admit_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit && i_tracked && i_tone_first |-> count_t'(symbols_r - i_updates) <= count_t'(1))
  else $error("pilot_admit: tracked symbol %0d admitted after %0d updates", symbols_r, i_updates);

  a_updates_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_t'(symbols_r - i_updates) <= count_t'(2))
  else $error("pilot_admit: %0d updates for %0d tracked symbols", i_updates, symbols_r);

  // The phase multiply and the output carry the parity of the vector's own G
  a_phase_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_phase_valid |-> (i_phase_tracked == tracked_r[PHASE_AT-1]) &&
      (!i_phase_tracked || (i_phase_parity == symbol_r[PHASE_AT-1][0])))
  else $error("pilot_admit: phase multiply reads entry %0d", i_phase_parity);

  a_out_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_half |-> (i_out_tracked == tracked_r[ROTATE_LAT-1]) &&
      (!i_out_tracked || (i_out_parity == symbol_r[ROTATE_LAT-1][0])))
  else $error("pilot_admit: output of the wrong tracked symbol");

endmodule
