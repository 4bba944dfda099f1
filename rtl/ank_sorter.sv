// Distributed K-best sorter of one detection stage
//
// Every lane brings its branches sorted by the key {PED, parent, branch}. We
// merge them in a tree, lanes in pairs, then pairs of groups, then the final
// merge, and every merge keeps min(KEEP, inputs) so that none of the K best can
// be lost. The halves node joins the two tree lists of a K=16 vector and cuts
// K=4 and K=8 lists to K, so every mode leaves after exactly SORTER_LAT clocks.
// A build without K=16 has no halves node, cuts the tree's list itself and
// takes the shorter sorter_lat(KMAX).
module ank_sorter
  import ank_pkg::*;
#(
    parameter int unsigned KMAX = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_half,
    input  kmode_e                        i_kmode,
    input  cand_t  [LANES-1:0][B_MAX-1:0] i_cand,
    output logic                          o_valid,
    output logic                          o_half,
    output cand_t  [LANES-1:0]            o_cand
);

  localparam int unsigned KEEP = (KMAX > 8) ? 16 : ((KMAX > 4) ? 8 : 4);
  localparam int unsigned USED_LANES = list_lanes(KMAX);
  localparam int unsigned GROUPS = USED_LANES / 2;
  localparam bit HALVES = KMAX > LANES;
  localparam int unsigned GROUP_LAT = 2;
  localparam int unsigned PAIR_LAT = 3;
  localparam int unsigned FINAL_LAT = (GROUPS > 2) ? 3 : 2;
  localparam int unsigned TREE_LAT = GROUP_LAT + ((GROUPS > 2) ? PAIR_LAT : 0) + FINAL_LAT;
  localparam int unsigned HALVES_MERGE_LAT = 3;
  localparam int unsigned LAT = TREE_LAT + (HALVES ? 1 + HALVES_MERGE_LAT : 0);


  if (LAT != sorter_lat(KMAX)) begin : g_bad_latency
    $error("ank_sorter: pipeline does not add up to the build's sorter latency");
  end

  if (!(KMAX inside {4, 8, 16})) begin : g_bad_kmax
    $error("ank_sorter: KMAX must be 4, 8 or 16");
  end

  // Branch slots of each lane; a lane without slots still takes one empty entry
  /* verilator lint_off UNUSEDSIGNAL */  // lane numbers are below LANES
  function automatic int unsigned slot_count(int unsigned lane);
    int unsigned count;
    count = (KMAX <= 4) ? BRANCHES_K4[lane] : BRANCHES_SLOT[lane];
    return (count > KEEP) ? KEEP : count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned lane_size(int unsigned lane);
    return (slot_count(lane) == 0) ? 1 : slot_count(lane);
  endfunction

  function automatic int unsigned keep_of(int unsigned n);
    return (n > KEEP) ? KEEP : n;
  endfunction

  function automatic int unsigned group_size(int unsigned group);
    return keep_of(lane_size(2 * group) + lane_size(2 * group + 1));
  endfunction

  function automatic int unsigned pair_size(int unsigned pair);
    return keep_of(group_size(2 * pair) + group_size(2 * pair + 1));
  endfunction

  // With four lanes the two groups go straight into the final merge
  localparam int unsigned FINAL_A = (GROUPS > 2) ? pair_size(0) : group_size(0);
  localparam int unsigned FINAL_B = (GROUPS > 2) ? pair_size(1) : group_size(1);
  localparam int unsigned FINAL_SIZE = keep_of(FINAL_A + FINAL_B);

  // Invalid entries and entries past the lane's slots become the largest key
  cand_t [USED_LANES-1:0][B_MAX-1:0] lane_list;

  for (genvar l = 0; l < USED_LANES; l++) begin : g_lane
    for (genvar b = 0; b < B_MAX; b++) begin : g_branch
      if (b < slot_count(l)) begin : g_slot
        assign lane_list[l][b] = i_cand[l][b].valid ? i_cand[l][b] : CAND_NONE;
      end else begin : g_no_slot
        assign lane_list[l][b] = CAND_NONE;
      end
    end
  end

  // Lanes in pairs
  cand_t [KEEP-1:0] group_list[GROUPS];

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned NA = lane_size(2 * g);
    localparam int unsigned NB = lane_size(2 * g + 1);
    localparam int unsigned NO = group_size(g);
    cand_t [NO-1:0] merged;

    ank_merge #(
        .NA (NA),
        .NB (NB),
        .NO (NO),
        .LAT(GROUP_LAT)
    ) u_merge (
        .i_clk (i_clk),
        .i_a   (lane_list[2*g][NA-1:0]),
        .i_b   (lane_list[2*g+1][NB-1:0]),
        .o_list(merged)
    );

    for (genvar r = 0; r < KEEP; r++) begin : g_rank
      if (r < NO) begin : g_used
        assign group_list[g][r] = merged[r];
      end else begin : g_pad
        assign group_list[g][r] = CAND_NONE;
      end
    end
  end

  // Pairs of groups, then the final merge
  cand_t [FINAL_SIZE-1:0] final_merged;
  cand_t [      KEEP-1:0] tree_list;

  if (GROUPS > 2) begin : g_pairs
    cand_t [KEEP-1:0] pair_list[2];

    for (genvar p = 0; p < 2; p++) begin : g_pair
      localparam int unsigned NA = group_size(2 * p);
      localparam int unsigned NB = group_size(2 * p + 1);
      localparam int unsigned NO = pair_size(p);
      cand_t [NO-1:0] merged;

      ank_merge #(
          .NA (NA),
          .NB (NB),
          .NO (NO),
          .LAT(PAIR_LAT)
      ) u_merge (
          .i_clk (i_clk),
          .i_a   (group_list[2*p][NA-1:0]),
          .i_b   (group_list[2*p+1][NB-1:0]),
          .o_list(merged)
      );

      for (genvar r = 0; r < KEEP; r++) begin : g_rank
        if (r < NO) begin : g_used
          assign pair_list[p][r] = merged[r];
        end else begin : g_pad
          assign pair_list[p][r] = CAND_NONE;
        end
      end
    end

    ank_merge #(
        .NA (FINAL_A),
        .NB (FINAL_B),
        .NO (FINAL_SIZE),
        .LAT(FINAL_LAT)
    ) u_final (
        .i_clk (i_clk),
        .i_a   (pair_list[0][FINAL_A-1:0]),
        .i_b   (pair_list[1][FINAL_B-1:0]),
        .o_list(final_merged)
    );
  end else begin : g_no_pairs
    ank_merge #(
        .NA (FINAL_A),
        .NB (FINAL_B),
        .NO (FINAL_SIZE),
        .LAT(FINAL_LAT)
    ) u_final (
        .i_clk (i_clk),
        .i_a   (group_list[0][FINAL_A-1:0]),
        .i_b   (group_list[1][FINAL_B-1:0]),
        .o_list(final_merged)
    );
  end

  for (genvar r = 0; r < KEEP; r++) begin : g_tree_rank
    if (r < FINAL_SIZE) begin : g_used
      assign tree_list[r] = final_merged[r];
    end else begin : g_pad
      assign tree_list[r] = CAND_NONE;
    end
  end

  // Vector tags along the tree
  logic   [TREE_LAT-1:0] tree_valid_r;
  logic   [TREE_LAT-1:0] tree_half_r;
  kmode_e                tree_kmode_r [TREE_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_valid_r <= '0;
      tree_half_r  <= '0;
      for (int unsigned d = 0; d < TREE_LAT; d++) begin
        tree_kmode_r[d] <= KMODE_4;
      end
    end else begin
      tree_valid_r    <= {tree_valid_r[TREE_LAT-2:0], i_valid};
      tree_half_r     <= {tree_half_r[TREE_LAT-2:0], i_half};
      tree_kmode_r[0] <= i_kmode;
      for (int unsigned d = 1; d < TREE_LAT; d++) begin
        tree_kmode_r[d] <= tree_kmode_r[d-1];
      end
    end
  end

  if (HALVES) begin : g_halves
    ank_sort_halves #(
        .KEEP     (KEEP),
        .MERGE_LAT(HALVES_MERGE_LAT)
    ) u_halves (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(tree_valid_r[TREE_LAT-1]),
        .i_half (tree_half_r[TREE_LAT-1]),
        .i_kmode(tree_kmode_r[TREE_LAT-1]),
        .i_list (tree_list),
        .o_valid(o_valid),
        .o_half (o_half),
        .o_cand (o_cand)
    );
  end else begin : g_cut
    // Every vector is one clock, so the tree's list only needs its cut to K
    assign o_valid = tree_valid_r[TREE_LAT-1];
    assign o_half  = tree_half_r[TREE_LAT-1];

    for (genvar r = 0; r < LANES; r++) begin : g_rank
      if (r < KEEP) begin : g_used
        assign o_cand[r] = (r < k_value(tree_kmode_r[TREE_LAT-1])) ? tree_list[r] : CAND_NONE;
      end else begin : g_unused
        assign o_cand[r] = CAND_NONE;
      end
    end
  end

