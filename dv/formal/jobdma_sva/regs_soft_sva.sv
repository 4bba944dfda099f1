// Soft reset bound of the register file for simulation, bound into ank_regs
module regs_soft_sva
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_req,
    input logic i_drained,
    input logic i_restart
);

  // A second SOFT_RESET write during the reset clocks starts them again
  logic restarted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_soft_req) begin
      restarted_r <= 1'b0;
    end else if (i_restart) begin
      restarted_r <= 1'b1;
    end
  end

  // Once the DMA reports drained, the soft reset ends within SOFT_RESET_CYCLES + 1
  // clocks; the DMA reports drained in the clock after the memory's last answer
  a_soft_reset_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_soft_req && i_drained && !restarted_r
                   |-> ##[1:SOFT_RESET_CYCLES + 1] (!i_soft_req || restarted_r));

endmodule
