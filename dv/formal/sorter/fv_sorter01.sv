// Whole-sorter proof harness on two-valued keys
//
// ank_sorter is a comparator network: every decision is a compare-exchange on
// the whole key {!valid, ped, parent, branch}, and the wiring depends on the K
// mode alone. By the 0-1 principle such a network selects the K smallest keys
// in order for every input exactly when it does so for every input whose keys
// take two values. We drive keys low (PED 0), high (PED 1) or invalid, which
// covers both thresholds, and check that the outputs are in order and hold as
// many low and valid keys as the inputs allow.
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
module fv_sorter01
  import ank_pkg::*;
#(
    parameter int unsigned KMAX  = 16,
    parameter int unsigned KMODE = 1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_valid,
    input logic [LANES-1:0][B_MAX-1:0] i_present,
    input logic [LANES-1:0][B_MAX-1:0] i_high
);

  localparam int unsigned K = 4 << KMODE;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned LAT = sorter_lat(KMAX);

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Lane slots the sorter reads
  function automatic int unsigned slots(int unsigned lane);
    return (KMAX <= 4) ? BRANCHES_K4[lane] : BRANCHES_SLOT[lane];
  endfunction

  // Vectors every clock; at K=16 halves alternate from the first vector
  logic half_r;
  logic in_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
    end else if (i_valid && (KMODE == 2)) begin
      half_r <= !half_r;
    end
  end

  assign in_half = (KMODE == 2) ? half_r : 1'b0;

  always_comb begin
    if (started_r && (KMODE == 2) && half_r) begin
      assume (i_valid);
    end
  end

  // Lanes arrive sorted: present entries first, low keys before high ones
  cand_t [LANES-1:0][B_MAX-1:0] cand;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < B_MAX; b++) begin
        cand[l][b] = '{
            valid: i_present[l][b],
            ped: PED_W'(i_high[l][b]),
            parent: '0,
            branch: '0
        };
        if (b >= slots(l)) begin
          assume (!i_present[l][b]);
        end
        if (b > 0) begin
          assume (!i_present[l][b] || i_present[l][b-1]);
          assume (!i_present[l][b] || i_high[l][b] || !i_high[l][b-1]);
        end
      end
    end
  end

  // Input counts of low and of present keys
  logic [COUNT_W-1:0] low_in;
  logic [COUNT_W-1:0] present_in;

  always_comb begin
    low_in     = '0;
    present_in = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < B_MAX; b++) begin
        low_in     = low_in + COUNT_W'(i_present[l][b] && !i_high[l][b]);
        present_in = present_in + COUNT_W'(i_present[l][b]);
      end
    end
  end

  logic              out_valid;
  logic              out_half;
  cand_t [LANES-1:0] out_cand;

  ank_sorter #(
      .KMAX(KMAX)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_half (in_half),
      .i_kmode(kmode_e'(KMODE)),
      .i_cand (cand),
      .o_valid(out_valid),
      .o_half (out_half),
      .o_cand (out_cand)
  );

  // Counts of a whole vector, delayed to the sorter output
  logic [COUNT_W-1:0] low_prev_r;
  logic [COUNT_W-1:0] present_prev_r;
  logic [COUNT_W-1:0] low_vec;
  logic [COUNT_W-1:0] present_vec;
  logic               vec_done;

  always_ff @(posedge i_clk) begin
    low_prev_r     <= low_in;
    present_prev_r <= present_in;
  end

  assign vec_done    = i_valid && ((KMODE != 2) || in_half);
  assign low_vec     = (KMODE == 2) ? low_in + low_prev_r : low_in;
  assign present_vec = (KMODE == 2) ? present_in + present_prev_r : present_in;

  localparam int unsigned WAIT = LAT;

  logic [WAIT-1:0]              done_pipe_r = '0;
  logic [WAIT-1:0][COUNT_W-1:0] low_pipe_r;
  logic [WAIT-1:0][COUNT_W-1:0] present_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pipe_r <= '0;
    end else begin
      done_pipe_r <= {done_pipe_r[WAIT-2:0], vec_done};
    end
    low_pipe_r     <= {low_pipe_r[WAIT-2:0], low_vec};
    present_pipe_r <= {present_pipe_r[WAIT-2:0], present_vec};
  end

  // Output ranks of one vector, over two clocks at K=16
  cand_t [    K-1:0] ranks;
  logic              ranks_ready;
  cand_t [LANES-1:0] first_half_r;

  always_ff @(posedge i_clk) begin
    first_half_r <= out_cand;
  end

  always_comb begin
    ranks = '0;
    for (int r = 0; r < K; r++) begin
      if (KMODE == 2) begin
        ranks[r] = (r < LANES) ? first_half_r[r%LANES] : out_cand[r%LANES];
      end else begin
        ranks[r] = out_cand[r];
      end
    end
  end

  assign ranks_ready = (KMODE == 2) ? (out_valid && out_half) : out_valid;

  logic [COUNT_W-1:0] low_out;
  logic [COUNT_W-1:0] present_out;
  logic               in_order;

  always_comb begin
    low_out     = '0;
    present_out = '0;
    in_order    = 1'b1;
    for (int r = 0; r < K; r++) begin
      low_out     = low_out + COUNT_W'(ranks[r].valid && (ranks[r].ped == '0));
      present_out = present_out + COUNT_W'(ranks[r].valid);
      if (r > 0) begin
        if (ranks[r].valid && !ranks[r-1].valid) in_order = 1'b0;
        if (ranks[r].valid && ranks[r-1].valid && (ranks[r].ped < ranks[r-1].ped)) in_order = 1'b0;
      end
    end
  end

  function automatic logic [COUNT_W-1:0] at_most_k(logic [COUNT_W-1:0] count);
    return (count > COUNT_W'(K)) ? COUNT_W'(K) : count;
  endfunction

  // The checks are reached
  always @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      cover (ranks_ready && done_pipe_r[WAIT-1] && (low_out != '0) && (present_out != low_out));
    end
  end

  // Checks
  always @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (ranks_ready == done_pipe_r[WAIT-1]);
      if (ranks_ready && done_pipe_r[WAIT-1]) begin
        assert (in_order);
        assert (low_out == at_most_k(low_pipe_r[WAIT-1]));
        assert (present_out == at_most_k(present_pipe_r[WAIT-1]));
      end
      if (out_valid && (KMODE != 2)) begin
        for (int r = K; r < LANES; r++) begin
          assert (!out_cand[r].valid);
        end
      end
    end
  end

endmodule
