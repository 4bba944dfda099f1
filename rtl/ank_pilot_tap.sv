// Pilot tap of a pair's first stage
//
// For a tracked pilot vector we form u = z'[m] - rnd(w, 8), with w the sum of
// the turned entries times the other rows' pilots q_j, and send
// t = u (a_m - j b_m) to ank_pilot as one tap record. We fold the rounding
// constant and -256 z'[m] into the sum as one more term, so the tree gives
// -u directly after the shift. The record leaves PILOT_TAP_LAT clocks after the
// vector enters the stage and never holds the stage up.
module ank_pilot_tap
  import ank_pkg::*;
#(
    parameter int unsigned PAIR  = 1,
    parameter int unsigned N_ANT = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_half,
    // Only the row's fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  vec_sb_t                       i_sb,
    // Turned entries, one clock after the vector
    input  cplx16_t       [ANT_MAX-2:0]   i_off,
    /* verilator lint_on UNUSEDSIGNAL */
    output pilot_tap_t                    o_tap
);

  localparam int unsigned PRODUCTS = PAIR - 1;
  localparam int unsigned TERMS = PRODUCTS + 1;
  localparam int unsigned GROUPS = (TERMS + 3) / 4;
  localparam int unsigned ROW_W = $clog2(ANT_MAX);
  localparam int unsigned PERM_MASK = (1 << perm_bits(N_ANT)) - 1;
  localparam int unsigned V_W = IQ_W + 1;
  localparam int unsigned PRODUCT_W = V_W + PQ_W;
  localparam int unsigned TERM_W = Z_W + 1 + PQ_FRAC;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned X_W = U_W + 1;
  localparam int unsigned T_W = PILOT_TAP_W;

  if (PAIR < 1 || PAIR > N_ANT || N_ANT > ANT_MAX || PILOT_TAP_LAT != 6 ||
      PRODUCT_W + 1 > TERM_W) begin : g_bad_config
    $error("ank_pilot_tap: unsupported PAIR or tap latency");
  end

  // Pilot value of a code field: 01 is +1, 11 is -1, 00 and 10 are 0
  typedef struct packed {
    logic one;
    logic neg;
  } unit_t;

  function automatic unit_t unit_of(logic [1:0] field);
    unit_t value;
    value.one = field[0];
    value.neg = field[1];
    return value;
  endfunction

  function automatic logic signed [T_W-1:0] times_unit(logic signed [T_W-1:0] value,
                                                      unit_t unit);
    if (!unit.one) begin
      return '0;
    end
    return unit.neg ? -value : value;
  endfunction

  // Row fields, registered with the vector
  logic                      pass;
  logic        [ROW_W-1:0]   row;
  logic                      tap_go;
  logic                      last_go;
  logic        [  5:0]       valid_r;
  logic        [  5:0]       last_r;
  unit_t                     a_r      [TERMS];
  unit_t                     b_r      [TERMS];
  logic                      amp_r;
  qam_e                      qam_r    [TERMS];
  cplx_z_t                   z_r;
  logic        [ROW_W-1:0]   stream_r [   5];
  logic                      slot_r   [   5];
  logic [PILOT_GAIN_W-1:0]   gain_r   [   5];
  logic                      ahead_r  [   5];
  unit_t                     a_row_r  [ 2:5];
  unit_t                     b_row_r  [ 2:5];

  always_comb begin
    pass    = i_sb.nstreams < STREAMS_W'(PAIR);
    row     = ROW_W'(i_sb.nstreams - STREAMS_W'(PAIR));
    tap_go  = i_valid && !i_half && i_sb.pilot.tracked && i_sb.pilot.mark && !pass;
    last_go = i_valid && !i_half && i_sb.pilot.tracked && i_sb.pilot.symbol_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[4:0], tap_go};
      last_r  <= {last_r[4:0], last_go};
    end
  end

  // Index 0 is the row itself, k the row m + k
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TERMS; k++) begin
      logic [ROW_W-1:0] at;
      at = ROW_W'(row + ROW_W'(k));
      a_r[k]   <= unit_of(i_sb.pilot.codes[at][1:0]);
      b_r[k]   <= unit_of(i_sb.pilot.codes[at][3:2]);
      qam_r[k] <= i_sb.row_qam[at];
    end
    amp_r       <= i_sb.pilot.amp;
    z_r         <= i_sb.z[row];
    stream_r[0] <= pass ? '0 : ROW_W'(i_sb.meta.perm[row] & ANT_IDX_W'(PERM_MASK));
    slot_r[0]   <= i_sb.pilot.parity;
    gain_r[0]   <= i_sb.pilot.gain;
    ahead_r[0]  <= i_sb.pilot.symbol_ahead;
    for (int s = 1; s < 5; s++) begin
      stream_r[s] <= stream_r[s-1];
      slot_r[s]   <= slot_r[s-1];
      gain_r[s]   <= gain_r[s-1];
      ahead_r[s]  <= ahead_r[s-1];
    end
  end

  // v_k = off'[k-1] (a + j b) of the rows below. Only the products read
  // them, and the first pair has none.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [V_W-1:0] v_re_r[TERMS];
  logic signed [V_W-1:0] v_im_r[TERMS];
  logic                  amp_r2;
  qam_e                  qam_r2[TERMS];
  /* verilator lint_on UNUSEDSIGNAL */
  cplx_z_t               z_r2;

  always_ff @(posedge i_clk) begin
    v_re_r[0] <= '0;
    v_im_r[0] <= '0;
    for (int k = 1; k < TERMS; k++) begin
      v_re_r[k] <= V_W'(times_unit(T_W'(i_off[k-1].re), a_r[k]) -
                        times_unit(T_W'(i_off[k-1].im), b_r[k]));
      v_im_r[k] <= V_W'(times_unit(T_W'(i_off[k-1].re), b_r[k]) +
                        times_unit(T_W'(i_off[k-1].im), a_r[k]));
    end
    amp_r2     <= amp_r;
    qam_r2     <= qam_r;
    z_r2       <= z_r;
    a_row_r[2] <= a_r[0];
    b_row_r[2] <= b_r[0];
    for (int s = 3; s <= 5; s++) begin
      a_row_r[s] <= a_row_r[s-1];
      b_row_r[s] <= b_row_r[s-1];
    end
  end

  // Products with PQ, each a leaf that synthesis keeps, so that its netlist
  // can be checked on every input value
  logic signed [PRODUCT_W-1:0] product_re[TERMS];
  logic signed [PRODUCT_W-1:0] product_im[TERMS];

  for (genvar k = 0; k < TERMS; k++) begin : g_product
    if (k == 0) begin : g_row
      assign product_re[k] = '0;
      assign product_im[k] = '0;
    end else begin : g_below
      ank_pilot_tap_pq u_re (
          .i_value  (v_re_r[k]),
          .i_amp    (amp_r2),
          .i_qam    (qam_r2[k]),
          .o_product(product_re[k])
      );

      ank_pilot_tap_pq u_im (
          .i_value  (v_im_r[k]),
          .i_amp    (amp_r2),
          .i_qam    (qam_r2[k]),
          .o_product(product_im[k])
      );
    end
  end

  // The products, and the term 128 - 256 z'[m]
  logic signed [TERM_W-1:0] term_re_r[TERMS];
  logic signed [TERM_W-1:0] term_im_r[TERMS];

  always_ff @(posedge i_clk) begin
    term_re_r[0] <= {-(Z_W + 1)'(z_r2.re), PQ_FRAC'(1 << (PQ_FRAC - 1))};
    term_im_r[0] <= {-(Z_W + 1)'(z_r2.im), PQ_FRAC'(1 << (PQ_FRAC - 1))};
    for (int k = 1; k < TERMS; k++) begin
      term_re_r[k] <= TERM_W'(product_re[k]);
      term_im_r[k] <= TERM_W'(product_im[k]);
    end
  end

  // Sum in two levels of up to four terms
  logic signed [SUM_W-1:0] group_re_r[GROUPS];
  logic signed [SUM_W-1:0] group_im_r[GROUPS];
  logic signed [X_W-1:0]   neg_u_re_r;
  logic signed [X_W-1:0]   neg_u_im_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic signed [SUM_W-1:0] sum_re;
      logic signed [SUM_W-1:0] sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int k = 4 * g; k < 4 * g + 4; k++) begin
        if (k < TERMS) begin
          sum_re = sum_re + SUM_W'(term_re_r[k]);
          sum_im = sum_im + SUM_W'(term_im_r[k]);
        end
      end
      group_re_r[g] <= sum_re;
      group_im_r[g] <= sum_im;
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] total_re;
    logic signed [SUM_W-1:0] total_im;
    total_re = '0;
    total_im = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total_re = total_re + group_re_r[g];
      total_im = total_im + group_im_r[g];
    end
    neg_u_re_r <= X_W'(total_re >>> PQ_FRAC);
    neg_u_im_r <= X_W'(total_im >>> PQ_FRAC);
  end

  // t = u (a_m - j b_m), with u = -(the sum shifted). Each part is one
  // four-input add of the inverted or plain parts and their carries, so the
  // negations do not chain in front of the sum.
  function automatic logic signed [T_W-1:0] invert_of(logic signed [T_W-1:0] value, unit_t unit);
    if (!unit.one) begin
      return '0;
    end
    return unit.neg ? ~value : value;
  endfunction

  function automatic logic signed [T_W-1:0] carry_of(unit_t unit);
    return T_W'(unit.one && unit.neg);
  endfunction

  unit_t neg_a;
  unit_t neg_b;
  unit_t b_row;
  logic signed [T_W-1:0] t_re;
  logic signed [T_W-1:0] t_im;

  always_comb begin
    neg_a     = a_row_r[5];
    neg_a.neg = !a_row_r[5].neg;
    neg_b     = b_row_r[5];
    neg_b.neg = !b_row_r[5].neg;
    b_row     = b_row_r[5];
    t_re = invert_of(T_W'(neg_u_re_r), neg_a) + invert_of(T_W'(neg_u_im_r), neg_b) +
           carry_of(neg_a) + carry_of(neg_b);
    t_im = invert_of(T_W'(neg_u_im_r), neg_a) + invert_of(T_W'(neg_u_re_r), b_row) +
           carry_of(neg_a) + carry_of(b_row);
  end

  always_ff @(posedge i_clk) begin
    o_tap.t_re   <= t_re;
    o_tap.t_im   <= t_im;
    o_tap.stream <= stream_r[4];
    o_tap.slot   <= slot_r[4];
    o_tap.gain   <= gain_r[4];
    o_tap.ahead  <= ahead_r[4];
  end

  assign o_tap.valid = valid_r[5];
  assign o_tap.last  = last_r[5];

