// One real layer of the K-best search
//
// The metric unit expands every path of the list, a sorting network per path
// puts its branches in PED order, the sorter keeps the K best branches, and the
// path unit builds the new list from them. The parent list, branch symbols and
// sideband wait in delay lines beside the network and the sorter. The first
// stage of a pair reads its R slice ROT_PILOT_LAT clocks before the vector
// enters, turns it by the pilot pair phasors and taps the pilots beside the
// metric unit. The symbols stay in distance order, because a branch keeps its
// rank through the network. Every mode, pass-through included, takes exactly
// layer_lat(KMAX) clocks, which is LAYER_LAT in a build with K=16.
module ank_layer
  import ank_pkg::*;
#(
    parameter int unsigned STAGE   = 1,
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  logic       i_half,
    input  vec_sb_t    i_sb,
    input  list_t      i_list,
    input  prior_dim_t i_prior,
    output store_rd_t  o_r_rd,
    // Second stages read no R slice
    /* verilator lint_off UNUSEDSIGNAL */
    input  r_slice_t   i_r_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_valid,
    output logic       o_half,
    output vec_sb_t    o_sb,
    output list_t      o_list,

    // Look-ahead of i_valid and of o_valid, each ROT_PILOT_LAT clocks early.
    // Second stages read neither the look-ahead nor the table.
    /* verilator lint_off UNUSEDSIGNAL */
    input  vec_ahead_t         i_ahead,
    input  pilot_entry_t [1:0] i_pilot_table,
    /* verilator lint_on UNUSEDSIGNAL */
    output vec_ahead_t         o_ahead,

    // Tap record, PILOT_TAP_LAT clocks after the vector enters a first stage
    output pilot_tap_t o_tap
);

  localparam bit FIRST_OF_PAIR = (STAGE % 2) == 1;
  localparam int unsigned SORT_LAT = sorter_lat(KMAX);
  localparam int unsigned STAGE_LAT = layer_lat(KMAX);
  localparam int unsigned PARENT_DELAY = SORTNET_LAT + SORT_LAT - 1;
  localparam int unsigned SB_DELAY = SORTNET_LAT + SORT_LAT + PATHS_LAT;
  localparam int unsigned USED_LANES = list_lanes(KMAX);
  localparam int unsigned LEVELS = 2 << QAM_MAX;
  localparam int unsigned PAIR = (STAGE + 1) / 2;
  // Parent valid and sideband taps that lead o_valid by ROT_PILOT_LAT
  localparam int unsigned AHEAD_VALID_AT = PARENT_DELAY + PATHS_LAT - ROT_PILOT_LAT;
  localparam int unsigned AHEAD_SB_AT = SB_DELAY - 1 - ROT_PILOT_LAT;

  typedef logic [LANES-1:0][B_MAX-1:0][PAM_IDX_W-1:0] sym_table_t;

  if (STAGE < 1 || STAGE > 2 * N_ANT || PATHS_LAT != 1 || SORT_LAT < 3 || SORTNET_LAT < 1 ||
      ROT_PILOT_LAT < 1 || ROT_PILOT_LAT >= PARENT_DELAY)
  begin : g_bad_config
    $error("ank_layer: unsupported STAGE or latency split");
  end

  // Branches of a path, as the metric unit expands them
  function automatic int unsigned lane_slots(int unsigned lane);
    int unsigned slots;
    if (lane >= USED_LANES) begin
      slots = 0;
    end else if (STAGE == 1) begin
      slots = 1;
    end else begin
      slots = (KMAX <= 4) ? BRANCHES_K4[lane] : BRANCHES_SLOT[lane];
      slots = (slots < LEVELS) ? slots : LEVELS;
    end
    return slots;
  endfunction

  // R slice read ahead of the vector, turned on its way to the metric unit
  r_slice_t r_turned;

  if (FIRST_OF_PAIR) begin : g_r_read
    assign o_r_rd.re   = i_ahead.valid && !i_ahead.half;
    assign o_r_rd.bank = i_ahead.bank;
    assign o_r_rd.tone = i_ahead.tone;

    ank_layer_rrot #(
        .PAIR (PAIR),
        .N_ANT(N_ANT)
    ) u_rrot (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ahead(i_ahead),
        .i_table(i_pilot_table),
        .i_slice(i_r_rdata),
        .o_slice(r_turned)
    );
  end else begin : g_no_r_read
    assign o_r_rd   = '0;
    assign r_turned = '0;
  end

  // Expansion
  logic                   mcu_valid;
  logic                   mcu_half;
  vec_sb_t                mcu_sb;
  list_t                  mcu_list;
  lane_exp_t  [LANES-1:0] mcu_exp;
  sym_table_t             mcu_sym;

  ank_mcu #(
      .STAGE  (STAGE),
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_mcu (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_half   (i_half),
      .i_sb     (i_sb),
      .i_list   (i_list),
      .i_prior  (i_prior),
      .i_r_rdata(r_turned),
      .o_valid  (mcu_valid),
      .o_half   (mcu_half),
      .o_sb     (mcu_sb),
      .o_list   (mcu_list),
      .o_exp    (mcu_exp)
  );

  // Parent list and symbols, one clock ahead of the winners. The first clocks
  // of the valid and half delay also time the sorter's input.
  logic       [PARENT_DELAY-1:0] parent_valid_r;
  logic       [PARENT_DELAY-1:0] parent_half_r;
  list_t                         parent_list_r  [PARENT_DELAY];
  sym_table_t                    parent_sym_r   [PARENT_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parent_valid_r <= '0;
      parent_half_r  <= '0;
    end else begin
      parent_valid_r <= {parent_valid_r[PARENT_DELAY-2:0], mcu_valid};
      parent_half_r  <= {parent_half_r[PARENT_DELAY-2:0], mcu_half};
    end
  end

  always_ff @(posedge i_clk) begin
    parent_list_r[0] <= mcu_list;
    parent_sym_r[0]  <= mcu_sym;
    for (int unsigned d = 1; d < PARENT_DELAY; d++) begin
      parent_list_r[d] <= parent_list_r[d-1];
      parent_sym_r[d]  <= parent_sym_r[d-1];
    end
  end

  // Sideband
  vec_sb_t sb_r[SB_DELAY];

  always_ff @(posedge i_clk) begin
    sb_r[0] <= mcu_sb;
    for (int unsigned d = 1; d < SB_DELAY; d++) begin
      sb_r[d] <= sb_r[d-1];
    end
  end

  // Branches of each path in PED order
  cand_t [LANES-1:0][B_MAX-1:0] net_cand;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned SLOTS = lane_slots(l);

    assign mcu_sym[l] = mcu_exp[l].sym;

    if (SLOTS > 0) begin : g_net
      ank_sortnet #(
          .COUNT(SLOTS),
          .LAT  (SORTNET_LAT)
      ) u_sortnet (
          .i_clk (i_clk),
          .i_cand(mcu_exp[l].cand[SLOTS-1:0]),
          .o_cand(net_cand[l][SLOTS-1:0])
      );
    end

    for (genvar b = SLOTS; b < B_MAX; b++) begin : g_empty
      assign net_cand[l][b] = '0;
    end
  end

  // K best
  logic               net_valid;
  logic               net_half;
  kmode_e             net_kmode;
  logic               win_valid;
  logic               win_half;
  cand_t  [LANES-1:0] win_cand;

  assign net_valid = parent_valid_r[SORTNET_LAT-1];
  assign net_half  = parent_half_r[SORTNET_LAT-1];
  assign net_kmode = sb_r[SORTNET_LAT-1].kmode;

  ank_sorter #(
      .KMAX(KMAX)
  ) u_sorter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(net_valid),
      .i_half (net_half),
      .i_kmode(net_kmode),
      .i_cand (net_cand),
      .o_valid(win_valid),
      .o_half (win_half),
      .o_cand (win_cand)
  );

  ank_paths #(
      .STAGE  (STAGE),
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_paths (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_parent_valid(parent_valid_r[PARENT_DELAY-1]),
      .i_parent_half (parent_half_r[PARENT_DELAY-1]),
      .i_parent_list (parent_list_r[PARENT_DELAY-1]),
      .i_parent_sym  (parent_sym_r[PARENT_DELAY-1]),
      .i_valid       (win_valid),
      .i_half        (win_half),
      .i_win         (win_cand),
      .o_valid       (o_valid),
      .o_half        (o_half),
      .o_list        (o_list)
  );

  assign o_sb = sb_r[SB_DELAY-1];

  // Look-ahead of the next stage from our own delay lines
  always_comb begin
    o_ahead          = '0;
    o_ahead.valid    = parent_valid_r[AHEAD_VALID_AT];
    o_ahead.half     = parent_half_r[AHEAD_VALID_AT];
    o_ahead.bank     = sb_r[AHEAD_SB_AT].bank;
    o_ahead.tone     = sb_r[AHEAD_SB_AT].tone;
    o_ahead.nstreams = sb_r[AHEAD_SB_AT].nstreams;
    o_ahead.perm     = sb_r[AHEAD_SB_AT].meta.perm;
    o_ahead.tracked  = sb_r[AHEAD_SB_AT].pilot.tracked;
    o_ahead.parity   = sb_r[AHEAD_SB_AT].pilot.parity;
  end

  // Pilot tap beside the stage
  if (FIRST_OF_PAIR) begin : g_tap
    ank_pilot_tap #(
        .PAIR (PAIR),
        .N_ANT(N_ANT)
    ) u_tap (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_half (i_half),
        .i_sb   (i_sb),
        .i_off  (r_turned.off),
        .o_tap  (o_tap)
    );
  end else begin : g_no_tap
    assign o_tap = '0;
  end

