// floor(4 log2 x) of a 16-bit value from its leading one and the next eight
// bits, 0 for x = 0. We normalize x to a leading one at the top and compare the
// eight bits below it with the fractions of 2^(1/4), 2^(1/2) and 2^(3/4).
module ank_lg4
  import ank_pkg::*;
(
    input  logic [   IQ_W-1:0] i_value,
    output logic [KCODE_W-1:0] o_lg4
);

  localparam int unsigned LEAD_W = $clog2(IQ_W);
  localparam int unsigned FRAC_W = 8;

  // ceil(256 2^(k/4)) - 256 for k = 1, 2, 3
  localparam logic [FRAC_W-1:0] STEP_1 = 8'd49;
  localparam logic [FRAC_W-1:0] STEP_2 = 8'd107;
  localparam logic [FRAC_W-1:0] STEP_3 = 8'd175;

  // Leading one
  logic [LEAD_W-1:0] lead;

  always_comb begin
    lead = '0;
    for (int i = 1; i < IQ_W; i++) begin
      if (i_value[i]) lead = LEAD_W'(i);
    end
  end

  // Eight bits below the leading one
  logic [FRAC_W-1:0] frac;
  logic [       1:0] quarter;

  assign frac = FRAC_W'((i_value << (LEAD_W'(IQ_W - 1) - lead)) >> (IQ_W - 1 - FRAC_W));
  assign quarter = 2'(frac >= STEP_1) + 2'(frac >= STEP_2) + 2'(frac >= STEP_3);

  assign o_lg4 = {lead, quarter};

endmodule
