// Every input value of the column scale, constellation code included: the
// netlist against the RTL module
module tb_ank_col_scale;
  import ank_pkg::*;

  localparam int unsigned VALUES = 2 ** (IQ_W + 2);

  logic signed [  IQ_W-1:0] value;
  qam_e                     qam;
  logic        [2*IQ_W-1:0] expected;
  logic        [2*IQ_W-1:0] reference;
  logic        [2*IQ_W-1:0] netlist;
  int unsigned              checked;
  int unsigned              mismatches;

  ank_col_scale u_reference (
      .i_value  (value),
      .i_qam    (qam),
      .o_product(reference)
  );

  leaf_netlist u_netlist (
      .i_value  (value),
      .i_qam    (qam),
      .o_product(netlist)
  );

  initial begin
    checked = 0;
    mismatches = 0;
    for (int unsigned code = 0; code < VALUES; code++) begin
      value = IQ_W'(code);
      qam = qam_e'(code >> IQ_W);
      expected = (2 * IQ_W)'(int'(value) * int'(COL_SCALE[qam]));
      #1;
      if (netlist !== reference || reference !== expected) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("value %0d, code %0d: netlist %h, RTL %h, product %h", value, qam, netlist,
                 reference, expected);
        end
      end
      checked++;
    end
    $display("leaf ank_col_scale: %0d values checked of %0d, %0d mismatches", checked, VALUES,
             mismatches);
    if (mismatches != 0 || checked != VALUES) begin
      $error("leaf ank_col_scale: the netlist differs from the RTL");
    end
    $finish;
  end

endmodule
