// The CORDIC passes of one QRD stage, with the matrix's sideband beside them
//
// The first pass makes the pivot entry of each of the N_ANT + 1 rows real,
// and one fold level per pass then reduces the pivot column into row 0 as a
// binary tree. The vectored pairs of a fold are the real pivot entries of its
// row pairs, taken straight from the previous pass.
//
// The sideband moves one step every qrd_ii(N_ANT) clocks, on the phase of
// the stage's first words. A reset line of slot marks runs beside it, so the stage can
// check that each matrix meets its own sideband after the passes. The
// sideband comes from a register loaded with the first word, so its line is
// one step shorter than the mark line, which takes the head directly.
module ank_qrd_chain
  import ank_pkg::*;
#(
    parameter  int unsigned N_ANT       = 4,
    parameter  int unsigned COLS        = 4,
    parameter  int unsigned PIV         = 0,
    parameter  int unsigned VSLOT       = 0,
    parameter  bit          FULL        = 1'b0,
    parameter  int unsigned SIDE_W      = 1,
    parameter  int unsigned SHIFT_PHASE = 0,
    localparam int unsigned WORD_IDX_W  = $clog2(qrd_ii(N_ANT))
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic    [WORD_IDX_W-1:0]            i_phase,
    input  logic                                i_head,
    input  logic    [    SIDE_W-1:0]            i_side,
    input  logic                                i_valid,
    input  logic    [WORD_IDX_W-1:0]            i_slot,
    input  cplx_w_t [       N_ANT:0][ COLS-1:0] i_word,
    input  logic    [       N_ANT:0][QRD_W-1:0] i_vin_x,
    input  logic    [       N_ANT:0][QRD_W-1:0] i_vin_y,
    input  logic    [       N_ANT:0]            i_neg,
    output logic                                o_valid,
    output logic    [WORD_IDX_W-1:0]            o_slot,
    output cplx_w_t [       N_ANT:0][ COLS-1:0] o_word,
    output cplx16_t [      COLS-1:0]            o_q16,
    output logic                                o_live,
    output logic    [    SIDE_W-1:0]            o_side
);

  localparam int unsigned LEVELS = $clog2(N_ANT + 1);
  localparam int unsigned PASSES = 1 + LEVELS;
  localparam int unsigned PASS_LAT = 2 + QRD_ITER / 2;
  localparam int unsigned SIDE_DEPTH = PASSES * PASS_LAT / qrd_ii(N_ANT);

  // Row pairs of a fold level
  function automatic int unsigned pairs(int unsigned level);
    int unsigned count;
    count = 0;
    for (int unsigned a = 0; a + 2 ** (level - 1) <= N_ANT; a += 2 ** level) begin
      count++;
    end
    return count;
  endfunction

  logic [PASSES:0] pass_valid;
  logic [PASSES:0][WORD_IDX_W-1:0] pass_slot;
  cplx_w_t [PASSES:0][N_ANT:0][COLS-1:0] pass_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the last pass's rounded row 0 is a result
  cplx16_t [PASSES-1:0][COLS-1:0] pass_q16;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_valid[0] = i_valid;
  assign pass_slot[0]  = i_slot;
  assign pass_word[0]  = i_word;

  // Every row on its own
  ank_qrd_pass #(
      .N_ANT(N_ANT),
      .LEVEL(0),
      .COLS (COLS),
      .PIV  (PIV),
      .VSLOT(VSLOT),
      .FULL (FULL),
      .NV   (N_ANT + 1)
  ) u_pass_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pass_valid[0]),
      .i_slot (pass_slot[0]),
      .i_word (pass_word[0]),
      .i_vin_x(i_vin_x),
      .i_vin_y(i_vin_y),
      .i_neg  (i_neg),
      .o_valid(pass_valid[1]),
      .o_slot (pass_slot[1]),
      .o_word (pass_word[1]),
      .o_q16  (pass_q16[0])
  );

  // Fold levels
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned NV = pairs(l);
    logic [NV-1:0][QRD_W-1:0] vin_x;
    logic [NV-1:0][QRD_W-1:0] vin_y;

    for (genvar v = 0; v < NV; v++) begin : g_pair
      assign vin_x[v] = pass_word[l][v*2**l][PIV].re;
      assign vin_y[v] = pass_word[l][v*2**l+2**(l-1)][PIV].re;
    end

    ank_qrd_pass #(
        .N_ANT(N_ANT),
        .LEVEL(l),
        .COLS (COLS),
        .PIV  (PIV),
        .VSLOT(VSLOT),
        .FULL (FULL),
        .NV   (NV)
    ) u_pass (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pass_valid[l]),
        .i_slot (pass_slot[l]),
        .i_word (pass_word[l]),
        .i_vin_x(vin_x),
        .i_vin_y(vin_y),
        .i_neg  ('0),
        .o_valid(pass_valid[l+1]),
        .o_slot (pass_slot[l+1]),
        .o_word (pass_word[l+1]),
        .o_q16  (pass_q16[l])
    );
  end

  assign o_valid = pass_valid[PASSES];
  assign o_slot  = pass_slot[PASSES];
  assign o_word  = pass_word[PASSES];
  assign o_q16   = pass_q16[PASSES-1];

  // Sideband and slot marks
  logic shift;
  logic [SIDE_DEPTH:0] live_r;

  assign shift = i_phase == WORD_IDX_W'(SHIFT_PHASE);

  ank_qrd_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(SIDE_DEPTH)
  ) u_side (
      .i_clk (i_clk),
      .i_en  (shift),
      .i_data(i_side),
      .o_data(o_side)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else if (shift) begin
      live_r <= {live_r[SIDE_DEPTH-1:0], i_head};
    end
  end

  assign o_live = live_r[SIDE_DEPTH];

endmodule
