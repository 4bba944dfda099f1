// Vectoring CORDIC that hands its direction bits to the rotation units
//
// The pair (x, y) is driven onto the positive x axis with two micro-rotations
// per clock. We only need the direction bits out of it, because the rotation
// units recompute the vectored pair themselves one clock later. Each step's two
// bits are registered when the step holds a vectored operation and are then
// held for one more clock, so the second half of a matrix sees them too.
module ank_cordic_vec
  import ank_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_en,
    input  logic signed [     QRD_W-1:0]      i_x,
    input  logic signed [     QRD_W-1:0]      i_y,
    output logic        [QRD_ITER/2-1:0][1:0] o_dir
);

  localparam int unsigned STEPS = QRD_ITER / 2;

  for (genvar s = 0; s < STEPS; s++) begin : g_step
    logic signed [QRD_W-1:0] x_in;
    logic signed [QRD_W-1:0] y_in;
    logic                    en_in;
    /* verilator lint_off UNUSEDSIGNAL */
    // The last step reads only y
    logic signed [QRD_W-1:0] x_mid;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [QRD_W-1:0] y_mid;
    logic                    dir_lo;
    logic                    dir_hi;

    if (s == 0) begin : g_head
      assign x_in  = i_x;
      assign y_in  = i_y;
      assign en_in = i_en;
    end else begin : g_body
      always_ff @(posedge i_clk) begin
        x_in <= g_step[s-1].g_more.x_out;
        y_in <= g_step[s-1].g_more.y_out;
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          en_in <= 1'b0;
        end else begin
          en_in <= g_step[s-1].en_in;
        end
      end
    end

    // Two micro-rotations, the direction taken from the sign of y
    always_comb begin
      dir_lo = !y_in[QRD_W-1];
      if (dir_lo) begin
        x_mid = x_in + (y_in >>> (2 * s));
        y_mid = y_in - (x_in >>> (2 * s));
      end else begin
        x_mid = x_in - (y_in >>> (2 * s));
        y_mid = y_in + (x_in >>> (2 * s));
      end

      dir_hi = !y_mid[QRD_W-1];
    end

    // The last step only needs its direction bits
    if (s < STEPS - 1) begin : g_more
      logic signed [QRD_W-1:0] x_out;
      logic signed [QRD_W-1:0] y_out;

      always_comb begin
        if (dir_hi) begin
          x_out = x_mid + (y_mid >>> (2 * s + 1));
          y_out = y_mid - (x_mid >>> (2 * s + 1));
        end else begin
          x_out = x_mid - (y_mid >>> (2 * s + 1));
          y_out = y_mid + (x_mid >>> (2 * s + 1));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (en_in) begin
        o_dir[s] <= {dir_hi, dir_lo};
      end
    end
  end

endmodule
