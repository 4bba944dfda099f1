// One H component times the column scale of its stream's constellation
//
// The product is a module of its own so that synthesis keeps it whole. The
// constellation code comes in beside the value, so the module has one input
// of 18 bits, its netlist is checked on every input value, and the H intake
// around it is proved with the product as a black box.
module ank_col_scale
  import ank_pkg::*;
(
    input  logic signed [  IQ_W-1:0] i_value,
    input  qam_e                     i_qam,
    output logic signed [2*IQ_W-1:0] o_product
);

  typedef logic signed [2*IQ_W-1:0] product_t;

  product_t wide;

  assign wide = product_t'(i_value);

  always_comb begin
    unique case (i_qam)
      QAM4: o_product = wide * product_t'(COL_SCALE[0]);
      QAM16: o_product = wide * product_t'(COL_SCALE[1]);
      QAM64: o_product = wide * product_t'(COL_SCALE[2]);
      default: o_product = wide * product_t'(COL_SCALE[3]);
    endcase
  end

endmodule
