// Pilot tap accumulators of every pair, stream and slot, with the sums over
// the pairs that feed the angle CORDIC
//
// Each pair's tap record is registered and then added into its own
// accumulators, so every pair has one adder that reads, adds and writes back the
// selected accumulator in one clock. A sum request selects one stream of one
// slot in every pair and gives the sum over the pairs two clocks later. A clear
// zeroes a whole slot.
module ank_pilot_acc
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tap records, pair p at index p - 1
    /* verilator lint_off UNUSEDSIGNAL */
    input pilot_tap_t [N_ANT-1:0] i_tap,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sum of one stream over the pairs
    input  logic                               i_sum,
    input  logic                               i_sum_slot,
    input  logic        [perm_bits(N_ANT)-1:0] i_sum_stream,
    output logic                               o_sum_valid,
    output logic signed [     PILOT_ACC_W-1:0] o_c_re,
    output logic signed [     PILOT_ACC_W-1:0] o_c_im,

    // Clear of one slot
    input logic i_clear,
    input logic i_clear_slot
);

  localparam int unsigned SUM_W = PILOT_ACC_W + $clog2(N_ANT) + 1;

  typedef logic signed [PILOT_ACC_W-1:0] acc_t;

  acc_t                                       acc_re[N_ANT] [N_ANT][2];
  acc_t                                       acc_im[N_ANT] [N_ANT][2];

  // Input register. The stream and slot become a one-hot accumulator select
  // here, so that the adder's clock holds no decoder.
  logic        [      N_ANT-1:0][2*N_ANT-1:0] hit_r;
  logic signed [PILOT_TAP_W-1:0]              t_re_r[N_ANT];
  logic signed [PILOT_TAP_W-1:0]              t_im_r[N_ANT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      for (int unsigned p = 0; p < N_ANT; p++) begin
        for (int unsigned k = 0; k < N_ANT; k++) begin
          for (int unsigned s = 0; s < 2; s++) begin
            hit_r[p][2*k+s] <= i_tap[p].valid && (32'(i_tap[p].stream) == k)
                && (i_tap[p].slot == 1'(s));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < N_ANT; p++) begin
      t_re_r[p] <= i_tap[p].t_re;
      t_im_r[p] <= i_tap[p].t_im;
    end
  end

  // Tap adders, one a pair
  logic signed [PILOT_ACC_W:0] next_re[N_ANT];
  logic signed [PILOT_ACC_W:0] next_im[N_ANT];

  always_comb begin
    for (int unsigned p = 0; p < N_ANT; p++) begin
      acc_t hit_re;
      acc_t hit_im;
      hit_re = '0;
      hit_im = '0;
      for (int unsigned k = 0; k < N_ANT; k++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          hit_re = hit_re | (acc_re[p][k][s] & {PILOT_ACC_W{hit_r[p][2*k+s]}});
          hit_im = hit_im | (acc_im[p][k][s] & {PILOT_ACC_W{hit_r[p][2*k+s]}});
        end
      end
      next_re[p] = (PILOT_ACC_W + 1)'(hit_re) + (PILOT_ACC_W + 1)'(t_re_r[p]);
      next_im[p] = (PILOT_ACC_W + 1)'(hit_im) + (PILOT_ACC_W + 1)'(t_im_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < N_ANT; p++) begin
      for (int unsigned k = 0; k < N_ANT; k++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (!i_rst_n || (i_clear && (i_clear_slot == 1'(s)))) begin
            acc_re[p][k][s] <= '0;
            acc_im[p][k][s] <= '0;
          end else if (hit_r[p][2*k+s]) begin
            acc_re[p][k][s] <= PILOT_ACC_W'(next_re[p]);
            acc_im[p][k][s] <= PILOT_ACC_W'(next_im[p]);
          end
        end
      end
    end
  end

  // Sums over the pairs: select, then add
  acc_t select_re_r[N_ANT];
  acc_t select_im_r[N_ANT];
  logic select_valid_r;
  logic sum_valid_r;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  acc_t c_re_r;
  acc_t c_im_r;

  always_ff @(posedge i_clk) begin
    if (i_sum) begin
      for (int unsigned p = 0; p < N_ANT; p++) begin
        select_re_r[p] <= acc_re[p][i_sum_stream][i_sum_slot];
        select_im_r[p] <= acc_im[p][i_sum_stream][i_sum_slot];
      end
    end
  end

  always_comb begin
    sum_re = '0;
    sum_im = '0;
    for (int unsigned p = 0; p < N_ANT; p++) begin
      sum_re = sum_re + SUM_W'(select_re_r[p]);
      sum_im = sum_im + SUM_W'(select_im_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_valid_r) begin
      c_re_r <= PILOT_ACC_W'(sum_re);
      c_im_r <= PILOT_ACC_W'(sum_im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
      sum_valid_r    <= 1'b0;
    end else begin
      select_valid_r <= i_sum;
      sum_valid_r    <= select_valid_r;
    end
  end

  assign o_sum_valid = sum_valid_r;
  assign o_c_re      = c_re_r;
  assign o_c_im      = c_im_r;

`ifndef SYNTHESIS
  // Records name a stream of the build, hit one accumulator at most and never
  // land in a slot being cleared
  for (genvar p = 0; p < N_ANT; p++) begin : g_check
    a_stream_in_build :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tap[p].valid |-> (32'(i_tap[p].stream) < N_ANT));

    a_one_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_r[p]));

    a_no_tap_into_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear |-> ((hit_r[p] & {N_ANT{i_clear_slot, !i_clear_slot}}) == '0));

    a_acc_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (hit_r[p] != '0) |-> (next_re[p][PILOT_ACC_W] == next_re[p][PILOT_ACC_W-1])
        && (next_im[p][PILOT_ACC_W] == next_im[p][PILOT_ACC_W-1]));
  end

  // A stream's sum over the pairs keeps to the accumulator width
  a_sum_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select_valid_r |-> (sum_re == SUM_W'(PILOT_ACC_W'(sum_re)))
                      && (sum_im == SUM_W'(PILOT_ACC_W'(sum_im))));
`endif

endmodule
