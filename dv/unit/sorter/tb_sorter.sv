// Unit testbench of ank_sorter, at the full build's KMAX unless a wrapper sets it

module tb_sorter #(
    parameter int unsigned KMAX = 16
);
  import ank_pkg::*;

  localparam int unsigned RANDOM_VECTORS = 3000;
  localparam int unsigned KMODE_TOP = (KMAX >= 16) ? 2 : ((KMAX >= 8) ? 1 : 0);
  localparam int unsigned LAT = sorter_lat(KMAX);
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  typedef cand_t [LANES-1:0][B_MAX-1:0] lanes_t;
  typedef lanes_t vector_t[2];

  typedef struct {
    int unsigned       due;
    logic              half;
    cand_t [LANES-1:0] cand;
  } beat_t;

  // PED shapes of the random vectors
  typedef enum int unsigned {
    SHAPE_NARROW,
    SHAPE_WIDE,
    SHAPE_SATURATED,
    SHAPE_EQUAL
  } shape_e;

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic                    in_valid;
  logic                    in_half;
  kmode_e                  in_kmode;
  lanes_t                  in_cand;
  logic                    out_valid;
  logic                    out_half;
  cand_t       [LANES-1:0] out_cand;
  logic                    check_ok;

  int unsigned             cycle = 0;
  int unsigned             passed = 0;
  int unsigned             failed = 0;
  beat_t                   expected   [$];

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  ank_sorter #(
      .KMAX(KMAX)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_half (in_half),
      .i_kmode(in_kmode),
      .i_cand (in_cand),
      .o_valid(out_valid),
      .o_half (out_half),
      .o_cand (out_cand)
  );

  sorter_check #(
      .LAT(LAT)
  ) u_check (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (in_valid),
      .i_half     (in_half),
      .i_kmode    (in_kmode),
      .i_cand     (in_cand),
      .i_out_valid(out_valid),
      .i_out_half (out_half),
      .i_out_cand (out_cand),
      .o_ok       (check_ok)
  );

  // Merge property of every node of the tree, once the pipeline holds defined data
  logic settled;

  assign settled = cycle > 2 * LAT;

  if (KMAX == 16) begin : g_nodes
    localparam int unsigned GROUP_A[4] = '{6, 4, 3, 2};
    localparam int unsigned GROUP_O[4] = '{12, 8, 6, 4};

    for (genvar g = 0; g < 4; g++) begin : g_group
      merge_check #(
          .NA (GROUP_A[g]),
          .NB (GROUP_A[g]),
          .NO (GROUP_O[g]),
          .LAT(2)
      ) u_group (
          .i_clk    (clk),
          .i_a      (u_dut.lane_list[2*g][GROUP_A[g]-1:0]),
          .i_b      (u_dut.lane_list[2*g+1][GROUP_A[g]-1:0]),
          .i_merged (u_dut.group_list[g][GROUP_O[g]-1:0]),
          .i_settled(settled)
      );
    end

    merge_check #(
        .NA (12),
        .NB (8),
        .NO (16),
        .LAT(3)
    ) u_pair0 (
        .i_clk    (clk),
        .i_a      (u_dut.group_list[0][11:0]),
        .i_b      (u_dut.group_list[1][7:0]),
        .i_merged (u_dut.g_pairs.pair_list[0]),
        .i_settled(settled)
    );

    merge_check #(
        .NA (6),
        .NB (4),
        .NO (10),
        .LAT(3)
    ) u_pair1 (
        .i_clk    (clk),
        .i_a      (u_dut.group_list[2][5:0]),
        .i_b      (u_dut.group_list[3][3:0]),
        .i_merged (u_dut.g_pairs.pair_list[1][9:0]),
        .i_settled(settled)
    );

    merge_check #(
        .NA (16),
        .NB (10),
        .NO (16),
        .LAT(3)
    ) u_final (
        .i_clk    (clk),
        .i_a      (u_dut.g_pairs.pair_list[0]),
        .i_b      (u_dut.g_pairs.pair_list[1][9:0]),
        .i_merged (u_dut.tree_list),
        .i_settled(settled)
    );

    merge_check #(
        .NA (16),
        .NB (16),
        .NO (16),
        .LAT(3)
    ) u_halves (
        .i_clk    (clk),
        .i_a      (u_dut.g_halves.u_halves.hold_r),
        .i_b      (u_dut.g_halves.u_halves.other),
        .i_merged (u_dut.g_halves.u_halves.merged),
        .i_settled(settled)
    );
  end else if (KMAX == 4) begin : g_nodes_k4
    // Four lanes of 3, 3, 2 and 2 slots, and two groups into the final merge
    merge_check #(
        .NA (3),
        .NB (3),
        .NO (4),
        .LAT(2)
    ) u_group0 (
        .i_clk    (clk),
        .i_a      (u_dut.lane_list[0][2:0]),
        .i_b      (u_dut.lane_list[1][2:0]),
        .i_merged (u_dut.group_list[0][3:0]),
        .i_settled(settled)
    );

    merge_check #(
        .NA (2),
        .NB (2),
        .NO (4),
        .LAT(2)
    ) u_group1 (
        .i_clk    (clk),
        .i_a      (u_dut.lane_list[2][1:0]),
        .i_b      (u_dut.lane_list[3][1:0]),
        .i_merged (u_dut.group_list[1][3:0]),
        .i_settled(settled)
    );

    merge_check #(
        .NA (4),
        .NB (4),
        .NO (4),
        .LAT(2)
    ) u_final (
        .i_clk    (clk),
        .i_a      (u_dut.group_list[0][3:0]),
        .i_b      (u_dut.group_list[1][3:0]),
        .i_merged (u_dut.tree_list),
        .i_settled(settled)
    );
  end


  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // Reference sort

  function automatic logic key_less(cand_t x, cand_t y);
    return {x.ped, x.parent, x.branch} < {y.ped, y.parent, y.branch};
  endfunction

  function automatic void reference(input kmode_e kmode, input vector_t vec,
                                    output cand_t [2*LANES-1:0] best);
    cand_t pool[$];
    int unsigned halves;
    halves = (kmode == KMODE_16) ? 2 : 1;
    for (int unsigned h = 0; h < halves; h++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned b = 0; b < B_MAX; b++) begin
          if (vec[h][l][b].valid) begin
            int unsigned at;
            at = pool.size();
            while (at > 0 && key_less(
                vec[h][l][b], pool[at-1]
            )) begin
              at--;
            end
            pool.insert(at, vec[h][l][b]);
          end
        end
      end
    end
    for (int unsigned r = 0; r < 2 * LANES; r++) begin
      best[r] = (r < k_value(kmode) && r < pool.size()) ? pool[r] : '0;
    end
  endfunction

  // Output monitor, called once per clock before new inputs are driven

  function automatic logic beat_matches(beat_t due_beat);
    if (out_half != due_beat.half) begin
      return 1'b0;
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      if (out_cand[l].valid != due_beat.cand[l].valid) begin
        return 1'b0;
      end
      if (due_beat.cand[l].valid && out_cand[l] != due_beat.cand[l]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_outputs();
    if (!rst_n) begin
      return;
    end

    if (!check_ok) begin
      failed++;
      $error("cycle %0d: K-best property fails (out_valid %0b half %0b)", cycle, out_valid,
             out_half);
    end else if (out_valid) begin
      passed++;
    end

    if (out_valid) begin
      beat_t due_beat;
      if (expected.size() == 0) begin
        failed++;
        $error("cycle %0d: output with no vector in flight", cycle);
        return;
      end
      due_beat = expected.pop_front();
      if (due_beat.due != cycle) begin
        failed++;
        $error("cycle %0d: beat due at %0d", cycle, due_beat.due);
      end else if (!beat_matches(due_beat)) begin
        failed++;
        $error("cycle %0d: half %0b expected %p seen %p", cycle, due_beat.half, due_beat.cand,
               out_cand);
      end else begin
        passed++;
      end
    end else if (expected.size() != 0 && expected[0].due <= cycle) begin
      failed++;
      $error("cycle %0d: beat due at %0d missing", cycle, expected[0].due);
      void'(expected.pop_front());
    end
  endtask

  task automatic step();
    @(negedge clk);
    check_outputs();
  endtask

  task automatic drive_idle(int unsigned cycles = 1);
    repeat (cycles) begin
      step();
      in_valid = 1'b0;
      in_half  = 1'b0;
      in_cand  = '0;
    end
  endtask

  // A build takes only the K modes up to its KMAX, so larger ones are not sent
  task automatic drive_vector(kmode_e kmode, vector_t vec, bit release_reset = 1'b0);
    cand_t [2*LANES-1:0] best;
    beat_t               beat;
    if (k_value(kmode) > KMAX) begin
      return;
    end
    reference(kmode, vec, best);

    step();
    if (release_reset) begin
      rst_n = 1'b1;
    end
    in_valid  = 1'b1;
    in_half   = 1'b0;
    in_kmode  = kmode;
    in_cand   = vec[0];
    beat.due  = cycle + LAT;
    beat.half = 1'b0;
    beat.cand = best[LANES-1:0];
    expected.push_back(beat);

    if (kmode == KMODE_16) begin
      step();
      in_half   = 1'b1;
      in_cand   = vec[1];
      beat.due  = cycle + LAT;
      beat.half = 1'b1;
      beat.cand = best[2*LANES-1:LANES];
      expected.push_back(beat);
    end
  endtask

  // Vector builders

  function automatic int unsigned branch_count(kmode_e kmode, int unsigned half, int unsigned lane);
    case (kmode)
      KMODE_4: return BRANCHES_K4[lane];
      KMODE_8: return BRANCHES_K8[lane];
      default: return (half == 0) ? BRANCHES_K8[lane] : BRANCHES_K16_HI[lane];
    endcase
  endfunction

  function automatic cand_t make_cand(logic [PED_W-1:0] ped, int unsigned half, int unsigned lane,
                                      int unsigned branch);
    cand_t c;
    c.valid  = 1'b1;
    c.ped    = ped;
    c.parent = 4'(LANES * half + lane);
    c.branch = 3'(branch);
    return c;
  endfunction

  function automatic logic [PED_W-1:0] sat_add(logic [PED_W-1:0] a, int unsigned b);
    longint unsigned sum;
    sum = longint'(a) + longint'(b);
    return (sum > longint'(PED_MAX)) ? PED_MAX : PED_W'(sum);
  endfunction

  // Each lane is a parent PED plus ascending branch distances
  function automatic vector_t random_vector(kmode_e kmode, shape_e shape, bit thin);
    vector_t vec;
    vec = '{default: '0};
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        int unsigned count;
        logic [PED_W-1:0] ped;
        count = branch_count(kmode, h, l);
        if (thin) begin
          count = $urandom_range(count, 0);
        end
        case (shape)
          SHAPE_NARROW:    ped = PED_W'($urandom_range(15, 0));
          SHAPE_WIDE:      ped = PED_W'($urandom_range(PED_MAX / 2, 0));
          SHAPE_SATURATED: ped = PED_W'(PED_MAX - $urandom_range(40, 0));
          default:         ped = '0;
        endcase
        for (int unsigned b = 0; b < count; b++) begin
          vec[h][l][b] = make_cand(ped, h, l, b);
          case (shape)
            SHAPE_NARROW:    ped = sat_add(ped, $urandom_range(3, 0));
            SHAPE_WIDE:      ped = sat_add(ped, $urandom_range(PED_MAX / 8, 0));
            SHAPE_SATURATED: ped = sat_add(ped, $urandom_range(30, 0));
            default:         ped = ped;
          endcase
        end
      end
    end
    return vec;
  endfunction

  function automatic kmode_e random_kmode();
    case ($urandom_range(
        KMODE_TOP, 0
    ))
      0:       return KMODE_4;
      1:       return KMODE_8;
      default: return KMODE_16;
    endcase
  endfunction

  // Parent PEDs 0 to 15, every first branch at distance 0
  function automatic vector_t dr3_vector();
    vector_t vec;
    vec = '{default: '0};
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned b = 0; b < branch_count(KMODE_16, h, l); b++) begin
          vec[h][l][b] = make_cand(PED_W'(LANES * h + l + 100 * b), h, l, b);
        end
      end
    end
    return vec;
  endfunction

  // One branch per lane, as the root and pass-through stages give
  function automatic vector_t single_vector(kmode_e kmode);
    vector_t vec;
    int unsigned count;
    vec   = '{default: '0};
    count = (kmode == KMODE_4) ? 4 : LANES;
    for (int unsigned h = 0; h < ((kmode == KMODE_16) ? 2 : 1); h++) begin
      for (int unsigned l = 0; l < count; l++) begin
        vec[h][l][0] = make_cand(PED_W'($urandom_range(7, 0)), h, l, 0);
      end
    end
    return vec;
  endfunction

  // Stimulus

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_half  = 1'b0;
    in_kmode = KMODE_8;
    in_cand  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // All candidates equal, every mode
    for (int unsigned i = 0; i < 3; i++) begin
      drive_vector(kmode_e'(i), random_vector(kmode_e'(i), SHAPE_EQUAL, 1'b0));
    end

    // No valid candidate at all
    drive_vector(KMODE_4, '{default: '0});
    drive_vector(KMODE_8, '{default: '0});
    drive_vector(KMODE_16, '{default: '0});

    // Fewer valid candidates than K
    begin
      vector_t vec;
      vec = '{default: '0};
      vec[0][3][0] = make_cand(20'd9, 0, 3, 0);
      drive_vector(KMODE_4, vec);
      vec[0][0][0] = make_cand(20'd9, 0, 0, 0);
      vec[0][0][1] = make_cand(20'd12, 0, 0, 1);
      vec[0][5][0] = make_cand(20'd3, 0, 5, 0);
      drive_vector(KMODE_8, vec);
      vec[1][2][0] = make_cand(20'd1, 1, 2, 0);
      vec[1][7][0] = make_cand(20'd9, 1, 7, 0);
      drive_vector(KMODE_16, vec);
    end

    // Saturated PEDs tie on the largest value
    drive_vector(KMODE_16, random_vector(KMODE_16, SHAPE_SATURATED, 1'b0));
    drive_vector(KMODE_8, random_vector(KMODE_8, SHAPE_SATURATED, 1'b0));

    // Children of ranks 8 to 15 must survive at K=16
    drive_vector(KMODE_16, dr3_vector());
    drive_idle(3);

    // K changes back to back
    drive_vector(KMODE_8, random_vector(KMODE_8, SHAPE_NARROW, 1'b0));
    drive_vector(KMODE_16, random_vector(KMODE_16, SHAPE_NARROW, 1'b0));
    drive_vector(KMODE_8, random_vector(KMODE_8, SHAPE_NARROW, 1'b0));
    drive_vector(KMODE_4, random_vector(KMODE_4, SHAPE_NARROW, 1'b0));
    drive_vector(KMODE_16, dr3_vector());
    drive_vector(KMODE_16, random_vector(KMODE_16, SHAPE_WIDE, 1'b0));
    drive_vector(KMODE_4, random_vector(KMODE_4, SHAPE_WIDE, 1'b0));

    // Root and pass-through shapes
    for (int unsigned i = 0; i < 3; i++) begin
      drive_vector(kmode_e'(i), single_vector(kmode_e'(i)));
    end

    // Random traffic with gaps
    for (int unsigned n = 0; n < RANDOM_VECTORS; n++) begin
      kmode_e kmode;
      kmode = random_kmode();
      drive_vector(kmode, random_vector(
                   kmode, shape_e'($urandom_range(3, 0)), 1'($urandom_range(1, 0))));
      if ($urandom_range(3, 0) == 0) begin
        drive_idle($urandom_range(3, 1));
      end
    end

    // Reset in mid-traffic, between the halves of a K=16 vector, or after a
    // K=4 vector in a build without K=16
    drive_vector(KMODE_8, random_vector(KMODE_8, SHAPE_NARROW, 1'b0));
    drive_vector(KMODE_16, random_vector(KMODE_16, SHAPE_NARROW, 1'b0));
    begin
      vector_t vec;
      kmode_e  kmode;
      kmode = kmode_e'(KMODE_TOP);
      vec   = random_vector(kmode, SHAPE_NARROW, 1'b0);
      step();
      in_valid = 1'b1;
      in_half  = 1'b0;
      in_kmode = kmode;
      in_cand  = vec[0];
    end
    step();
    rst_n    = 1'b0;
    in_valid = 1'b0;
    expected.delete();
    step();

    // A vector in the first clock after reset
    if (KMAX >= 16) begin
      drive_vector(KMODE_16, dr3_vector(), 1'b1);
      drive_vector(KMODE_8, random_vector(KMODE_8, SHAPE_WIDE, 1'b0));
    end else begin
      drive_vector(KMODE_4, random_vector(KMODE_4, SHAPE_WIDE, 1'b0), 1'b1);
      drive_vector(KMODE_4, random_vector(KMODE_4, SHAPE_NARROW, 1'b0));
    end

    // Drain
    drive_idle(LAT + 4);
    if (expected.size() != 0) begin
      failed++;
      $error("%0d beats never left the sorter", expected.size());
    end

    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
