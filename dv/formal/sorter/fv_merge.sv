// Proof harness of one ank_merge node with free sorted inputs and a narrow PED
module fv_merge
  import ank_pkg::*;
#(
    parameter int unsigned NA = 16,
    parameter int unsigned NB = 16,
    parameter int unsigned NO = 16,
    parameter int unsigned LAT = 3,
    parameter int unsigned PED_BITS = 2
) (
    input logic           i_clk,
    input cand_t [NA-1:0] i_a,
    input cand_t [NB-1:0] i_b
);

  localparam int unsigned KEY_W = $bits(cand_t);

  typedef logic [KEY_W-1:0] key_t;

  function automatic key_t key_of(cand_t c);
    return c.valid ? {1'b0, c.ped, c.parent, c.branch} : '1;
  endfunction

  cand_t [NO-1:0] merged;

  ank_merge #(
      .NA (NA),
      .NB (NB),
      .NO (NO),
      .LAT(LAT)
  ) u_dut (
      .i_clk (i_clk),
      .i_a   (i_a),
      .i_b   (i_b),
      .o_list(merged)
  );

  merge_check #(
      .NA (NA),
      .NB (NB),
      .NO (NO),
      .LAT(LAT)
  ) u_check (
      .i_clk    (i_clk),
      .i_a      (i_a),
      .i_b      (i_b),
      .i_merged (merged),
      .i_settled(1'b1)
  );

  // Inputs sorted, valid first, keys unique
  always_comb begin
    for (int unsigned n = 0; n < NA; n++) begin
      assume (i_a[n].ped < (1 << PED_BITS));
      if (n > 0 && i_a[n].valid) begin
        assume (key_of(i_a[n-1]) < key_of(i_a[n]));
      end
      for (int unsigned m = 0; m < NB; m++) begin
        if (i_a[n].valid && i_b[m].valid) begin
          assume (key_of(i_a[n]) != key_of(i_b[m]));
        end
      end
    end
    for (int unsigned m = 0; m < NB; m++) begin
      assume (i_b[m].ped < (1 << PED_BITS));
      if (m > 0 && i_b[m].valid) begin
        assume (key_of(i_b[m-1]) < key_of(i_b[m]));
      end
    end
  end

endmodule
