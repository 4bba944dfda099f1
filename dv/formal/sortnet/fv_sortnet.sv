// Proof harness of one ank_sortnet with free branches and a narrow PED
//
// Every field of every branch is free in every clock, ties and repeated ranks
// included, but the PED bits above PED_BITS are tied to zero.
module fv_sortnet
  import ank_pkg::*;
#(
    parameter int unsigned COUNT    = 6,
    parameter int unsigned PED_BITS = 3
) (
    input logic              i_clk,
    input cand_t [COUNT-1:0] i_cand
);

  cand_t [COUNT-1:0] sorted;

  always_comb begin
    for (int unsigned n = 0; n < COUNT; n++) begin
      assume (i_cand[n].ped < (1 << PED_BITS));
    end
  end

  ank_sortnet #(
      .COUNT(COUNT),
      .LAT  (SORTNET_LAT)
  ) u_dut (
      .i_clk (i_clk),
      .i_cand(i_cand),
      .o_cand(sorted)
  );

  sortnet_check #(
      .COUNT(COUNT),
      .LAT  (SORTNET_LAT)
  ) u_check (
      .i_clk  (i_clk),
      .i_valid(1'b1),
      .i_in   (i_cand),
      .i_out  (sorted)
  );

endmodule
