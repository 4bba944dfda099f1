// Tone code of per-tone K from the tone's R diagonal
//
// In the clock of the R write we take the least R_mm over the active rows, and
// in the next clock its lg4, the tone exponent and the bank's L_N0 give the
// code, which goes to the store and to the cut unit from a register. A tone
// that came from ingest all zero gets 63, and any other rank-flagged tone 0.
module ank_qrd_kcode
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_claim,
    input  logic                              i_claim_bank,
    input  logic      [KCODE_W-1:0]           i_claim_l_n0,
    input  logic                              i_valid,
    input  logic      [  N_ANT-1:0][IQ_W-1:0] i_rmm,
    // RANK_THRESH of the tag is not needed, the flag comes with it
    /* verilator lint_off UNUSEDSIGNAL */
    input  qrd_tag_t                          i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              i_rank_def,
    output store_wr_t                         o_code_wr,
    output logic      [KCODE_W-1:0]           o_code_wdata,
    output logic                              o_code_last,
    output logic                              o_busy
);

  localparam int unsigned LEVELS = $clog2(N_ANT);
  localparam int unsigned LEAVES = 1 << LEVELS;
  // lg4 - 4 e_t - L_N0 + KCODE_OFF lies from -159 to 103
  localparam int unsigned SUM_W = 10;
  localparam logic signed [SUM_W-1:0] CODE_TOP = SUM_W'((1 << KCODE_W) - 1);

  // L_N0 of each bank, taken at its claim
  logic [1:0][KCODE_W-1:0] l_n0_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (i_claim && i_claim_bank == 1'(b)) l_n0_r[b] <= i_claim_l_n0;
    end
  end

  // Least active R_mm, a tree over the rows. Rows of absent streams take
  // the largest value, above every non-negative R_mm.
  logic [LEVELS:0][LEAVES-1:0][IQ_W-1:0] tree;

  always_comb begin
    tree = '1;
    for (int m = 0; m < N_ANT; m++) begin
      if (STREAMS_W'(m) < i_tag.nstreams) tree[0][m] = i_rmm[m];
    end
    for (int l = 0; l < LEVELS; l++) begin
      for (int i = 0; i < (LEAVES >> (l + 1)); i++) begin
        tree[l+1][i] = (tree[l][2*i+1] < tree[l][2*i]) ? tree[l][2*i+1] : tree[l][2*i];
      end
    end
  end

  // Least R_mm and the tone's flags
  logic least_valid_r;
  logic [IQ_W-1:0] least_r;
  logic least_bank_r;
  logic [TONE_W-1:0] least_tone_r;
  logic least_last_r;
  logic signed [EXP_W-1:0] least_e_t_r;
  logic least_zero_r;
  logic least_rank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      least_valid_r <= 1'b0;
    end else begin
      least_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      least_r      <= tree[LEVELS][0];
      least_bank_r <= i_tag.bank;
      least_tone_r <= i_tag.tone;
      least_last_r <= i_tag.last;
      least_e_t_r  <= i_tag.e_t;
      least_zero_r <= i_tag.zero_h;
      least_rank_r <= i_rank_def;
    end
  end

  // Code
  logic [KCODE_W-1:0] least_lg4;
  logic signed [SUM_W-1:0] sum;
  logic [KCODE_W-1:0] code_nxt;

  ank_lg4 u_lg4 (
      .i_value(least_r),
      .o_lg4  (least_lg4)
  );

  logic signed [SUM_W-1:0] e_t_wide;

  assign e_t_wide = {{(SUM_W - EXP_W) {least_e_t_r[EXP_W-1]}}, least_e_t_r};
  assign sum = $signed(
      SUM_W'(least_lg4)
  ) - (e_t_wide <<< 2) - $signed(
      SUM_W'(l_n0_r[least_bank_r])
  ) + $signed(
      SUM_W'(KCODE_OFF)
  );

  always_comb begin
    if (sum < 0) begin
      code_nxt = '0;
    end else if (sum > CODE_TOP) begin
      code_nxt = '1;
    end else begin
      code_nxt = KCODE_W'(sum);
    end
    // A zero matrix takes 63 even with its rank flag set, as it has in a
    // zero-forcing packet, so that padded tones never take a K=16 place
    if (least_rank_r) code_nxt = '0;
    if (least_zero_r) code_nxt = KCODE_ZERO_H;
  end

  // Code write
  logic code_we_r;
  logic code_bank_r;
  logic [TONE_W-1:0] code_tone_r;
  logic code_last_r;
  logic [KCODE_W-1:0] code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_we_r <= 1'b0;
    end else begin
      code_we_r <= least_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (least_valid_r) begin
      code_bank_r <= least_bank_r;
      code_tone_r <= least_tone_r;
      code_last_r <= least_last_r;
      code_r      <= code_nxt;
    end
  end

  assign o_code_wr.we   = code_we_r;
  assign o_code_wr.bank = code_bank_r;
  assign o_code_wr.tone = code_tone_r;
  assign o_code_wdata   = code_r;
  assign o_code_last    = code_last_r;
  assign o_busy         = least_valid_r || code_we_r;

`ifndef SYNTHESIS
  // The sign-extended e_t must stay inside the sum
  a_e_t_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      least_valid_r |-> e_t_wide >= SUM_W'(E_T_MIN) && e_t_wide <= SUM_W'(E_T_MAX))
  else $error("tone %0d: e_t %0d outside its range", least_tone_r, least_e_t_r);

  a_least_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_tag.nstreams >= STREAMS_W'(1) && i_tag.nstreams <= STREAMS_W'(N_ANT))
  else $error("tone %0d: stream count %0d", i_tag.tone, i_tag.nstreams);

  a_rmm_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !tree[LEVELS][0][IQ_W-1])
  else $error("tone %0d: least R_mm is negative", i_tag.tone);
`endif

endmodule
