// Angle of a pilot correlation by a vectoring CORDIC, one stream at a time
//
// A start takes one correlation and gives its binary angle 20 clocks later: two
// clocks bring the larger part to 16 bits, one folds the left half plane onto
// the right, sixteen micro-rotations drive y to zero and one rounds off the two
// guard bits. A correlation of zero has no angle, which o_found tells.
module ank_pilot_cordic
  import ank_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic signed [PILOT_ACC_W-1:0] i_c_re,
    input  logic signed [PILOT_ACC_W-1:0] i_c_im,
    output logic                          o_round,
    output logic                          o_done,
    output logic                          o_found,
    output logic signed [      ANG_W-1:0] o_delta
);

  localparam int unsigned ITER = 16;
  localparam int unsigned NORM = 16;
  localparam int unsigned XY_W = 20;
  localparam int unsigned GUARD = 2;
  localparam int unsigned ANG_G_W = ANG_W + GUARD + 1;
  localparam int unsigned LEN_W = $clog2(PILOT_ACC_W + 1);
  localparam int unsigned STEP_W = 5;

  // Steps of a run
  localparam logic [STEP_W-1:0] STEP_NORM_SHIFT = 5'd1;
  localparam logic [STEP_W-1:0] STEP_QUADRANT = 5'd2;
  localparam logic [STEP_W-1:0] STEP_ITER_FIRST = 5'd3;
  localparam logic [STEP_W-1:0] STEP_ITER_LAST = 5'd18;
  localparam logic [STEP_W-1:0] STEP_ROUND = 5'd19;

  // atan(2^-i) in turns of 2^18
  localparam logic [ANG_W-1:0] ATAN[ITER] = '{
      16'd32768,
      16'd19344,
      16'd10221,
      16'd5188,
      16'd2604,
      16'd1303,
      16'd652,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  logic                          busy_r;
  logic        [     STEP_W-1:0] step_r;
  logic signed [PILOT_ACC_W-1:0] c_re_r;
  logic signed [PILOT_ACC_W-1:0] c_im_r;
  logic        [PILOT_ACC_W-1:0] mag_r;
  logic signed [       XY_W-1:0] x_r;
  logic signed [       XY_W-1:0] y_r;
  logic signed [    ANG_G_W-1:0] ang_r;
  logic                          found_r;
  logic                          done_r;
  logic signed [      ANG_W-1:0] delta_r;

  // Step counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      step_r <= STEP_NORM_SHIFT;
    end else if (busy_r) begin
      busy_r <= (step_r != STEP_ROUND);
      step_r <= step_r + 1'b1;
    end
  end

  // Normalization, first clock: magnitudes of both parts
  logic [PILOT_ACC_W-1:0] mag_re;
  logic [PILOT_ACC_W-1:0] mag_im;

  always_comb begin
    mag_re = i_c_re[PILOT_ACC_W-1] ? PILOT_ACC_W'(-i_c_re) : PILOT_ACC_W'(i_c_re);
    mag_im = i_c_im[PILOT_ACC_W-1] ? PILOT_ACC_W'(-i_c_im) : PILOT_ACC_W'(i_c_im);
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      c_re_r <= i_c_re;
      c_im_r <= i_c_im;
      mag_r  <= mag_re | mag_im;
    end
  end

  // Normalization, second clock. The bit length of |re| | |im| is that of the
  // larger magnitude, and shifting c 2^15 right by that length less one puts
  // the larger part in [2^15, 2^16) for a shift either way.
  logic        [LEN_W-1:0] length;
  logic signed [ XY_W-1:0] shifted_re;
  logic signed [ XY_W-1:0] shifted_im;

  always_comb begin
    length = '0;
    for (int unsigned b = 0; b < PILOT_ACC_W; b++) begin
      if (mag_r[b]) length = LEN_W'(b + 1);
    end
    shifted_re = XY_W'($signed({c_re_r, (NORM - 1)'(0)}) >>> (length - 1'b1));
    shifted_im = XY_W'($signed({c_im_r, (NORM - 1)'(0)}) >>> (length - 1'b1));
  end

  // Micro-rotation i of the old x and y
  logic        [        3:0] iter;
  logic signed [     XY_W:0] x_step;
  logic signed [     XY_W:0] y_step;
  logic signed [ANG_G_W-1:0] ang_step;

  always_comb begin
    iter = 4'(step_r - STEP_ITER_FIRST);
    if (!y_r[XY_W-1]) begin
      x_step   = (XY_W + 1)'(x_r) + (XY_W + 1)'(y_r >>> iter);
      y_step   = (XY_W + 1)'(y_r) - (XY_W + 1)'(x_r >>> iter);
      ang_step = ang_r + ANG_G_W'(ATAN[iter]);
    end else begin
      x_step   = (XY_W + 1)'(x_r) - (XY_W + 1)'(y_r >>> iter);
      y_step   = (XY_W + 1)'(y_r) + (XY_W + 1)'(x_r >>> iter);
      ang_step = ang_r - ANG_G_W'(ATAN[iter]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r) begin
      if (step_r == STEP_NORM_SHIFT) begin
        x_r     <= shifted_re;
        y_r     <= shifted_im;
        found_r <= (mag_r != '0);
      end else if (step_r == STEP_QUADRANT) begin
        if (x_r[XY_W-1]) begin
          x_r   <= -x_r;
          y_r   <= -y_r;
          ang_r <= ANG_G_W'(1 << (ANG_W + GUARD - 1));
        end else begin
          ang_r <= '0;
        end
      end else if (step_r <= STEP_ITER_LAST) begin
        x_r   <= XY_W'(x_step);
        y_r   <= XY_W'(y_step);
        ang_r <= ang_step;
      end
    end
  end

  // Rounding off the guard bits
  logic signed [ANG_W-1:0] ang_rounded;

  assign ang_rounded = ANG_W'((ang_r + ANG_G_W'(1 << (GUARD - 1))) >>> GUARD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= busy_r && (step_r == STEP_ROUND);
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && (step_r == STEP_ROUND)) begin
      delta_r <= ang_rounded;
    end
  end

  assign o_round = busy_r && (step_r == STEP_ROUND);
  assign o_done  = done_r;
  assign o_found = found_r;
  assign o_delta = delta_r;

`ifndef SYNTHESIS
  // A run is never restarted, and x and y keep to their 20 bits
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_xy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && (step_r >= STEP_ITER_FIRST) && (step_r <= STEP_ITER_LAST)
      |-> (x_step[XY_W] == x_step[XY_W-1]) && (y_step[XY_W] == y_step[XY_W-1]));
`endif

endmodule
