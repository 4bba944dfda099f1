// Proof harness of the rotator's output credits with free vectors and bank states
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs outside the properties are left open
module fv_rotate_credit
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_y_valid,
    input y_vec_t                                      i_y,
    input logic                                        i_p_valid,
    input prior_beat_t                                 i_p,
    input bank_state_e  [            1:0]              i_bank_state,
    input ctx_der_t     [            1:0]              i_bank_ctx,
    input cplx16_t      [    ANT_MAX-1:0][ANT_MAX-1:0] i_qh_rdata,
    input meta_t                                       i_meta_rdata,
    input logic         [    KCODE_W-1:0]              i_code_rdata,
    input logic                                        i_credit_return,
    input pilot_entry_t [            1:0]              i_pilot_table,
    input logic         [PILOT_CNT_W-1:0]              i_pilot_updates
);

  logic                     y_ready;
  logic                     p_ready;
  logic                     take;
  logic                     take_bank;
  store_rd_t                qh_rd;
  logic                     out_valid;
  logic                     out_half;
  vec_sb_t                  out_sb;
  prior_row_t [ANT_MAX-1:0] out_rows;
  llr_vec_t                 out_streams;
  logic                     ev_zsat;
  logic                     drained;

  localparam int unsigned CREDITS = out_fifo_depth(N_ANT);
  localparam int unsigned CREDITS_W = credit_w(N_ANT);

  vec_ahead_t rotate_ahead;

  store_rd_t  code_rd;

  ank_rotate #(
      .N_ANT(N_ANT)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_y_valid      (i_y_valid),
      .o_y_ready      (y_ready),
      .i_y            (i_y),
      .i_p_valid      (i_p_valid),
      .o_p_ready      (p_ready),
      .i_p            (i_p),
      .i_bank_state   (i_bank_state),
      .i_bank_ctx     (i_bank_ctx),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_qh_rd        (qh_rd),
      .i_qh_rdata     (i_qh_rdata),
      .i_meta_rdata   (i_meta_rdata),
      .o_code_rd      (code_rd),
      .i_code_rdata   (i_code_rdata),
      .i_credit_return(i_credit_return),
      .i_pilot_table  (i_pilot_table),
      .i_pilot_updates(i_pilot_updates),
      .o_ahead        (rotate_ahead),
      .o_valid        (out_valid),
      .o_half         (out_half),
      .o_sb           (out_sb),
      .o_prior_rows   (out_rows),
      .o_prior_streams(out_streams),
      .o_ev_zsat      (ev_zsat),
      .o_drained      (drained)
  );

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

  // Vectors admitted whose FIFO entry has not been handed back yet
  logic admit;
  logic [CREDITS_W-1:0] held_r;

  assign admit = i_y_valid && y_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + CREDITS_W'(admit) - CREDITS_W'(i_credit_return);
    end
  end

  // The output hands a credit back only for a vector it holds, never in reset
  always_comb begin
    if (i_credit_return) begin
      assume (i_rst_n);
      assume (held_r != '0);
    end
  end

  // Credits never exceed the FIFO depth, and nothing is admitted without one
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (u_dut.credits_r <= CREDITS_W'(CREDITS));
      assert (32'(u_dut.credits_r) + 32'(held_r) == CREDITS);
      assert (drained == (held_r == '0));
      if (admit) begin
        assert (held_r < CREDITS_W'(CREDITS));
      end
    end
    if (!i_rst_n) begin
      assert (!y_ready);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
