// Shift register with a shift enable, for words that ride beside the QRD array
module ank_qrd_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [DEPTH-1:0][WIDTH-1:0] line_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      line_r[0] <= i_data;
      for (int d = 1; d < DEPTH; d++) begin
        line_r[d] <= line_r[d-1];
      end
    end
  end

  assign o_data = line_r[DEPTH-1];

endmodule
