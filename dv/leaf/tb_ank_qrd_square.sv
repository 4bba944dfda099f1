// Every input value of the squarer: the netlist against the RTL module
module tb_ank_qrd_square;
  import ank_pkg::*;

  localparam int unsigned VALUES = 2 ** IQ_W;

  logic signed [  IQ_W-1:0] value;
  logic        [2*IQ_W-1:0] expected;
  logic        [2*IQ_W-1:0] reference;
  logic        [2*IQ_W-1:0] netlist;
  int unsigned              checked;
  int unsigned              mismatches;

  ank_qrd_square u_reference (
      .i_value (value),
      .o_square(reference)
  );

  leaf_netlist u_netlist (
      .i_value (value),
      .o_square(netlist)
  );

  initial begin
    checked = 0;
    mismatches = 0;
    for (int unsigned code = 0; code < VALUES; code++) begin
      value = IQ_W'(code);
      expected = (2 * IQ_W)'(int'(value) * int'(value));
      #1;
      if (netlist !== reference || reference !== expected) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("value %0d: netlist %h, RTL %h, square %h", value, netlist, reference, expected);
        end
      end
      checked++;
    end
    $display("leaf ank_qrd_square: %0d values checked of %0d, %0d mismatches", checked, VALUES,
             mismatches);
    if (mismatches != 0 || checked != VALUES) begin
      $error("leaf ank_qrd_square: the netlist differs from the RTL");
    end
    $finish;
  end

endmodule
