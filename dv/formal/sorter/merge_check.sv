// Merge property of one ank_merge node: the NO smallest inputs, in order
module merge_check
  import ank_pkg::*;
#(
    parameter int unsigned NA     = 16,
    parameter int unsigned NB     = 16,
    parameter int unsigned NO     = 16,
    parameter int unsigned LAT    = 3,
    parameter bit          ASSUME = 1'b0
) (
    input logic           i_clk,
    input cand_t [NA-1:0] i_a,
    input cand_t [NB-1:0] i_b,
    input cand_t [NO-1:0] i_merged,
    input logic           i_settled
);

  localparam int unsigned KEY_W = $bits(cand_t);

  typedef logic [KEY_W-1:0] key_t;

  function automatic key_t key_of(cand_t c);
    return c.valid ? {1'b0, c.ped, c.parent, c.branch} : '1;
  endfunction

  cand_t [NO-1:0] merged;

  assign merged = i_merged;

  // Inputs of LAT clocks ago
  key_t [NA+NB-1:0] in_keys       [LAT+1];
  logic [    LAT:0] filled_r = '0;

  for (genvar n = 0; n < NA + NB; n++) begin : g_key
    if (n < NA) begin : g_a
      assign in_keys[0][n] = key_of(i_a[n]);
    end else begin : g_b
      assign in_keys[0][n] = key_of(i_b[n-NA]);
    end
  end

  for (genvar d = 1; d <= LAT; d++) begin : g_delay
    key_t [NA+NB-1:0] keys_r;

    always_ff @(posedge i_clk) begin
      keys_r <= in_keys[d-1];
    end

    assign in_keys[d] = keys_r;
  end

  always_ff @(posedge i_clk) begin
    filled_r <= {filled_r[LAT-1:0], 1'b1};
  end

  // Sorted, taken from the inputs, and leaving out only keys above the last rank
  logic ok;

  always_comb begin
    ok = 1'b1;
    for (int unsigned r = 0; r < NO; r++) begin
      logic found;
      found = 1'b0;
      for (int unsigned n = 0; n < NA + NB; n++) begin
        found |= (in_keys[LAT][n] == key_of(merged[r]));
      end
      if (merged[r].valid) begin
        ok &= found;
        if (r > 0) begin
          ok &= key_of(merged[r-1]) < key_of(merged[r]);
        end
      end
    end
    for (int unsigned n = 0; n < NA + NB; n++) begin
      logic kept;
      kept = 1'b0;
      for (int unsigned r = 0; r < NO; r++) begin
        kept |= (key_of(merged[r]) == in_keys[LAT][n]);
      end
      if (in_keys[LAT][n] != '1) begin
        ok &= kept || (in_keys[LAT][n] > key_of(merged[NO-1]));
      end
    end
  end

  // As an assumption the property binds the node in the same clock, so it is
  // an immediate one. The sorter proof takes it on the nodes once the node
  // proofs have passed.
  if (ASSUME) begin : g_assume
    always_comb begin
      if (i_settled && filled_r[LAT]) begin
        assume (ok);
      end
    end
  end else begin : g_assert
    a_merge_keeps_smallest :
    assert property (@(posedge i_clk) !i_settled || !filled_r[LAT] || ok);
  end

endmodule
