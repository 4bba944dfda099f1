// Branch levels of one path from its region and the sign of u/R
module ank_mcu_order
  import ank_pkg::*;
  import ank_order_table::*;
#(
    parameter int unsigned SLOTS = B_MAX
) (
    input  qam_e                            i_qam,
    input  logic [      3:0]                i_region,
    input  logic                            i_flip,
    input  logic [      3:0]                i_rank_base,
    output logic [SLOTS-1:0][PAM_IDX_W-1:0] o_idx,
    output logic [SLOTS-1:0][          2:0] o_mag,
    output logic [SLOTS-1:0]                o_far
);

  logic [3:0] half_levels;

  assign half_levels = 4'(pam_levels(i_qam) / 2);

  // Table entries are {negative, (|s| - 1) / 2} for sign(u) = sign(R)
  always_comb begin
    for (int b = 0; b < SLOTS; b++) begin
      logic [3:0] rank;
      logic [3:0] code;
      logic       level_neg;

      rank = i_rank_base + 4'(b);
      code = (i_region < 4'(ORDER_REGIONS)) ? ORDER_CODE[i_qam][i_region][rank] : '0;
      level_neg = code[3] ^ i_flip;
      o_mag[b] = code[2:0];
      o_far[b] = code[3];
      o_idx[b] = level_neg ? (half_levels - 4'd1 - 4'(code[2:0])) : (half_levels + 4'(code[2:0]));
    end
  end

endmodule
