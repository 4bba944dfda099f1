// Whole-sorter proof harness on two-valued keys with the K mode free per vector
//
// The same comparator-network argument as fv_sorter01, but every vector picks
// its own K mode, so K=4, K=8 and K=16 vectors follow each other in any order.
// This covers the control that the node proofs leave out: the valid, half and
// K mode pipelines beside the tree, the cut to K, and the halves node holding a
// K=16 first half and merging it with its own second half only.
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
module fv_sorter_mix
  import ank_pkg::*;
#(
    parameter int unsigned KMAX = 16
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_valid,
    input kmode_e                      i_kmode,
    input logic [LANES-1:0][B_MAX-1:0] i_present,
    input logic [LANES-1:0][B_MAX-1:0] i_high
);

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

  function automatic int unsigned slots(int unsigned lane);
    return (KMAX <= 4) ? BRANCHES_K4[lane] : BRANCHES_SLOT[lane];
  endfunction

  // A K=16 vector is half 0 then half 1 on the next clock, with the same mode
  logic   second_r;
  logic   in_half;
  kmode_e in_kmode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
    end else begin
      second_r <= i_valid && !in_half && (in_kmode == KMODE_16);
    end
  end

  assign in_half  = second_r;
  assign in_kmode = second_r ? KMODE_16 : i_kmode;

  always_comb begin
    if (started_r && second_r) begin
      assume (i_valid);
    end
    if (!second_r) begin
      assume ((i_kmode inside {KMODE_4, KMODE_8, KMODE_16}) && (k_value(i_kmode) <= KMAX));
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
      .i_kmode(in_kmode),
      .i_cand (cand),
      .o_valid(out_valid),
      .o_half (out_half),
      .o_cand (out_cand)
  );

  // Whole-vector counts, K and the input tags, delayed to the sorter output
  logic [COUNT_W-1:0] low_prev_r;
  logic [COUNT_W-1:0] present_prev_r;
  logic [COUNT_W-1:0] low_vec;
  logic [COUNT_W-1:0] present_vec;
  logic               vec_done;

  always_ff @(posedge i_clk) begin
    low_prev_r     <= low_in;
    present_prev_r <= present_in;
  end

  assign vec_done    = i_valid && ((in_kmode != KMODE_16) || in_half);
  assign low_vec     = in_half ? low_in + low_prev_r : low_in;
  assign present_vec = in_half ? present_in + present_prev_r : present_in;

  logic   [LAT-1:0]              done_pipe_r = '0;
  logic   [LAT-1:0]              valid_pipe_r = '0;
  logic   [LAT-1:0]              half_pipe_r = '0;
  logic   [LAT-1:0][COUNT_W-1:0] low_pipe_r;
  logic   [LAT-1:0][COUNT_W-1:0] present_pipe_r;
  kmode_e                        kmode_pipe_r   [LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pipe_r  <= '0;
      valid_pipe_r <= '0;
      half_pipe_r  <= '0;
    end else begin
      done_pipe_r  <= {done_pipe_r[LAT-2:0], vec_done};
      valid_pipe_r <= {valid_pipe_r[LAT-2:0], i_valid};
      half_pipe_r  <= {half_pipe_r[LAT-2:0], i_valid && in_half};
    end
    low_pipe_r      <= {low_pipe_r[LAT-2:0], low_vec};
    present_pipe_r  <= {present_pipe_r[LAT-2:0], present_vec};
    kmode_pipe_r[0] <= in_kmode;
    for (int d = 1; d < LAT; d++) begin
      kmode_pipe_r[d] <= kmode_pipe_r[d-1];
    end
  end

  // Output ranks of one vector, over two clocks at K=16
  kmode_e            out_kmode;
  int unsigned       out_k;
  cand_t [ K_MAX-1:0] ranks;
  cand_t [LANES-1:0] first_half_r;

  assign out_kmode = kmode_pipe_r[LAT-1];
  assign out_k     = k_value(out_kmode);

  always_ff @(posedge i_clk) begin
    first_half_r <= out_cand;
  end

  always_comb begin
    for (int r = 0; r < K_MAX; r++) begin
      if (out_kmode == KMODE_16) begin
        ranks[r] = (r < LANES) ? first_half_r[r%LANES] : out_cand[r%LANES];
      end else begin
        ranks[r] = (r < LANES) ? out_cand[r] : CAND_NONE;
      end
    end
  end

  logic [COUNT_W-1:0] low_out;
  logic [COUNT_W-1:0] present_out;
  logic               in_order;

  always_comb begin
    low_out     = '0;
    present_out = '0;
    in_order    = 1'b1;
    for (int r = 0; r < K_MAX; r++) begin
      if (r < out_k) begin
        low_out     = low_out + COUNT_W'(ranks[r].valid && (ranks[r].ped == '0));
        present_out = present_out + COUNT_W'(ranks[r].valid);
        if (r > 0) begin
          if (ranks[r].valid && !ranks[r-1].valid) in_order = 1'b0;
          if (ranks[r].valid && ranks[r-1].valid && (ranks[r].ped < ranks[r-1].ped)) in_order = 1'b0;
        end
      end
    end
  end

  function automatic logic [COUNT_W-1:0] at_most(logic [COUNT_W-1:0] count, int unsigned k);
    return (count > COUNT_W'(k)) ? COUNT_W'(k) : count;
  endfunction

  // A K=8 vector follows a K=16 one out of the sorter, and the reverse
  logic k16_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (done_pipe_r[LAT-1] && (out_kmode == KMODE_16)) begin
      k16_seen_r <= 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (started_r && i_rst_n && (KMAX > LANES)) begin
      cover (k16_seen_r && done_pipe_r[LAT-1] && (out_kmode == KMODE_8) && (low_out != '0) &&
             (present_out != low_out));
    end
  end

  // Checks
  always @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (out_valid == valid_pipe_r[LAT-1]);
      assert (out_half == half_pipe_r[LAT-1]);
      if (done_pipe_r[LAT-1]) begin
        assert (in_order);
        assert (low_out == at_most(low_pipe_r[LAT-1], out_k));
        assert (present_out == at_most(present_pipe_r[LAT-1], out_k));
        for (int r = 0; r < LANES; r++) begin
          if (r >= out_k) begin
            assert (!out_cand[r].valid);
          end
        end
      end
    end
  end

endmodule
