// Branch levels of one path from its region and the sign of u/R
module ank_mcu_order
  import ank_pkg::*;
  import ank_order_table::*;
#(
    parameter  int unsigned SLOTS   = B_MAX,
    parameter  int unsigned QAM_MAX = 3,
    // (|s| - 1) / 2 of the build's levels
    localparam int unsigned MAG_W   = (QAM_MAX > 1) ? QAM_MAX : 1
) (
    input  qam_e                            i_qam,
    input  logic [      3:0]                i_region,
    input  logic                            i_flip,
    input  logic [      3:0]                i_rank_base,
    output logic [SLOTS-1:0][PAM_IDX_W-1:0] o_idx,
    output logic [SLOTS-1:0][    MAG_W-1:0] o_mag,
    output logic [SLOTS-1:0]                o_far
);

  // Level indices of the build's largest constellation
  localparam int unsigned IDX_BITS = pam_idx_bits(QAM_MAX);

  qam_e                qam;
  logic [IDX_BITS-1:0] half_levels;

  assign qam         = qam_limit(i_qam, QAM_MAX);
  assign half_levels = IDX_BITS'(pam_levels(qam) / 2);

  // Table entries are {negative, (|s| - 1) / 2} for sign(u) = sign(R)
  always_comb begin
    for (int b = 0; b < SLOTS; b++) begin
      logic [         3:0] rank;
      logic [         3:0] code;
      logic [   MAG_W-1:0] mag;
      logic                level_neg;
      logic [IDX_BITS-1:0] idx;

      rank = i_rank_base + 4'(b);
      code = (i_region < 4'(ORDER_REGIONS)) ? ORDER_CODE[qam][i_region][rank] : '0;
      mag = MAG_W'(code[2:0]);
      level_neg = code[3] ^ i_flip;
      idx = level_neg ? (half_levels - IDX_BITS'(1) - IDX_BITS'(mag)) : (half_levels + IDX_BITS'(mag));
      o_mag[b] = mag;
      o_far[b] = code[3];
      o_idx[b] = PAM_IDX_W'(idx);
    end
  end

endmodule
