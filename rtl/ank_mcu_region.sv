// Region of one path: the count of thresholds k|R| (k = 1 .. L-2) at or below |u|
module ank_mcu_region
  import ank_pkg::*;
#(
    parameter int unsigned MAG_W   = U_W,
    parameter int unsigned MULT_W  = IQ_W + 4,
    parameter int unsigned QAM_MAX = 3
) (
    input  logic [ MAG_W-1:0] i_mag_u,
    input  logic [MULT_W-1:0] i_mult  [(2 << QAM_MAX) - 1],
    input  qam_e              i_qam,
    output logic [       3:0] o_region
);

  localparam int unsigned CMP_W = (MAG_W > MULT_W) ? MAG_W : MULT_W;
  localparam int unsigned THRESHOLDS = (2 << QAM_MAX) - 2;

  logic [THRESHOLDS-1:0] above;

  always_comb begin
    for (int k = 1; k <= THRESHOLDS; k++) begin
      above[k-1] = (k <= int'(pam_levels(i_qam)) - 2) && (CMP_W'(i_mag_u) >= CMP_W'(i_mult[k-1]));
    end
  end

  always_comb begin
    o_region = '0;
    for (int k = 0; k < THRESHOLDS; k++) begin
      o_region = o_region + 4'(above[k]);
    end
  end

endmodule
