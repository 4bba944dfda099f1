// Every input value of the pilot constant product, amplitude and constellation
// code included: the netlist against the RTL module
module tb_ank_pilot_tap_pq;
  import ank_pkg::*;

  localparam int unsigned VALUE_W = IQ_W + 1;
  localparam int unsigned PRODUCT_W = VALUE_W + PQ_W;
  localparam int unsigned VALUES = 2 ** (VALUE_W + 3);

  logic signed [  VALUE_W-1:0] value;
  logic                        amp;
  qam_e                        qam;
  logic        [PRODUCT_W-1:0] expected;
  logic        [PRODUCT_W-1:0] reference;
  logic        [PRODUCT_W-1:0] netlist;
  int unsigned                 checked;
  int unsigned                 mismatches;

  ank_pilot_tap_pq u_reference (
      .i_value  (value),
      .i_amp    (amp),
      .i_qam    (qam),
      .o_product(reference)
  );

  leaf_netlist u_netlist (
      .i_value  (value),
      .i_amp    (amp),
      .i_qam    (qam),
      .o_product(netlist)
  );

  initial begin
    checked = 0;
    mismatches = 0;
    for (int unsigned code = 0; code < VALUES; code++) begin
      value = VALUE_W'(code);
      amp = code[VALUE_W];
      qam = qam_e'(code >> (VALUE_W + 1));
      expected = PRODUCT_W'(int'(value) * int'(PQ[amp][qam]));
      #1;
      if (netlist !== reference || reference !== expected) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("value %0d, amplitude %0d, code %0d: netlist %h, RTL %h, product %h", value, amp,
                 qam, netlist, reference, expected);
        end
      end
      checked++;
    end
    $display("leaf ank_pilot_tap_pq: %0d values checked of %0d, %0d mismatches", checked, VALUES,
             mismatches);
    if (mismatches != 0 || checked != VALUES) begin
      $error("leaf ank_pilot_tap_pq: the netlist differs from the RTL");
    end
    $finish;
  end

endmodule
