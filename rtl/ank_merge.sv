// Merge of two sorted candidate lists that keeps the NO smallest
//
// We take the smaller of a_i and b_(P-1-i) for every i (a bitonic half-cleaner),
// which leaves the P smallest of both lists as one bitonic sequence, and a
// bitonic sorter of P puts them in ascending order. Entries past the end of a
// list count as invalid (the largest key), so a pair with one of them is a plain
// wire and synthesis folds the rest. LAT registers are spread evenly over the
// compare levels, and a node with fewer levels than LAT gets a delay at the end.
module ank_merge
  import ank_pkg::*;
#(
    parameter int unsigned NA  = 8,
    parameter int unsigned NB  = 8,
    parameter int unsigned NO  = 16,
    parameter int unsigned LAT = 2
) (
    input  logic           i_clk,
    input  cand_t [NA-1:0] i_a,
    input  cand_t [NB-1:0] i_b,
    output cand_t [NO-1:0] o_list
);

  localparam int unsigned LOG_P = $clog2(NO);
  localparam int unsigned P = 1 << LOG_P;
  localparam bit HC_REAL = (NA + NB > P);
  localparam int unsigned DEPTH = LOG_P + (HC_REAL ? 1 : 0);
  localparam int unsigned REGS = (DEPTH < LAT) ? DEPTH : LAT;
  localparam int unsigned TAIL = LAT - REGS;


  if (NO > NA + NB || NA > P || NB > P || LAT == 0) begin : g_bad_size
    $error("ank_merge: unsupported sizes");
  end

  function automatic logic key_gt(cand_t x, cand_t y);
    return {!x.valid, x.ped, x.parent, x.branch} > {!y.valid, y.ped, y.parent, y.branch};
  endfunction

  // Register after compare level n (0 is the first level that has logic)
  function automatic bit reg_after(int unsigned n);
    if (DEPTH <= LAT) return 1'b1;
    if (n + 1 == DEPTH) return 1'b1;
    return ((n + 1) * LAT) / DEPTH != (n * LAT) / DEPTH;
  endfunction

  // Half-cleaner
  cand_t [P-1:0] cleaned;

  for (genvar i = 0; i < P; i++) begin : g_clean
    localparam int unsigned J = P - 1 - i;
    if (i < NA && J < NB) begin : g_min
      assign cleaned[i] = key_gt(i_a[i], i_b[J]) ? i_b[J] : i_a[i];
    end else if (i < NA) begin : g_a
      assign cleaned[i] = i_a[i];
    end else if (J < NB) begin : g_b
      assign cleaned[i] = i_b[J];
    end else begin : g_none
      assign cleaned[i] = CAND_NONE;
    end
  end

  cand_t [P-1:0] level[LOG_P+1];

  if (HC_REAL && reg_after(0)) begin : g_clean_reg
    cand_t [P-1:0] cleaned_r;

    always_ff @(posedge i_clk) begin
      cleaned_r <= cleaned;
    end

    assign level[0] = cleaned_r;
  end else begin : g_clean_wire
    assign level[0] = cleaned;
  end

  // Bitonic sort, distance P/2 down to 1
  for (genvar j = 1; j <= LOG_P; j++) begin : g_level
    localparam int unsigned D = P >> j;
    localparam int unsigned N = j - 1 + (HC_REAL ? 1 : 0);
    cand_t [P-1:0] exchanged;

    for (genvar i = 0; i < P; i++) begin : g_pair
      if ((i & D) == 0) begin : g_ce
        logic swap;
        assign swap = key_gt(level[j-1][i], level[j-1][i+D]);
        assign exchanged[i] = swap ? level[j-1][i+D] : level[j-1][i];
        assign exchanged[i+D] = swap ? level[j-1][i] : level[j-1][i+D];
      end
    end

    if (reg_after(N)) begin : g_reg
      cand_t [P-1:0] exchanged_r;

      always_ff @(posedge i_clk) begin
        exchanged_r <= exchanged;
      end

      assign level[j] = exchanged_r;
    end else begin : g_wire
      assign level[j] = exchanged;
    end
  end

  // Delay for nodes with fewer levels than LAT
  cand_t [NO-1:0] tail[TAIL+1];

  assign tail[0] = level[LOG_P][NO-1:0];

  for (genvar t = 1; t <= TAIL; t++) begin : g_tail
    cand_t [NO-1:0] tail_r;

    always_ff @(posedge i_clk) begin
      tail_r <= tail[t-1];
    end

    assign tail[t] = tail_r;
  end

  assign o_list = tail[TAIL];

endmodule
