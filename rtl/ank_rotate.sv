// Admission of received vectors and the rotation z = Q^H y.
//
// A vector is admitted when its packet holds a bank and an output FIFO credit
// is free. A packet's first vector waits for its bank to be READY and takes
// it, and the later ones follow the bank we recorded then. Q^H and meta are
// read in the admission clock, and z leaves rot_lat(N_ANT) clocks later. A
// K=16 vector leaves on two consecutive clocks, so nothing is admitted in the
// clock after it. A vector of an APRIORI packet also waits for its prior beat,
// which we take apart into I and Q priors by the packet's standard and permute
// into detection order with the tone's permutation, alongside z.
//
// A vector of an AUTO packet takes its K from its tone's code, which we read
// from the store ahead of admission in vector order and queue, so that no RAM
// data reaches ready or the pacing. Fixed-K packets are passed over by the
// code reads and are admitted as they would be without them.
//
// Every vector then passes the phase multiply, which turns a vector of a
// PILOT packet by the phasor entry of its tracked symbol's parity and leaves
// the others as they are, so every vector takes the same latency. We count
// the tracked symbols (G) and hold the first vector of symbol G until ank_pilot
// has finished the update of G - 2, whose entry that symbol reads.
module ank_rotate
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_y_valid,
    output logic   o_y_ready,
    input  y_vec_t i_y,

    input  logic        i_p_valid,
    output logic        o_p_ready,
    input  prior_beat_t i_p,

    input  bank_state_e [1:0] i_bank_state,
    input  ctx_der_t    [1:0] i_bank_ctx,
    output logic              o_take,
    output logic              o_take_bank,

    output store_rd_t                            o_qh_rd,
    input  cplx16_t   [ANT_MAX-1:0][ANT_MAX-1:0] i_qh_rdata,
    input  meta_t                                i_meta_rdata,

    // Code reads, data the clock after
    output store_rd_t               o_code_rd,
    input  logic      [KCODE_W-1:0] i_code_rdata,

    input logic i_credit_return,

    // Pilot table entries by parity, and the count of updates that ank_pilot
    // has finished (an entry is written and its slot cleared when it counts)
    input pilot_entry_t [            1:0] i_pilot_table,
    input logic         [PILOT_CNT_W-1:0] i_pilot_updates,

    // The vector of o_valid ROT_PILOT_LAT clocks ahead, for the first R read
    output vec_ahead_t o_ahead,

    output logic                     o_valid,
    output logic                     o_half,
    output vec_sb_t                  o_sb,
    output prior_row_t [ANT_MAX-1:0] o_prior_rows,
    output llr_vec_t                 o_prior_streams,
    output logic                     o_ev_zsat,
    output logic                     o_drained
);

  // Antennas 2h and 2h + 1 are summed first
  localparam int unsigned PAIRS = (N_ANT + 1) / 2;

  // Sums of up to eight full-scale products need one bit more than four
  localparam int unsigned PROD_W = 2 * IQ_W;
  localparam int unsigned DIFF_W = PROD_W + 1;
  localparam int unsigned PAIR_W = DIFF_W + 1;
  localparam int unsigned ACC_W = (PAIRS > 2) ? PAIR_W + 2 : PAIR_W + 1;
  localparam int unsigned SHIFT_LEFT_MAX = 16;
  localparam int unsigned WIDE_W = ACC_W + SHIFT_LEFT_MAX + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam logic signed [Z_W-1:0] Z_POS = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam logic signed [Z_W-1:0] Z_NEG = {1'b1, {(Z_W - 1) {1'b0}}};

  // Output FIFO credits, and the sideband fields a build carries: the meta
  // word's perm entries and the stream count up to ant_w(N_ANT)
  localparam int unsigned CREDITS = out_fifo_depth(N_ANT);
  localparam int unsigned CREDITS_W = credit_w(N_ANT);
  localparam int unsigned ANT_W = ant_w(N_ANT);
  localparam int unsigned PERM_W = meta_perm_bits(N_ANT);
  localparam int unsigned NSTREAMS_W = $clog2(ANT_W + 1);

  // Above two pairs the pairs are summed into two quads in a clock of their
  // own, because four pairs and the rounding constant in one sum missed the
  // clock. The last sum thus never has more than two terms and the constant.
  localparam bit QUADS = PAIRS > 2;
  localparam int unsigned TERMS = QUADS ? 2 : PAIRS;
  localparam int unsigned QUAD_W = PAIR_W + 1;

  // Prior bytes a stream can fill
  localparam int unsigned KEEP_BYTES = 2 * (QAM_MAX + 1);

  // Products of one output row: Re*Re, Im*Im, Re*Im and Im*Re per antenna
  typedef struct packed {
    logic signed [PROD_W-1:0] rr;
    logic signed [PROD_W-1:0] ii;
    logic signed [PROD_W-1:0] ri;
    logic signed [PROD_W-1:0] ir;
  } prod_t;

  typedef struct packed {
    logic signed [PAIR_W-1:0] im;
    logic signed [PAIR_W-1:0] re;
  } pair_t;

  typedef struct packed {
    logic signed [QUAD_W-1:0] im;
    logic signed [QUAD_W-1:0] re;
  } quad_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } acc_t;

  typedef logic [ANT_MAX-1:0][PRIOR_BYTES-1:0][LLR_W-1:0] prior_bytes_t;

  // Stream of each stage pair's row, entry p-1 for pair p
  typedef struct packed {
    logic [ANT_MAX-1:0]                on;
    logic [ANT_MAX-1:0][ANT_IDX_W-1:0] stream;
  } row_sel_t;

  typedef struct packed {
    llr_vec_t streams;
    row_sel_t rows;
  } prior_pipe_t;

  function automatic meta_t meta_cut(meta_t meta);
    meta_t cut;
    cut      = meta;
    cut.perm = '0;
    for (int m = 0; m < ANT_W; m++) begin
      cut.perm[m] = ANT_IDX_W'(meta.perm[m][PERM_W-1:0]);
    end
    return cut;
  endfunction

  // nm of the packet, N0reg normalized by INV_EXP as the noise derivation does
  function automatic logic [PEN_MANT_W-1:0] noise_mant(logic [N0_W-1:0] n0,
                                                       logic signed [EXP_W-1:0] inv_exp);
    if (inv_exp >= 0) begin
      return PEN_MANT_W'(n0 >> inv_exp);
    end
    return PEN_MANT_W'(n0 << (-inv_exp));
  endfunction

  // I bit b and Q bit b of every active stream by the packet's bit order;
  // every other byte is zero
  function automatic llr_vec_t take_apart(prior_bytes_t bytes, llr_std_e order,
                                          qam_e [ANT_MAX-1:0] qam, logic [STREAMS_W-1:0] nstreams);
    llr_vec_t    v;
    int unsigned q;
    v = '0;
    for (int j = 0; j < N_ANT; j++) begin
      q = 32'(qam_limit(qam[j], QAM_MAX)) + 1;
      for (int b = 0; b <= QAM_MAX; b++) begin
        if ((32'(j) < 32'(nstreams)) && (32'(b) < q)) begin
          if (order == LLR_STD_80211) begin
            v.llr_i[j][b] = bytes[j][b];
            v.llr_q[j][b] = bytes[j][q+32'(b)];
          end else begin
            v.llr_i[j][b] = bytes[j][2*b];
            v.llr_q[j][b] = bytes[j][2*b+1];
          end
        end
      end
    end
    return v;
  endfunction

  // Codes read and not yet used: those queued and the one on the read data
  localparam int unsigned CODES_AHEAD = 3;
  localparam int unsigned AHEAD_W = $clog2(CODES_AHEAD + 1);

  // Admission
  logic                       bank_r;
  logic                       hold_r;
  logic     [  CREDITS_W-1:0] credits_r;
  logic                       pace_r;
  logic                       bank_ok;
  logic                       prior_ok;
  logic                       entry_ok;
  logic                       admit;
  logic                       code_ok;
  logic                       kauto;
  kmode_e                     kmode;
  kmode_e                     kmode_auto;

  // Tracked symbols since reset, modulo 2^PILOT_CNT_W
  logic     [PILOT_CNT_W-1:0] tracked_r;
  logic     [PILOT_CNT_W-1:0] updates_behind;
  logic                       tracked;
  logic                       symbol_first;
  logic                       symbol_last;

  // The rotator takes the stream settings and noise terms from the context
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_der_t                   ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Code look-ahead. The pointer walks the vectors of the packets in order and
  // reads the code of each vector of an AUTO packet while fewer than
  // CODES_AHEAD codes are read and unused. At a packet's first vector it waits
  // for the bank to be READY, which only the next packet can make it, and then
  // reads or, in a fixed-K packet, passes to the other bank at once.
  logic                       look_bank_r;
  logic     [     TONE_W-1:0] look_tone_r;
  logic     [   SYMBOL_W-1:0] look_symbol_r;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_der_t                   look_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       look_start;
  logic                       look_ready;
  logic                       look_auto;
  logic                       look_read;
  logic                       look_pass;
  logic                       look_tone_last;
  logic                       look_symbol_last;
  logic     [            1:0] look_started_r;
  logic                       code_back_r;
  logic     [    AHEAD_W-1:0] codes_r;
  logic     [    AHEAD_W-1:0] codes_used;
  logic                       code_pop;

  assign look_ctx = i_bank_ctx[look_bank_r];
  assign look_start = (look_tone_r == '0) && (look_symbol_r == '0);
  assign look_ready = !look_start ||
      ((i_bank_state[look_bank_r] == BANK_READY) && !look_started_r[look_bank_r]);
  assign look_auto = look_ctx.cfg.kmode == KMODE_AUTO;
  assign look_tone_last = look_tone_r == look_ctx.cfg.tones_m1;
  assign look_symbol_last = look_symbol_r == look_ctx.cfg.symbols_m1;
  assign codes_used = codes_r + AHEAD_W'(code_back_r);
  assign look_read = i_rst_n && look_ready && look_auto && (codes_used < AHEAD_W'(CODES_AHEAD));
  assign look_pass = look_start && look_ready && !look_auto;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_bank_r   <= 1'b0;
      look_tone_r   <= '0;
      look_symbol_r <= '0;
    end else if (look_pass) begin
      look_bank_r <= !look_bank_r;
    end else if (look_read) begin
      if (!look_tone_last) begin
        look_tone_r <= look_tone_r + 1'b1;
      end else begin
        look_tone_r <= '0;
        if (!look_symbol_last) begin
          look_symbol_r <= look_symbol_r + 1'b1;
        end else begin
          look_symbol_r <= '0;
          look_bank_r   <= !look_bank_r;
        end
      end
    end
  end

  // A packet is started once. Its bank's flag is set when the look-ahead
  // starts it and cleared when the rotator takes the bank, so a short packet
  // still READY behind the other bank's packet is not read a second time. A
  // take in the same clock as a start wins, because the bank is ACTIVE next.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_started_r <= '0;
    end else begin
      if (look_start && (look_pass || look_read)) begin
        look_started_r[look_bank_r] <= 1'b1;
      end
      if (o_take) begin
        look_started_r[o_take_bank] <= 1'b0;
      end
    end
  end

  assign o_code_rd.re   = look_read;
  assign o_code_rd.bank = look_bank_r;
  assign o_code_rd.tone = look_tone_r;

  // Code queue, head at entry 0. The read data enters it the clock after the
  // read, and an admitted AUTO vector takes the head.
  logic [CODES_AHEAD-1:0][KCODE_W-1:0] code_queue_r;

  assign code_pop = admit && kauto;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_back_r <= 1'b0;
      codes_r     <= '0;
    end else begin
      code_back_r <= look_read;
      codes_r     <= codes_r + AHEAD_W'(code_back_r) - AHEAD_W'(code_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < CODES_AHEAD; e++) begin
      if (code_back_r && (32'(codes_r) - 32'(code_pop) == e)) begin
        code_queue_r[e] <= i_code_rdata;
      end else if (code_pop && (e < CODES_AHEAD - 1)) begin
        code_queue_r[e] <= code_queue_r[e+1];
      end
    end
  end

  // K of an AUTO vector from its code, the bank's cut and T4
  always_comb begin
    if ({1'b0, code_queue_r[0]} < ctx.cut) begin
      kmode_auto = KMODE_16;
    end else if ({1'b0, code_queue_r[0]} >= ctx.cfg.t4) begin
      kmode_auto = KMODE_4;
    end else begin
      kmode_auto = KMODE_8;
    end
  end

  assign ctx = i_bank_ctx[bank_r];
  assign kauto = ctx.cfg.kmode == KMODE_AUTO;
  assign kmode = kmode_limit(kauto ? kmode_auto : ctx.cfg.kmode, KMAX);
  assign code_ok = !kauto || (codes_r != '0);
  assign bank_ok = hold_r || (i_bank_state[bank_r] == BANK_READY);
  assign prior_ok = !i_y.apriori || i_p_valid;
  assign o_y_ready = i_rst_n && bank_ok && prior_ok && entry_ok && code_ok &&
                     (credits_r != '0) && !pace_r;
  assign admit = i_y_valid && o_y_ready;
  assign o_p_ready = i_y_valid && i_y.apriori && o_y_ready;

  // The update of G - 2 has finished once at most one update is still to
  // come, because ank_pilot finishes them in order of G
  assign tracked = ctx.cfg.pilot;
  assign symbol_first = i_y.tone == '0;
  assign symbol_last = i_y.tone == ctx.cfg.tones_m1;
  assign updates_behind = tracked_r - i_pilot_updates;
  assign entry_ok = !(tracked && symbol_first) || (updates_behind <= PILOT_CNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= '0;
    end else if (admit && tracked && symbol_last) begin
      tracked_r <= tracked_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r    <= 1'b0;
      hold_r    <= 1'b0;
      credits_r <= CREDITS_W'(CREDITS);
      pace_r    <= 1'b0;
    end else begin
      if (admit) begin
        hold_r <= !i_y.last;
        if (i_y.last) begin
          bank_r <= !bank_r;
        end
      end
      credits_r <= credits_r - CREDITS_W'(admit) + CREDITS_W'(i_credit_return);
      pace_r    <= admit && (kmode == KMODE_16);
    end
  end

  assign o_take       = admit && !hold_r;
  assign o_take_bank  = bank_r;
  assign o_qh_rd.re   = admit;
  assign o_qh_rd.bank = bank_r;
  assign o_qh_rd.tone = i_y.tone;

  // Stage 1: store read in flight
  logic                                         valid1_r;
  vec_sb_t                                      sb1_r;
  qam_e         [ANT_MAX-1:0]                   qam1_r;
  cplx16_t      [ANT_MAX-1:0]                   y1_r;
  prior_bytes_t                                 prior1_r;
  logic         [ANT_MAX-1:0][PILOT_CODE_W-1:0] codes1_r;
  logic signed  [    EXP_W:0]                   base_shift;
  logic         [ SYMBOL_W:0]                   symbol_next2;
  logic                                         symbol_ahead;
  logic                                         mark;

  assign base_shift   = (EXP_W + 1)'(signed'(PEN_BASE)) - (EXP_W + 1)'(ctx.inv_exp);

  // Symbol s + 2 lies in the packet, so the update of s sets its phases
  assign symbol_next2 = (SYMBOL_W + 1)'(i_y.symbol) + (SYMBOL_W + 1)'(2);
  assign symbol_ahead = symbol_next2 <= (SYMBOL_W + 1)'(ctx.cfg.symbols_m1);
  assign mark         = tracked && i_y.pilot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= admit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (admit) begin
      sb1_r           <= '0;
      sb1_r.bank      <= bank_r;
      sb1_r.tone      <= i_y.tone;
      sb1_r.symbol    <= i_y.symbol;
      sb1_r.first     <= i_y.first;
      sb1_r.last      <= i_y.last;
      sb1_r.nstreams  <= STREAMS_W'(ctx.cfg.nstreams[NSTREAMS_W-1:0]);
      sb1_r.kmode     <= kmode;
      sb1_r.kauto     <= kauto;
      sb1_r.perr      <= i_y.perr || (i_y.apriori && i_p.perr);
      sb1_r.apriori   <= i_y.apriori;
      sb1_r.llr_std   <= ctx.cfg.llr_std;
      sb1_r.pen_mant  <= (i_y.apriori && !ctx.n0_zero) ? noise_mant(ctx.cfg.n0, ctx.inv_exp) : '0;
      sb1_r.pen_shift <= PEN_SHIFT_W'(base_shift);
      if (tracked) begin
        sb1_r.pilot.tracked      <= 1'b1;
        sb1_r.pilot.parity       <= tracked_r[0];
        sb1_r.pilot.amp          <= ctx.cfg.pilot_amp;
        sb1_r.pilot.gain         <= ctx.cfg.pilot_gain;
        sb1_r.pilot.mark         <= mark;
        sb1_r.pilot.symbol_last  <= symbol_last;
        sb1_r.pilot.symbol_ahead <= symbol_ahead;
      end
      codes1_r <= mark ? i_y.codes : '0;
      qam1_r   <= ctx.cfg.qam;
      y1_r     <= i_y.y;
      prior1_r <= '0;
      if (i_y.apriori) begin
        for (int j = 0; j < N_ANT; j++) begin
          for (int n = 0; n < KEEP_BYTES; n++) begin
            prior1_r[j][n] <= i_p.bytes[j][n];
          end
        end
      end
    end
  end

  // Stage 2: Q^H and meta registered, layer constellations by row, priors
  // taken apart by stream
  logic                                valid2_r;
  vec_sb_t                             sb2_r;
  cplx16_t  [ANT_MAX-1:0]              y2_r;
  cplx16_t  [ANT_MAX-1:0][ANT_MAX-1:0] qh2_r;
  llr_vec_t                            streams2_r;
  meta_t                               meta1;

  assign meta1 = meta_cut(i_meta_rdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      sb2_r      <= sb1_r;
      sb2_r.meta <= meta1;
      for (int m = 0; m < N_ANT; m++) begin
        sb2_r.row_qam[m] <= qam_limit(qam1_r[meta1.perm[m]], QAM_MAX);
        if (32'(m) < 32'(sb1_r.nstreams)) begin
          sb2_r.pilot.codes[m] <= codes1_r[meta1.perm[m]];
        end
      end
      y2_r       <= y1_r;
      qh2_r      <= i_qh_rdata;
      streams2_r <= take_apart(prior1_r, sb1_r.llr_std, qam1_r, sb1_r.nstreams);
    end
  end

  // Stage 3: the complex products, the shifts from e_t and the stream of each
  // pair's row
  logic                                       valid3_r;
  vec_sb_t                                    sb3_r;
  prior_pipe_t                                prior3_r;
  logic signed [PEN_SHIFT_W-1:0]              pen_shift;
  prod_t       [    ANT_MAX-1:0][ANT_MAX-1:0] prod3_r;
  logic                                       right3_r;
  logic        [    SHIFT_W-1:0]              shift3_r;
  logic        [      ACC_W-1:0]              round3_r;
  logic signed [        EXP_W:0]              shift_signed;

  // rnd(acc, 14 - e_t) rounds and shifts right for e_t < 14 and shifts left otherwise
  assign shift_signed = (EXP_W + 1)'(signed'(QONE_LOG2)) - (EXP_W + 1)'(sb2_r.meta.e_t);

  // PEN_SHIFT = 20 - INV_EXP - 2 e_t, from -56 to 42
  assign pen_shift = sb2_r.pen_shift - (PEN_SHIFT_W'(sb2_r.meta.e_t) <<< 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      sb3_r            <= sb2_r;
      sb3_r.pen_shift  <= pen_shift;
      prior3_r         <= '0;
      prior3_r.streams <= streams2_r;
      for (int p = 1; p <= N_ANT; p++) begin
        if (32'(p) <= 32'(sb2_r.nstreams)) begin
          prior3_r.rows.on[p-1]     <= 1'b1;
          prior3_r.rows.stream[p-1] <= sb2_r.meta.perm[ANT_IDX_W'(32'(sb2_r.nstreams)-32'(p))];
        end
      end
      prod3_r <= '0;
      for (int i = 0; i < N_ANT; i++) begin
        for (int r = 0; r < N_ANT; r++) begin
          prod3_r[i][r].rr <= qh2_r[i][r].re * y2_r[r].re;
          prod3_r[i][r].ii <= qh2_r[i][r].im * y2_r[r].im;
          prod3_r[i][r].ri <= qh2_r[i][r].re * y2_r[r].im;
          prod3_r[i][r].ir <= qh2_r[i][r].im * y2_r[r].re;
        end
      end
      if (shift_signed > 0) begin
        right3_r <= 1'b1;
        shift3_r <= SHIFT_W'(shift_signed);
        round3_r <= ACC_W'(1) << (shift_signed - 1);
      end else begin
        right3_r <= 1'b0;
        shift3_r <= SHIFT_W'(-shift_signed);
        round3_r <= '0;
      end
    end
  end

  // Stage 4: two levels of the adder tree
  logic                                 valid4_r;
  vec_sb_t                              sb4_r;
  prior_pipe_t                          prior4_r;
  pair_t       [ANT_MAX-1:0][PAIRS-1:0] pair4_r;
  logic                                 right4_r;
  logic        [SHIFT_W-1:0]            shift4_r;
  logic        [  ACC_W-1:0]            round4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid4_r <= 1'b0;
    end else begin
      valid4_r <= valid3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      sb4_r    <= sb3_r;
      prior4_r <= prior3_r;
      right4_r <= right3_r;
      shift4_r <= shift3_r;
      round4_r <= round3_r;
      pair4_r  <= '0;
      for (int i = 0; i < N_ANT; i++) begin
        for (int h = 0; h < PAIRS; h++) begin
          pair4_r[i][h].re <=
              (PAIR_W'(prod3_r[i][2*h].rr) - PAIR_W'(prod3_r[i][2*h].ii)) +
              (PAIR_W'(prod3_r[i][2*h+1].rr) - PAIR_W'(prod3_r[i][2*h+1].ii));
          pair4_r[i][h].im <=
              (PAIR_W'(prod3_r[i][2*h].ri) + PAIR_W'(prod3_r[i][2*h].ir)) +
              (PAIR_W'(prod3_r[i][2*h+1].ri) + PAIR_W'(prod3_r[i][2*h+1].ir));
        end
      end
    end
  end

  // Terms of the last sum, the pairs themselves or the quads of the next clock
  logic                                 valid_terms;
  vec_sb_t                              sb_terms;
  prior_pipe_t                          prior_terms;
  acc_t        [ANT_MAX-1:0][TERMS-1:0] terms;
  logic                                 right_terms;
  logic        [SHIFT_W-1:0]            shift_terms;
  logic        [  ACC_W-1:0]            round_terms;

  if (QUADS) begin : g_quads
    logic                                 valid_r;
    vec_sb_t                              sb_r;
    prior_pipe_t                          prior_r;
    quad_t       [ANT_MAX-1:0][TERMS-1:0] quad_r;
    logic                                 right_r;
    logic        [SHIFT_W-1:0]            shift_r;
    logic        [  ACC_W-1:0]            round_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= valid4_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid4_r) begin
        sb_r    <= sb4_r;
        prior_r <= prior4_r;
        right_r <= right4_r;
        shift_r <= shift4_r;
        round_r <= round4_r;
        quad_r  <= '0;
        for (int i = 0; i < N_ANT; i++) begin
          for (int q = 0; q < TERMS; q++) begin
            quad_r[i][q].re <= QUAD_W'(pair4_r[i][2*q].re) + QUAD_W'(pair4_r[i][2*q+1].re);
            quad_r[i][q].im <= QUAD_W'(pair4_r[i][2*q].im) + QUAD_W'(pair4_r[i][2*q+1].im);
          end
        end
      end
    end

    always_comb begin
      terms = '0;
      for (int i = 0; i < N_ANT; i++) begin
        for (int q = 0; q < TERMS; q++) begin
          terms[i][q].re = ACC_W'(quad_r[i][q].re);
          terms[i][q].im = ACC_W'(quad_r[i][q].im);
        end
      end
    end

    assign valid_terms = valid_r;
    assign sb_terms    = sb_r;
    assign prior_terms = prior_r;
    assign right_terms = right_r;
    assign shift_terms = shift_r;
    assign round_terms = round_r;

  end else begin : g_pairs
    always_comb begin
      terms = '0;
      for (int i = 0; i < N_ANT; i++) begin
        for (int h = 0; h < TERMS; h++) begin
          terms[i][h].re = ACC_W'(pair4_r[i][h].re);
          terms[i][h].im = ACC_W'(pair4_r[i][h].im);
        end
      end
    end

    assign valid_terms = valid4_r;
    assign sb_terms    = sb4_r;
    assign prior_terms = prior4_r;
    assign right_terms = right4_r;
    assign shift_terms = shift4_r;
    assign round_terms = round4_r;
  end

  // Stage 5: last sum with the rounding constant
  logic                      valid5_r;
  vec_sb_t                   sb5_r;
  prior_pipe_t               prior5_r;
  acc_t        [ANT_MAX-1:0] acc_nxt;
  acc_t        [ANT_MAX-1:0] acc5_r;
  logic                      right5_r;
  logic        [SHIFT_W-1:0] shift5_r;

  always_comb begin
    acc_nxt = '0;
    for (int i = 0; i < N_ANT; i++) begin
      for (int t = 0; t < TERMS; t++) begin
        acc_nxt[i].re = acc_nxt[i].re + terms[i][t].re;
        acc_nxt[i].im = acc_nxt[i].im + terms[i][t].im;
      end
      acc_nxt[i].re = acc_nxt[i].re + round_terms;
      acc_nxt[i].im = acc_nxt[i].im + round_terms;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid5_r <= 1'b0;
    end else begin
      valid5_r <= valid_terms;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_terms) begin
      sb5_r    <= sb_terms;
      prior5_r <= prior_terms;
      right5_r <= right_terms;
      shift5_r <= shift_terms;
      acc5_r   <= acc_nxt;
    end
  end

  // Stage 6: shift and saturate
  cplx_z_t [ANT_MAX-1:0] z_nxt;
  logic                  zsat_nxt;

  function automatic logic signed [Z_W-1:0] scale(
      input logic signed [ACC_W-1:0] acc, input logic right, input logic [SHIFT_W-1:0] shift,
      output logic saturated);
    logic signed [WIDE_W-1:0] wide;
    logic signed [Z_W-1:0] scaled;
    wide = WIDE_W'(acc);
    if (right) begin
      wide = wide >>> shift;
    end else begin
      wide = wide <<< shift;
    end
    if (wide > WIDE_W'(Z_POS)) begin
      scaled    = Z_POS;
      saturated = 1'b1;
    end else if (wide < WIDE_W'(Z_NEG)) begin
      scaled    = Z_NEG;
      saturated = 1'b1;
    end else begin
      scaled    = Z_W'(wide);
      saturated = 1'b0;
    end
    return scaled;
  endfunction

  always_comb begin
    z_nxt    = '0;
    zsat_nxt = 1'b0;
    for (int i = 0; i < N_ANT; i++) begin
      logic sat_re;
      logic sat_im;
      z_nxt[i].re = scale(acc5_r[i].re, right5_r, shift5_r, sat_re);
      z_nxt[i].im = scale(acc5_r[i].im, right5_r, shift5_r, sat_im);
      zsat_nxt |= sat_re || sat_im;
    end
  end

  // Stages 6 and 7: the phase multiply, with the sideband and priors alongside
  logic                      valid6_r;
  logic                      valid7_r;
  vec_sb_t                   sb6_r;
  vec_sb_t                   sb7_r;
  prior_pipe_t               prior6_r;
  prior_pipe_t               prior7_r;
  cplx_z_t     [ANT_MAX-1:0] turned_z;
  logic                      turned_sat;

  ank_rotate_phase #(
      .N_ANT(N_ANT)
  ) u_phase (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid5_r),
      .i_z      (z_nxt),
      .i_zsat   (zsat_nxt),
      .i_tracked(sb5_r.pilot.tracked),
      .i_parity (sb5_r.pilot.parity),
      .i_perm   (sb5_r.meta.perm),
      .i_table  (i_pilot_table),
      .o_z      (turned_z),
      .o_zsat   (turned_sat)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid6_r <= 1'b0;
      valid7_r <= 1'b0;
    end else begin
      valid6_r <= valid5_r;
      valid7_r <= valid6_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid5_r) begin
      sb6_r    <= sb5_r;
      prior6_r <= prior5_r;
    end
    if (valid6_r) begin
      sb7_r    <= sb6_r;
      prior7_r <= prior6_r;
    end
  end

  // Look-ahead of the output, with the second half of a K=16 vector
  logic ahead_second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_second_r <= 1'b0;
    end else begin
      ahead_second_r <= valid6_r && (sb6_r.kmode == KMODE_16);
    end
  end

  // The look-ahead takes the tags and the permutation from the sideband
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vec_ahead_t ahead_of(vec_sb_t sb);
    /* verilator lint_on UNUSEDSIGNAL */
    vec_ahead_t ahead;
    ahead          = '0;
    ahead.valid    = 1'b1;
    ahead.bank     = sb.bank;
    ahead.tone     = sb.tone;
    ahead.nstreams = sb.nstreams;
    ahead.perm     = sb.meta.perm;
    ahead.tracked  = sb.pilot.tracked;
    ahead.parity   = sb.pilot.parity;
    return ahead;
  endfunction

  always_comb begin
    o_ahead = '0;
    if (ahead_second_r) begin
      o_ahead      = ahead_of(sb7_r);
      o_ahead.half = 1'b1;
    end else if (valid6_r) begin
      o_ahead = ahead_of(sb6_r);
    end
  end

  // Output, with the second clock of a K=16 vector
  logic second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid   <= 1'b0;
      o_half    <= 1'b0;
      second_r  <= 1'b0;
      o_ev_zsat <= 1'b0;
    end else begin
      o_valid   <= valid7_r || second_r;
      o_half    <= second_r;
      second_r  <= valid7_r && (sb7_r.kmode == KMODE_16);
      o_ev_zsat <= valid7_r && turned_sat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid7_r) begin
      o_sb      <= sb7_r;
      o_sb.z    <= turned_z;
      o_sb.zsat <= turned_sat;
    end
  end

  // Priors of each pair's row and in stream order, held over both halves
  always_ff @(posedge i_clk) begin
    if (valid7_r) begin
      o_prior_streams <= prior7_r.streams;
      o_prior_rows    <= '0;
      for (int p = 0; p < N_ANT; p++) begin
        if (prior7_r.rows.on[p]) begin
          o_prior_rows[p].i <= prior7_r.streams.llr_i[prior7_r.rows.stream[p]];
          o_prior_rows[p].q <= prior7_r.streams.llr_q[prior7_r.rows.stream[p]];
        end
      end
    end
  end

  // A vector holds its credit from admission, so this also covers our own stages
  assign o_drained = (credits_r == CREDITS_W'(CREDITS));

`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_y_ready)
  else $error("ank_rotate: ready to ingest while in reset");

  a_first_starts_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit |-> (i_y.first == !hold_r))
  else $error("ank_rotate: first flag %0d with hold %0d", i_y.first, hold_r);

  a_first_on_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_take |-> (i_bank_state[bank_r] == BANK_READY))
  else $error("ank_rotate: packet takes bank %0d in state %0d", bank_r, i_bank_state[bank_r]);

  a_later_on_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (admit && hold_r) |-> (i_bank_state[bank_r] == BANK_ACTIVE))
  else $error("ank_rotate: vector admitted on bank %0d in state %0d", bank_r, i_bank_state[bank_r]);

  a_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_credit_return |-> (credits_r != CREDITS_W'(CREDITS)) || admit)
  else $error("ank_rotate: credit returned while every credit is free");

  a_credit_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit |-> (credits_r != '0))
  else $error("ank_rotate: admission without a credit");

  a_k16_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_r |-> !valid7_r)
  else $error("ank_rotate: vector behind a K=16 vector in the next clock");

  a_prior_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p_ready |-> i_p_valid)
  else $error("ank_rotate: prior taken while none is offered");

  a_prior_with_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit |-> (o_p_ready == i_y.apriori))
  else $error("ank_rotate: vector admitted without its prior, or a prior taken alone");

  a_apriori_of_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit |-> (i_y.apriori == ctx.cfg.apriori))
  else
    $error(
        "ank_rotate: vector APRIORI %0b in a packet whose bank says %0b",
        i_y.apriori,
        ctx.cfg.apriori
    );

  a_entry_in_force :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (admit && tracked) |-> (updates_behind <= PILOT_CNT_W'(1)))
  else
    $error(
        "ank_rotate: tracked vector admitted with %0d updates to come, its entry is not in force",
        updates_behind
    );

  a_updates_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) updates_behind <= PILOT_CNT_W'(2))
  else
    $error("ank_rotate: %0d updates finished for %0d tracked symbols", i_pilot_updates, tracked_r);

  a_untracked_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !o_sb.pilot.tracked) |-> (o_sb.pilot == '0))
  else $error("ank_rotate: pilot fields set on a vector that is not tracked");

  // Look-ahead as seen ROT_PILOT_LAT clocks ago, and as the output shows it
  vec_ahead_t [ROT_PILOT_LAT-1:0] ahead_seen_r;
  vec_ahead_t                     ahead_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_seen_r <= '0;
    end else begin
      ahead_seen_r <= {ahead_seen_r[ROT_PILOT_LAT-2:0], o_ahead};
    end
  end

  always_comb begin
    ahead_out      = ahead_of(o_sb);
    ahead_out.half = o_half;
  end

  a_ahead_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_seen_r[ROT_PILOT_LAT-1].valid == o_valid)
  else $error("ank_rotate: output valid %0b against its look-ahead", o_valid);

  a_ahead_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (ahead_seen_r[ROT_PILOT_LAT-1] == ahead_out))
  else $error("ank_rotate: look-ahead of tone %0d does not match its vector", o_sb.tone);

  // Every queued code carries the vector it was read for, and an admitted
  // AUTO vector takes the code of its own bank and tone
  typedef struct packed {
    logic              bank;
    logic [TONE_W-1:0] tone;
  } code_tag_t;

  code_tag_t                   code_back_tag_r;
  code_tag_t [CODES_AHEAD-1:0] code_tag_r;
  code_tag_t                   admit_tag;

  assign admit_tag = '{bank: bank_r, tone: i_y.tone};

  always_ff @(posedge i_clk) begin
    code_back_tag_r <= '{bank: o_code_rd.bank, tone: o_code_rd.tone};
    for (int e = 0; e < CODES_AHEAD; e++) begin
      if (code_back_r && (32'(codes_r) - 32'(code_pop) == e)) begin
        code_tag_r[e] <= code_back_tag_r;
      end else if (code_pop && (e < CODES_AHEAD - 1)) begin
        code_tag_r[e] <= code_tag_r[e+1];
      end
    end
  end

  a_code_of_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (admit && kauto) |-> (code_tag_r[0] == admit_tag))
  else
    $error(
        "ank_rotate: vector of bank %0d tone %0d admitted with the code of bank %0d tone %0d",
        bank_r,
        i_y.tone,
        code_tag_r[0].bank,
        code_tag_r[0].tone
    );

  // A code read finds a READY bank, or the ACTIVE bank of the packet being
  // admitted
  a_code_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_code_rd.re |-> (i_bank_state[o_code_rd.bank] == BANK_READY) ||
                     ((i_bank_state[o_code_rd.bank] == BANK_ACTIVE) && (o_code_rd.bank == bank_r)))
  else
    $error(
        "ank_rotate: code read of bank %0d in state %0d",
        o_code_rd.bank,
        i_bank_state[o_code_rd.bank]
    );

  a_codes_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    code_back_r |-> (codes_r < AHEAD_W'(CODES_AHEAD)))
  else $error("ank_rotate: code read back into a full queue");

  a_code_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_pop |-> (codes_r != '0))
  else $error("ank_rotate: AUTO vector admitted without a code");

  a_kmode_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit |-> (kmode inside {KMODE_4, KMODE_8, KMODE_16}))
  else $error("ank_rotate: vector admitted with K code %0d", kmode);

  a_k16_paced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (admit && (kmode == KMODE_16)) |=> !admit)
  else $error("ank_rotate: vector admitted in the clock after a K=16 vector");

  a_k16_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !o_half && (o_sb.kmode == KMODE_16)) |=> (o_valid && o_half))
  else $error("ank_rotate: K=16 vector without its second half");
`endif

endmodule
