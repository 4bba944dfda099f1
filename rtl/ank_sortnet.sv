// Sorting network on the branches of one path
//
// The branches arrive in distance order, which the penalties of the priors can
// take out of PED order, and leave sorted by (valid first, PED, branch rank) for
// the merge tree. We use the smallest networks: 12 compare-exchanges in 5 levels
// for 6 branches, 5 in 3 for 4, 3 in 3 for 3 and 1 for 2. LAT registers are
// spread over the levels as in the merge nodes, and a network with fewer levels
// than LAT, a single branch included, gets a delay at the end.
module ank_sortnet
  import ank_pkg::*;
#(
    parameter int unsigned COUNT = 6,
    parameter int unsigned LAT   = SORTNET_LAT
) (
    input  logic              i_clk,
    input  cand_t [COUNT-1:0] i_cand,
    output cand_t [COUNT-1:0] o_cand
);

  localparam int unsigned KEY_W = 1 + PED_W + 3;
  localparam int unsigned LEVELS_MAX = 5;

  if (!(COUNT inside {1, 2, 3, 4, 6}) || LAT == 0) begin : g_bad_size
    $error("ank_sortnet: COUNT must be 1, 2, 3, 4 or 6 and LAT at least 1");
  end

  // Partner of branch i at level n, the branch itself where it rests
  function automatic int unsigned partner(logic [2:0] n, logic [2:0] i);
    int unsigned net[LEVELS_MAX][B_MAX];
    case (COUNT)
      6: begin
        net = '{
            '{5, 3, 4, 1, 2, 0},
            '{0, 2, 1, 4, 3, 5},
            '{3, 1, 5, 0, 4, 2},
            '{1, 0, 3, 2, 5, 4},
            '{0, 2, 1, 4, 3, 5}
        };
      end
      4: begin
        net = '{
            '{1, 0, 3, 2, 4, 5},
            '{2, 3, 0, 1, 4, 5},
            '{0, 2, 1, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5}
        };
      end
      3: begin
        net = '{
            '{1, 0, 2, 3, 4, 5},
            '{0, 2, 1, 3, 4, 5},
            '{1, 0, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5}
        };
      end
      2: begin
        net = '{
            '{1, 0, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5}
        };
      end
      default: begin
        net = '{
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5},
            '{0, 1, 2, 3, 4, 5}
        };
      end
    endcase
    return net[n][i];
  endfunction

  function automatic int unsigned level_count();
    case (COUNT)
      6: return 5;
      4, 3: return 3;
      2: return 1;
      default: return 0;
    endcase
  endfunction

  localparam int unsigned LEVELS = level_count();
  localparam int unsigned REGS = (LEVELS < LAT) ? LEVELS : LAT;
  localparam int unsigned TAIL = LAT - REGS;

  // Register after level n
  function automatic bit reg_after(int unsigned n);
    if (LEVELS <= LAT) return 1'b1;
    if (n + 1 == LEVELS) return 1'b1;
    return ((n + 1) * LAT) / LEVELS != (n * LAT) / LEVELS;
  endfunction

  // An invalid branch sorts last, by rank alone. Every branch of a path has
  // the same parent, so the key leaves it out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KEY_W-1:0] key_of(cand_t cand);
    return {!cand.valid, cand.valid ? cand.ped : PED_W'(0), cand.branch};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare-exchange levels
  cand_t [COUNT-1:0] level[LEVELS+1];

  assign level[0] = i_cand;

  for (genvar n = 0; n < LEVELS; n++) begin : g_level
    cand_t [COUNT-1:0] exchanged;

    for (genvar i = 0; i < COUNT; i++) begin : g_branch
      localparam int unsigned P = partner(3'(n), 3'(i));

      if (P == i) begin : g_rest
        assign exchanged[i] = level[n][i];
      end else if (P > i) begin : g_exchange
        logic swap;
        assign swap = key_of(level[n][i]) > key_of(level[n][P]);
        assign exchanged[i] = swap ? level[n][P] : level[n][i];
        assign exchanged[P] = swap ? level[n][i] : level[n][P];
      end
    end

    if (reg_after(n)) begin : g_reg
      cand_t [COUNT-1:0] exchanged_r;

      always_ff @(posedge i_clk) begin
        exchanged_r <= exchanged;
      end

      assign level[n+1] = exchanged_r;
    end else begin : g_wire
      assign level[n+1] = exchanged;
    end
  end

  // Delay for networks with fewer levels than LAT
  cand_t [COUNT-1:0] tail[TAIL+1];

  assign tail[0] = level[LEVELS];

  for (genvar t = 1; t <= TAIL; t++) begin : g_tail
    cand_t [COUNT-1:0] tail_r;

    always_ff @(posedge i_clk) begin
      tail_r <= tail[t-1];
    end

    assign tail[t] = tail_r;
  end

  assign o_cand = tail[TAIL];

`ifndef SYNTHESIS
  // Inputs LAT clocks back
  cand_t [COUNT-1:0] in_r[LAT];

  always_ff @(posedge i_clk) begin
    in_r[0] <= i_cand;
    for (int unsigned d = 1; d < LAT; d++) begin
      in_r[d] <= in_r[d-1];
    end
  end

  // The network has no reset, so its registers and the copy above start out
  // unrelated. We check only from the clock at which both hold real inputs, and
  // take the start from an initial value because a random start state must not
  // move it.
  /* verilator lint_off PROCASSINIT */
  logic [LAT-1:0] filled_r = '0;

  always_ff @(posedge i_clk) begin
    filled_r <= (filled_r << 1) | LAT'(1);
  end
  /* verilator lint_on PROCASSINIT */

  // Sort keys known, so every exchange is decided
  function automatic logic keys_known(cand_t [COUNT-1:0] given);
    logic [COUNT-1:0][KEY_W-1:0] keys;
    for (int unsigned n = 0; n < COUNT; n++) begin
      keys[n] = key_of(given[n]);
    end
    return !$isunknown(keys);
  endfunction

  // Each output entry as often among the outputs as among the inputs. Summed
  // over the distinct entries, both counts reach COUNT, so no input is left out.
  function automatic logic permuted(cand_t [COUNT-1:0] given, cand_t [COUNT-1:0] taken);
    logic same;
    same = 1'b1;
    for (int unsigned r = 0; r < COUNT; r++) begin
      int unsigned given_count;
      int unsigned taken_count;
      given_count = 0;
      taken_count = 0;
      for (int unsigned n = 0; n < COUNT; n++) begin
        given_count += 32'(given[n] === taken[r]);
        taken_count += 32'(taken[n] === taken[r]);
      end
      same &= given_count == taken_count;
    end
    return same;
  endfunction

  a_permutation :
  assert property (@(posedge i_clk)
    filled_r[LAT-1] && keys_known(in_r[LAT-1]) |-> permuted(in_r[LAT-1], o_cand));
`endif

endmodule
