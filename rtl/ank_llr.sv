// Max-log LLR unit over the final list of the detection chain
//
// We take the MMSE regularization term out of every path metric, find per
// label bit the least corrected metric with the bit at 0 and at 1, and scale
// the difference by the packet's 1/N0 and the tone exponent. The bit's prior
// is subtracted before the clip, which gives the extrinsic LLR of an APRIORI
// packet, and a zero prior leaves the plain max-log LLR. The work is done per
// stage pair and mapped back to streams through the tone's permutation at the
// end. A K=16 list arrives over two clocks, so its first half is held one
// clock and the minimum runs over all sixteen paths at once.
module ank_llr
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    input  logic           i_half,
    /* verilator lint_off UNUSEDSIGNAL */
    // z, R_mm, row_qam and the pending u belong to the detection stages
    input  vec_sb_t        i_sb,
    input  list_t          i_list,
    input  ctx_der_t [1:0] i_bank_ctx,
    // Streams and bits beyond the build are zero
    input  llr_vec_t       i_prior,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           o_valid,
    output llr_vec_t       o_llr,
    output llr_sb_t        o_sb
);

  localparam int unsigned PAIRS = N_ANT;
  localparam int unsigned DIMS = 2;
  localparam int unsigned BITS = QAM_MAX + 1;
  localparam int unsigned LLR_BITS = PAIRS * DIMS * BITS;
  localparam bit TWO_HALVES = KMAX > LANES;
  localparam int unsigned USED_LANES = list_lanes(KMAX);
  localparam int unsigned LIST_LANES = TWO_HALVES ? 2 * LANES : USED_LANES;
  localparam int unsigned QAM_CODES = QAM_MAX + 1;
  localparam int unsigned PAIR_W = perm_bits(N_ANT);
  localparam int unsigned CODE_W = (QAM_CODES > 2) ? $clog2(QAM_CODES) : 1;
  // Up to four antennas the stream count needs three bits and the row two
  localparam int unsigned COUNT_W = (N_ANT > 4) ? STREAMS_W : 3;
  localparam int unsigned ROW_W = (N_ANT > 4) ? ANT_IDX_W : 2;

  // Noise term widths
  localparam int unsigned NOISE_W = N0_W + 16;
  localparam int unsigned X2_BIAS = REG_X_W + 1;
  localparam int unsigned X2_SPAN = NOISE_W + X2_BIAS;
  localparam int unsigned X2_KEEP = X2_BIAS + 7;
  localparam int unsigned X2_SHIFT_W = 7;
  localparam int unsigned MMSE_SHIFT = 26;
  localparam int unsigned X2_SHIFT_BASE = MMSE_SHIFT - 1 + X2_BIAS;

  // Metric widths
  // Every level is odd, so s^2 = 8 t (t + 1) / 2 + 1 for |s| = 2t + 1, and a
  // pair's sI^2 + sQ^2 is 8 m + 2 with m of six bits. Stage 3 multiplies X2 by
  // m alone, and stage 4 adds 2 X2 once per vector, which keeps the product
  // short enough for its clock.
  localparam int unsigned SSQ_W = 9;
  localparam int unsigned TERM_W = REG_X_W + SSQ_W;
  localparam int unsigned TRI_W = 6;
  localparam int unsigned PART_W = REG_X_W + TRI_W;
  localparam int unsigned X2_SUM_W = REG_X_W + ((N_ANT > 4) ? 3 : 2);
  // Up to four pairs need two carry bits, eight need three
  localparam int unsigned MMSE_W = TERM_W + ((N_ANT > 4) ? 3 : 2);
  localparam int unsigned PEDC_SUM_W = MMSE_W + 2;
  localparam int unsigned DIFF_W = PEDC_W + 1;
  localparam int signed PEDC_MIN = -(2 ** (PEDC_W - 1));

  // LLR shift, biased so that every shift is to the right
  localparam int unsigned SCALE_SHIFT_W = 6;
  localparam int unsigned SCALE_PRE_SHIFT = 9;
  localparam int signed SCALE_SHIFT_BASE = 11 - 1 + SCALE_PRE_SHIFT;

  typedef struct packed {
    logic                         bank;
    logic [TONE_W-1:0]            tone;
    logic [SYMBOL_W-1:0]          symbol;
    logic                         last;
    kmode_e                       kmode;
    logic [STREAMS_W-1:0]         nstreams;
    qam_e [ANT_MAX-1:0]           qam;
    llr_std_e                     llr_std;
    logic [CLIP_W-1:0]            clip;
    logic                         n0_zero;
    logic [INV_MANT_W-1:0]        inv_mant;
    logic [SCALE_SHIFT_W-1:0]     scale_shift;
    logic [N_ANT-1:0][PAIR_W-1:0] stream_pair;
    logic [N_ANT-1:0]             stream_active;
    logic [LLR_BITS-1:0]          bit_used;
    logic                         zsat;
    logic                         rank_def;
    logic                         perr;
    logic                         ped_sat;
    logic                         apriori;
    logic                         pilot;
  } vec_info_t;

  typedef logic [PAIRS-1:0][TRI_W-1:0] lane_tri_t;
  typedef logic [LLR_BITS-1:0] lane_label_t;
  typedef logic [LLR_BITS-1:0][LLR_W-1:0] bit_prior_t;

  // (s^2 - 1) / 8 of a level
  function automatic logic [TRI_W-1:0] level_triangle(logic [PAM_IDX_W-1:0] idx, qam_e qam);
    logic signed [PAM_IDX_W+1:0] level;
    logic [PAM_IDX_W-1:0] magnitude;
    logic [TRI_W-1:0] half;
    level = $signed({1'b0, idx, 1'b0}) - $signed((PAM_IDX_W + 2)'(pam_levels(qam) - 1));
    magnitude = PAM_IDX_W'((level < 0) ? -level : level);
    half = TRI_W'(magnitude >> 1);
    return TRI_W'((half * (half + 1'b1)) >> 1);
  endfunction

  // Label bits MSB first, 38.211 as the complement of the 802.11 Gray code
  function automatic logic [BITS-1:0] label_bits(logic [PAM_IDX_W-1:0] idx, qam_e qam,
                                                 llr_std_e standard);
    logic [PAM_IDX_W-1:0] gray;
    logic [PAM_IDX_W-1:0] aligned;
    logic [BITS-1:0] bits;
    gray    = idx ^ (idx >> 1);
    aligned = gray << (BITS - bits_per_dim(qam));
    for (int b = 0; b < BITS; b++) begin
      bits[b] = (b < int'(bits_per_dim(qam))) && (aligned[BITS-1-b] ^ (standard == LLR_STD_38211));
    end
    return bits;
  endfunction

  function automatic int unsigned bit_index(int unsigned pair, int unsigned dim, int unsigned b);
    return (pair * DIMS + dim) * BITS + b;
  endfunction

  // Pipeline registers
  logic        [           7:1]                          valid_r;
  logic        [           4:1]                          half_r;
  vec_info_t                                             info_r      [7:1];
  logic        [           7:1]                          kauto_r;
  logic        [     PAIRS-1:0][X2_KEEP-1:0]             x2_low_r;
  logic        [     PAIRS-1:0]                          x2_sticky_r;
  logic        [           2:0]                          x2_fine_r;
  logic        [     PAIRS-1:0]                          x2_used_r;
  logic        [     PAIRS-1:0][REG_X_W-1:0]             x2_r;
  logic        [  X2_SUM_W-1:0]                          x2_sum_r;
  logic        [USED_LANES-1:0]                          lane_valid_r[4:1];
  logic        [USED_LANES-1:0][  PED_W-1:0]             lane_ped_r  [3:1];
  lane_tri_t   [USED_LANES-1:0]                          tri_r       [2:1];
  lane_label_t [USED_LANES-1:0]                          label_r     [4:1];
  logic        [USED_LANES-1:0][  PAIRS-1:0][PART_W-1:0] term_r;
  logic        [USED_LANES-1:0][ PEDC_W-1:0]             pedc_r;
  bit_prior_t                                            prior_r     [6:1];

  // Per-bank noise products
  // We compute N0 x COL_SCALE_SQ for every code of both banks from the bank
  // context as it stands, in two clocks of 16-bit halves. The context is
  // written at claim, long before the bank's first vector arrives here, so the
  // three clocks of settling are always met, and the assertion below checks it.
  localparam int unsigned HALF_W = N0_W / 2;

  logic [   N0_W-1:0] n0_r        [2];
  logic [   N0_W-1:0] noise_low_r [2] [QAM_CODES];
  logic [   N0_W-1:0] noise_high_r[2] [QAM_CODES];
  logic [NOISE_W-1:0] noise_prod_r[2] [QAM_CODES];

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      n0_r[bank] <= i_bank_ctx[bank].cfg.n0;
      for (int code = 0; code < QAM_CODES; code++) begin
        noise_low_r[bank][code] <= N0_W'(n0_r[bank][HALF_W-1:0]) * N0_W'(COL_SCALE_SQ[code]);
        noise_high_r[bank][code] <= N0_W'(n0_r[bank][N0_W-1:HALF_W]) * N0_W'(COL_SCALE_SQ[code]);
        noise_prod_r[bank][code] <= NOISE_W'(noise_low_r[bank][code]) +
                                    (NOISE_W'(noise_high_r[bank][code]) << HALF_W);
      end
    end
  end

  // Inputs cut to the build
  /* verilator lint_off UNUSEDSIGNAL */
  vec_sb_t sb_in;
  list_t   list_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    half_in;
  llr_vec_t prior_in;

  always_comb begin
    sb_in          = sb_limit(i_sb, N_ANT, QAM_MAX, KMAX);
    sb_in.nstreams = STREAMS_W'(i_sb.nstreams[COUNT_W-1:0]);
  end

  always_comb begin
    prior_in = '0;
    for (int stream = 0; stream < N_ANT; stream++) begin
      for (int b = 0; b < BITS; b++) begin
        prior_in.llr_i[stream][b] = i_prior.llr_i[stream][b];
        prior_in.llr_q[stream][b] = i_prior.llr_q[stream][b];
      end
    end
  end

  assign list_in = list_limit(i_list, N_ANT, QAM_MAX, KMAX);
  assign half_in = TWO_HALVES && i_half;

  // Stage 1: context, pair map, coarse noise shift, lane labels
  /* verilator lint_off UNUSEDSIGNAL */
  // Sizes, thresholds and the square root of N0 are for the front end
  ctx_der_t                                       ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [        PAIRS-1:0]                pair_active;
  logic        [        PAIRS-1:0][ANT_IDX_W-1:0] pair_stream;
  qam_e        [        PAIRS-1:0]                pair_qam;
  logic signed [   X2_SHIFT_W+1:0]                x2_shift;
  logic        [   X2_SHIFT_W-1:0]                x2_shift_clamped;
  logic        [      X2_SPAN-1:0]                x2_coarse;
  logic signed [SCALE_SHIFT_W+3:0]                scale_shift;
  logic                                           lane_ped_sat;
  vec_info_t                                      info_nxt;
  logic        [        PAIRS-1:0][  X2_KEEP-1:0] x2_low_nxt;
  logic        [        PAIRS-1:0]                x2_sticky_nxt;
  lane_tri_t   [   USED_LANES-1:0]                tri_nxt;
  lane_label_t [   USED_LANES-1:0]                label_nxt;
  bit_prior_t                                     prior_nxt;

  always_comb begin
    ctx      = i_bank_ctx[sb_in.bank];
    info_nxt = '0;

    for (int pair = 0; pair < PAIRS; pair++) begin
      logic [ROW_W-1:0] row;
      row               = ROW_W'(sb_in.nstreams - STREAMS_W'(pair + 1));
      pair_active[pair] = (pair < int'(sb_in.nstreams)) && (pair < N_ANT);
      pair_stream[pair] = pair_active[pair] ? sb_in.meta.perm[row] : '0;
      pair_qam[pair]    = qam_limit(ctx.cfg.qam[pair_stream[pair]], QAM_MAX);
    end

    // Priors in pair order
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int b = 0; b < BITS; b++) begin
        prior_nxt[bit_index(pair, 0, b)] = prior_in.llr_i[pair_stream[pair]][b];
        prior_nxt[bit_index(pair, 1, b)] = prior_in.llr_q[pair_stream[pair]][b];
      end
    end

    for (int stream = 0; stream < N_ANT; stream++) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (pair_active[pair] && (pair_stream[pair] == ANT_IDX_W'(stream))) begin
          info_nxt.stream_active[stream] = 1'b1;
          info_nxt.stream_pair[stream]   = PAIR_W'(pair);
        end
      end
    end

    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int dim = 0; dim < DIMS; dim++) begin
        for (int b = 0; b < BITS; b++) begin
          info_nxt.bit_used[bit_index(pair, dim, b)] = pair_active[pair] &&
              (b < int'(bits_per_dim(pair_qam[pair])));
        end
      end
    end

    // Noise shift 26 - 2 e_t, coarse part
    x2_shift = (X2_SHIFT_W + 2)'(X2_SHIFT_BASE) - (X2_SHIFT_W + 2)'(2 * sb_in.meta.e_t);
    x2_shift_clamped = (x2_shift < 0) ? '0 : X2_SHIFT_W'(x2_shift);
    for (int pair = 0; pair < PAIRS; pair++) begin
      x2_coarse = {noise_prod_r[sb_in.bank][CODE_W'(pair_qam[pair])], {X2_BIAS{1'b0}}} >>
                  {x2_shift_clamped[X2_SHIFT_W-1:3], 3'b000};
      x2_low_nxt[pair] = x2_coarse[X2_KEEP-1:0];
      x2_sticky_nxt[pair] = |x2_coarse[X2_SPAN-1:X2_KEEP];
    end

    // LLR shift 11 + INV_EXP + 2 e_t, biased so that it is never negative.
    // Shifts below -8 (-10 at eight antennas with INV_EXP = -15 and e_t = -3,
    // or any zero N0) are taken as -8. INV_MANT is at least 2^15, so every
    // nonzero D already clips at -8 and the result is exact.
    scale_shift = (SCALE_SHIFT_W + 4)'(SCALE_SHIFT_BASE) +
                  (SCALE_SHIFT_W + 4)'(ctx.inv_exp) +
                  (SCALE_SHIFT_W + 4)'(2 * sb_in.meta.e_t);
    if (scale_shift < 0) begin
      info_nxt.scale_shift = '0;
    end else if (scale_shift > 2 ** SCALE_SHIFT_W - 1) begin
      info_nxt.scale_shift = '1;
    end else begin
      info_nxt.scale_shift = SCALE_SHIFT_W'(scale_shift);
    end

    // Lanes
    lane_ped_sat = 1'b0;
    for (int lane = 0; lane < USED_LANES; lane++) begin
      lane_ped_sat = lane_ped_sat || (list_in[lane].valid && (list_in[lane].ped == PED_MAX));
      for (int pair = 0; pair < PAIRS; pair++) begin
        logic [PAM_IDX_W-1:0] idx_i;
        logic [PAM_IDX_W-1:0] idx_q;
        logic [BITS-1:0] bits_i;
        logic [BITS-1:0] bits_q;
        idx_i = list_in[lane].hist[2*pair];
        idx_q = list_in[lane].hist[2*pair+1];
        tri_nxt[lane][pair] = pair_active[pair] ?
            level_triangle(idx_i, pair_qam[pair]) + level_triangle(idx_q, pair_qam[pair]) : '0;
        bits_i = label_bits(idx_i, pair_qam[pair], ctx.cfg.llr_std);
        bits_q = label_bits(idx_q, pair_qam[pair], ctx.cfg.llr_std);
        for (int b = 0; b < BITS; b++) begin
          label_nxt[lane][bit_index(pair, 0, b)] = bits_i[b];
          label_nxt[lane][bit_index(pair, 1, b)] = bits_q[b];
        end
      end
    end

    for (int stream = 0; stream < N_ANT; stream++) begin
      info_nxt.qam[stream] = qam_limit(ctx.cfg.qam[stream], QAM_MAX);
    end

    info_nxt.bank     = sb_in.bank;
    info_nxt.tone     = sb_in.tone;
    info_nxt.symbol   = sb_in.symbol;
    info_nxt.last     = sb_in.last;
    info_nxt.kmode    = sb_in.kmode;
    info_nxt.nstreams = sb_in.nstreams;
    info_nxt.llr_std  = ctx.cfg.llr_std;
    info_nxt.clip     = ctx.cfg.clip;
    info_nxt.n0_zero  = ctx.n0_zero;
    info_nxt.inv_mant = ctx.inv_mant;
    info_nxt.zsat     = sb_in.zsat;
    info_nxt.rank_def = sb_in.meta.rank_def;
    info_nxt.perr     = sb_in.perr;
    info_nxt.ped_sat  = lane_ped_sat;
    info_nxt.apriori  = sb_in.apriori;
    info_nxt.pilot    = sb_in.pilot.mark;
  end

  // Pipeline control
  logic use_prev;
  logic prev_ped_sat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      half_r  <= '0;
    end else begin
      valid_r[1] <= i_valid;
      valid_r[2] <= valid_r[1];
      valid_r[3] <= valid_r[2];
      valid_r[4] <= valid_r[3];
      valid_r[5] <= valid_r[4] && (half_r[4] || (info_r[4].kmode != KMODE_16));
      valid_r[6] <= valid_r[5];
      valid_r[7] <= valid_r[6];
      half_r[1]  <= half_in;
      half_r[2]  <= half_r[1];
      half_r[3]  <= half_r[2];
      half_r[4]  <= half_r[3];
    end
  end

  // Vector information
  vec_info_t info_s5;

  always_comb begin
    info_s5         = info_r[4];
    info_s5.ped_sat = info_r[4].ped_sat || (use_prev && prev_ped_sat);
  end

  always_ff @(posedge i_clk) begin
    info_r[1] <= info_nxt;
    info_r[2] <= info_r[1];
    info_r[3] <= info_r[2];
    info_r[4] <= info_r[3];
    info_r[5] <= info_s5;
    info_r[6] <= info_r[5];
    info_r[7] <= info_r[6];
    kauto_r   <= {kauto_r[6:1], sb_in.kauto};
  end

  // Priors, due at the scaling's second clock
  always_ff @(posedge i_clk) begin
    prior_r[1] <= prior_nxt;
    for (int stage = 2; stage <= 6; stage++) begin
      prior_r[stage] <= prior_r[stage-1];
    end
  end

  // Stage 1 registers
  always_ff @(posedge i_clk) begin
    x2_low_r    <= x2_low_nxt;
    x2_sticky_r <= x2_sticky_nxt;
    x2_fine_r   <= x2_shift_clamped[2:0];
    x2_used_r   <= pair_active;
    tri_r[1]    <= tri_nxt;
    label_r[1]  <= label_nxt;
    for (int lane = 0; lane < USED_LANES; lane++) begin
      lane_valid_r[1][lane] <= list_in[lane].valid;
      lane_ped_r[1][lane]   <= list_in[lane].ped;
    end
  end

  // Stage 2: fine noise shift, rounding and saturation, zero for absent pairs
  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      logic [X2_KEEP-1:0] shifted;
      logic               saturate;
      shifted  = x2_low_r[pair] >> x2_fine_r;
      saturate = x2_sticky_r[pair] || (|shifted[X2_KEEP-1:X2_BIAS]) || (&shifted[X2_BIAS-1:0]);
      if (!x2_used_r[pair]) begin
        x2_r[pair] <= '0;
      end else if (saturate) begin
        x2_r[pair] <= '1;
      end else begin
        x2_r[pair] <= REG_X_W'(({1'b0, shifted[X2_BIAS-1:0]} + 1'b1) >> 1);
      end
    end
    lane_valid_r[2] <= lane_valid_r[1];
    lane_ped_r[2]   <= lane_ped_r[1];
    tri_r[2]        <= tri_r[1];
    label_r[2]      <= label_r[1];
  end

  // Stage 3: MMSE term per pair, X2 m per lane and the sum of X2 per vector
  always_ff @(posedge i_clk) begin
    logic [X2_SUM_W-1:0] x2_sum;
    for (int lane = 0; lane < USED_LANES; lane++) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        // Two short products by the upper and lower three bits of m, whose
        // sum synthesis times better than one product over all six bits
        term_r[lane][pair] <= (PART_W'(x2_r[pair]) * PART_W'(tri_r[2][lane][pair][TRI_W-1:3]) << 3) +
                              PART_W'(x2_r[pair]) * PART_W'(tri_r[2][lane][pair][2:0]);
      end
    end
    x2_sum = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      x2_sum = x2_sum + X2_SUM_W'(x2_r[pair]);
    end
    x2_sum_r        <= x2_sum;
    lane_valid_r[3] <= lane_valid_r[2];
    lane_ped_r[3]   <= lane_ped_r[2];
    label_r[3]      <= label_r[2];
  end

  // Stage 4: corrected metric PEDC
  // PED - rnd(T, 8) is computed as ((PED << 8) + 127 - T) >>> 8, which is the
  // same integer and needs one subtraction instead of a rounding add.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < USED_LANES; lane++) begin
      logic        [    MMSE_W-1:0] mmse;
      logic signed [PEDC_SUM_W-1:0] corrected;
      logic signed [PEDC_SUM_W-9:0] scaled;
      mmse = MMSE_W'(x2_sum_r) << 1;
      for (int pair = 0; pair < PAIRS; pair++) begin
        mmse = mmse + (MMSE_W'(term_r[lane][pair]) << 3);
      end
      corrected = $signed(PEDC_SUM_W'({lane_ped_r[3][lane], 8'h7f})) - $signed(PEDC_SUM_W'(mmse));
      scaled = (PEDC_SUM_W - 8)'(corrected >>> 8);
      // Only the lower bound can be reached, because T is never negative
      if (scaled < (PEDC_SUM_W - 8)'(PEDC_MIN)) begin
        pedc_r[lane] <= PEDC_W'(PEDC_MIN);
      end else begin
        pedc_r[lane] <= PEDC_W'(scaled);
      end
    end
    lane_valid_r[4] <= lane_valid_r[3];
    label_r[4]      <= label_r[3];
  end

  // Stage 5: least metric per bit and hypothesis over up to sixteen paths
  logic        [LIST_LANES-1:0][PEDC_W-1:0] min_pedc;
  logic        [LIST_LANES-1:0]             min_lane_valid;
  lane_label_t [LIST_LANES-1:0]             min_label;
  logic        [  LLR_BITS-1:0]             present0;
  logic        [  LLR_BITS-1:0]             present1;
  logic        [  LLR_BITS-1:0][DIFF_W-1:0] diff;

  if (TWO_HALVES) begin : g_halves
    // The first half of a K=16 list waits one clock for the second
    logic                                prev_valid_r;
    logic                                prev_half_r;
    logic                                prev_ped_sat_r;
    logic        [LANES-1:0][PEDC_W-1:0] prev_pedc_r;
    lane_label_t [LANES-1:0]             prev_label_r;
    logic        [LANES-1:0]             prev_lane_valid_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        prev_valid_r <= 1'b0;
        prev_half_r  <= 1'b0;
      end else begin
        prev_valid_r <= valid_r[4];
        prev_half_r  <= half_r[4];
      end
    end

    always_ff @(posedge i_clk) begin
      prev_ped_sat_r    <= info_r[4].ped_sat;
      prev_pedc_r       <= pedc_r;
      prev_label_r      <= label_r[4];
      prev_lane_valid_r <= lane_valid_r[4];
    end

    assign use_prev       = half_r[4] && prev_valid_r && !prev_half_r;
    assign prev_ped_sat   = prev_ped_sat_r;
    assign min_pedc       = {prev_pedc_r, pedc_r};
    assign min_label      = {prev_label_r, label_r[4]};
    assign min_lane_valid = {prev_lane_valid_r & {LANES{use_prev}}, lane_valid_r[4]};
  end else begin : g_one_half
    assign use_prev       = 1'b0;
    assign prev_ped_sat   = 1'b0;
    assign min_pedc       = pedc_r;
    assign min_label      = label_r[4];
    assign min_lane_valid = lane_valid_r[4];
  end

  ank_llr_min #(
      .LIST_LANES(LIST_LANES),
      .LLR_BITS  (LLR_BITS)
  ) u_min (
      .i_pedc      (min_pedc),
      .i_lane_valid(min_lane_valid),
      .i_label     (min_label),
      .i_bit_used  (info_r[4].bit_used),
      .o_present0  (present0),
      .o_present1  (present1),
      .o_diff      (diff)
  );

  logic [LLR_BITS-1:0]             present0_r;
  logic [LLR_BITS-1:0]             present1_r;
  logic [LLR_BITS-1:0][DIFF_W-1:0] diff_r;

  always_ff @(posedge i_clk) begin
    present0_r <= present0;
    present1_r <= present1;
    diff_r     <= diff;
  end

  // Stages 6 to 8: scaling per bit
  logic [LLR_BITS-1:0][LLR_W-1:0] bit_llr;
  logic [LLR_BITS-1:0]            bit_clip;

  for (genvar k = 0; k < LLR_BITS; k++) begin : g_scale
    ank_llr_scale #(
        .PRE_SHIFT(SCALE_PRE_SHIFT)
    ) u_scale (
        .i_clk         (i_clk),
        .i_diff        (diff_r[k]),
        .i_present0    (present0_r[k]),
        .i_present1    (present1_r[k]),
        .i_used        (info_r[5].bit_used[k]),
        .i_inv_mant    (info_r[5].inv_mant),
        .i_coarse_shift(info_r[6].scale_shift[SCALE_SHIFT_W-1:3]),
        .i_prior       (prior_r[6][k]),
        .i_fine_shift  (info_r[7].scale_shift[2:0]),
        .i_clip        (info_r[7].clip),
        .i_n0_zero     (info_r[7].n0_zero),
        .o_llr         (bit_llr[k]),
        .o_clip        (bit_clip[k])
    );
  end

  // Output: pairs back to streams
  llr_vec_t llr_nxt;
  llr_sb_t  sb_nxt;

  always_comb begin
    llr_nxt = '0;
    for (int stream = 0; stream < N_ANT; stream++) begin
      if (info_r[7].stream_active[stream]) begin
        for (int b = 0; b < BITS; b++) begin
          llr_nxt.llr_i[stream][b] = bit_llr[bit_index(int'(info_r[7].stream_pair[stream]), 0, b)];
          llr_nxt.llr_q[stream][b] = bit_llr[bit_index(int'(info_r[7].stream_pair[stream]), 1, b)];
        end
      end
    end

    sb_nxt.bank           = info_r[7].bank;
    sb_nxt.tone           = info_r[7].tone;
    sb_nxt.symbol         = info_r[7].symbol;
    sb_nxt.last           = info_r[7].last;
    sb_nxt.nstreams       = info_r[7].nstreams;
    sb_nxt.qam            = info_r[7].qam;
    sb_nxt.llr_std        = info_r[7].llr_std;
    sb_nxt.extr           = info_r[7].apriori;
    sb_nxt.pilot          = info_r[7].pilot;
    sb_nxt.kauto          = kauto_r[7];
    sb_nxt.kfield         = kauto_r[7] ? 2'(info_r[7].kmode) : 2'd0;
    sb_nxt.flags.perr     = info_r[7].perr;
    sb_nxt.flags.llr_clip = |bit_clip;
    sb_nxt.flags.ped_sat  = info_r[7].ped_sat;
    sb_nxt.flags.zsat     = info_r[7].zsat;
    sb_nxt.flags.rank_def = info_r[7].rank_def;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r[7];
    end
  end

  always_ff @(posedge i_clk) begin
    o_llr <= llr_nxt;
    o_sb  <= sb_nxt;
  end

`ifndef SYNTHESIS
  // Bank noise settled for three clocks before a vector uses it
  logic [N0_W-1:0] n0_past_r[2][2];

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      n0_past_r[bank][0] <= n0_r[bank];
      n0_past_r[bank][1] <= n0_past_r[bank][0];
    end
  end

  a_noise_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_bank_ctx[i_sb.bank].cfg.n0 == n0_r[i_sb.bank]) &&
                (n0_r[i_sb.bank] == n0_past_r[i_sb.bank][0]) &&
                (n0_past_r[i_sb.bank][0] == n0_past_r[i_sb.bank][1]))
  else $error("ank_llr: bank context changed within three clocks of a vector");

  // The clamped LLR shift is exact only with a normalized mantissa
  a_low_shift_mantissa :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] && (info_r[1].scale_shift == '0) |-> info_r[1].inv_mant[INV_MANT_W-1])
  else $error("ank_llr: LLR shift clamped with INV_MANT %0d below 2^15", info_r[1].inv_mant);

  // K=16 halves come on consecutive clocks
  a_k16_second_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_half && (i_sb.kmode == KMODE_16) |=> i_valid && i_half)
  else $error("ank_llr: K=16 first half without its second half");

  a_k16_first_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_half |-> $past(
      i_valid && !i_half
  ) && (i_sb.kmode == KMODE_16))
  else $error("ank_llr: K=16 second half without its first half");

  // Without APRIORI every prior the build carries is zero
  a_prior_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_sb.apriori |-> (prior_in == '0))
  else $error("ank_llr: nonzero prior on a vector without APRIORI");

  // Both halves of a K=16 vector carry the same priors
  a_prior_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_half |-> (prior_in == $past(
      prior_in
  )))
  else $error("ank_llr: K=16 halves with different priors");

  // Per-tone K: the sideband K is a list size of the build, the AUTO flag is
  // that of the vector's packet, and the tuser K code is zero outside AUTO
  a_kmode_of_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (sb_in.kmode != KMODE_AUTO) && (k_value(sb_in.kmode) <= KMAX))
  else $error("ank_llr: vector with K code %0d in a build of K %0d", sb_in.kmode, KMAX);

  a_kauto_of_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_sb.kauto == (i_bank_ctx[i_sb.bank].cfg.kmode == KMODE_AUTO)))
  else $error("ank_llr: AUTO flag of a vector against its packet's K mode");

  a_kfield :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_sb.kfield != 2'd3) && (o_sb.kauto || (o_sb.kfield == 2'd0)))
  else $error("ank_llr: tuser K code %0d with AUTO %0b", o_sb.kfield, o_sb.kauto);

  a_half_only_k16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[4] && half_r[4] |-> use_prev)
  else $error("ank_llr: second half met no held first half");
`endif

endmodule
