// Unit testbench of ank_sortnet at every size the layer stages use, against a
// reference sort, with the proof's property bound to every network
module tb_sortnet;
  import ank_pkg::*;

  localparam int SIZES = 5;
  localparam int COUNTS[SIZES] = '{1, 2, 3, 4, 6};
  localparam int LAT = SORTNET_LAT;
  localparam int RANDOM_CLOCKS = 20000;
  localparam longint PED_LIMIT = (64'd1 << PED_W) - 1;

  typedef cand_t [B_MAX-1:0] branches_t;

  typedef struct {
    longint    due;
    branches_t given;
    branches_t sorted;
  } expect_t;

  typedef enum int {
    SHAPE_DISTANCE,
    SHAPE_NARROW,
    SHAPE_WIDE,
    SHAPE_SATURATED,
    SHAPE_INVALID
  } shape_e;

  logic      clk = 1'b0;
  logic      in_valid = 1'b0;
  branches_t in_cand             [SIZES];
  branches_t out_cand            [SIZES];
  longint    cycle = 0;
  int        passed = 0;
  int        failed = 0;
  int        identity_checks = 0;
  expect_t   expect_q            [SIZES] [$];

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar k = 0; k < SIZES; k++) begin : g_net
    localparam int C = COUNTS[k];

    ank_sortnet #(
        .COUNT(C),
        .LAT  (LAT)
    ) u_dut (
        .i_clk (clk),
        .i_cand(in_cand[k][C-1:0]),
        .o_cand(out_cand[k][C-1:0])
    );

    if (C < B_MAX) begin : g_unused
      assign out_cand[k][B_MAX-1:C] = '0;
    end

    sortnet_check #(
        .COUNT(C),
        .LAT  (LAT)
    ) u_check (
        .i_clk  (clk),
        .i_valid(in_valid),
        .i_in   (in_cand[k][C-1:0]),
        .i_out  (out_cand[k][C-1:0])
    );
  end

  // Reference order: valid first, then PED, then rank; invalid by rank alone
  function automatic bit goes_before(cand_t a, cand_t b);
    if (a.valid != b.valid) return a.valid;
    if (a.valid && (a.ped != b.ped)) return a.ped < b.ped;
    return a.branch < b.branch;
  endfunction

  function automatic branches_t reference_sort(branches_t given, int count);
    branches_t sorted;
    sorted = given;
    for (int n = 1; n < count; n++) begin
      cand_t pick;
      int pos;
      pick = sorted[n];
      pos  = n;
      while (pos > 0 && goes_before(
          pick, sorted[pos-1]
      )) begin
        sorted[pos] = sorted[pos-1];
        pos--;
      end
      sorted[pos] = pick;
    end
    return sorted;
  endfunction

  // Expected outputs of every valid input clock
  always @(posedge clk) begin
    if (in_valid) begin
      for (int k = 0; k < SIZES; k++) begin
        expect_t want;
        want.due    = cycle + LAT;
        want.given  = in_cand[k];
        want.sorted = reference_sort(in_cand[k], COUNTS[k]);
        expect_q[k].push_back(want);
      end
    end
  end

  // A list that is already in order must leave as it came
  function automatic bit in_order(branches_t given, int count);
    for (int n = 1; n < count; n++) begin
      if (goes_before(given[n], given[n-1])) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    for (int k = 0; k < SIZES; k++) begin
      if (expect_q[k].size() > 0 && expect_q[k][0].due == cycle) begin
        expect_t want;
        bit same;
        want = expect_q[k].pop_front();
        same = 1'b1;
        for (int n = 0; n < COUNTS[k]; n++) begin
          if (out_cand[k][n] !== want.sorted[n]) same = 1'b0;
        end
        if (same) passed++;
        else begin
          failed++;
          $error("network of %0d, cycle %0d: output differs from the reference sort", COUNTS[k],
                 cycle);
          for (int n = 0; n < COUNTS[k]; n++) begin
            $display("  %0d: seen v=%0b ped=%0d br=%0d, expected v=%0b ped=%0d br=%0d", n,
                     out_cand[k][n].valid, out_cand[k][n].ped, out_cand[k][n].branch,
                     want.sorted[n].valid, want.sorted[n].ped, want.sorted[n].branch);
          end
        end
        if (in_order(want.given, COUNTS[k])) begin
          identity_checks++;
          for (int n = 0; n < COUNTS[k]; n++) begin
            if (out_cand[k][n] !== want.given[n]) begin
              failed++;
              $error("network of %0d, cycle %0d: an ordered list was reordered", COUNTS[k], cycle);
              break;
            end
          end
        end
      end
    end
  end

  // Stimulus. The ranks of a path are distinct, as the metric unit gives them.
  function automatic cand_t make_cand(bit valid, longint ped, int parent, int rank);
    cand_t cand;
    cand.valid  = valid;
    cand.ped    = PED_W'(ped);
    cand.parent = 4'(parent);
    cand.branch = 3'(rank);
    return cand;
  endfunction

  function automatic longint pick_ped(shape_e shape);
    case (shape)
      SHAPE_NARROW: return longint'($urandom_range(0, 3));
      SHAPE_SATURATED: return ($urandom_range(0, 1) == 1) ? PED_LIMIT : PED_LIMIT - 1;
      default: return longint'($urandom_range(0, 32'hfffff));
    endcase
  endfunction

  function automatic branches_t random_branches(shape_e shape, int count);
    branches_t branches;
    int ranks[B_MAX];
    int parent;
    int valid_count;
    longint ped;
    branches = '0;
    for (int n = 0; n < B_MAX; n++) ranks[n] = n;
    if (shape != SHAPE_DISTANCE) begin
      for (int n = count - 1; n > 0; n--) begin
        int other;
        int keep;
        other = $urandom_range(0, n);
        keep = ranks[n];
        ranks[n] = ranks[other];
        ranks[other] = keep;
      end
    end
    parent = $urandom_range(0, 15);
    valid_count = $urandom_range(0, count);
    ped = pick_ped(SHAPE_WIDE);
    for (int n = 0; n < count; n++) begin
      bit valid;
      case (shape)
        SHAPE_DISTANCE: begin
          valid = n < valid_count;
          ped   = ped + longint'($urandom_range(0, 2)) * longint'($urandom_range(0, 5000));
          if (ped > PED_LIMIT) ped = PED_LIMIT;
        end
        SHAPE_INVALID: valid = 1'b0;
        default: valid = $urandom_range(0, 4) != 0;
      endcase
      branches[n] =
          make_cand(valid, (shape == SHAPE_DISTANCE) ? ped : pick_ped(shape), parent, ranks[n]);
    end
    return branches;
  endfunction

  task automatic drive(bit valid, shape_e shape);
    @(negedge clk);
    in_valid = valid;
    for (int k = 0; k < SIZES; k++) begin
      in_cand[k] = random_branches(shape, COUNTS[k]);
    end
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int k = 0; k < SIZES; k++) in_cand[k] = '0;

    // Branches in distance order with no penalty, then every shape
    for (int n = 0; n < 200; n++) drive(1'b1, SHAPE_DISTANCE);
    for (int s = SHAPE_DISTANCE; s <= SHAPE_INVALID; s++) begin
      for (int n = 0; n < 50; n++) drive(1'b1, shape_e'(s));
    end

    // Random shapes with idle clocks, whose values the network sorts all the same
    for (int n = 0; n < RANDOM_CLOCKS; n++) begin
      drive($urandom_range(0, 7) != 0, shape_e'($urandom_range(SHAPE_DISTANCE, SHAPE_INVALID)));
    end
    drive(1'b0, SHAPE_INVALID);
    repeat (LAT + 2) @(negedge clk);

    for (int k = 0; k < SIZES; k++) begin
      if (expect_q[k].size() != 0) begin
        failed++;
        $error("network of %0d: %0d outputs never checked", COUNTS[k], expect_q[k].size());
      end
    end
    $display("%0d lists in order checked to leave unchanged", identity_checks);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
