// Unit testbench of ank_mcu against a reference written from the specification,
// one unit per stage of the build that the parameters give
module tb_mcu #(
    parameter int N_ANT   = 4,
    parameter int QAM_MAX = 3,
    parameter int KMAX    = 16
);
  import ank_pkg::*;

  localparam int DUT_COUNT = 2 * N_ANT;
  localparam int KMODE_TOP = (KMAX >= 16) ? 2 : ((KMAX >= 8) ? 1 : 0);
  localparam int LIST_LANES = (KMAX < LANES) ? KMAX : LANES;
  localparam int LEVELS_MAX = 2 << QAM_MAX;
  localparam int LATENCY = 7;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam longint PED_LIMIT = (64'd1 << PED_W) - 1;
  // Off-diagonal entries of R drawn at full range would take the seven-term
  // u of eight antennas past U_W, which the QRD's row norm rules out, so they
  // keep within one bit less there
  localparam int OFF_W = (N_ANT > 4) ? IQ_W - 1 : IQ_W;
  localparam longint OFF_MAX = (64'd1 << (OFF_W - 1)) - 1;

  // Branch counts per rank, typed in from the specification
  localparam int COUNT_K4[LANES] = '{3, 3, 2, 2, 0, 0, 0, 0};
  localparam int COUNT_K8[LANES] = '{6, 6, 4, 4, 3, 3, 2, 2};
  localparam int COUNT_K16_HI[LANES] = '{3, 3, 2, 2, 2, 2, 1, 1};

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

  // Reference arithmetic
  function automatic int levels_of(qam_e qam);
    return 2 << int'(qam);
  endfunction

  function automatic longint level_of(int idx, int levels);
    return longint'(2 * idx - (levels - 1));
  endfunction

  function automatic longint abs64(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // True when level a goes before level b for this u and R
  function automatic bit goes_first(longint u, longint r, longint a, longint b);
    bit sign_neg;
    longint dist_a;
    longint dist_b;
    sign_neg = (u < 0) != (r < 0);
    if (r == 0) begin
      // Spec rule for R = 0: the order of the top region, signed by sign(u)
      return sign_neg ? (a < b) : (a > b);
    end
    dist_a = abs64(u - r * a);
    dist_b = abs64(u - r * b);
    if (dist_a != dist_b) return dist_a < dist_b;
    if (abs64(a) != abs64(b)) return abs64(a) > abs64(b);
    return (a < 0) == sign_neg;
  endfunction

  // Level indices of the row in ascending distance
  function automatic void sort_levels(longint u, longint r, int levels, output int order[PAM_MAX]);
    for (int n = 0; n < PAM_MAX; n++) order[n] = n;
    for (int n = 1; n < levels; n++) begin
      int pick;
      int pos;
      pick = order[n];
      pos  = n;
      while (pos > 0 && goes_first(
          u, r, level_of(pick, levels), level_of(order[pos-1], levels)
      )) begin
        order[pos] = order[pos-1];
        pos--;
      end
      order[pos] = pick;
    end
  endfunction

  function automatic longint ped_of(longint parent, longint u, longint r, longint level);
    longint e;
    longint sum;
    e   = u - r * level;
    sum = parent + ((e * e) >>> PED_SHIFT);
    return (sum > PED_LIMIT) ? PED_LIMIT : sum;
  endfunction

  function automatic int count_of(kmode_e kmode, logic half, int lane);
    case (kmode)
      KMODE_4: return COUNT_K4[lane];
      KMODE_8: return COUNT_K8[lane];
      default: return half ? COUNT_K16_HI[lane] : COUNT_K8[lane];
    endcase
  endfunction

  // Expected outputs of one stage
  function automatic void model_stage(input int stage, input logic half, input vec_sb_t sb,
                                      input list_t list, input r_slice_t slice,
                                      output vec_sb_t sb_out, output list_t list_out,
                                      output lane_exp_t [LANES-1:0] exp_out);
    int pair;
    bit first;
    int row;
    int levels;
    int k_value;
    longint r;
    int order[PAM_MAX];

    pair     = (stage + 1) / 2;
    first    = (stage % 2) == 1;
    sb_out   = sb;
    list_out = list;
    exp_out  = '0;

    if (pair > int'(sb.nstreams)) begin
      for (int l = 0; l < LANES; l++) begin
        list_out[l].u_pend        = '0;
        exp_out[l].cand[0].valid  = list[l].valid;
        exp_out[l].cand[0].ped    = list[l].ped;
        exp_out[l].cand[0].parent = 4'(8 * int'(half) + l);
        exp_out[l].cand[0].branch = '0;
        exp_out[l].sym[0]         = '0;
      end
      return;
    end

    row     = int'(sb.nstreams) - pair;
    levels  = levels_of(sb.row_qam[row]);
    k_value = 4 << int'(sb.kmode);
    r       = first ? longint'($signed(slice.rmm)) : longint'($signed(sb.rmm));
    if (first) sb_out.rmm = slice.rmm;

    for (int l = 0; l < LANES; l++) begin
      longint u;
      longint u_im;

      if (first) begin
        u    = longint'(sb.z[row].re);
        u_im = longint'(sb.z[row].im);
        for (int k = 1; k < pair; k++) begin
          int lk;
          longint s_i;
          longint s_q;
          longint a;
          longint b;
          lk   = levels_of(sb.row_qam[row+k]);
          s_i  = level_of(int'(list[l].hist[2*(pair-k)-2]), lk);
          s_q  = level_of(int'(list[l].hist[2*(pair-k)-1]), lk);
          a    = longint'(slice.off[k-1].re);
          b    = longint'(slice.off[k-1].im);
          u    = u - (a * s_i - b * s_q);
          u_im = u_im - (a * s_q + b * s_i);
        end
        list_out[l].u_pend = U_W'(u_im);
      end else begin
        u = longint'(list[l].u_pend);
        list_out[l].u_pend = '0;
      end

      sort_levels(u, r, levels, order);

      if (stage == 1) begin
        int rank;
        bit valid;
        rank = 8 * int'(half) + l;
        valid = (rank < k_value) && (rank < levels);
        list_out[l].valid = valid;
        list_out[l].ped = '0;
        list_out[l].hist = '0;
        exp_out[l].cand[0].valid = valid;
        if (valid) begin
          exp_out[l].cand[0].ped    = PED_W'(ped_of(0, u, r, level_of(order[rank], levels)));
          exp_out[l].cand[0].parent = 4'(rank);
          exp_out[l].sym[0]         = PAM_IDX_W'(order[rank]);
        end
      end else begin
        int count;
        count = count_of(sb.kmode, half, l);
        if (count > levels) count = levels;
        for (int b = 0; b < B_MAX; b++) begin
          bit valid;
          valid = list[l].valid && (b < count);
          exp_out[l].cand[b].valid = valid;
          if (valid) begin
            exp_out[l].cand[b].ped =
                PED_W'(ped_of(longint'(list[l].ped), u, r, level_of(order[b], levels)));
            exp_out[l].cand[b].parent = 4'(8 * int'(half) + l);
            exp_out[l].cand[b].branch = 3'(b);
            exp_out[l].sym[b] = PAM_IDX_W'(order[b]);
          end
        end
      end
    end
  endfunction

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

  // A smaller build drives every field beyond its antennas, list size and
  // constellations with zero, both what it takes in and what it gives out
  function automatic vec_sb_t build_sb(vec_sb_t sb);
    for (int m = N_ANT; m < ANT_MAX; m++) begin
      sb.z[m]         = '0;
      sb.row_qam[m]   = QAM4;
      sb.meta.perm[m] = '0;
    end
    for (int m = 0; m < N_ANT; m++) begin
      sb.meta.perm[m] = sb.meta.perm[m] & ANT_IDX_W'((1 << perm_bits(N_ANT)) - 1);
    end
    return sb;
  endfunction

  function automatic list_t build_list(list_t list);
    for (int l = 0; l < LANES; l++) begin
      if (l >= LIST_LANES) list[l] = '0;
      for (int s = 0; s < LAYERS_MAX; s++) begin
        if (s >= 2 * N_ANT) list[l].hist[s] = '0;
        else list[l].hist[s] = list[l].hist[s] & PAM_IDX_W'(LEVELS_MAX - 1);
      end
    end
    return list;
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
        model_stage(d + 1, in_half, in_sb, in_list, pending_slice, want.sb, want.list, want.exp);
        want.list = build_list(want.list);
        expect_q[d].push_back(want);
      end
    end
  end

  // One clock of input, with the R slice one clock after a half-0 vector

  task automatic drive_clock(bit valid, logic half, vec_sb_t sb, list_t list, r_slice_t slice);
    @(negedge clk);
    if (slice_due) r_rdata = pending_slice;
    else r_rdata = {$urandom, $urandom, $urandom, $urandom};
    slice_due     = valid && !half;
    pending_slice = slice;
    in_valid      = valid;
    in_half       = half;
    in_sb         = sb;
    in_list       = list;
  endtask

  task automatic idle(int clocks);
    for (int n = 0; n < clocks; n++) begin
      drive_clock(1'b0, 1'b0, '0, '0, '0);
    end
  endtask

  // A vector is one clock, or two at K=16 with a second list
  // A list holds at most K paths, so lanes past K are empty
  task automatic send(vec_sb_t sb, list_t list0, list_t list1, r_slice_t slice);
    sb    = build_sb(sb);
    list0 = build_list(list0);
    list1 = build_list(list1);
    for (int l = 0; l < LANES; l++) begin
      if (l >= (4 << int'(sb.kmode))) list0[l].valid = 1'b0;
    end
    drive_clock(1'b1, 1'b0, sb, list0, slice);
    if (sb.kmode == KMODE_16) drive_clock(1'b1, 1'b1, sb, list1, slice);
  endtask

  // Random stimulus
  function automatic longint sign_extend(longint value, int width);
    return (value <<< (64 - width)) >>> (64 - width);
  endfunction

  function automatic longint pick_signed(int width);
    longint raw;
    raw = longint'({$urandom, $urandom});
    case ($urandom_range(
        0, 3
    ))
      0: return sign_extend(raw, width);
      1: return longint'($urandom_range(0, 64)) - 32;
      2: return sign_extend(raw, width) >>> $urandom_range(1, width - 4);
      default: return sign_extend(raw, width) >>> 4;
    endcase
  endfunction

  function automatic logic [IQ_W-1:0] pick_r();
    case ($urandom_range(
        0, 7
    ))
      0: return '0;
      1: return IQ_W'($urandom_range(1, 8));
      2: return IQ_W'(-$urandom_range(1, 8));
      3: return IQ_W'(-$urandom_range(1, 32768));
      4: return 16'h8000;
      default: return IQ_W'($urandom_range(4096, 32767));
    endcase
  endfunction

  function automatic logic [PED_W-1:0] pick_ped();
    case ($urandom_range(
        0, 3
    ))
      0: return PED_W'(PED_LIMIT - $urandom_range(0, 4096));
      1: return '0;
      default: return PED_W'($urandom_range(0, 200000));
    endcase
  endfunction

  function automatic vec_sb_t random_sb();
    vec_sb_t sb;
    for (int n = 0; n < $bits(vec_sb_t); n += 32) sb[n+:32] = $urandom;
    sb.nstreams = STREAMS_W'($urandom_range(1, N_ANT));
    sb.kmode = kmode_e'($urandom_range(0, KMODE_TOP));
    for (int m = 0; m < ANT_MAX; m++) begin
      sb.row_qam[m] = qam_e'($urandom_range(0, QAM_MAX));
      sb.z[m].re = Z_W'(pick_signed(Z_W));
      sb.z[m].im = Z_W'(pick_signed(Z_W));
    end
    sb.rmm = pick_r();
    return sb;
  endfunction

  // Decided levels are legal for the row each stage detected
  function automatic list_t random_list(vec_sb_t sb);
    list_t list;
    for (int l = 0; l < LANES; l++) begin
      list[l].valid  = ($urandom_range(0, 7) != 0);
      list[l].ped    = pick_ped();
      list[l].u_pend = U_W'(pick_signed(U_W));
      for (int s = 0; s < LAYERS_MAX; s++) begin
        int row;
        row = int'(sb.nstreams) - (s / 2 + 1);
        if (row >= 0)
          list[l].hist[s] = PAM_IDX_W'($urandom_range(0, levels_of(sb.row_qam[row]) - 1));
        else list[l].hist[s] = PAM_IDX_W'($urandom_range(0, 15));
      end
    end
    return list;
  endfunction

  function automatic r_slice_t random_slice();
    r_slice_t slice;
    slice.rmm = pick_r();
    for (int k = 0; k < ANT_MAX - 1; k++) begin
      slice.off[k].re = IQ_W'(pick_signed(OFF_W));
      slice.off[k].im = IQ_W'(pick_signed(OFF_W));
    end
    return slice;
  endfunction

  function automatic list_t full_list(list_t list);
    for (int l = 0; l < LANES; l++) list[l].valid = 1'b1;
    return list;
  endfunction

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

  task automatic random_tests(int vectors);
    for (int n = 0; n < vectors; n++) begin
      vec_sb_t sb;
      sb = random_sb();
      send(sb, random_list(sb), random_list(sb), random_slice());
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
