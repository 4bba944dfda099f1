// Square of one Q^H component for the norm downdate
//
// The squarer is a module of its own so that synthesis keeps it whole. Its
// netlist is then checked on every input value, and the stage around it is
// proved with the squarer as a black box.
module ank_qrd_square
  import ank_pkg::*;
(
    input  logic signed [  IQ_W-1:0] i_value,
    output logic        [2*IQ_W-1:0] o_square
);

  assign o_square = i_value * i_value;

endmodule
