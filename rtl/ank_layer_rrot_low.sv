// An R entry times the low byte of a phasor part, the byte taken unsigned
//
// With ank_layer_rrot_high this splits each product of the R rotation into
// two modules of 24 input bits, which synthesis keeps whole and whose netlists
// are checked on every input value: entry * q = low(entry, q[7:0]) +
// 256 high(entry, q[15:8]). The product is the sum of the radix-4 Booth digits
// of the byte, each 0, 1 or 2 times the entry, inverted when the digit is
// negative, with the inversions' carries as one more term.
module ank_layer_rrot_low
  import ank_pkg::*;
(
    input  logic signed [       IQ_W-1:0] i_entry,
    input  logic        [     PH_W/2-1:0] i_byte,
    output logic signed [IQ_W+PH_W/2-1:0] o_product
);

  localparam int unsigned BYTE_W = PH_W / 2;
  localparam int unsigned PRODUCT_W = IQ_W + BYTE_W;
  // An unsigned byte takes one digit more than a signed one
  localparam int unsigned DIGITS = BYTE_W / 2 + 1;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [DIGITS-1:0] digits_t;

  function automatic digits_t booth_of(logic [BYTE_W-1:0] value);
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
    digits = booth_of(i_byte);

    // Carries of the inverted digits
    sum = '0;
    for (int i = 0; i < DIGITS; i++) begin
      sum[2*i] = digits[i].neg;
    end

    // Digit rows
    for (int i = 0; i < DIGITS; i++) begin
      logic signed [PRODUCT_W-1:0] chosen;
      chosen = digits[i].one ? PRODUCT_W'(i_entry) :
               (digits[i].two ? PRODUCT_W'(i_entry) <<< 1 : '0);
      sum = sum + ((digits[i].neg ? ~chosen : chosen) <<< (2 * i));
    end
  end

  assign o_product = sum;

endmodule
