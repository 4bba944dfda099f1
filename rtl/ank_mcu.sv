// Metric computation unit of one layer stage
//
// Every path of the incoming list is expanded to the first few branches of
// its order table row, and each branch gets its PED. We take the region of a
// path from |u| against the per-vector thresholds k|R|, read the row of that
// region and fold in sign(u) * sign(R), so the distance of a branch depends
// only on |u|, |R| and the table entry. Each branch adds the penalty of its
// level from the stage's prior table, so the branches of a path leave in
// distance order but not always in PED order. The root stage expands one parent
// into one branch per lane, and stages past the stream count pass the list through.
module ank_mcu
  import ank_pkg::*;
#(
    parameter int unsigned STAGE   = 1,
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic                   i_half,
    input  vec_sb_t                i_sb,
    input  list_t                  i_list,
    input  prior_dim_t             i_prior,
    input  r_slice_t               i_r_rdata,
    output logic                   o_valid,
    output logic                   o_half,
    output vec_sb_t                o_sb,
    output list_t                  o_list,
    output lane_exp_t  [LANES-1:0] o_exp
);

  localparam int unsigned PAIR = (STAGE + 1) / 2;
  localparam bit FIRST = (STAGE % 2) == 1;
  localparam bit ROOT = STAGE == 1;
  localparam int unsigned LAT = MCU_LAT;
  localparam int unsigned MULT_W = IQ_W + 4;
  localparam int unsigned USED_LANES = list_lanes(KMAX);
  localparam int unsigned LEVELS = 2 << QAM_MAX;
  localparam int unsigned MULTS = LEVELS - 1;
  localparam int unsigned ODDS = LEVELS / 2;
  localparam int unsigned MAG_W = (QAM_MAX > 1) ? QAM_MAX : 1;
  // Rows of this stage pair are 0 .. N_ANT - PAIR
  localparam int unsigned ROW_TOP = N_ANT - PAIR;
  // Up to four antennas the stream count needs three bits and the row two
  localparam int unsigned COUNT_W = (N_ANT > 4) ? STREAMS_W : 3;
  localparam int unsigned ROW_W = (N_ANT > 4) ? ANT_IDX_W : 2;
  localparam int unsigned PENALTY_W = PED_W + 2;

  if (STAGE < 1 || STAGE > 2 * N_ANT || N_ANT > ANT_MAX || QAM_MAX < 1 || QAM_MAX > 3 ||
      !(KMAX inside {4, 8, 16})) begin : g_bad_config
    $error("ank_mcu: unsupported STAGE, N_ANT, QAM_MAX or KMAX");
  end

  // Branch slots per lane, one for the root, never more than the levels
  function automatic int unsigned lane_slots(int unsigned lane);
    int unsigned slots;
    if (lane >= USED_LANES) begin
      slots = 0;
    end else if (ROOT) begin
      slots = 1;
    end else begin
      slots = (KMAX <= 4) ? BRANCHES_K4[lane] : BRANCHES_SLOT[lane];
      slots = (slots < LEVELS) ? slots : LEVELS;
    end
    return slots;
  endfunction

  function automatic int unsigned branch_count(logic [2:0] lane, kmode_e kmode, logic half);
    int unsigned count;
    case (kmode)
      KMODE_4:  count = BRANCHES_K4[lane];
      KMODE_8:  count = BRANCHES_K8[lane];
      KMODE_16: count = half ? BRANCHES_K16_HI[lane] : BRANCHES_K8[lane];
      default:  count = 0;
    endcase
    return count;
  endfunction

  // Inputs cut to the build
  vec_sb_t sb_in;
  list_t   list_in;

  always_comb begin
    sb_in          = sb_limit(i_sb, N_ANT, QAM_MAX, KMAX);
    sb_in.nstreams = STREAMS_W'(i_sb.nstreams[COUNT_W-1:0]);
  end

  assign list_in = list_limit(i_list, N_ANT, QAM_MAX, KMAX);

  // Vector pipeline
  logic                                    valid_r      [1:LAT];
  logic                                    half_r       [1:LAT];
  vec_sb_t                                 sb_r         [1:LAT];
  list_t                                   list_r       [1:LAT];
  logic                                    pass_r       [  1:4];
  qam_e                                    qam_r        [  1:3];
  logic        [     LANES-1:0][B_MAX-1:0] want_r       [  1:4];

  // R of the row
  r_slice_t                                slice_hold_r;
  // Second stages and the root read no off-diagonal entries
  /* verilator lint_off UNUSEDSIGNAL */
  r_slice_t                                slice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [      IQ_W-1:0]            r_value;
  logic        [      IQ_W-1:0]            rmm_out;
  logic        [      IQ_W-1:0]            r_mag_r;
  logic                                    r_neg_r2;
  logic                                    r_neg_r3;
  logic        [    MULT_W-1:0]            mult_r       [MULTS];
  logic        [    MULT_W-1:0]            mult_odd_r   [ ODDS];
  logic        [    MULT_W-1:0]            mult_all     [MULTS];

  // u, region and sign per lane
  logic        [USED_LANES-1:0][  U_W-1:0] mag_u;
  logic        [USED_LANES-1:0]            neg_u;
  logic signed [     LANES-1:0][  U_W-1:0] im_u;
  logic        [USED_LANES-1:0][  U_W-1:0] mag_u_r;
  logic        [USED_LANES-1:0]            flip_r;
  logic        [USED_LANES-1:0][      3:0] region_r;
  logic signed [     LANES-1:0][  U_W-1:0] pend_r       [4:LAT];
  qam_e                                    qam_r4;

  // Row decode
  logic                                    pass;
  logic        [     ROW_W-1:0]            row;
  // Only first stages read z, and only those past the root multiply by
  // decided symbols
  /* verilator lint_off UNUSEDSIGNAL */
  cplx_z_t                                 z_row;
  qam_e        [   ANT_MAX-1:0]            qam_below;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     LANES-1:0][B_MAX-1:0] want;

  always_comb begin
    pass  = sb_in.nstreams < STREAMS_W'(PAIR);
    row   = ROW_W'(sb_in.nstreams - STREAMS_W'(PAIR));
    // A row above ROW_TOP would need more streams than the build has
    z_row = '0;
    for (int m = 0; m <= ROW_TOP; m++) begin
      if (!pass && (row == ROW_W'(m))) begin
        z_row = sb_in.z[m];
      end
    end
    qam_below = '0;
    for (int k = 1; k < ANT_MAX; k++) begin
      if (PAIR > k) begin
        qam_below[k-1] = sb_in.row_qam[ROW_W'(row+ROW_W'(k))];
      end
    end
  end

  // Branch enables: parent valid, the rank's count for the K mode, capped at L
  always_comb begin
    want = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < B_MAX; b++) begin
        if (b < lane_slots(l)) begin
          if (ROOT && !pass) begin
            want[l][b] = (b == 0) && ((8 * int'(i_half) + l) < k_value(sb_in.kmode)) &&
                ((8 * int'(i_half) + l) < pam_levels(sb_in.row_qam[row]));
          end else if (pass) begin
            want[l][b] = (b == 0) && list_in[l].valid;
          end else begin
            want[l][b] = list_in[l].valid && (b < branch_count(3'(l), sb_in.kmode, i_half)) &&
                (b < pam_levels(sb_in.row_qam[row]));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= LAT; s++) begin
        valid_r[s] <= 1'b0;
        half_r[s]  <= 1'b0;
      end
    end else begin
      valid_r[1] <= i_valid;
      half_r[1]  <= i_half;
      for (int s = 2; s <= LAT; s++) begin
        valid_r[s] <= valid_r[s-1];
        half_r[s]  <= half_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sb_r[1]   <= sb_in;
    list_r[1] <= list_in;
    pass_r[1] <= pass;
    qam_r[1]  <= sb_in.row_qam[row];
    want_r[1] <= want;
    for (int s = 2; s <= LAT; s++) begin
      sb_r[s]   <= sb_r[s-1];
      list_r[s] <= list_r[s-1];
    end
    sb_r[2].rmm <= rmm_out;
    for (int s = 2; s <= 4; s++) begin
      pass_r[s] <= pass_r[s-1];
      want_r[s] <= want_r[s-1];
    end
    for (int s = 2; s <= 3; s++) begin
      qam_r[s] <= qam_r[s-1];
    end
  end

  // The slice of half 0 is held for half 1
  always_ff @(posedge i_clk) begin
    if (valid_r[1] && !half_r[1]) begin
      slice_hold_r <= i_r_rdata;
    end
  end

  always_comb begin
    slice = half_r[1] ? slice_hold_r : i_r_rdata;
    if (!FIRST) begin
      slice = '0;
    end
    rmm_out = (FIRST && !pass_r[1]) ? slice.rmm : sb_r[1].rmm;
    r_value = pass_r[1] ? '0 : $signed(rmm_out);
  end

  always_ff @(posedge i_clk) begin
    r_mag_r  <= r_value[IQ_W-1] ? IQ_W'(-r_value) : IQ_W'(r_value);
    r_neg_r2 <= r_value[IQ_W-1];
    r_neg_r3 <= r_neg_r2;
  end

  ank_mcu_scale #(
      .MAG_W (IQ_W),
      .MULT_W(MULT_W),
      .COUNT (MULTS)
  ) u_scale (
      .i_mag (r_mag_r),
      .o_mult(mult_all)
  );

  always_ff @(posedge i_clk) begin
    mult_r <= mult_all;
    for (int j = 0; j < ODDS; j++) begin
      mult_odd_r[j] <= mult_r[2*j];
    end
  end

  // u of every lane, three clocks after the inputs
  for (genvar l = 0; l < LANES; l++) begin : g_u
    if (l >= USED_LANES) begin : g_absent
      assign im_u[l] = '0;
    end else if (FIRST) begin : g_first
      logic [U_W-1:0] mag;
      logic neg;
      logic signed [U_W-1:0] im;

      ank_mcu_u #(
          .PAIR   (PAIR),
          .QAM_MAX(QAM_MAX)
      ) u_u (
          .i_clk      (i_clk),
          .i_check    (i_rst_n && valid_r[2] && list_r[2][l].valid),
          .i_hist     (list_in[l].hist),
          .i_qam_below(qam_below),
          .i_z        (z_row),
          .i_off      (slice.off),
          .o_mag      (mag),
          .o_neg      (neg),
          .o_im       (im)
      );

      assign mag_u[l] = mag;
      assign neg_u[l] = neg;
      assign im_u[l]  = im;
    end else begin : g_second
      logic signed [U_W-1:0] u_r2;
      logic [U_W-1:0] mag_r3;
      logic neg_r3;

      always_ff @(posedge i_clk) begin
        u_r2   <= pass_r[1] ? '0 : list_r[1][l].u_pend;
        mag_r3 <= u_r2[U_W-1] ? U_W'(-u_r2) : U_W'(u_r2);
        neg_r3 <= u_r2[U_W-1];
      end

      assign mag_u[l] = mag_r3;
      assign neg_u[l] = neg_r3;
      assign im_u[l]  = '0;
    end
  end

  // Region and sign of every lane
  for (genvar l = 0; l < USED_LANES; l++) begin : g_region
    logic [3:0] region;

    ank_mcu_region #(
        .MAG_W  (U_W),
        .MULT_W (MULT_W),
        .QAM_MAX(QAM_MAX)
    ) u_region (
        .i_mag_u (mag_u[l]),
        .i_mult  (mult_r),
        .i_qam   (qam_r[3]),
        .o_region(region)
    );

    always_ff @(posedge i_clk) begin
      region_r[l] <= region;
      flip_r[l]   <= neg_u[l] ^ r_neg_r3;
      mag_u_r[l]  <= pass_r[3] ? '0 : mag_u[l];
    end
  end

  // Pending u for the second stage of the pair
  always_ff @(posedge i_clk) begin
    pend_r[4] <= (FIRST && !pass_r[3]) ? im_u : '0;
    for (int s = 5; s <= LAT; s++) begin
      pend_r[s] <= pend_r[s-1];
    end
  end

  // Penalty of every level, ready with the parent PEDs of clock 5
  logic [LEVELS-1:0][PENALTY_W-1:0] penalty;

  ank_mcu_prior #(
      .QAM_MAX(QAM_MAX)
  ) u_prior (
      .i_clk      (i_clk),
      .i_prior    (i_prior),
      .i_use      (sb_in.apriori && !pass),
      .i_qam      (sb_in.row_qam[row]),
      .i_llr_std  (sb_in.llr_std),
      .i_pen_mant (sb_in.pen_mant),
      .i_pen_shift(sb_in.pen_shift),
      .o_penalty  (penalty)
  );

  // Branch order, distances and PEDs
  always_ff @(posedge i_clk) begin
    qam_r4 <= qam_r[3];
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned SLOTS = lane_slots(l);

    if (SLOTS > 0) begin : g_slots
      logic [SLOTS-1:0][PAM_IDX_W-1:0] idx;
      logic [SLOTS-1:0][MAG_W-1:0] mag;
      logic [SLOTS-1:0] far;
      logic [3:0] rank_base;

      assign rank_base = ROOT ? {half_r[4], 3'(l)} : 4'd0;

      ank_mcu_order #(
          .SLOTS  (SLOTS),
          .QAM_MAX(QAM_MAX)
      ) u_order (
          .i_qam      (qam_r4),
          .i_region   (region_r[l]),
          .i_flip     (flip_r[l]),
          .i_rank_base(rank_base),
          .o_idx      (idx),
          .o_mag      (mag),
          .o_far      (far)
      );

      for (genvar b = 0; b < SLOTS; b++) begin : g_branch
        logic branch_valid;
        logic [PED_W-1:0] ped;
        logic [PAM_IDX_W-1:0] sym;

        ank_mcu_branch #(
            .MULT_W (MULT_W),
            .QAM_MAX(QAM_MAX)
        ) u_branch (
            .i_clk       (i_clk),
            .i_rst_n     (i_rst_n),
            .i_valid     (want_r[4][l][b]),
            .i_mag_u     (mag_u_r[l]),
            .i_mult_odd  (mult_odd_r),
            .i_mag       (mag[b]),
            .i_far       (far[b]),
            .i_idx       (pass_r[4] ? '0 : idx[b]),
            .i_parent_ped(ROOT ? '0 : list_r[5][l].ped),
            .i_penalty   (penalty),
            .o_valid     (branch_valid),
            .o_ped       (ped),
            .o_idx       (sym)
        );

        always_comb begin
          o_exp[l].cand[b].valid  = branch_valid;
          o_exp[l].cand[b].ped    = ped;
          o_exp[l].cand[b].parent = {o_half, 3'(l)};
          o_exp[l].cand[b].branch = 3'(b);
          o_exp[l].sym[b]         = sym;
        end
      end
    end

    for (genvar b = SLOTS; b < B_MAX; b++) begin : g_empty
      assign o_exp[l].cand[b] = '0;
      assign o_exp[l].sym[b]  = '0;
    end
  end

  // Outputs
  assign o_valid = valid_r[LAT];
  assign o_half  = half_r[LAT];
  assign o_sb    = sb_r[LAT];

  always_comb begin
    o_list = list_r[LAT];
    for (int l = 0; l < LANES; l++) begin
      o_list[l].u_pend = pend_r[LAT][l];
      if (ROOT) begin
        o_list[l].valid = o_exp[l].cand[0].valid;
        o_list[l].ped   = '0;
        o_list[l].hist  = '0;
      end
    end
  end

`ifndef SYNTHESIS
  // Input protocol
  logic half0_seen_r;
  logic kmode_legal;
  logic kmode_ok;
  logic nstreams_ok;

  always_ff @(posedge i_clk) begin
    half0_seen_r <= i_valid && !i_half;
  end

  assign kmode_legal = i_sb.kmode inside {KMODE_4, KMODE_8, KMODE_16};
  assign kmode_ok = kmode_legal && (k_value(i_sb.kmode) <= KMAX);
  assign nstreams_ok = (i_sb.nstreams >= STREAMS_W'(1)) && (i_sb.nstreams <= STREAMS_W'(N_ANT));

  // The input cut relies on every row in use holding a constellation of the build
  logic qam_ok;

  always_comb begin
    qam_ok = 1'b1;
    for (int m = 0; m < ANT_MAX; m++) begin
      if ((m < int'(i_sb.nstreams)) && (int'(i_sb.row_qam[m]) > int'(QAM_MAX))) begin
        qam_ok = 1'b0;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_half |-> i_sb.kmode == KMODE_16)
  else $error("half 1 outside K=16");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_half |-> half0_seen_r)
  else $error("half 1 without half 0 in the clock before");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> kmode_ok)
  else $error("K mode not supported by this build");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> nstreams_ok)
  else $error("stream count out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> qam_ok)
  else $error("constellation above the build's largest");

  // Penalty conversion of the packet and tone: nm is normalized, and only a
  // packet with priors has one. A packet with N0 = 0 has INV_EXP = -16, one
  // below any N0 > 0, and its shift counts here although its penalties are 0.
  localparam int INV_EXP_MIN = -16;
  localparam int INV_EXP_MAX = 16;
  localparam int TONE_EXP_MIN = int'(norm_top(N_ANT)) + 18 - 32;
  localparam int TONE_EXP_MAX = int'(norm_top(N_ANT)) + 18;
  localparam int PEN_SHIFT_MIN = int'(PEN_BASE) - INV_EXP_MAX - 2 * TONE_EXP_MAX;
  localparam int PEN_SHIFT_MAX = int'(PEN_BASE) - INV_EXP_MIN - 2 * TONE_EXP_MIN;

  logic pen_mant_ok;
  logic pen_shift_ok;

  assign pen_mant_ok = (i_sb.pen_mant == '0) || (i_sb.apriori && i_sb.pen_mant[PEN_MANT_W-1]);
  assign pen_shift_ok = (int'(i_sb.pen_shift) >= PEN_SHIFT_MIN) &&
      (int'(i_sb.pen_shift) <= PEN_SHIFT_MAX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> pen_mant_ok)
  else $error("noise mantissa of the penalties not normalized, or set without priors");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> pen_shift_ok)
  else $error("penalty shift out of range");

  // Without penalties every path's branches leave in ascending PED
  logic no_penalty_r6;
  logic no_penalty_r7;

  always_ff @(posedge i_clk) begin
    no_penalty_r6 <= penalty == '0;
    no_penalty_r7 <= no_penalty_r6;
  end

  // Valid branches first, and in ascending PED when the table is zero
  for (genvar l = 0; l < LANES; l++) begin : g_check
    for (genvar b = 1; b < B_MAX; b++) begin : g_slot
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       o_valid && o_exp[l].cand[b].valid |-> o_exp[l].cand[b-1].valid)
      else $error("lane %0d branch %0d valid after an invalid one", l, b);
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       o_valid && no_penalty_r7 && o_exp[l].cand[b].valid |->
                       o_exp[l].cand[b-1].ped <= o_exp[l].cand[b].ped)
      else $error("lane %0d branch %0d out of PED order with no penalty", l, b);
    end
  end
`endif

endmodule
