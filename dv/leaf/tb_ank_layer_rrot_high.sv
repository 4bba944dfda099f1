// Every input value of an R entry times the high byte of a phasor part, taken signed: the
// netlist against the RTL module
module tb_ank_layer_rrot_high;
  import ank_pkg::*;

  localparam int unsigned BYTE_W = PH_W / 2;
  localparam int unsigned PRODUCT_W = IQ_W + BYTE_W;
  localparam int unsigned VALUES = 2 ** (IQ_W + BYTE_W);

  logic signed [     IQ_W-1:0] entry;
  logic signed [   BYTE_W-1:0] part_byte;
  logic        [PRODUCT_W-1:0] expected;
  logic        [PRODUCT_W-1:0] reference;
  logic        [PRODUCT_W-1:0] netlist;
  int unsigned                 checked;
  int unsigned                 mismatches;

  ank_layer_rrot_high u_reference (
      .i_entry  (entry),
      .i_byte   (part_byte),
      .o_product(reference)
  );

  leaf_netlist u_netlist (
      .i_entry  (entry),
      .i_byte   (part_byte),
      .o_product(netlist)
  );

  initial begin
    checked = 0;
    mismatches = 0;
    for (int unsigned code = 0; code < VALUES; code++) begin
      entry = IQ_W'(code);
      part_byte = BYTE_W'(code >> IQ_W);
      expected = PRODUCT_W'(int'(entry) * int'(part_byte));
      #1;
      if (netlist !== reference || reference !== expected) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("entry %0d, byte %0d: netlist %h, RTL %h, product %h", entry, part_byte, netlist,
                 reference, expected);
        end
      end
      checked++;
    end
    $display("leaf ank_layer_rrot_high: %0d values checked of %0d, %0d mismatches", checked,
             VALUES, mismatches);
    if (mismatches != 0 || checked != VALUES) begin
      $error("leaf ank_layer_rrot_high: the netlist differs from the RTL");
    end
    $finish;
  end

endmodule
