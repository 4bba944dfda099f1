// Multiples k|R| for k = 1 to COUNT by shift-add
module ank_mcu_scale #(
    parameter int unsigned MAG_W  = 16,
    parameter int unsigned MULT_W = MAG_W + 4,
    parameter int unsigned COUNT  = 15
) (
    input  logic [ MAG_W-1:0] i_mag,
    output logic [MULT_W-1:0] o_mult[COUNT]
);

  localparam int unsigned K_BITS = $clog2(COUNT + 1);

  always_comb begin
    for (int k = 1; k <= COUNT; k++) begin
      o_mult[k-1] = '0;
      for (int bit_pos = 0; bit_pos < K_BITS; bit_pos++) begin
        if (k[bit_pos]) begin
          o_mult[k-1] = o_mult[k-1] + (MULT_W'(i_mag) << bit_pos);
        end
      end
    end
  end

endmodule
