// One CORDIC pass of a QRD stage over the N_ANT + 1 active rows
//
// Each vectoring unit looks at its pivot pair and hands its direction bits to
// the rotation units of its rows, which apply them one clock later to every
// column and then compensate the gain. LEVEL 0 makes the pivot entry of every
// row real. Fold level l pairs each row whose index is a multiple of 2^l with
// the row 2^(l-1) below it, so rows (0, 1) and (2, 3), then (0, 2), then
// (0, 4) at four antennas. A matrix arrives as qrd_ii(N_ANT) words on
// consecutive clocks, so every unit serves each word in turn, and only the
// word in slot VSLOT carries the pivot column.
module ank_qrd_pass
  import ank_pkg::*;
#(
    parameter  int unsigned N_ANT      = 4,
    parameter  int unsigned LEVEL      = 0,
    parameter  int unsigned COLS       = 4,
    parameter  int unsigned PIV        = 0,
    parameter  int unsigned VSLOT      = 0,
    parameter  bit          FULL       = 1'b0,
    parameter  int unsigned NV         = N_ANT + 1,
    localparam int unsigned WORD_IDX_W = $clog2(qrd_ii(N_ANT))
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  logic    [WORD_IDX_W-1:0]            i_slot,
    input  cplx_w_t [       N_ANT:0][ COLS-1:0] i_word,
    input  logic    [        NV-1:0][QRD_W-1:0] i_vin_x,
    input  logic    [        NV-1:0][QRD_W-1:0] i_vin_y,
    input  logic    [        NV-1:0]            i_neg,
    output logic                                o_valid,
    output logic    [WORD_IDX_W-1:0]            o_slot,
    output cplx_w_t [       N_ANT:0][ COLS-1:0] o_word,
    output cplx16_t [      COLS-1:0]            o_q16
);

  localparam int unsigned ROWS = N_ANT + 1;
  localparam int unsigned LAT = 2 + QRD_ITER / 2;
  localparam int unsigned PROD_W = QRD_W + 18;

  // Row roles of each vectoring unit
  function automatic int unsigned row_a(int unsigned v);
    int unsigned row;
    if (LEVEL == 0) begin
      row = v;
    end else begin
      row = v * 2 ** LEVEL;
    end
    return row;
  endfunction

  function automatic int unsigned row_b(int unsigned v);
    int unsigned row;
    if (LEVEL == 0) begin
      row = v;
    end else begin
      row = v * 2 ** LEVEL + 2 ** (LEVEL - 1);
    end
    return row;
  endfunction

  function automatic bit rotated(int unsigned r);
    bit hit;
    hit = 1'b0;
    for (int unsigned v = 0; v < NV; v++) begin
      if (r == row_a(v) || r == row_b(v)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  if (row_b(NV - 1) >= ROWS) begin : g_bad_pairs
    $error("level %0d: %0d units reach past row %0d", LEVEL, NV, ROWS - 1);
  end

  // Gain compensation and the store format, rnd(v * KINV, 16) and rnd(that, 4)
  /* verilator lint_off UNUSEDSIGNAL */
  // The low product bits are rounded away
  function automatic logic signed [QRD_W-1:0] gain(input logic signed [QRD_W-1:0] v);
    logic signed [PROD_W-1:0] p;
    p = v * $signed(PROD_W'(CORDIC_KINV)) + $signed(PROD_W'(1 << 15));
    return p[QRD_W+15:16];
  endfunction

  // The two roundings fold into one constant, so R and Q^H need no extra clock
  function automatic logic signed [IQ_W-1:0] store_fmt(input logic signed [QRD_W-1:0] v);
    logic signed [PROD_W-1:0] p;
    logic signed [PROD_W-21:0] q;
    logic signed [IQ_W-1:0] stored;
    p = v * $signed(PROD_W'(CORDIC_KINV)) + $signed(PROD_W'((1 << 15) + (1 << 19)));
    q = p[PROD_W-1:20];
    if (q > $signed((PROD_W - 20)'(32767))) begin
      stored = 16'sh7fff;
    end else if (q < -$signed((PROD_W - 20)'(32768))) begin
      stored = -16'sh8000;
    end else begin
      stored = q[IQ_W-1:0];
    end
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [QRD_W-1:0] rot_re[ROWS][COLS];
  logic signed [QRD_W-1:0] rot_im[ROWS][COLS];
  cplx_w_t [ROWS-1:0][COLS-1:0] word_nxt;
  cplx_w_t [ROWS-1:0][COLS-1:0] word_r;
  cplx16_t [COLS-1:0] q16_nxt;
  cplx16_t [COLS-1:0] q16_r;
  logic [NV-1:0][QRD_ITER/2-1:0][1:0] dir;
  logic vec_en;
  logic [LAT-1:0] valid_r;
  logic [LAT-1:0][WORD_IDX_W-1:0] slot_r;

  assign vec_en = i_valid && (FULL || i_slot == WORD_IDX_W'(VSLOT));

  // Valid and word slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      slot_r  <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
      slot_r  <= {slot_r[LAT-2:0], i_slot};
    end
  end

  // Vectoring units
  for (genvar v = 0; v < NV; v++) begin : g_vec
    ank_cordic_vec u_vec (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (vec_en),
        .i_x    (i_vin_x[v]),
        .i_y    (i_vin_y[v]),
        .o_dir  (dir[v])
    );
  end

  // Rotation units
  if (LEVEL == 0) begin : g_row_pass
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        ank_cordic_rot u_rot (
            .i_clk(i_clk),
            .i_neg(i_neg[r]),
            .i_a  (i_word[r][c].re),
            .i_b  (i_word[r][c].im),
            .i_dir(dir[r]),
            .o_a  (rot_re[r][c]),
            .o_b  (rot_im[r][c])
        );
      end
    end
  end else begin : g_fold_pass
    for (genvar v = 0; v < NV; v++) begin : g_pair
      for (genvar c = 0; c < COLS; c++) begin : g_col
        ank_cordic_rot u_rot_re (
            .i_clk(i_clk),
            .i_neg(i_neg[v]),
            .i_a  (i_word[row_a(v)][c].re),
            .i_b  (i_word[row_b(v)][c].re),
            .i_dir(dir[v]),
            .o_a  (rot_re[row_a(v)][c]),
            .o_b  (rot_re[row_b(v)][c])
        );

        ank_cordic_rot u_rot_im (
            .i_clk(i_clk),
            .i_neg(i_neg[v]),
            .i_a  (i_word[row_a(v)][c].im),
            .i_b  (i_word[row_b(v)][c].im),
            .i_dir(dir[v]),
            .o_a  (rot_im[row_a(v)][c]),
            .o_b  (rot_im[row_b(v)][c])
        );
      end
    end

    // Rows left alone keep their values exactly
    for (genvar r = 0; r < ROWS; r++) begin : g_idle
      if (!rotated(r)) begin : g_hold
        for (genvar c = 0; c < COLS; c++) begin : g_col
          logic [2*QRD_W-1:0] held;

          ank_qrd_delay #(
              .WIDTH(2 * QRD_W),
              .DEPTH(LAT - 1)
          ) u_hold (
              .i_clk (i_clk),
              .i_en  (1'b1),
              .i_data(i_word[r][c]),
              .o_data(held)
          );

          assign rot_re[r][c] = held[QRD_W-1:0];
          assign rot_im[r][c] = held[2*QRD_W-1:QRD_W];
        end
      end
    end
  end

  // Gain compensation, then the vectored y is cleared
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        if (rotated(r)) begin
          word_nxt[r][c].re = gain(rot_re[r][c]);
          word_nxt[r][c].im = gain(rot_im[r][c]);
        end else begin
          word_nxt[r][c].re = rot_re[r][c];
          word_nxt[r][c].im = rot_im[r][c];
        end
      end
    end

    if (FULL || slot_r[LAT-2] == WORD_IDX_W'(VSLOT)) begin
      for (int v = 0; v < NV; v++) begin
        if (LEVEL == 0) begin
          word_nxt[row_b(v)][PIV].im = '0;
        end else begin
          word_nxt[row_b(v)][PIV].re = '0;
        end
      end
    end

    for (int c = 0; c < COLS; c++) begin
      q16_nxt[c].re = store_fmt(rot_re[0][c]);
      q16_nxt[c].im = store_fmt(rot_im[0][c]);
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
    q16_r  <= q16_nxt;
  end

  assign o_valid = valid_r[LAT-1];
  assign o_slot  = slot_r[LAT-1];
  assign o_word  = word_r;
  assign o_q16   = q16_r;

`ifndef SYNTHESIS
  // Only the first pass of a stage can see a negative x
  if (LEVEL != 0) begin : g_assert_fold
    for (genvar v = 0; v < NV; v++) begin : g_vec
      a_x_non_negative :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_en |-> !i_vin_x[v][QRD_W-1])
      else $error("fold level %0d: vectored x is negative", LEVEL);

      a_no_negate :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_neg[v])
      else $error("fold level %0d: negate requested", LEVEL);
    end
  end
`endif

endmodule
