// Penalty table of one layer stage
//
// Each prior byte of the stage's row becomes pen(a) = min(rnd(|a| nm, PEN_SHIFT), 2^20 - 1),
// and every PAM level index then sums the pens of the label bits that disagree with the
// sign of their prior. We add the bits in pairs first, so the last clock is one add per
// level. The table leaves five clocks after the vector enters, while the branches
// still square their distances.
module ank_mcu_prior
  import ank_pkg::*;
#(
    parameter  int unsigned QAM_MAX   = 3,
    localparam int unsigned LEVELS    = 2 << QAM_MAX,
    localparam int unsigned PENALTY_W = PED_W + 2
) (
    input  logic                                         i_clk,
    input  prior_dim_t                                   i_prior,
    input  logic                                         i_use,
    input  qam_e                                         i_qam,
    input  llr_std_e                                     i_llr_std,
    input  logic        [ PEN_MANT_W-1:0]                i_pen_mant,
    input  logic signed [PEN_SHIFT_W-1:0]                i_pen_shift,
    output logic        [     LEVELS-1:0][PENALTY_W-1:0] o_penalty
);

  localparam int unsigned BITS = pam_idx_bits(QAM_MAX);
  localparam int unsigned GROUPS = (BITS + 1) / 2;
  localparam int unsigned PROD_W = LLR_W + PEN_MANT_W - 1;
  // |a| nm stays below 2^23 and nm is at least 2^15, so a shift above 24
  // rounds every product to 0 and one below -5 saturates every non-zero one
  localparam int signed SHIFT_LO = -5;
  localparam int signed SHIFT_HI = 24;
  localparam int unsigned SHIFT_W = $clog2(SHIFT_HI - SHIFT_LO + 1);
  localparam int unsigned LEFT_W = 1 - SHIFT_LO;
  localparam int unsigned SCALED_W = PROD_W + LEFT_W;
  localparam int unsigned PART_W = PED_W + 1;

  // Byte magnitudes and signs, bytes past q or of a stage without priors as 0
  logic [   BITS-1:0][LLR_W-1:0] mag;
  logic [   BITS-1:0]            neg;
  logic [SHIFT_W-1:0]            shift;

  always_comb begin
    for (int b = 0; b < BITS; b++) begin
      logic keep;
      keep   = i_use && (b < int'(bits_per_dim(i_qam)));
      mag[b] = '0;
      neg[b] = 1'b0;
      if (keep) begin
        mag[b] = i_prior[b][LLR_W-1] ? LLR_W'(-i_prior[b]) : i_prior[b];
        neg[b] = i_prior[b][LLR_W-1];
      end
    end
    if (int'(i_pen_shift) < SHIFT_LO) begin
      shift = '0;
    end else if (int'(i_pen_shift) > SHIFT_HI) begin
      shift = SHIFT_W'(SHIFT_HI - SHIFT_LO);
    end else begin
      shift = SHIFT_W'(int'(i_pen_shift) - SHIFT_LO);
    end
  end

  logic     [      BITS-1:0][LLR_W-1:0] mag_r1;
  logic     [      BITS-1:0]            neg_r1;
  logic     [   SHIFT_W-1:0]            shift_r1;
  logic     [PEN_MANT_W-1:0]            mant_r1;
  qam_e                                 qam_r1;
  llr_std_e                             std_r1;

  always_ff @(posedge i_clk) begin
    mag_r1   <= mag;
    neg_r1   <= neg;
    shift_r1 <= shift;
    mant_r1  <= i_pen_mant;
    qam_r1   <= i_qam;
    std_r1   <= i_llr_std;
  end

  // |a| nm
  logic     [   BITS-1:0][PROD_W-1:0] prod_r2;
  logic     [   BITS-1:0]             neg_r2;
  logic     [SHIFT_W-1:0]             shift_r2;
  qam_e                               qam_r2;
  llr_std_e                           std_r2;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BITS; b++) begin
      prod_r2[b] <= PROD_W'(mag_r1[b]) * PROD_W'(mant_r1);
    end
    neg_r2   <= neg_r1;
    shift_r2 <= shift_r1;
    qam_r2   <= qam_r1;
    std_r2   <= std_r1;
  end

  // Rounding shift and saturation. scaled is floor(|a| nm 2^(1 - PEN_SHIFT)),
  // so rnd() is (scaled + 1) >> 1 for a right shift and exact for a left one.
  logic [BITS-1:0][PED_W-1:0] pen;

  always_comb begin
    for (int b = 0; b < BITS; b++) begin
      logic [SCALED_W-1:0] scaled;
      logic [   PED_W+1:0] rounded;
      logic                over;
      scaled  = {prod_r2[b], LEFT_W'(0)} >> shift_r2;
      rounded = (PED_W + 2)'(scaled[PED_W:0]) + (PED_W + 2)'(1);
      over    = (scaled[SCALED_W-1:PED_W+1] != '0) || rounded[PED_W+1];
      pen[b]  = over ? PED_MAX : rounded[PED_W:1];
    end
  end

  logic     [BITS-1:0][PED_W-1:0] pen_r3;
  logic     [BITS-1:0]            neg_r3;
  qam_e                           qam_r3;
  llr_std_e                       std_r3;

  always_ff @(posedge i_clk) begin
    pen_r3 <= pen;
    neg_r3 <= neg_r2;
    qam_r3 <= qam_r2;
    std_r3 <= std_r2;
  end

  // Pair sums over the four label values of bits 2g and 2g+1. A bit costs its
  // pen when its label value differs from the sign of its prior, and a zero
  // prior has a zero pen either way.
  logic [GROUPS-1:0][3:0][PART_W-1:0] part;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int c = 0; c < 4; c++) begin
        part[g][c] = '0;
        for (int h = 0; h < 2; h++) begin
          if ((2 * g + h < BITS) && (c[h] != neg_r3[2*g+h])) begin
            part[g][c] = part[g][c] + PART_W'(pen_r3[2*g+h]);
          end
        end
      end
    end
  end

  logic     [GROUPS-1:0][3:0][PART_W-1:0] part_r4;
  qam_e                                   qam_r4;
  llr_std_e                               std_r4;

  always_ff @(posedge i_clk) begin
    part_r4 <= part;
    qam_r4  <= qam_r3;
    std_r4  <= std_r3;
  end

  // Labels of the packet's standard, label bit 0 the MSB of the q-bit Gray code
  function automatic logic [BITS-1:0] label_of(int unsigned idx, qam_e qam, llr_std_e standard);
    logic [BITS-1:0] gray;
    logic [BITS-1:0] aligned;
    logic [BITS-1:0] label;
    gray    = BITS'(idx ^ (idx >> 1));
    aligned = gray << (BITS - bits_per_dim(qam));
    for (int unsigned b = 0; b < BITS; b++) begin
      label[b] = aligned[BITS-1-b] ^ (standard == LLR_STD_38211);
    end
    return label;
  endfunction

  // Penalty of every level
  logic [LEVELS-1:0][PENALTY_W-1:0] penalty;

  always_comb begin
    for (int idx = 0; idx < LEVELS; idx++) begin
      logic [BITS-1:0] label;
      label = label_of(idx, qam_limit(qam_r4, QAM_MAX), std_r4);
      penalty[idx] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        logic [1:0] pair;
        pair = {1'b0, label[2*g]};
        if (2 * g + 1 < BITS) begin
          pair[1] = label[2*g+1];
        end
        penalty[idx] = penalty[idx] + PENALTY_W'(part_r4[g][pair]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_penalty <= penalty;
  end

endmodule
