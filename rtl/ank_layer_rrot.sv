// Rotation of a pair's R slice by the pilot pair phasors
//
// The slice is read ROT_PILOT_LAT clocks ahead of its vector. In the read
// clock we pick each off-diagonal entry's phasor from the table entry of the
// vector's parity, Q_ab for a < b and conj(Q_ba) for a > b with a = perm[m] and
// b = perm[m+k], and register it. The store data is multiplied in the next
// clock, and the clock after rounds and saturates the sums, so the turned slice
// leaves in the same clock the store data used to arrive. R_mm is not turned,
// and an untracked vector takes the phasor (1, 0), which returns every entry
// exactly.
module ank_layer_rrot
  import ank_pkg::*;
#(
    parameter int unsigned PAIR  = 1,
    parameter int unsigned N_ANT = 4
) (
    input  logic                     i_clk,
    // Only the checks below are reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the vector's select fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  vec_ahead_t               i_ahead,
    input  pilot_entry_t [      1:0] i_table,
    input  r_slice_t                 i_slice,
    /* verilator lint_on UNUSEDSIGNAL */
    output r_slice_t                 o_slice
);

  localparam int unsigned TERMS = (PAIR > 1) ? PAIR - 1 : 1;
  localparam int unsigned PROD_W = 2 * IQ_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned ROW_W = $clog2(ANT_MAX);
  localparam int unsigned PERM_MASK = (1 << perm_bits(N_ANT)) - 1;

  if (PAIR < 1 || PAIR > N_ANT || N_ANT > ANT_MAX || ROT_PILOT_LAT != 2) begin : g_bad_config
    $error("ank_layer_rrot: unsupported PAIR or rotation latency");
  end

  function automatic logic signed [IQ_W-1:0] round_sat(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-PH_FRAC-1:0] rounded;
    rounded = (SUM_W - PH_FRAC)'((sum + (SUM_W'(1) <<< (PH_FRAC - 1))) >>> PH_FRAC);
    if (rounded > (SUM_W - PH_FRAC)'(2 ** (IQ_W - 1) - 1)) begin
      return {1'b0, {(IQ_W - 1) {1'b1}}};
    end else if (rounded < -(SUM_W - PH_FRAC)'(2 ** (IQ_W - 1))) begin
      return {1'b1, {(IQ_W - 1) {1'b0}}};
    end
    return IQ_W'(rounded);
  endfunction

  // Pair phasor of every entry, in the read clock
  phasor_t [PILOT_PAIRS_MAX-1:0] pairs;
  logic                    turn;
  logic        [ROW_W-1:0] row;
  logic        [ROW_W-1:0] stream_a;
  phasor_t     [TERMS-1:0] phasor;
  phasor_t     [TERMS-1:0] phasor_r;

  always_comb begin
    pairs    = i_table[i_ahead.parity].pair;
    turn     = i_ahead.tracked && (i_ahead.nstreams >= STREAMS_W'(PAIR));
    row      = ROW_W'(i_ahead.nstreams - STREAMS_W'(PAIR));
    stream_a = ROW_W'(i_ahead.perm[row] & ANT_IDX_W'(PERM_MASK));
    for (int k = 1; k <= TERMS; k++) begin
      logic [ROW_W-1:0] stream_b;
      stream_b = ROW_W'(i_ahead.perm[ROW_W'(row+ROW_W'(k))] & ANT_IDX_W'(PERM_MASK));
      phasor[k-1] = PHASOR_ONE;
      if (turn && (PAIR > 1)) begin
        for (int a = 0; a < N_ANT; a++) begin
          for (int b = a + 1; b < N_ANT; b++) begin
            if ((stream_a == ROW_W'(a)) && (stream_b == ROW_W'(b))) begin
              phasor[k-1] = pairs[pilot_pair(a, b)];
            end
            if ((stream_a == ROW_W'(b)) && (stream_b == ROW_W'(a))) begin
              phasor[k-1].re = pairs[pilot_pair(a, b)].re;
              phasor[k-1].im = -pairs[pilot_pair(a, b)].im;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    phasor_r <= phasor;
  end

  // Products with the store data
  logic signed [PROD_W-1:0] re_re_r[TERMS];
  logic signed [PROD_W-1:0] im_im_r[TERMS];
  logic signed [PROD_W-1:0] re_im_r[TERMS];
  logic signed [PROD_W-1:0] im_re_r[TERMS];
  logic signed [  IQ_W-1:0] rmm_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TERMS; k++) begin
      re_re_r[k] <= i_slice.off[k].re * phasor_r[k].re;
      im_im_r[k] <= i_slice.off[k].im * phasor_r[k].im;
      re_im_r[k] <= i_slice.off[k].re * phasor_r[k].im;
      im_re_r[k] <= i_slice.off[k].im * phasor_r[k].re;
    end
    rmm_r <= i_slice.rmm;
  end

  // Sums, rounding and saturation
  always_ff @(posedge i_clk) begin
    o_slice     <= '0;
    o_slice.rmm <= rmm_r;
    if (PAIR > 1) begin
      for (int k = 0; k < TERMS; k++) begin
        o_slice.off[k].re <= round_sat(SUM_W'(re_re_r[k]) - SUM_W'(im_im_r[k]));
        o_slice.off[k].im <= round_sat(SUM_W'(re_im_r[k]) + SUM_W'(im_re_r[k]));
      end
    end
  end

`ifndef SYNTHESIS
  // A table phasor has parts of at most 1 in magnitude, so the products fit
  // and only an entry of -2^15 turned by a multiple of 90 degrees saturates
  logic read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_ahead.valid && !i_ahead.half;
    end
  end

  for (genvar k = 0; k < TERMS; k++) begin : g_check
    a_phasor_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |->
      ($signed(phasor_r[k].re) inside {[-16384 : 16384]}) &&
      ($signed(phasor_r[k].im) inside {[-16384 : 16384]}))
    else $error("ank_layer_rrot: pair %0d entry %0d phasor beyond 1", PAIR, k + 1);
  end

  // An untracked vector keeps its slice exactly
  logic [3:1] untracked_r;
  r_slice_t slice_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      untracked_r <= '0;
    end else begin
      untracked_r <= {untracked_r[2:1], !i_ahead.tracked && i_ahead.valid && !i_ahead.half};
    end
    slice_r[0]  <= i_slice;
    slice_r[1]  <= slice_r[0];
  end

  a_untracked_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) untracked_r[3] |->
    (o_slice.rmm == slice_r[1].rmm) &&
    ((PAIR == 1) || (o_slice.off[TERMS-1:0] == slice_r[1].off[TERMS-1:0])))
  else $error("ank_layer_rrot: pair %0d turned the slice of an untracked vector", PAIR);
`endif

endmodule
