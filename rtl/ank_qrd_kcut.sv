// Cumulative code counts of each bank and the packet's cut of per-tone K
//
// Each bank keeps P(c), the number of its packet's codes below c for c = 1 to
// CODES, cleared when the bank is claimed and raised by every code that comes
// with that bank bit. After a packet's last code we compare every P(c) with
// the bank's LIMIT, count the c that pass and take the lesser of that count
// and T16 as CUT, which leaves with the done pulse. The sizes are parameters
// so that a proof can run the unit with a few codes and tones.
module ank_qrd_kcut
  import ank_pkg::*;
#(
    parameter  int unsigned CODE_W  = KCODE_W,
    parameter  int unsigned TONES   = TONES_MAX,
    localparam int unsigned SEL_W   = CODE_W + 1,
    localparam int unsigned COUNT_W = $clog2(TONES + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_claim,
    input  logic               i_claim_bank,
    input  logic [COUNT_W-1:0] i_claim_limit,
    input  logic [  SEL_W-1:0] i_claim_t16,
    input  logic               i_code_valid,
    input  logic               i_code_bank,
    input  logic [ CODE_W-1:0] i_code,
    input  logic               i_code_last,
    output logic               o_done,
    output logic               o_done_bank,
    output logic [  SEL_W-1:0] o_done_cut,
    output logic               o_busy
);

  localparam int unsigned CODES = 1 << CODE_W;

  // Settings of each bank, taken at its claim
  logic [1:0][COUNT_W-1:0] limit_r;
  logic [1:0][  SEL_W-1:0] t16_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (i_claim && i_claim_bank == 1'(b)) begin
        limit_r[b] <= i_claim_limit;
        t16_r[b]   <= i_claim_t16;
      end
    end
  end

  // Cumulative counts, count_r[b][i] = P(i + 1). A claim clears them, so
  // they hold no state across packets and take no reset.
  logic [1:0][CODES-1:0][COUNT_W-1:0] count_r;

  // One row of raised counts, for the bank of the code
  logic [CODES-1:0][COUNT_W-1:0] count_up;

  always_comb begin
    for (int i = 0; i < CODES; i++) begin
      count_up[i] = count_r[i_code_bank][i] + COUNT_W'(i_code <= CODE_W'(i));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (i_claim && i_claim_bank == 1'(b)) begin
        count_r[b] <= '0;
      end else if (i_code_valid && i_code_bank == 1'(b)) begin
        count_r[b] <= count_up;
      end
    end
  end

  // Comparison with LIMIT once the last code is counted
  logic cmp_valid_r;
  logic cmp_bank_r;
  logic [CODES-1:0] pass_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= i_code_valid && i_code_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_code_valid && i_code_last) cmp_bank_r <= i_code_bank;
  end

  always_comb begin
    for (int i = 0; i < CODES; i++) begin
      pass_nxt[i] = count_r[cmp_bank_r][i] <= limit_r[cmp_bank_r];
    end
  end

  logic sum_valid_r;
  logic sum_bank_r;
  logic [SEL_W-1:0] sum_t16_r;
  logic [CODES-1:0] pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= cmp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_valid_r) begin
      sum_bank_r <= cmp_bank_r;
      sum_t16_r  <= t16_r[cmp_bank_r];
      pass_r     <= pass_nxt;
    end
  end

  // Count of passing codes, an adder tree, and the minimum with T16
  logic [CODE_W:0][CODES-1:0][SEL_W-1:0] ones;
  logic [SEL_W-1:0] cut_nxt;

  always_comb begin
    ones = '0;
    for (int i = 0; i < CODES; i++) begin
      ones[0][i] = SEL_W'(pass_r[i]);
    end
    for (int l = 0; l < CODE_W; l++) begin
      for (int i = 0; i < (CODES >> (l + 1)); i++) begin
        ones[l+1][i] = ones[l][2*i] + ones[l][2*i+1];
      end
    end
    cut_nxt = (sum_t16_r < ones[CODE_W][0]) ? sum_t16_r : ones[CODE_W][0];
  end

  logic done_r;
  logic done_bank_r;
  logic [SEL_W-1:0] cut_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      done_bank_r <= sum_bank_r;
      cut_r       <= cut_nxt;
    end
  end

  assign o_done      = done_r;
  assign o_done_bank = done_bank_r;
  assign o_done_cut  = cut_r;
  assign o_busy      = cmp_valid_r || sum_valid_r || done_r;

`ifndef SYNTHESIS
  // Codes of each bank's packet by value, kept apart from the counts
  logic [1:0][CODES-1:0][COUNT_W-1:0] seen_r;
  logic [COUNT_W+CODE_W-1:0] below_cut;
  logic [COUNT_W+CODE_W-1:0] upto_cut;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < CODES; c++) begin
        if (i_claim && i_claim_bank == 1'(b)) begin
          seen_r[b][c] <= '0;
        end else if (i_code_valid && i_code_bank == 1'(b) && i_code == CODE_W'(c)) begin
          seen_r[b][c] <= seen_r[b][c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    below_cut = '0;
    upto_cut  = '0;
    for (int c = 0; c < CODES; c++) begin
      if (SEL_W'(c) < o_done_cut)
        below_cut = below_cut + (COUNT_W + CODE_W)'(seen_r[o_done_bank][c]);
      if (SEL_W'(c) <= o_done_cut)
        upto_cut = upto_cut + (COUNT_W + CODE_W)'(seen_r[o_done_bank][c]);
    end
  end

  // At most LIMIT of the packet's codes lie below CUT
  a_limit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> below_cut <= (COUNT_W + CODE_W)'(limit_r[o_done_bank]))
  else
    $error(
        "bank %0d: %0d codes below the cut %0d, limit %0d",
        o_done_bank,
        below_cut,
        o_done_cut,
        limit_r[o_done_bank]
    );

  // CUT is at most T16, and a lesser CUT is the last code that still fits
  a_cut_t16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> o_done_cut <= t16_r[o_done_bank] && o_done_cut <= SEL_W'(CODES))
  else $error("bank %0d: cut %0d above T16 %0d", o_done_bank, o_done_cut, t16_r[o_done_bank]);

  a_cut_largest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && o_done_cut < t16_r[o_done_bank] && o_done_cut < SEL_W'(CODES) |->
      upto_cut > (COUNT_W + CODE_W)'(limit_r[o_done_bank]))
  else
    $error(
        "bank %0d: cut %0d below T16 %0d with room for code %0d",
        o_done_bank,
        o_done_cut,
        t16_r[o_done_bank],
        o_done_cut
    );

  // The counts never fall from one code to the next, so the passing codes
  // are the lowest ones
  a_pass_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_valid_r |-> ((pass_r + 1'b1) & pass_r) == '0)
  else $error("passing codes %b are not the lowest ones", pass_r);

  a_clear_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim && i_code_valid |-> i_claim_bank != i_code_bank)
  else $error("bank %0d claimed while its codes are counted", i_claim_bank);

  a_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_code_valid |-> count_r[i_code_bank][CODES-1] < COUNT_W'(TONES))
  else $error("bank %0d: more than %0d codes", i_code_bank, TONES);
`endif

endmodule