`ifndef SYNTHESIS
  // Input tags STAGE_LAT clocks back, to check the total latency
  logic [STAGE_LAT-1:0] in_valid_r;
  logic [STAGE_LAT-1:0] in_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
      in_half_r  <= '0;
    end else begin
      in_valid_r <= {in_valid_r[STAGE_LAT-2:0], i_valid};
      in_half_r  <= {in_half_r[STAGE_LAT-2:0], i_half};
    end
  end

  a_layer_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == in_valid_r[STAGE_LAT-1] && (o_valid -> o_half == in_half_r[STAGE_LAT-1]));

  // The look-ahead leads its vector by ROT_PILOT_LAT clocks, both into the
  // stage and out of it
  vec_ahead_t ahead_in_r [ROT_PILOT_LAT];
  vec_ahead_t ahead_out_r[ROT_PILOT_LAT];
  logic       ahead_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_in_r  <= '{default: '0};
      ahead_out_r <= '{default: '0};
    end else begin
      ahead_in_r[0]  <= i_ahead;
      ahead_out_r[0] <= o_ahead;
      for (int d = 1; d < ROT_PILOT_LAT; d++) begin
        ahead_in_r[d]  <= ahead_in_r[d-1];
        ahead_out_r[d] <= ahead_out_r[d-1];
      end
    end
  end

  localparam int unsigned EARLY = ROT_PILOT_LAT - 1;

  always_comb begin
    ahead_match = (ahead_in_r[EARLY].bank == i_sb.bank) &&
                  (ahead_in_r[EARLY].tone == i_sb.tone) &&
                  (ahead_in_r[EARLY].nstreams == i_sb.nstreams) &&
                  (ahead_in_r[EARLY].tracked == i_sb.pilot.tracked) &&
                  (!ahead_in_r[EARLY].tracked || (ahead_in_r[EARLY].parity == i_sb.pilot.parity));
    for (int m = 0; m < N_ANT; m++) begin
      if (m < int'(i_sb.nstreams)) begin
        ahead_match &= ahead_in_r[EARLY].perm[m] == i_sb.meta.perm[m];
      end
    end
  end

  if (FIRST_OF_PAIR) begin : g_ahead_check
    a_ahead_in :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ahead_in_r[EARLY].valid == i_valid) &&
      (i_valid -> (ahead_in_r[EARLY].half == i_half) && ahead_match))
    else $error("ank_layer: stage %0d look-ahead does not match its vector", STAGE);
  end

  a_ahead_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ahead_out_r[ROT_PILOT_LAT-1].valid == o_valid) &&
    (o_valid -> ahead_out_r[ROT_PILOT_LAT-1].half == o_half &&
                ahead_out_r[ROT_PILOT_LAT-1].tone == o_sb.tone))
  else $error("ank_layer: stage %0d look-ahead out of step with o_valid", STAGE);

  // Each path's branches leave the network valid first and in (PED, rank) order
  function automatic logic lanes_sorted(cand_t [LANES-1:0][B_MAX-1:0] cand);
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned b = 1; b < B_MAX; b++) begin
        if (cand[l][b].valid && (!cand[l][b-1].valid ||
                                 ({cand[l][b-1].ped, cand[l][b-1].branch} >=
                                  {cand[l][b].ped, cand[l][b].branch}))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_net_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) net_valid |-> lanes_sorted(net_cand));

  a_mcu_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mcu_valid == in_valid_r[MCU_LAT-1]);
`endif

endmodule