`ifndef SYNTHESIS
  function automatic logic key_gt(cand_t x, cand_t y);
    return {!x.valid, x.ped, x.parent, x.branch} > {!y.valid, y.ped, y.parent, y.branch};
  endfunction

  function automatic logic lanes_sorted(cand_t [LANES-1:0][B_MAX-1:0] cand);
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned b = 1; b < B_MAX; b++) begin
        if (cand[l][b].valid && (!cand[l][b-1].valid || key_gt(cand[l][b-1], cand[l][b]))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic slots_respected(cand_t [LANES-1:0][B_MAX-1:0] cand);
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned b = slot_count(l); b < B_MAX; b++) begin
        if (cand[l][b].valid) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic out_sorted(cand_t [LANES-1:0] cand);
    for (int unsigned l = 1; l < LANES; l++) begin
      if (key_gt(cand[l-1], cand[l])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic first_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_half_r <= 1'b0;
    end else begin
      first_half_r <= i_valid && !i_half && (i_kmode == KMODE_16);
    end
  end

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> lanes_sorted(i_cand));

  a_lane_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> slots_respected(i_cand));

  a_kmode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_kmode inside {KMODE_4, KMODE_8, KMODE_16}) && k_value(
      i_kmode
  ) <= KMAX);

  // A K=16 vector is two consecutive clocks, half 0 then half 1
  a_halves_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_half_r == (i_valid && i_half));

  a_half_only_k16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_half |-> i_kmode == KMODE_16);

  a_out_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> out_sorted(o_cand));
`endif

endmodule