`ifndef SYNTHESIS
  // w fits 32 bits and u 24 bits, by the bound on a row of R
  logic signed [SUM_W-1:0] w_re;
  logic signed [SUM_W-1:0] w_im;

  always_comb begin
    w_re = '0;
    w_im = '0;
    for (int k = 1; k < TERMS; k++) begin
      w_re = w_re + SUM_W'(term_re_r[k]);
      w_im = w_im + SUM_W'(term_im_r[k]);
    end
  end

  a_w_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] |->
    ($signed(w_re) >= -(SUM_W'(1) <<< 31)) && ($signed(w_re) < (SUM_W'(1) <<< 31)) &&
    ($signed(w_im) >= -(SUM_W'(1) <<< 31)) && ($signed(w_im) < (SUM_W'(1) <<< 31)))
  else $error("ank_pilot_tap: pair %0d w (%0d, %0d) beyond 32 bits", PAIR, w_re, w_im);

  a_u_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[4] |->
    (neg_u_re_r > -(X_W'(1) <<< (U_W - 1))) && (neg_u_re_r <= (X_W'(1) <<< (U_W - 1))) &&
    (neg_u_im_r > -(X_W'(1) <<< (U_W - 1))) && (neg_u_im_r <= (X_W'(1) <<< (U_W - 1))))
  else $error("ank_pilot_tap: pair %0d u beyond %0d bits", PAIR, U_W);

  // A record names a stream of the build, and only a first slot taps
  a_tap_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap.valid |-> (int'(o_tap.stream) < int'(N_ANT)))
  else $error("ank_pilot_tap: pair %0d record for stream %0d", PAIR, o_tap.stream);

  a_tap_first_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_half |-> !tap_go && !last_go)
  else $error("ank_pilot_tap: pair %0d tapped a second slot", PAIR);

  // A row with a = b = 0 adds nothing
  logic row_zero_r;

  always_ff @(posedge i_clk) begin
    row_zero_r <= !a_row_r[5].one && !b_row_r[5].one;
  end

  a_tap_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap.valid && row_zero_r |-> (o_tap.t_re == '0) && (o_tap.t_im == '0))
  else $error("ank_pilot_tap: pair %0d nonzero tap from a zero pilot", PAIR);
`endif

endmodule
