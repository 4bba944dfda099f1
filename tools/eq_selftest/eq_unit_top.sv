// Two units of unlike parameters between registers of the top
module eq_unit_top (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [7:0] i_a,
    input  logic [7:0] i_b,
    output logic [8:0] o_first,
    output logic [8:0] o_second,
    output logic       o_equal
);

  logic [7:0] a_r;
  logic       equal_r;

  always_ff @(posedge i_clk) begin
    a_r <= i_a;
  end

  eq_unit_sum #(
      .STEP(1)
  ) u_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_a    (a_r),
      .i_b    (i_b),
      .o_sum  (o_first)
  );

  eq_unit_sum #(
      .STEP(5)
  ) u_second (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_a    (i_b),
      .i_b    (~a_r),
      .o_sum  (o_second)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      equal_r <= 1'b0;
    end else begin
      equal_r <= o_first == o_second;
    end
  end

  assign o_equal = equal_r;

endmodule
