// Proof harness of ank_sorter with free inputs and a narrow PED
module fv_sorter
  import ank_pkg::*;
#(
    parameter int unsigned KMAX     = 16,
    parameter int unsigned PED_BITS = 2,
    parameter int unsigned KMODES   = 3'b111,
    parameter bit          CUT      = 1'b1
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_valid,
    input logic                          i_half,
    input kmode_e                        i_kmode,
    input cand_t  [LANES-1:0][B_MAX-1:0] i_cand
);

  logic              out_valid;
  logic              out_half;
  cand_t [LANES-1:0] out_cand;
  logic              ok;

  ank_sorter #(
      .KMAX(KMAX)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_half (i_half),
      .i_kmode(i_kmode),
      .i_cand (i_cand),
      .o_valid(out_valid),
      .o_half (out_half),
      .o_cand (out_cand)
  );

  sorter_check #(
      .LAT(sorter_lat(KMAX))
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_half     (i_half),
      .i_kmode    (i_kmode),
      .i_cand     (i_cand),
      .i_out_valid(out_valid),
      .i_out_half (out_half),
      .i_out_cand (out_cand),
      .o_ok       (ok)
  );

  function automatic logic key_gt(cand_t x, cand_t y);
    return {!x.valid, x.ped, x.parent, x.branch} > {!y.valid, y.ped, y.parent, y.branch};
  endfunction

  function automatic int unsigned slot_count(int unsigned lane);
    return (KMAX <= 4) ? BRANCHES_K4[lane] : BRANCHES_SLOT[lane];
  endfunction

  // Reset in the first clock
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_comb begin
    if (start_r) begin
      assume (!i_rst_n);
    end
  end

  // K=16 vectors are two consecutive clocks
  logic first_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_half_r <= 1'b0;
    end else begin
      first_half_r <= i_valid && !i_half && (i_kmode == KMODE_16);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (first_half_r == (i_valid && i_half));
    end
    if (i_valid) begin
      assume (i_kmode inside {KMODE_4, KMODE_8, KMODE_16});
      assume (k_value(i_kmode) <= KMAX);
      assume (KMODES[i_kmode]);
      if (i_half) begin
        assume (i_kmode == KMODE_16);
      end
    end
  end

  // Lane lists sorted, valid first, inside their slots, PED narrowed
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned b = 0; b < B_MAX; b++) begin
        assume (i_cand[l][b].ped < (1 << PED_BITS));
        if (i_cand[l][b].valid) begin
          assume (i_cand[l][b].parent == 4'(LANES * i_half + l));
          assume (i_cand[l][b].branch == 3'(b));
        end
        if (b >= slot_count(l)) begin
          assume (!i_cand[l][b].valid);
        end
        if (b > 0 && i_cand[l][b].valid) begin
          assume (i_cand[l][b-1].valid);
          assume (!key_gt(i_cand[l][b-1], i_cand[l][b]));
        end
      end
    end
  end

  // Node properties, proved on their own, taken as assumptions
  logic [3:0] age_r = '0;

  always_ff @(posedge i_clk) begin
    if (age_r != '1) begin
      age_r <= age_r + 1'b1;
    end
  end

  if (KMAX == 16 && CUT) begin : g_nodes
    localparam int unsigned GROUP_A[4] = '{6, 4, 3, 2};
    localparam int unsigned GROUP_O[4] = '{12, 8, 6, 4};

    for (genvar g = 0; g < 4; g++) begin : g_group
      merge_check #(
          .NA(GROUP_A[g]),
          .NB(GROUP_A[g]),
          .NO(GROUP_O[g]),
          .LAT(2),
          .ASSUME(1'b1)
      ) u_group (
          .i_clk    (i_clk),
          .i_a      (u_dut.lane_list[2*g][GROUP_A[g]-1:0]),
          .i_b      (u_dut.lane_list[2*g+1][GROUP_A[g]-1:0]),
          .i_merged (u_dut.group_list[g][GROUP_O[g]-1:0]),
          .i_settled(1'b1)
      );
    end

    merge_check #(
        .NA(12),
        .NB(8),
        .NO(16),
        .LAT(3),
        .ASSUME(1'b1)
    ) u_pair0 (
        .i_clk    (i_clk),
        .i_a      (u_dut.group_list[0][11:0]),
        .i_b      (u_dut.group_list[1][7:0]),
        .i_merged (u_dut.g_pairs.pair_list[0]),
        .i_settled(age_r > 4)
    );

    merge_check #(
        .NA(6),
        .NB(4),
        .NO(10),
        .LAT(3),
        .ASSUME(1'b1)
    ) u_pair1 (
        .i_clk    (i_clk),
        .i_a      (u_dut.group_list[2][5:0]),
        .i_b      (u_dut.group_list[3][3:0]),
        .i_merged (u_dut.g_pairs.pair_list[1][9:0]),
        .i_settled(age_r > 4)
    );

    merge_check #(
        .NA(16),
        .NB(10),
        .NO(16),
        .LAT(3),
        .ASSUME(1'b1)
    ) u_final (
        .i_clk    (i_clk),
        .i_a      (u_dut.g_pairs.pair_list[0]),
        .i_b      (u_dut.g_pairs.pair_list[1][9:0]),
        .i_merged (u_dut.tree_list),
        .i_settled(age_r > 7)
    );

    merge_check #(
        .NA(16),
        .NB(16),
        .NO(16),
        .LAT(3),
        .ASSUME(1'b1)
    ) u_halves (
        .i_clk    (i_clk),
        .i_a      (u_dut.g_halves.u_halves.hold_r),
        .i_b      (u_dut.g_halves.u_halves.other),
        .i_merged (u_dut.g_halves.u_halves.merged),
        .i_settled(age_r > 11)
    );
  end else if (KMAX == 4 && CUT) begin : g_nodes_k4
    merge_check #(
        .NA(3),
        .NB(3),
        .NO(4),
        .LAT(2),
        .ASSUME(1'b1)
    ) u_group0 (
        .i_clk    (i_clk),
        .i_a      (u_dut.lane_list[0][2:0]),
        .i_b      (u_dut.lane_list[1][2:0]),
        .i_merged (u_dut.group_list[0][3:0]),
        .i_settled(1'b1)
    );

    merge_check #(
        .NA(2),
        .NB(2),
        .NO(4),
        .LAT(2),
        .ASSUME(1'b1)
    ) u_group1 (
        .i_clk    (i_clk),
        .i_a      (u_dut.lane_list[2][1:0]),
        .i_b      (u_dut.lane_list[3][1:0]),
        .i_merged (u_dut.group_list[1][3:0]),
        .i_settled(1'b1)
    );

    merge_check #(
        .NA(4),
        .NB(4),
        .NO(4),
        .LAT(2),
        .ASSUME(1'b1)
    ) u_final (
        .i_clk    (i_clk),
        .i_a      (u_dut.group_list[0][3:0]),
        .i_b      (u_dut.group_list[1][3:0]),
        .i_merged (u_dut.tree_list),
        .i_settled(age_r > 4)
    );
  end

endmodule
