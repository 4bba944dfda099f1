// Unit testbench of ank_layer, one stage of each position of the build that
// the parameters give, against the specification's expansion, sort and path
// update, with priors. The sorting network's proof property is bound to every
// path's network.
module tb_layer #(
    parameter int N_ANT   = 4,
    parameter int QAM_MAX = 3,
    parameter int KMAX    = 16
);
  import ank_pkg::*;

  localparam int DUT_COUNT = 2 * N_ANT;
  localparam int LATENCY = layer_lat(KMAX);
  localparam int WATCHDOG_CYCLES = 400000;

  `include "mcu_ref.svh"
  `include "mcu_stim.svh"

  typedef struct {
    longint  due;
    logic    half;
    vec_sb_t sb;
    list_t   list;
  } expect_t;

  // One candidate of the stage with what the new path takes from it
  typedef struct {
    cand_t                                cand;
    logic [LAYERS_MAX-1:0][PAM_IDX_W-1:0] hist;
    logic signed [U_W-1:0]                u_pend;
  } entry_t;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       in_valid = 1'b0;
  logic       in_half = 1'b0;
  vec_sb_t    in_sb = '0;
  list_t      in_list = '0;
  prior_dim_t in_prior = '0;
  r_slice_t   r_rdata = '0;
  store_rd_t  r_rd               [DUT_COUNT];
  logic       out_valid          [DUT_COUNT];
  logic       out_half           [DUT_COUNT];
  vec_sb_t    out_sb             [DUT_COUNT];
  list_t      out_list           [DUT_COUNT];
  vec_ahead_t out_ahead          [DUT_COUNT];
  pilot_tap_t out_tap            [DUT_COUNT];

  // The stage reads its R slice ROT_PILOT_LAT clocks ahead of the vector, so
  // the bench drives the look-ahead and the vector follows that much later
  vec_ahead_t ahead;
  logic       dut_valid          [ROT_PILOT_LAT];
  logic       dut_half           [ROT_PILOT_LAT];
  vec_sb_t    dut_sb             [ROT_PILOT_LAT];
  list_t      dut_list           [ROT_PILOT_LAT];
  prior_dim_t dut_prior          [ROT_PILOT_LAT];

  r_slice_t   pending_slice = '0;
  bit         slice_due = 1'b0;
  longint     cycle = 0;
  int         passed = 0;
  int         failed = 0;
  int         reordered = 0;
  expect_t    expect_q           [DUT_COUNT] [$];

  // Half 0 of a K=16 vector, kept for its half 1
  vec_sb_t    first_sb;
  list_t      first_list;
  r_slice_t   first_slice;
  prior_dim_t first_prior;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: bench still running after %0d cycles", cycle);
  end

  // Branches per path of a stage, as the specification's table caps them
  function automatic int lane_slots(int stage, int lane);
    int slots;
    if (lane >= LIST_LANES) return 0;
    if (stage == 1) return 1;
    slots = (KMAX <= 4) ? COUNT_K4[lane] : COUNT_K8[lane];
    return (slots < LEVELS_MAX) ? slots : LEVELS_MAX;
  endfunction

  always_comb begin
    ahead          = '0;
    ahead.valid    = in_valid;
    ahead.half     = in_half;
    ahead.bank     = in_sb.bank;
    ahead.tone     = in_sb.tone;
    ahead.nstreams = in_sb.nstreams;
    ahead.perm     = in_sb.meta.perm;
    ahead.tracked  = in_sb.pilot.tracked;
    ahead.parity   = in_sb.pilot.parity;
  end

  always @(posedge clk) begin
    dut_valid[0] <= rst_n && in_valid;
    dut_half[0]  <= in_half;
    dut_sb[0]    <= in_sb;
    dut_list[0]  <= in_list;
    dut_prior[0] <= in_prior;
    for (int n = 1; n < ROT_PILOT_LAT; n++) begin
      dut_valid[n] <= rst_n && dut_valid[n-1];
      dut_half[n]  <= dut_half[n-1];
      dut_sb[n]    <= dut_sb[n-1];
      dut_list[n]  <= dut_list[n-1];
      dut_prior[n] <= dut_prior[n-1];
    end
  end

  for (genvar d = 0; d < DUT_COUNT; d++) begin : g_dut
    ank_layer #(
        .STAGE  (d + 1),
        .N_ANT  (N_ANT),
        .QAM_MAX(QAM_MAX),
        .KMAX   (KMAX)
    ) u_dut (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_valid      (dut_valid[ROT_PILOT_LAT-1]),
        .i_half       (dut_half[ROT_PILOT_LAT-1]),
        .i_sb         (dut_sb[ROT_PILOT_LAT-1]),
        .i_list       (dut_list[ROT_PILOT_LAT-1]),
        .i_prior      (dut_prior[ROT_PILOT_LAT-1]),
        .o_r_rd       (r_rd[d]),
        .i_r_rdata    (r_rdata),
        .o_valid      (out_valid[d]),
        .o_half       (out_half[d]),
        .o_sb         (out_sb[d]),
        .o_list       (out_list[d]),
        .i_ahead      (ahead),
        .i_pilot_table({2{pilot_entry_zero(N_ANT)}}),
        .o_ahead      (out_ahead[d]),
        .o_tap        (out_tap[d])
    );

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      localparam int SLOTS = lane_slots(d + 1, l);

      if (SLOTS > 0) begin : g_check
        sortnet_check #(
            .COUNT(SLOTS),
            .LAT  (SORTNET_LAT)
        ) u_check (
            .i_clk  (clk),
            .i_valid(u_dut.mcu_valid),
            .i_in   (u_dut.g_lane[l].g_net.u_sortnet.i_cand),
            .i_out  (u_dut.g_lane[l].g_net.u_sortnet.o_cand)
        );
      end
    end
  end

  // Candidates of both halves in (PED, candidate index) order, the K best
  // kept, each path taking its parent's history and pending u
  function automatic void model_layer(
      input int stage, input vec_sb_t sb, input list_t lists[2], input r_slice_t slice,
      input prior_dim_t prior, output vec_sb_t sb_out, output list_t out[2], output bit reorders);
    entry_t entries[$];
    int halves;
    int k_value;
    halves   = (sb.kmode == KMODE_16) ? 2 : 1;
    k_value  = 4 << int'(sb.kmode);
    reorders = 1'b0;
    for (int h = 0; h < halves; h++) begin
      list_t list_out;
      lane_exp_t [LANES-1:0] exp_out;
      model_stage(stage, 1'(h), sb, lists[h], slice, prior, sb_out, list_out, exp_out);
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < B_MAX; b++) begin
          if (exp_out[l].cand[b].valid) begin
            entry_t entry;
            entry.cand = exp_out[l].cand[b];
            entry.hist = list_out[l].hist;
            entry.hist[stage-1] = exp_out[l].sym[b];
            entry.u_pend = list_out[l].u_pend;
            entries.push_back(entry);
            if (b > 0 && exp_out[l].cand[b].ped < exp_out[l].cand[b-1].ped) reorders = 1'b1;
          end
        end
      end
    end
    entries.sort(e) with ({e.cand.ped, e.cand.parent, e.cand.branch});
    for (int h = 0; h < 2; h++) begin
      out[h] = '0;
      for (int l = 0; l < LANES; l++) begin
        int rank;
        rank = 8 * h + l;
        if (rank < k_value && rank < entries.size()) begin
          out[h][l].valid  = 1'b1;
          out[h][l].ped    = entries[rank].cand.ped;
          out[h][l].hist   = entries[rank].hist;
          out[h][l].u_pend = entries[rank].u_pend;
        end
      end
      out[h] = build_list(out[h]);
    end
  endfunction

  function automatic void expect_vector(vec_sb_t sb, list_t lists[2], r_slice_t slice,
                                        prior_dim_t prior, longint first_cycle);
    for (int d = 0; d < DUT_COUNT; d++) begin
      vec_sb_t sb_out;
      list_t out[2];
      bit reorders;
      model_layer(d + 1, sb, lists, slice, prior, sb_out, out, reorders);
      if (reorders) reordered++;
      for (int h = 0; h < ((sb.kmode == KMODE_16) ? 2 : 1); h++) begin
        expect_t want;
        want.due  = first_cycle + h + ROT_PILOT_LAT + LATENCY;
        want.half = 1'(h);
        want.sb   = sb_out;
        want.list = out[h];
        expect_q[d].push_back(want);
      end
    end
  endfunction

  // Expected outputs once a whole vector is in, dropped by a reset
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < DUT_COUNT; d++) expect_q[d].delete();
    end else if (in_valid && !in_half) begin
      first_sb    = in_sb;
      first_list  = in_list;
      first_slice = pending_slice;
      first_prior = in_prior;
      if (in_sb.kmode != KMODE_16)
        expect_vector(in_sb, '{in_list, '0}, pending_slice, in_prior, cycle);
    end else if (in_valid) begin
      expect_vector(first_sb, '{first_list, in_list}, first_slice, first_prior, cycle - 1);
    end
  end

  // Output check, each clock before new inputs are driven
  always @(negedge clk) begin
    for (int d = 0; d < DUT_COUNT; d++) begin
      if (expect_q[d].size() > 0 && expect_q[d][0].due == cycle) begin
        expect_t want;
        want = expect_q[d].pop_front();
        if (out_valid[d] !== 1'b1) begin
          failed++;
          $error("stage %0d: no output %0d clocks after the input, cycle %0d", d + 1, LATENCY,
                 cycle);
        end else if ((out_half[d] !== want.half) || (out_sb[d] !== want.sb) ||
                     (out_list[d] !== want.list)) begin
          failed++;
          $error("stage %0d (N_ANT %0d, KMAX %0d) cycle %0d: output differs from the reference",
                 d + 1, N_ANT, KMAX, cycle);
          for (int l = 0; l < LANES; l++) begin
            if (out_list[d][l] !== want.list[l]) begin
              $display("  lane %0d: seen v=%0b ped=%0d, expected v=%0b ped=%0d", l,
                       out_list[d][l].valid, out_list[d][l].ped, want.list[l].valid,
                       want.list[l].ped);
            end
          end
          if (out_sb[d] !== want.sb) $display("  sideband differs");
        end else begin
          passed++;
        end
      end else if (out_valid[d] !== 1'b0) begin
        failed++;
        $error("stage %0d: output valid with no input %0d clocks before, cycle %0d", d + 1,
               LATENCY, cycle);
      end
    end
  end

  // One clock of input, with the R slice one clock after a half-0 vector
  task automatic drive_clock(bit valid, logic half, vec_sb_t sb, list_t list, r_slice_t slice,
                             prior_dim_t prior);
    @(negedge clk);
    if (slice_due) r_rdata = pending_slice;
    else r_rdata = {$urandom, $urandom, $urandom, $urandom};
    slice_due     = valid && !half;
    pending_slice = slice;
    in_valid      = valid;
    in_half       = half;
    in_sb         = sb;
    in_list       = list;
    in_prior      = prior;
  endtask

  task automatic idle(int clocks);
    for (int n = 0; n < clocks; n++) begin
      drive_clock(1'b0, 1'b0, '0, '0, '0, prior_dim_t'({$urandom}));
    end
  endtask

  // A vector is one clock, or two at K=16 with the same priors, and its list
  // holds at most K paths
  task automatic send(vec_sb_t sb, list_t list0, list_t list1, r_slice_t slice, prior_dim_t prior);
    sb       = build_sb(sb);
    sb.pilot = '0;
    list0 = build_list(list0);
    list1 = build_list(list1);
    for (int l = 0; l < LANES; l++) begin
      if (l >= (4 << int'(sb.kmode))) list0[l].valid = 1'b0;
    end
    drive_clock(1'b1, 1'b0, sb, list0, slice, prior);
    if (sb.kmode == KMODE_16) drive_clock(1'b1, 1'b1, sb, list1, slice, prior);
  endtask

  // Strong priors on every bit of every constellation and standard, so the
  // networks reorder most paths
  task automatic strong_prior_tests();
    for (int q = 0; q <= QAM_MAX; q++) begin
      for (int standard = 0; standard < 2; standard++) begin
        for (int n = 0; n < 8; n++) begin
          vec_sb_t sb;
          prior_dim_t prior;
          sb = with_priors(random_sb());
          sb.nstreams = STREAMS_W'(N_ANT);
          sb.kmode = kmode_e'(n % (KMODE_TOP + 1));
          sb.llr_std = llr_std_e'(standard);
          sb.pen_mant = PEN_MANT_W'($urandom_range(32768, 65535));
          sb.pen_shift = PEN_SHIFT_W'($urandom_range(0, 12));
          for (int m = 0; m < ANT_MAX; m++) sb.row_qam[m] = qam_e'(q);
          for (int b = 0; b < BITS_PER_DIM_MAX; b++) begin
            prior[b] =
                LLR_W'($urandom_range(0, 1) ? $urandom_range(64, 127) : -$urandom_range(64, 128));
          end
          send(sb, full_list(random_list(sb)), full_list(random_list(sb)), random_slice(), prior);
        end
      end
    end
  endtask

  task automatic random_tests(int vectors);
    for (int n = 0; n < vectors; n++) begin
      vec_sb_t sb;
      sb = random_sb();
      if ($urandom_range(0, 2) != 0) sb = with_priors(sb);
      send(sb, random_list(sb), random_list(sb), random_slice(), random_prior());
      if ($urandom_range(0, 5) == 0) idle($urandom_range(1, 3));
    end
  endtask

  // Reset in mid-traffic drops every vector in flight
  task automatic reset_test();
    for (int n = 0; n < 4; n++) begin
      vec_sb_t sb;
      sb = with_priors(random_sb());
      send(sb, random_list(sb), random_list(sb), random_slice(), random_prior());
    end
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    slice_due = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    for (int d = 0; d < DUT_COUNT; d++) expect_q[d].delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    strong_prior_tests();
    random_tests(1500);
    reset_test();
    random_tests(300);
    idle(ROT_PILOT_LAT + LATENCY + 2);
    @(negedge clk);

    for (int d = 0; d < DUT_COUNT; d++) begin
      if (expect_q[d].size() != 0) begin
        failed++;
        $error("stage %0d: %0d expected outputs never seen", d + 1, expect_q[d].size());
      end
    end
    if (reordered == 0) begin
      failed++;
      $error("no stage saw a path whose branches the priors took out of PED order");
    end
    $display("%0d stage vectors whose branches the network had to reorder", reordered);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
