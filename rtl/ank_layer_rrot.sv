// Rotation of a pair's R slice by the pilot pair phasors
//
// The slice is read ROT_PILOT_LAT clocks ahead of its vector. We register the
// vector's look-ahead, pick each off-diagonal entry's phasor from the table
// entry of its parity in the next clock, Q_ab for a < b and conj(Q_ba) for
// a > b with a = perm[m] and b = perm[m+k], and register it beside the store
// data. The clock after turns, rounds and saturates every entry, so the slice
// leaves in the clock the store data used to arrive. R_mm is not turned, and an
// untracked vector takes the phasor (1, 0), which returns every entry exactly.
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
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (PH_FRAC - 1);
  localparam int unsigned BYTE_W = PH_W / 2;
  localparam int unsigned SLICE_W = IQ_W + BYTE_W;
  localparam int unsigned PRODUCTS = 4;

  if (PAIR < 1 || PAIR > N_ANT || N_ANT > ANT_MAX || ROT_PILOT_LAT != 2) begin : g_bad_config
    $error("ank_layer_rrot: unsupported PAIR or rotation latency");
  end

  // Rounded sum to 16 bits
  function automatic logic signed [IQ_W-1:0] shift_sat(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-PH_FRAC-1:0] rounded;
    rounded = (SUM_W - PH_FRAC)'(sum >>> PH_FRAC);
    if (rounded > (SUM_W - PH_FRAC)'(2 ** (IQ_W - 1) - 1)) begin
      return {1'b0, {(IQ_W - 1) {1'b1}}};
    end else if (rounded < -(SUM_W - PH_FRAC)'(2 ** (IQ_W - 1))) begin
      return {1'b1, {(IQ_W - 1) {1'b0}}};
    end
    return IQ_W'(rounded);
  endfunction

  // Look-ahead of the read, then the pair phasor of every entry. The store
  // data goes straight into a register, because it arrives late in its clock.
  logic                                tracked_r;
  logic                                parity_r;
  logic       [      STREAMS_W-1:0]    nstreams_r;
  logic       [ANT_MAX-1:0][ANT_IDX_W-1:0] perm_r;
  phasor_t    [PILOT_PAIRS_MAX-1:0]    pairs;
  logic                                turn;
  logic       [          ROW_W-1:0]    row;
  logic       [          ROW_W-1:0]    stream_a;
  phasor_t    [          TERMS-1:0]    phasor;
  phasor_t    [          TERMS-1:0]    phasor_r;
  r_slice_t                            slice_r;

  always_ff @(posedge i_clk) begin
    tracked_r  <= i_ahead.tracked;
    parity_r   <= i_ahead.parity;
    nstreams_r <= i_ahead.nstreams;
    perm_r     <= i_ahead.perm;
  end

  always_comb begin
    pairs    = i_table[parity_r].pair;
    turn     = tracked_r && (nstreams_r >= STREAMS_W'(PAIR));
    row      = ROW_W'(nstreams_r - STREAMS_W'(PAIR));
    stream_a = ROW_W'(perm_r[row] & ANT_IDX_W'(PERM_MASK));
    for (int k = 1; k <= TERMS; k++) begin
      logic [ROW_W-1:0] stream_b;
      stream_b = ROW_W'(perm_r[ROW_W'(row+ROW_W'(k))] & ANT_IDX_W'(PERM_MASK));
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
    slice_r  <= i_slice;
  end

  // Each product of an entry and a phasor part is the sum of two leaves that
  // synthesis keeps, on the low byte of the part and on its high byte, so that
  // each netlist can be checked on every input value. Products 0 to 3 of an
  // entry are Re R Re Q, Im R Im Q, Re R Im Q and Im R Re Q.
  logic signed [SUM_W-1:0] product[TERMS][PRODUCTS];

  if (PAIR > 1) begin : g_turn
    for (genvar k = 0; k < TERMS; k++) begin : g_entry
      for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
        logic signed [   IQ_W-1:0] entry;
        logic signed [   PH_W-1:0] part;
        logic signed [SLICE_W-1:0] low;
        logic signed [SLICE_W-1:0] high;

        assign entry = (p % 2 == 0) ? slice_r.off[k].re : slice_r.off[k].im;
        assign part  = (p == 0 || p == 3) ? phasor_r[k].re : phasor_r[k].im;

        ank_layer_rrot_low u_low (
            .i_entry  (entry),
            .i_byte   (part[BYTE_W-1:0]),
            .o_product(low)
        );

        ank_layer_rrot_high u_high (
            .i_entry  (entry),
            .i_byte   (part[PH_W-1:BYTE_W]),
            .o_product(high)
        );

        assign product[k][p] = SUM_W'(low) + (SUM_W'(high) <<< BYTE_W);
      end
    end
  end else begin : g_no_turn
    assign product = '{default: '0};
  end

  // Turn, round and saturate, each part as one sum of two products
  always_ff @(posedge i_clk) begin
    o_slice     <= '0;
    o_slice.rmm <= slice_r.rmm;
    if (PAIR > 1) begin
      for (int k = 0; k < TERMS; k++) begin
        o_slice.off[k].re <= shift_sat(product[k][0] - product[k][1] + HALF);
        o_slice.off[k].im <= shift_sat(product[k][2] + product[k][3] + HALF);
      end
    end
  end

`ifndef SYNTHESIS
  // A table phasor has parts of at most 1 in magnitude, so the products fit
  // and only an entry of -2^15 turned by a multiple of 90 degrees saturates
  logic [2:1] read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= {read_r[1], i_ahead.valid && !i_ahead.half};
    end
  end

  for (genvar k = 0; k < TERMS; k++) begin : g_check
    a_phasor_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r[2] |->
      ($signed(phasor_r[k].re) >= -16384) && ($signed(phasor_r[k].re) <= 16384) &&
      ($signed(phasor_r[k].im) >= -16384) && ($signed(phasor_r[k].im) <= 16384))
    else $error("ank_layer_rrot: pair %0d entry %0d phasor beyond 1", PAIR, k + 1);
  end

  // An untracked vector keeps its slice exactly
  logic [3:1] untracked_r;
  r_slice_t slice_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      untracked_r <= '0;
    end else begin
      untracked_r <= {untracked_r[2:1], !i_ahead.tracked && i_ahead.valid && !i_ahead.half};
    end
    slice_seen_r <= slice_r;
  end

  a_untracked_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) untracked_r[3] |->
    (o_slice.rmm == slice_seen_r.rmm) &&
    ((PAIR == 1) || (o_slice.off[TERMS-1:0] == slice_seen_r.off[TERMS-1:0])))
  else $error("ank_layer_rrot: pair %0d turned the slice of an untracked vector", PAIR);
`endif

endmodule
