// One part of v times the pilot constant PQ of the row's amplitude and constellation
//
// The product is a module of its own so that synthesis keeps it whole. The
// amplitude bit and the constellation code come in beside v, so the module has
// one input of 20 bits, its netlist is checked on every input value, and the
// pilot tap around it is proved with the product as a black box. We write the
// product as the radix-4 Booth digits of the constant, each 0, 1 or 2 times v,
// inverted when the digit is negative, with the inversions' carries as one
// more term.
module ank_pilot_tap_pq
  import ank_pkg::*;
(
    input  logic signed [     IQ_W:0] i_value,
    input  logic                      i_amp,
    input  qam_e                      i_qam,
    output logic signed [IQ_W+PQ_W:0] o_product
);

  localparam int unsigned VALUE_W = IQ_W + 1;
  localparam int unsigned PRODUCT_W = VALUE_W + PQ_W;
  // Radix-4 Booth digits of the unsigned PQ
  localparam int unsigned DIGITS = PQ_W / 2 + 1;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [DIGITS-1:0] digits_t;

  function automatic digits_t booth_of(logic [PQ_W-1:0] value);
    digits_t digits;
    logic [2*DIGITS:0] bits;
    bits = (2 * DIGITS + 1)'({value, 1'b0});
    for (int i = 0; i < DIGITS; i++) begin
      digits[i].one = bits[2*i+1] ^ bits[2*i];
      digits[i].two = (bits[2*i+2] && !bits[2*i+1] && !bits[2*i]) ||
                      (!bits[2*i+2] && bits[2*i+1] && bits[2*i]);
      digits[i].neg = bits[2*i+2];
    end
    return digits;
  endfunction

  digits_t                     digits;
  logic signed [PRODUCT_W-1:0] sum;

  always_comb begin
    digits = booth_of(PQ[i_amp][i_qam]);

    // Carries of the inverted digits
    sum = '0;
    for (int i = 0; i < DIGITS; i++) begin
      sum[2*i] = digits[i].neg;
    end

    // Digit rows
    for (int i = 0; i < DIGITS; i++) begin
      logic signed [PRODUCT_W-1:0] chosen;
      chosen = digits[i].one ? PRODUCT_W'(i_value) :
               (digits[i].two ? PRODUCT_W'(i_value) <<< 1 : '0);
      sum = sum + ((digits[i].neg ? ~chosen : chosen) <<< (2 * i));
    end
  end

  assign o_product = sum;

endmodule
