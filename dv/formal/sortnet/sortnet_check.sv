// Property of one ank_sortnet: its output is its input of LAT clocks before,
// permuted and sorted by (valid first, PED, branch rank)
module sortnet_check
  import ank_pkg::*;
#(
    parameter int unsigned COUNT = 6,
    parameter int unsigned LAT   = SORTNET_LAT
) (
    input logic              i_clk,
    input logic              i_valid,
    input cand_t [COUNT-1:0] i_in,
    input cand_t [COUNT-1:0] i_out
);

  localparam int unsigned KEY_W = 1 + PED_W + 3;

  // The parent is the same on every branch of a path, so the order ignores it
  function automatic logic [KEY_W-1:0] key_of(cand_t cand);
    return {!cand.valid, cand.valid ? cand.ped : PED_W'(0), cand.branch};
  endfunction

  // Inputs and valid of LAT clocks ago
  cand_t [COUNT-1:0] in_delayed   [LAT+1];
  logic  [    LAT:0] valid_r = '0;

  assign in_delayed[0] = i_in;

  for (genvar d = 1; d <= LAT; d++) begin : g_delay
    cand_t [COUNT-1:0] in_r;

    always_ff @(posedge i_clk) begin
      in_r <= in_delayed[d-1];
    end

    assign in_delayed[d] = in_r;
  end

  always_ff @(posedge i_clk) begin
    valid_r <= {valid_r[LAT-1:0], i_valid};
  end

  // Sorted, and every value as often in the output as in the input
  logic sorted;
  logic same_set;

  always_comb begin
    sorted   = 1'b1;
    same_set = 1'b1;
    for (int unsigned r = 1; r < COUNT; r++) begin
      sorted &= key_of(i_out[r-1]) <= key_of(i_out[r]);
    end
    for (int unsigned n = 0; n < 2 * COUNT; n++) begin
      cand_t value;
      int unsigned in_count;
      int unsigned out_count;
      value = (n < COUNT) ? in_delayed[LAT][n] : i_out[n-COUNT];
      in_count = 0;
      out_count = 0;
      for (int unsigned m = 0; m < COUNT; m++) begin
        in_count += int'(in_delayed[LAT][m] == value);
        out_count += int'(i_out[m] == value);
      end
      same_set &= in_count == out_count;
    end
  end

  a_sortnet_sorted :
  assert property (@(posedge i_clk) !valid_r[LAT] || sorted);

  a_sortnet_permutation :
  assert property (@(posedge i_clk) !valid_r[LAT] || same_set);

endmodule
