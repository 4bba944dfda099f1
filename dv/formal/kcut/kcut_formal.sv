// Proof harness of the per-tone K counts and cut at 2-bit codes and 5 tones
module kcut_formal #(
    parameter  int unsigned CODE_W  = 2,
    parameter  int unsigned TONES   = 5,
    localparam int unsigned SEL_W   = CODE_W + 1,
    localparam int unsigned COUNT_W = $clog2(TONES + 1)
) (
    input logic               i_clk,
    input logic               i_claim_request,
    input logic               i_claim_bank,
    input logic [COUNT_W-1:0] i_limit,
    input logic [  SEL_W-1:0] i_t16,
    input logic               i_code_request,
    input logic               i_code_bank,
    input logic [ CODE_W-1:0] i_code,
    input logic               i_last
);

  localparam int unsigned CODES = 1 << CODE_W;
  localparam int unsigned SUM_W = COUNT_W + CODE_W;
  // Clocks from a packet's last code to its done
  localparam int unsigned DONE_LAT = 3;

  typedef enum logic [1:0] {
    BANK_IDLE,
    BANK_OPEN,
    BANK_CLOSING
  } bank_e;

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Each bank is claimed while idle, takes codes while open, at most TONES
  // of them, and waits for its done after its last code. A claim and a code
  // of one bank never share a clock.
  bank_e [1:0] state_r = '{BANK_IDLE, BANK_IDLE};
  logic [1:0][COUNT_W-1:0] tones_r = '0;
  logic [1:0][2:0] wait_r = '0;
  logic claim;
  logic code_valid;
  logic code_last;
  logic done;
  logic done_bank;
  logic [SEL_W-1:0] done_cut;
  logic busy;

  assign claim = i_claim_request && started_r && state_r[i_claim_bank] == BANK_IDLE;
  assign code_valid = i_code_request && started_r && state_r[i_code_bank] == BANK_OPEN;
  assign code_last = i_last || tones_r[i_code_bank] == COUNT_W'(TONES - 1);

  ank_qrd_kcut #(
      .CODE_W(CODE_W),
      .TONES (TONES)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (started_r),
      .i_claim      (claim),
      .i_claim_bank (i_claim_bank),
      .i_claim_limit(i_limit),
      .i_claim_t16  (i_t16),
      .i_code_valid (code_valid),
      .i_code_bank  (i_code_bank),
      .i_code       (i_code),
      .i_code_last  (code_last),
      .o_done       (done),
      .o_done_bank  (done_bank),
      .o_done_cut   (done_cut),
      .o_busy       (busy)
  );

  // The packet's codes by value and its settings, kept by the harness
  logic [1:0][CODES-1:0][COUNT_W-1:0] seen_r = '0;
  logic [1:0][COUNT_W-1:0] limit_r = '0;
  logic [1:0][SEL_W-1:0] t16_r = '0;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (claim && i_claim_bank == 1'(b)) begin
        state_r[b] <= BANK_OPEN;
        tones_r[b] <= '0;
        seen_r[b]  <= '0;
        limit_r[b] <= i_limit;
        t16_r[b]   <= i_t16;
      end else if (code_valid && i_code_bank == 1'(b)) begin
        tones_r[b] <= tones_r[b] + 1'b1;
        seen_r[b][i_code] <= seen_r[b][i_code] + 1'b1;
        if (code_last) begin
          state_r[b] <= BANK_CLOSING;
          wait_r[b]  <= '0;
        end
      end else if (done && done_bank == 1'(b)) begin
        state_r[b] <= BANK_IDLE;
      end else if (state_r[b] == BANK_CLOSING) begin
        wait_r[b] <= wait_r[b] + 1'b1;
      end
    end
  end

  logic [SUM_W-1:0] below_cut;
  logic [SUM_W-1:0] upto_cut;

  always_comb begin
    below_cut = '0;
    upto_cut  = '0;
    for (int c = 0; c < CODES; c++) begin
      if (SEL_W'(c) < done_cut) below_cut = below_cut + SUM_W'(seen_r[done_bank][c]);
      if (SEL_W'(c) <= done_cut) upto_cut = upto_cut + SUM_W'(seen_r[done_bank][c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r) begin
      // done only for a packet whose last code came, within its latency
      assert (!done || state_r[done_bank] == BANK_CLOSING);
      assert (!done || wait_r[done_bank] == 3'(DONE_LAT - 1));
      assert (state_r[0] != BANK_CLOSING || wait_r[0] < 3'(DONE_LAT));
      assert (state_r[1] != BANK_CLOSING || wait_r[1] < 3'(DONE_LAT));
      // at most LIMIT codes below CUT
      assert (!done || below_cut <= SUM_W'(limit_r[done_bank]));
      // CUT at most T16, and the largest code that fits below it
      assert (!done || (done_cut <= t16_r[done_bank] && done_cut <= SEL_W'(CODES)));
      assert (!done || done_cut == t16_r[done_bank] || done_cut == SEL_W'(CODES) ||
              upto_cut > SUM_W'(limit_r[done_bank]));
      // busy while a packet closes
      assert (busy || (state_r[0] != BANK_CLOSING && state_r[1] != BANK_CLOSING) ||
              (wait_r[0] == 3'd0 && wait_r[1] == 3'd0));
    end
  end

endmodule
