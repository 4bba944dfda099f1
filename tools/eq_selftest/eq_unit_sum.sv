// A registered sum with a constant, kept as a unit by synthesis
module eq_unit_sum #(
    parameter int unsigned STEP = 1
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [7:0] i_a,
    input  logic [7:0] i_b,
    output logic [8:0] o_sum
);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sum <= '0;
    end else begin
      o_sum <= {1'b0, i_a} + {1'b0, i_b} + 9'(STEP);
    end
  end

endmodule
