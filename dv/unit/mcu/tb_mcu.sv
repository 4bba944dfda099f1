// Unit testbench of ank_mcu against a reference written from the specification,
// one unit per stage of the build that the parameters give
module tb_mcu #(
    parameter int N_ANT   = 4,
    parameter int QAM_MAX = 3,
    parameter int KMAX    = 16
);
  import ank_pkg::*;

  localparam int DUT_COUNT = 2 * N_ANT;
  localparam int LATENCY = 7;
  localparam int WATCHDOG_CYCLES = 400000;

  `include "mcu_ref.svh"
  `include "mcu_stim.svh"

  typedef struct {
    longint                due;
    logic                  half;
    vec_sb_t               sb;
    list_t                 list;
    lane_exp_t [LANES-1:0] exp;
  } expect_t;

  typedef struct {
    longint u;
    longint r;
    qam_e   qam;
  } order_case_t;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    in_valid = 1'b0;
  logic                    in_half = 1'b0;
  vec_sb_t                 in_sb = '0;
  list_t                   in_list = '0;
  prior_dim_t              in_prior = '0;
  r_slice_t                r_rdata = '0;
  logic                    dut_valid          [DUT_COUNT];
  logic                    out_valid          [DUT_COUNT];
  logic                    out_half           [DUT_COUNT];
  vec_sb_t                 out_sb             [DUT_COUNT];
  list_t                   out_list           [DUT_COUNT];
  lane_exp_t   [LANES-1:0] out_exp            [DUT_COUNT];

  r_slice_t                pending_slice = '0;
  bit                      slice_due = 1'b0;
  longint                  cycle = 0;
  int                      passed = 0;
  int                      failed = 0;
  int                      vector_checks = 0;
  int                      order_checks = 0;
  expect_t                 expect_q           [DUT_COUNT] [$];
  order_case_t             order_q            [        $];

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: bench still running after %0d cycles", cycle);
  end

  always_comb begin
    for (int d = 0; d < DUT_COUNT; d++) dut_valid[d] = in_valid;
  end

  for (genvar d = 0; d < DUT_COUNT; d++) begin : g_dut
    ank_mcu #(
        .STAGE  (d + 1),
        .N_ANT  (N_ANT),
        .QAM_MAX(QAM_MAX),
        .KMAX   (KMAX)
    ) u_dut (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_valid  (dut_valid[d]),
        .i_half   (in_half),
        .i_sb     (in_sb),
        .i_list   (in_list),
        .i_prior  (in_prior),
        .i_r_rdata(r_rdata),
        .o_valid  (out_valid[d]),
        .o_half   (out_half[d]),
        .o_sb     (out_sb[d]),
        .o_list   (out_list[d]),
        .o_exp    (out_exp[d])
    );
  end

  // Proof property at full widths, fed with every order case of the bench
  logic signed [ U_W-1:0] prop_u = '0;
  logic signed [IQ_W-1:0] prop_r = '0;
  qam_e                   prop_qam = QAM4;
  logic                   prop_ok;
  logic                   prop_active = 1'b0;

  mcu_order_prop #(
      .U_BITS(U_W),
      .R_BITS(IQ_W)
  ) u_prop (
      .i_clk(clk),
      .i_u  (prop_u),
      .i_r  (prop_r),
      .i_qam(prop_qam),
      .o_ok (prop_ok)
  );

  // Compare one output vector, only the valid branch slots in full
  function automatic bit same_output(int d, expect_t want);
    bit same;
    same = (out_half[d] === want.half) && (out_sb[d] === want.sb) && (out_list[d] === want.list);
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < B_MAX; b++) begin
        if (out_exp[d][l].cand[b].valid !== want.exp[l].cand[b].valid) same = 1'b0;
        if (want.exp[l].cand[b].valid) begin
          if (out_exp[d][l].cand[b] !== want.exp[l].cand[b]) same = 1'b0;
          if (out_exp[d][l].sym[b] !== want.exp[l].sym[b]) same = 1'b0;
        end
      end
    end
    return same;
  endfunction

  function automatic void report_mismatch(int d, expect_t want);
    $error("stage %0d (N_ANT %0d, KMAX %0d) cycle %0d: output differs from the reference", d + 1,
           N_ANT, KMAX, cycle);
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < B_MAX; b++) begin
        if ((out_exp[d][l].cand[b].valid !== want.exp[l].cand[b].valid) ||
            (want.exp[l].cand[b].valid && ((out_exp[d][l].cand[b] !== want.exp[l].cand[b]) ||
                                           (out_exp[d][l].sym[b] !== want.exp[l].sym[b])))) begin
          $display(
              "  lane %0d slot %0d: seen v=%0b ped=%0d par=%0d br=%0d sym=%0d, expected v=%0b ped=%0d par=%0d br=%0d sym=%0d",
              l, b, out_exp[d][l].cand[b].valid, out_exp[d][l].cand[b].ped,
              out_exp[d][l].cand[b].parent, out_exp[d][l].cand[b].branch, out_exp[d][l].sym[b],
              want.exp[l].cand[b].valid, want.exp[l].cand[b].ped, want.exp[l].cand[b].parent,
              want.exp[l].cand[b].branch, want.exp[l].sym[b]);
        end
      end
    end
    if (out_sb[d] !== want.sb)
      $display("  sideband differs (rmm seen %0h expected %0h)", out_sb[d].rmm, want.sb.rmm);
    if (out_list[d] !== want.list) $display("  parent list differs");
  endfunction

  // Output check, each clock before new inputs are driven
  always @(negedge clk) begin
    for (int d = 0; d < DUT_COUNT; d++) begin
      if (expect_q[d].size() > 0 && expect_q[d][0].due == cycle) begin
        expect_t want;
        want = expect_q[d].pop_front();
        vector_checks++;
        if (out_valid[d] !== 1'b1) begin
          failed++;
          $error("stage %0d (N_ANT %0d): no output %0d clocks after the input, cycle %0d", d + 1,
                 N_ANT, LATENCY, cycle);
        end else if (!same_output(d, want)) begin
          failed++;
          report_mismatch(d, want);
        end else begin
          passed++;
        end
      end else if (out_valid[d] !== 1'b0) begin
        failed++;
        $error("stage %0d (N_ANT %0d): output valid with no input %0d clocks before, cycle %0d",
               d + 1, N_ANT, LATENCY, cycle);
      end
    end
  end

  // Expected outputs of every input clock, dropped by a reset
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < DUT_COUNT; d++) expect_q[d].delete();
    end else if (in_valid) begin
      for (int d = 0; d < DUT_COUNT; d++) begin
        expect_t want;
        want.due  = cycle + LATENCY;
        want.half = in_half;
        model_stage(d + 1, in_half, in_sb, in_list, pending_slice, in_prior, want.sb, want.list,
                    want.exp);
        want.list = build_list(want.list);
        expect_q[d].push_back(want);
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

  // A vector is one clock, or two at K=16 with a second list and the same priors.
  // A list holds at most K paths, so lanes past K are empty.
  task automatic send(vec_sb_t sb, list_t list0, list_t list1, r_slice_t slice,
                      prior_dim_t prior = '0);
    sb    = build_sb(sb);
    list0 = build_list(list0);
    list1 = build_list(list1);
    for (int l = 0; l < LANES; l++) begin
      if (l >= (4 << int'(sb.kmode))) list0[l].valid = 1'b0;
    end
    drive_clock(1'b1, 1'b0, sb, list0, slice, prior);
    if (sb.kmode == KMODE_16) drive_clock(1'b1, 1'b1, sb, list1, slice, prior);
  endtask

  // Order cases for the property, one per clock
  always @(negedge clk) begin
    if (prop_active) begin
      order_checks++;
      if (prop_ok === 1'b1) passed++;
      else begin
        failed++;
        $error("order property fails for u=%0d R=%0d qam=%0d", prop_u, prop_r, prop_qam);
      end
    end
    if (order_q.size() > 0) begin
      order_case_t item;
      item        = order_q.pop_front();
      prop_u      = U_W'(item.u);
      prop_r      = IQ_W'(item.r);
      prop_qam    = item.qam;
      prop_active = 1'b1;
    end else begin
      prop_active = 1'b0;
    end
  end

  // Directed: |u| at and around k|R| for every table boundary, both signs
  task automatic boundary_tests();
    longint magnitudes[$] = '{1, 2, 3, 7, 1000, 4097, 25905, 32767, 32768};
    longint cases_u[$];
    longint cases_r[$];
    for (int q = 0; q <= QAM_MAX; q++) begin
      int levels;
      levels = levels_of(qam_e'(q));
      cases_u.delete();
      cases_r.delete();
      foreach (magnitudes[i]) begin
        for (int r_sign = 0; r_sign < 2; r_sign++) begin
          longint r;
          if (magnitudes[i] == 32768 && r_sign == 0) continue;
          r = r_sign ? -magnitudes[i] : magnitudes[i];
          for (int k = 0; k <= levels; k++) begin
            for (int delta = -1; delta <= 1; delta++) begin
              for (int u_sign = 0; u_sign < 2; u_sign++) begin
                longint mag;
                mag = k * magnitudes[i] + delta;
                if (mag < 0) continue;
                cases_u.push_back(u_sign ? -mag : mag);
                cases_r.push_back(r);
              end
            end
          end
        end
      end
      // R = 0 and u = 0
      foreach (magnitudes[i]) begin
        cases_u.push_back(magnitudes[i]);
        cases_r.push_back(0);
        cases_u.push_back(-magnitudes[i]);
        cases_r.push_back(0);
        cases_u.push_back(0);
        cases_r.push_back(magnitudes[i]);
        cases_u.push_back(0);
        cases_r.push_back(-magnitudes[i]);
      end
      cases_u.push_back(0);
      cases_r.push_back(0);

      for (int first = 0; first < cases_u.size(); first += LANES) begin
        vec_sb_t sb;
        list_t list;
        r_slice_t slice;
        int pick;
        sb = random_sb();
        sb.nstreams = STREAMS_W'(N_ANT);
        sb.kmode = kmode_e'((first / LANES) % (KMODE_TOP + 1));
        for (int m = 0; m < ANT_MAX; m++) sb.row_qam[m] = qam_e'(q);
        list = full_list(random_list(sb));
        slice = random_slice();
        slice.off = '0;
        pick = first + (first / LANES) % LANES;
        if (pick >= cases_u.size()) pick = first;
        for (int m = 0; m < ANT_MAX; m++) sb.z[m].re = Z_W'(cases_u[pick]);
        sb.rmm = IQ_W'(cases_r[pick]);
        slice.rmm = IQ_W'(cases_r[pick]);
        for (int l = 0; l < LANES; l++) begin
          int c;
          c = (first + l < cases_u.size()) ? first + l : first;
          list[l].u_pend = U_W'(cases_u[c]);
          list[l].ped = '0;
        end
        // Second stages see one R per vector, so lanes share the first case's R
        for (int l = 0; l < LANES; l++) begin
          int c;
          c = (first + l < cases_u.size()) ? first + l : first;
          if (cases_r[c] != cases_r[first]) list[l].u_pend = U_W'(cases_u[first]);
        end
        sb.rmm = IQ_W'(cases_r[first]);
        for (int l = 0; l < LANES; l++) begin
          int c;
          c = (first + l < cases_u.size()) ? first + l : first;
          order_q.push_back('{cases_u[c], cases_r[c], qam_e'(q)});
        end
        send(sb, list, full_list(random_list(sb)), slice);
      end
    end
  endtask

  // Directed: saturation of e and of the parent PED
  task automatic saturation_tests();
    for (int n = 0; n < 24; n++) begin
      vec_sb_t sb;
      list_t list;
      r_slice_t slice;
      sb = random_sb();
      sb.nstreams = STREAMS_W'(N_ANT);
      sb.kmode = (KMAX >= 8) ? KMODE_8 : KMODE_4;
      list = full_list(random_list(sb));
      slice = random_slice();
      for (int l = 0; l < LANES; l++) begin
        case (l % 4)
          0: list[l].ped = PED_MAX;
          1: list[l].ped = PED_W'(PED_LIMIT - l);
          2: list[l].u_pend = (n % 2) ? {1'b1, {(U_W - 1) {1'b0}}} : {1'b0, {(U_W - 1) {1'b1}}};
          default: list[l].u_pend = U_W'((n % 2 ? -1 : 1) * ((1 << 17) + l - 4));
        endcase
      end
      sb.rmm = (n % 3 == 0) ? '0 : IQ_W'(n);
      for (int m = 0; m < ANT_MAX; m++) begin
        sb.z[m].re = (n % 2) ? {1'b1, {(Z_W - 1) {1'b0}}} : {1'b0, {(Z_W - 1) {1'b1}}};
      end
      slice.rmm = (n % 2) ? 16'h8000 : 16'h7fff;
      for (int k = 0; k < ANT_MAX - 1; k++) begin
        slice.off[k].re = IQ_W'((n % 2) ? OFF_MAX : -OFF_MAX - 1);
        slice.off[k].im = IQ_W'((n % 2) ? -OFF_MAX - 1 : OFF_MAX);
      end
      send(sb, list, full_list(random_list(sb)), slice);
    end
  endtask

  // Directed: mixed constellations on the rows, every K mode, all lanes valid
  task automatic mode_tests();
    for (int n = 0; n < 96; n++) begin
      vec_sb_t sb;
      list_t   list;
      sb = random_sb();
      sb.nstreams = STREAMS_W'(1 + n % N_ANT);
      sb.kmode = kmode_e'((n / 4) % (KMODE_TOP + 1));
      for (int m = 0; m < ANT_MAX; m++) sb.row_qam[m] = qam_e'((n / 12 + m) % (QAM_MAX + 1));
      list = full_list(random_list(sb));
      send(sb, list, full_list(random_list(sb)), random_slice());
    end
  endtask

  // Directed: each label bit of every constellation and standard alone, then
  // the rounding and saturation of pen() over the shifts, all lanes valid
  task automatic prior_tests();
    for (int q = 0; q <= QAM_MAX; q++) begin
      for (int standard = 0; standard < 2; standard++) begin
        for (int b = 0; b <= q; b++) begin
          for (int sign = 0; sign < 2; sign++) begin
            vec_sb_t sb;
            prior_dim_t prior;
            sb = with_priors(random_sb());
            sb.nstreams = STREAMS_W'(N_ANT);
            sb.kmode = kmode_e'($urandom_range(0, KMODE_TOP));
            sb.llr_std = llr_std_e'(standard);
            sb.pen_mant = 16'hc000;
            sb.pen_shift = PEN_SHIFT_W'(4);
            for (int m = 0; m < ANT_MAX; m++) sb.row_qam[m] = qam_e'(q);
            prior = '0;
            prior[b] = LLR_W'(sign ? -$urandom_range(1, 128) : $urandom_range(1, 127));
            send(sb, full_list(random_list(sb)), full_list(random_list(sb)), random_slice(), prior);
          end
        end
      end
    end
    for (int shift = PEN_SHIFT_MIN; shift <= PEN_SHIFT_MAX; shift++) begin
      for (int n = 0; n < 3; n++) begin
        vec_sb_t sb;
        list_t list;
        prior_dim_t prior;
        sb = with_priors(random_sb());
        sb.pen_shift = PEN_SHIFT_W'(shift);
        sb.pen_mant = (n == 0) ?
            16'h8000 : ((n == 1) ? 16'hffff : PEN_MANT_W'($urandom_range(32768, 65535)));
        list = full_list(random_list(sb));
        if (n == 2) begin
          for (int l = 0; l < LANES; l++) list[l].ped = PED_W'(PED_LIMIT - $urandom_range(0, 64));
        end
        for (int b = 0; b < BITS_PER_DIM_MAX; b++) begin
          prior[b] = (n == 0) ? LLR_W'(b[0] ? 1 : -1) : ((b[0] == n[0]) ? 8'h80 : 8'h7f);
        end
        send(sb, list, full_list(random_list(sb)), random_slice(), prior);
      end
    end
  endtask

  task automatic random_tests(int vectors);
    for (int n = 0; n < vectors; n++) begin
      vec_sb_t sb;
      // Without APRIORI the bytes must be ignored
      sb = random_sb();
      if ($urandom_range(0, 1) == 1) sb = with_priors(sb);
      send(sb, random_list(sb), random_list(sb), random_slice(), random_prior());
      if ($urandom_range(0, 5) == 0) idle($urandom_range(1, 3));
      if ($urandom_range(0, 3) == 0) begin
        order_q.push_back('{pick_signed(U_W - 1), longint'($signed(pick_r())),
                          qam_e'($urandom_range(0, 3))});
      end
    end
  endtask

  // Reset in mid-traffic drops every vector in flight
  task automatic reset_test();
    vec_sb_t sb;
    for (int n = 0; n < 4; n++) begin
      sb = random_sb();
      sb.kmode = (KMAX >= 8) ? KMODE_8 : KMODE_4;
      send(sb, random_list(sb), random_list(sb), random_slice());
    end
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    slice_due = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < 4; n++) begin
      sb = random_sb();
      send(sb, random_list(sb), random_list(sb), random_slice());
    end
  endtask

  initial begin
    for (int d = 0; d < DUT_COUNT; d++) expect_q[d].delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    boundary_tests();
    saturation_tests();
    mode_tests();
    prior_tests();
    random_tests(3000);
    reset_test();
    random_tests(500);
    idle(LATENCY + 2);
    while (order_q.size() > 0) @(negedge clk);
    @(negedge clk);

    for (int d = 0; d < DUT_COUNT; d++) begin
      if (expect_q[d].size() != 0) begin
        failed++;
        $error("stage %0d: %0d expected outputs never seen", d + 1, expect_q[d].size());
      end
    end
    $display("%0d output vectors and %0d order cases checked", vector_checks, order_checks);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
