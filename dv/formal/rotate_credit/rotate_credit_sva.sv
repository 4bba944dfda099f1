// Rotator credit properties for simulation, bound into the rotator
module rotate_credit_sva
  import ank_pkg::*;
#(
    parameter  int unsigned N_ANT     = 4,
    localparam int unsigned CREDITS   = out_fifo_depth(N_ANT),
    localparam int unsigned CREDITS_W = credit_w(N_ANT)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_admit,
    input logic                 i_y_ready,
    input logic                 i_credit_return,
    input logic [CREDITS_W-1:0] i_credits,
    input logic                 i_drained
);

  // Vectors admitted whose FIFO entry has not been handed back yet
  logic [CREDITS_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + CREDITS_W'(i_admit) - CREDITS_W'(i_credit_return);
    end
  end

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_credits <= CREDITS_W'(CREDITS))
  else $error("rotate_credit: %0d credits, more than the FIFO depth", i_credits);

  a_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_credits) + 32'(held_r) == CREDITS)
  else $error("rotate_credit: %0d credits with %0d vectors held", i_credits, held_r);

  a_admit_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit |-> held_r < CREDITS_W'(CREDITS))
  else $error("rotate_credit: vector admitted with every FIFO entry taken");

  a_return_for_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_return |-> held_r != '0)
  else $error("rotate_credit: credit handed back with no vector held");

  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drained == (held_r == '0))
  else $error("rotate_credit: drained flag %0d with %0d vectors held", i_drained, held_r);

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_y_ready)
  else $error("rotate_credit: ready while in reset");

endmodule
