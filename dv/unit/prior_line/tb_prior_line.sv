// Testbench of ank_prior_line: every output against the rotator's priors its offset before
/* verilator lint_off BLKSEQ */
// The scoreboard updates its own model in order within each clock
/* verilator lint_off PROCASSINIT */
// Bench state starts from its declared value
module tb_prior_line #(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
);
  import ank_pkg::*;

  localparam int unsigned STAGE_LAT = layer_lat(KMAX);
  localparam int unsigned LLR_OFFSET = 2 * N_ANT * STAGE_LAT;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic                        clk;
  logic                        rst_n;
  prior_row_t [   ANT_MAX-1:0] rows;
  llr_vec_t                    streams;
  prior_dim_t [LAYERS_MAX-1:0] stage;
  llr_vec_t                    llr;

  ank_prior_line #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_rows   (rows),
      .i_streams(streams),
      .o_stage  (stage),
      .o_llr    (llr)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int     passed = 0;
  int     failed = 0;
  longint cycle = 0;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "tb_prior_line: watchdog expired at cycle %0d", cycle);
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_prior_line: %s", what);
    end
  endfunction

  // The bits of one dimension that the build carries
  function automatic prior_dim_t kept(prior_dim_t dim);
    prior_dim_t cut;
    cut = '0;
    for (int b = 0; b <= int'(QAM_MAX); b++) cut[b] = dim[b];
    return cut;
  endfunction

  function automatic llr_vec_t kept_streams(llr_vec_t vec);
    llr_vec_t cut;
    cut = '0;
    for (int j = 0; j < N_ANT; j++) begin
      cut.llr_i[j] = kept(vec.llr_i[j]);
      cut.llr_q[j] = kept(vec.llr_q[j]);
    end
    return cut;
  endfunction

  // Inputs by clock, and the clocks since the last clock in reset
  prior_row_t [ANT_MAX-1:0] rows_seen       [longint];
  llr_vec_t                 streams_seen    [longint];
  longint                   clean = 0;
  int                       checked_stage   [LAYERS_MAX];
  int                       checked_llr = 0;

  always @(posedge clk) begin
    rows_seen[cycle]    = rows;
    streams_seen[cycle] = streams;

    for (int s = 0; s < LAYERS_MAX; s++) begin
      longint offset;
      offset = longint'(s * STAGE_LAT);
      if (s >= 2 * N_ANT) begin
        check(stage[s] == '0, $sformatf("stage %0d beyond the build is %h", s + 1, stage[s]));
      end else if (clean >= offset) begin
        prior_row_t row;
        prior_dim_t want;
        row  = rows_seen[cycle-offset][s/2];
        want = kept((s % 2 == 0) ? row.i : row.q);
        check(stage[s] == want, $sformatf(
              "cycle %0d stage %0d: %h, expected %h", cycle, s + 1, stage[s], want));
        checked_stage[s]++;
      end
    end

    if (clean >= longint'(LLR_OFFSET)) begin
      llr_vec_t want;
      want = kept_streams(streams_seen[cycle-longint'(LLR_OFFSET)]);
      check(llr == want, $sformatf("cycle %0d LLR unit priors: %h, expected %h", cycle, llr, want));
      checked_llr++;
    end else begin
      check(llr.llr_i[ANT_MAX-1] == '0 || N_ANT == ANT_MAX, "streams beyond the build");
    end

    rows_seen.delete(cycle - longint'(LLR_OFFSET));
    streams_seen.delete(cycle - longint'(LLR_OFFSET));
    clean = rst_n ? clean + 1 : 0;
    cycle++;
  end

  // Stimulus: new priors, the same priors on two clocks as for a K=16 vector,
  // and zero priors as for a packet without APRIORI
  function automatic logic [$bits(llr_vec_t)-1:0] noise_vec();
    logic [$bits(llr_vec_t)-1:0] value;
    for (int i = 0; i < $bits(llr_vec_t); i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  task automatic drive(int clocks, int repeat_percent, int zero_percent);
    repeat (clocks) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < zero_percent) begin
        rows    <= '0;
        streams <= '0;
      end else if (pick >= zero_percent + repeat_percent) begin
        rows    <= $bits(rows)'(noise_vec());
        streams <= llr_vec_t'(noise_vec());
      end
      @(posedge clk);
    end
  endtask

  task automatic pulse_reset(int clocks);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    rst_n   = 1'b0;
    rows    = '0;
    streams = '0;
    for (int s = 0; s < LAYERS_MAX; s++) checked_stage[s] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Random priors over many turns of every line
    drive(8 * LLR_OFFSET + 100, 30, 10);

    // Resets of one to several clocks, some within an offset of the last
    for (int i = 0; i < 12; i++) begin
      pulse_reset($urandom_range(4, 1));
      drive($urandom_range(3 * LLR_OFFSET, 1), 40, 20);
    end

    // Reset in the middle of a long run, then a run past every offset
    drive(LLR_OFFSET / 2, 50, 0);
    pulse_reset(1);
    drive(4 * LLR_OFFSET, 30, 10);

    for (int s = 1; s < 2 * N_ANT; s++) begin
      check(checked_stage[s] > int'(LLR_OFFSET), $sformatf(
            "stage %0d compared on %0d clocks only", s + 1, checked_stage[s]));
    end
    check(checked_llr > int'(LLR_OFFSET), $sformatf(
          "LLR unit line compared on %0d clocks only", checked_llr));
    $display("tb_prior_line: %0d antennas, stage offset %0d, LLR offset %0d, %0d clocks", N_ANT,
             STAGE_LAT, LLR_OFFSET, cycle);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
