// Branch order of the MCU against an exact argsort of |u - R s|
module mcu_order_prop
  import ank_pkg::*;
#(
    parameter int unsigned U_BITS = 10,
    parameter int unsigned R_BITS = 6
) (
    input  logic                     i_clk,
    input  logic signed [U_BITS-1:0] i_u,
    input  logic signed [R_BITS-1:0] i_r,
    input  qam_e                     i_qam,
    output logic                     o_ok
);

  localparam int unsigned MULT_W = R_BITS + 4;
  localparam int unsigned DIST_W = U_BITS + R_BITS + 6;

  logic [ U_BITS-1:0]                mag_u;
  logic [ R_BITS-1:0]                mag_r;
  logic                              flip;
  logic [ MULT_W-1:0]                mult      [15];
  logic [        3:0]                region;
  logic [PAM_MAX-1:0][PAM_IDX_W-1:0] idx;
  logic [PAM_MAX-1:0][          2:0] level_mag;
  logic [PAM_MAX-1:0]                far;

  assign mag_u = i_u[U_BITS-1] ? U_BITS'(-i_u) : U_BITS'(i_u);
  assign mag_r = i_r[R_BITS-1] ? R_BITS'(-i_r) : R_BITS'(i_r);
  assign flip  = i_u[U_BITS-1] ^ i_r[R_BITS-1];

  // Logic under proof, as the MCU instantiates it
  ank_mcu_scale #(
      .MAG_W (R_BITS),
      .MULT_W(MULT_W)
  ) u_scale (
      .i_mag (mag_r),
      .o_mult(mult)
  );

  ank_mcu_region #(
      .MAG_W (U_BITS),
      .MULT_W(MULT_W)
  ) u_region (
      .i_mag_u (mag_u),
      .i_mult  (mult),
      .i_qam   (i_qam),
      .o_region(region)
  );

  ank_mcu_order #(
      .SLOTS(PAM_MAX)
  ) u_order (
      .i_qam      (i_qam),
      .i_region   (region),
      .i_flip     (flip),
      .i_rank_base(4'd0),
      .o_idx      (idx),
      .o_mag      (level_mag),
      .o_far      (far)
  );

  // Levels in rank order and their exact distances
  logic signed [       5:0] level     [PAM_MAX];
  logic signed [DIST_W-1:0] distance  [PAM_MAX];
  logic        [       4:0] levels;
  logic                     is_perm;
  logic                     is_sorted;
  logic                     is_limit;
  logic                     is_coded;

  always_comb begin
    levels = 5'(pam_levels(i_qam));
    for (int n = 0; n < PAM_MAX; n++) begin
      level[n] = 6'sd2 * $signed({2'b00, idx[n]}) - $signed({1'b0, levels}) + 6'sd1;
      distance[n] = DIST_W'(i_u) - DIST_W'(i_r) * DIST_W'(level[n]);
      if (distance[n] < 0) begin
        distance[n] = -distance[n];
      end
    end
  end

  // Every level exactly once
  always_comb begin
    is_perm = 1'b1;
    for (int n = 0; n < PAM_MAX; n++) begin
      if (n < levels) begin
        if (5'(idx[n]) >= levels) is_perm = 1'b0;
        for (int other = 0; other < n; other++) begin
          if (idx[other] == idx[n]) is_perm = 1'b0;
        end
      end
    end
  end

  // Ascending distance, a tie going to the larger |s| and then to the sign of u/R
  always_comb begin
    is_sorted = 1'b1;
    for (int n = 0; n + 1 < PAM_MAX; n++) begin
      if (n + 1 < levels) begin
        if (distance[n] > distance[n+1]) begin
          is_sorted = 1'b0;
        end else if (distance[n] == distance[n+1]) begin
          if (abs_level(level[n]) < abs_level(level[n+1])) begin
            is_sorted = 1'b0;
          end else if (abs_level(level[n]) == abs_level(level[n+1]) && (level[n] < 0) != flip) begin
            is_sorted = 1'b0;
          end
        end
      end
    end
  end

  // With R = 0 every distance is |u|, and the order is that of |u| far above every threshold
  always_comb begin
    is_limit = 1'b1;
    for (int n = 0; n < PAM_MAX; n++) begin
      if (n < levels) begin
        if (level[n] != (flip ? -1 : 1) * ($signed({1'b0, levels}) - 6'sd1 - 6'sd2 * 6'(n))) begin
          is_limit = 1'b0;
        end
      end
    end
  end

  // The distance path sees the level as |s| and its side of u/R
  always_comb begin
    is_coded = 1'b1;
    for (int n = 0; n < PAM_MAX; n++) begin
      if (n < levels) begin
        if (abs_level(level[n]) != 5'(2 * level_mag[n] + 1)) is_coded = 1'b0;
        if ((level[n] < 0) != (far[n] ^ flip)) is_coded = 1'b0;
      end
    end
  end

  function automatic logic [4:0] abs_level(logic signed [5:0] value);
    return value[5] ? 5'(-value) : 5'(value);
  endfunction

  assign o_ok = is_perm && is_coded && ((i_r != 0) ? is_sorted : is_limit);

  assert property (@(posedge i_clk) o_ok);

endmodule
