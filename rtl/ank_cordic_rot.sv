// Rotation CORDIC that follows a vectoring unit's direction bits
module ank_cordic_rot
  import ank_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_neg,
    input  logic signed [     QRD_W-1:0]      i_a,
    input  logic signed [     QRD_W-1:0]      i_b,
    input  logic        [QRD_ITER/2-1:0][1:0] i_dir,
    output logic signed [     QRD_W-1:0]      o_a,
    output logic signed [     QRD_W-1:0]      o_b
);

  localparam int unsigned STEPS = QRD_ITER / 2;

  // Sign flip of the whole row, in the clock the direction bits lag
  logic signed [QRD_W-1:0] a_head_r;
  logic signed [QRD_W-1:0] b_head_r;

  always_ff @(posedge i_clk) begin
    a_head_r <= i_neg ? -i_a : i_a;
    b_head_r <= i_neg ? -i_b : i_b;
  end

  for (genvar s = 0; s < STEPS; s++) begin : g_step
    logic signed [QRD_W-1:0] a_in;
    logic signed [QRD_W-1:0] b_in;
    logic signed [QRD_W-1:0] a_mid;
    logic signed [QRD_W-1:0] b_mid;
    logic signed [QRD_W-1:0] a_r;
    logic signed [QRD_W-1:0] b_r;

    if (s == 0) begin : g_head
      assign a_in = a_head_r;
      assign b_in = b_head_r;
    end else begin : g_body
      assign a_in = g_step[s-1].a_r;
      assign b_in = g_step[s-1].b_r;
    end

    always_comb begin
      if (i_dir[s][0]) begin
        a_mid = a_in + (b_in >>> (2 * s));
        b_mid = b_in - (a_in >>> (2 * s));
      end else begin
        a_mid = a_in - (b_in >>> (2 * s));
        b_mid = b_in + (a_in >>> (2 * s));
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_dir[s][1]) begin
        a_r <= a_mid + (b_mid >>> (2 * s + 1));
        b_r <= b_mid - (a_mid >>> (2 * s + 1));
      end else begin
        a_r <= a_mid - (b_mid >>> (2 * s + 1));
        b_r <= b_mid + (a_mid >>> (2 * s + 1));
      end
    end
  end

  assign o_a = g_step[STEPS-1].a_r;
  assign o_b = g_step[STEPS-1].b_r;

endmodule
