// Shared types, widths and constants of the Ankogel-MIMO detector
package ank_pkg;

  // Build limits
  localparam int unsigned ANT_MAX = 8;
  localparam int unsigned ANT_IDX_W = $clog2(ANT_MAX);
  localparam int unsigned LAYERS_MAX = 2 * ANT_MAX;
  localparam int unsigned TONES_MAX = 1024;
  localparam int unsigned TONE_W = 10;
  localparam int unsigned SYMBOL_W = 12;
  localparam int unsigned LANES = 8;
  localparam int unsigned K_MAX = 16;
  localparam int unsigned PAM_MAX = 16;
  localparam int unsigned PAM_IDX_W = 4;
  localparam int unsigned BITS_PER_DIM_MAX = 4;
  localparam int unsigned STREAMS_W = 4;

  // Port formats. Stream ports carry ANT_W = max(N_ANT, 4) antennas, so the
  // constants here are the four-antenna formats of build J and of every build
  // up to four antennas, and the functions below give each build's own.
  localparam int unsigned IQ_W = 16;
  localparam int unsigned H_TDATA_W = 256;
  localparam int unsigned H_TUSER_W = TONE_W;
  localparam int unsigned Y_TDATA_W = 128;
  localparam int unsigned Y_TUSER_W = SYMBOL_W + TONE_W;
  localparam int unsigned O_TDATA_W = 256;
  localparam int unsigned O_TKEEP_W = O_TDATA_W / 8;
  localparam int unsigned O_TUSER_W = 32;
  localparam int unsigned O_TUSER_EXTR = 27;
  localparam int unsigned O_TUSER_PILOT = 28;
  localparam int unsigned PILOT_MARK_BIT = 22;
  localparam int unsigned PILOT_CODE_BASE = 32;
  localparam int unsigned PILOT_CODE_W = 4;

  function automatic int unsigned ant_w(int unsigned n_ant);
    return (n_ant > 4) ? n_ant : 4;
  endfunction

  function automatic int unsigned h_tdata_w(int unsigned n_ant);
    return 64 * ant_w(n_ant);
  endfunction

  function automatic int unsigned y_tdata_w(int unsigned n_ant);
    return 32 * ant_w(n_ant);
  endfunction

  // y tuser of build S: tone and symbol (Y_TUSER_W bits, which framing
  // compares), the pilot mark and a 4-bit pilot code per stream from bit 32
  function automatic int unsigned y_tuser_w(int unsigned n_ant);
    return PILOT_CODE_BASE + PILOT_CODE_W * ant_w(n_ant);
  endfunction

  function automatic int unsigned o_tdata_w(int unsigned n_ant);
    return 64 * ant_w(n_ant);
  endfunction

  function automatic int unsigned o_tkeep_w(int unsigned n_ant);
    return 8 * ant_w(n_ant);
  endfunction

  // H beats per tone, two columns a beat, and the QRD's clocks per matrix
  function automatic int unsigned h_beats(int unsigned n_ant);
    return ant_w(n_ant) / 2;
  endfunction

  function automatic int unsigned qrd_ii(int unsigned n_ant);
    return h_beats(n_ant);
  endfunction
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Number formats
  localparam int unsigned N0_W = 32;
  localparam int unsigned N0_FRAC = 4;
  localparam int unsigned SQRT_N0_W = 16;
  localparam int unsigned INV_MANT_W = 16;
  localparam int unsigned EXP_W = 6;
  localparam int signed E_T_MIN = -4;
  localparam int signed E_T_MAX = 30;
  localparam int unsigned NORM_TOP = 12;
  localparam int unsigned E_T_BASE = 30;
  localparam int unsigned QRD_W = 22;
  localparam int unsigned QRD_GUARD = 4;
  localparam int unsigned QRD_ITER = 12;
  localparam int unsigned CORDIC_KINV = 39797;
  localparam int unsigned QONE_LOG2 = 14;
  localparam int unsigned NORM_W = 32;
  localparam int unsigned Z_W = 22;
  localparam int unsigned U_W = 24;
  localparam int unsigned E_W = 25;
  localparam int unsigned PED_W = 20;
  localparam int unsigned PED_SHIFT = 14;
  localparam logic [PED_W-1:0] PED_MAX = '1;
  localparam int unsigned PEDC_W = 24;
  localparam int unsigned REG_X_W = 28;
  localparam int unsigned REG_X_FRAC = 8;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned LLR_FRAC = 2;
  localparam int unsigned CLIP_W = 7;
  localparam int unsigned CAND_IDX_W = 7;
  localparam int unsigned B_MAX = 6;

  // A priori input: prior LLRs in the LLR format, their penalties in PED units
  localparam int unsigned PRIOR_BYTES = 8;
  localparam int unsigned PEN_MANT_W = 16;
  localparam int unsigned PEN_SHIFT_W = 7;
  localparam int unsigned PEN_BASE = 20;

  // Column scale c_j = 1/sqrt(E_j) and 1/E_j, 16 fractional bits
  localparam logic [15:0] COL_SCALE[4] = '{16'd46341, 16'd20724, 16'd10112, 16'd5026};
  localparam logic [15:0] COL_SCALE_SQ[4] = '{16'd32768, 16'd6554, 16'd1560, 16'd386};

  // Pipeline
  localparam int unsigned MCU_LAT = 7;
  localparam int unsigned SORTNET_LAT = 3;
  localparam int unsigned SORTER_LAT = 12;
  localparam int unsigned PATHS_LAT = 1;
  localparam int unsigned LAYER_LAT = MCU_LAT + SORTNET_LAT + SORTER_LAT + PATHS_LAT;
  localparam int unsigned ROT_LAT = 6;
  localparam int unsigned LLR_LAT = 8;
  localparam int unsigned OUT_FIFO_DEPTH = 256;
  localparam int unsigned CREDIT_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int unsigned OUT_FIFO_DEPTH_8 = 512;
  localparam int unsigned SOFT_RESET_CYCLES = 4;
  localparam int unsigned CTX_QUEUE_DEPTH = 2;

  // Pilot phase tracking. Angles are binary, 2^ANG_W to a turn, and phasors
  // have PH_FRAC fractional bits. PQ[amp][qam] is A sqrt(E_j) with PQ_FRAC
  // fractional bits.
  localparam int unsigned ANG_W = 16;
  localparam int unsigned PH_ANG_W = 12;
  localparam int unsigned PH_W = 16;
  localparam int unsigned PH_FRAC = 14;
  localparam int unsigned PQ_W = 12;
  localparam int unsigned PQ_FRAC = 8;
  localparam int unsigned PILOT_GAIN_W = 2;
  localparam int unsigned PILOT_TAP_W = 25;
  localparam int unsigned PILOT_ACC_W = 35;
  localparam int unsigned PILOT_PAIRS_MAX = ANT_MAX * (ANT_MAX - 1) / 2;
  localparam int unsigned PILOT_CNT_W = 3;
  localparam int unsigned ROT_PILOT_LAT = 2;

  // Per-tone K: tone codes, thresholds and shares. T16, T4, SHARE16 and CUT
  // run from 0 to 64, so they are held in 7 bits wherever they are compared.
  localparam int unsigned KCODE_W = 6;
  localparam int unsigned KSEL_W = 7;
  localparam int unsigned KSEL_MAX = 64;
  localparam int unsigned KLIMIT_W = TONE_W + 1;
  localparam int unsigned KCODE_OFF = 24;
  localparam logic [KCODE_W-1:0] KCODE_ZERO_H = 6'd63;
  localparam logic [KSEL_W-1:0] KSEL_T16_RESET = 7'd64;
  localparam logic [KSEL_W-1:0] KSEL_T4_RESET = 7'd18;
  localparam logic [KSEL_W-1:0] KSEL_SHARE16_RESET = 7'd16;
  localparam int unsigned O_TUSER_K = 29;
  localparam int unsigned PILOT_TAP_LAT = 6;
  localparam logic [PQ_W-1:0] PQ[2][4] = '{
      '{12'd362, 12'd810, 12'd1659, 12'd3338},
      '{12'd256, 12'd572, 12'd1173, 12'd2360}
  };

  typedef enum logic [1:0] {
    QAM4   = 2'd0,
    QAM16  = 2'd1,
    QAM64  = 2'd2,
    QAM256 = 2'd3
  } qam_e;

  typedef enum logic [1:0] {
    KMODE_4  = 2'd0,
    KMODE_8  = 2'd1,
    KMODE_16 = 2'd2,
    KMODE_AUTO = 2'd3
  } kmode_e;

  typedef enum logic [1:0] {
    BANK_FREE    = 2'd0,
    BANK_FILLING = 2'd1,
    BANK_READY   = 2'd2,
    BANK_ACTIVE  = 2'd3
  } bank_state_e;

  typedef enum logic {
    LLR_STD_80211 = 1'b0,
    LLR_STD_38211 = 1'b1
  } llr_std_e;

  typedef struct packed {
    logic signed [IQ_W-1:0] im;
    logic signed [IQ_W-1:0] re;
  } cplx16_t;

  typedef struct packed {
    logic signed [Z_W-1:0] im;
    logic signed [Z_W-1:0] re;
  } cplx_z_t;

  // Committed packet settings
  typedef struct packed {
    logic [STREAMS_W-1:0]          nstreams;
    qam_e [ANT_MAX-1:0]  qam;
    kmode_e              kmode;
    logic [N0_W-1:0]     n0;
    logic [TONE_W-1:0]   tones_m1;
    logic [SYMBOL_W-1:0] symbols_m1;
    llr_std_e            llr_std;
    logic                apriori;
    logic [CLIP_W-1:0]   clip;
    logic [15:0]         rank_thresh;
    logic                pilot;
    logic                pilot_amp;
    logic [PILOT_GAIN_W-1:0] pilot_gain;
    logic [KSEL_W-1:0]   t16;
    logic [KSEL_W-1:0]   t4;
    logic [KSEL_W-1:0]   share16;
  } ctx_t;

  // Settings with the noise terms derived by ingest
  typedef struct packed {
    ctx_t                    cfg;
    logic [SQRT_N0_W-1:0]    sqrt_n0;
    logic [INV_MANT_W-1:0]   inv_mant;
    logic signed [EXP_W-1:0] inv_exp;
    logic                    n0_zero;
    // Per-tone K: L_N0 and LIMIT from the derivation, CUT from the QRD at
    // the end of the packet (zero until then)
    logic [KCODE_W-1:0]      l_n0;
    logic [KLIMIT_W-1:0]     limit;
    logic [KSEL_W-1:0]       cut;
  } ctx_der_t;

  // Normalized extended matrix of one tone, ingest to QRD
  typedef struct packed {
    cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] h;
    logic [ANT_MAX-1:0][IQ_W-1:0]       ext;
    logic signed [EXP_W-1:0]            e_t;
    logic [TONE_W-1:0]                  tone;
    logic                               first;
    logic                               last;
    logic                               bank;
    ctx_der_t                           ctx;
  } qrd_in_t;

  // QRD working value, 22 bits with 4 guard bits
  typedef struct packed {
    logic signed [QRD_W-1:0] im;
    logic signed [QRD_W-1:0] re;
  } cplx_w_t;

  // Per-matrix sideband through the QRD stages
  typedef struct packed {
    logic [TONE_W-1:0]                  tone;
    logic                               bank;
    logic                               last;
    logic signed [EXP_W-1:0]            e_t;
    logic [STREAMS_W-1:0]                         nstreams;
    logic [15:0]                        rank_thresh;
    logic [ANT_MAX-1:0][IQ_W-1:0]       ext;
    logic [ANT_MAX-1:0][NORM_W-1:0]     norm;
    logic [ANT_MAX-1:0][1:0]            col;
    cplx16_t [ANT_MAX-2:0][ANT_MAX-1:0] rrow;
  } qrd_sb_t;

  // Per-matrix tag through the QRD stages, the same for every antenna count.
  // zero_h marks a matrix that came from ingest zero in its active columns.
  typedef struct packed {
    logic [TONE_W-1:0]       tone;
    logic                    bank;
    logic                    last;
    logic signed [EXP_W-1:0] e_t;
    logic [STREAMS_W-1:0]              nstreams;
    logic [15:0]             rank_thresh;
    logic                    zero_h;
  } qrd_tag_t;

  // Received vector, ingest to rotator; apriori marks a vector that waits for its prior
  typedef struct packed {
    cplx16_t [ANT_MAX-1:0] y;
    logic [TONE_W-1:0]     tone;
    logic [SYMBOL_W-1:0]   symbol;
    logic                  first;
    logic                  last;
    logic                  perr;
    logic                  apriori;
    // Pilot mark and codes in stream order, taken only on a counted beat of a
    // PILOT packet, and zero for absent streams
    logic                                     pilot;
    logic [ANT_MAX-1:0][PILOT_CODE_W-1:0]     codes;
  } y_vec_t;

  // Phasor, PH_FRAC fractional bits
  typedef struct packed {
    logic signed [PH_W-1:0] im;
    logic signed [PH_W-1:0] re;
  } phasor_t;

  localparam phasor_t PHASOR_ONE = '{re: 16'sd16384, im: 16'sd0};

  // One phasor table entry: P_k = e^(-j Psi_k) of every stream for the
  // rotator, and Q_ab = e^(j (Psi_b - Psi_a)) of every pair a < b for the
  // layers, at pilot_pair(a, b). Entries beyond the build are zero.
  typedef struct packed {
    phasor_t [PILOT_PAIRS_MAX-1:0] pair;
    phasor_t [ANT_MAX-1:0]         stream;
  } pilot_entry_t;

  function automatic int unsigned pilot_pair(int unsigned a, int unsigned b);
    return a * (2 * ANT_MAX - a - 1) / 2 + (b - a - 1);
  endfunction

  // Entry of angle 0 on every stream of a build, as after reset
  function automatic pilot_entry_t pilot_entry_zero(int unsigned n_ant);
    pilot_entry_t entry;
    entry = '0;
    for (int unsigned a = 0; a < ANT_MAX; a++) begin
      if (a < n_ant) begin
        entry.stream[a] = PHASOR_ONE;
      end
      for (int unsigned b = a + 1; b < ANT_MAX; b++) begin
        if (b < n_ant) begin
          entry.pair[pilot_pair(a, b)] = PHASOR_ONE;
        end
      end
    end
    return entry;
  endfunction

  // Pilot fields of a vector's sideband, set by the rotator. Codes are in
  // detection order (row m holds the code of stream perm[m]) and zero on rows
  // from nstreams up and on vectors that are no pilot.
  typedef struct packed {
    logic                                 tracked;
    logic                                 parity;
    logic                                 amp;
    logic [PILOT_GAIN_W-1:0]              gain;
    logic                                 mark;
    logic [ANT_MAX-1:0][PILOT_CODE_W-1:0] codes;
    logic                                 symbol_last;
    logic                                 symbol_ahead;
  } pilot_sb_t;

  // Look-ahead of a vector, ROT_PILOT_LAT clocks before it enters a stage:
  // what the first stage of a pair needs to read and turn its R slice
  typedef struct packed {
    logic                              valid;
    logic                              half;
    logic                              bank;
    logic [TONE_W-1:0]                 tone;
    logic [STREAMS_W-1:0]              nstreams;
    logic [ANT_MAX-1:0][ANT_IDX_W-1:0] perm;
    logic                              tracked;
    logic                              parity;
  } vec_ahead_t;

  // Tap record of one pair toward ank_pilot. valid adds t into the
  // accumulator (pair, stream, slot). last marks the last vector of the
  // tracked symbol of that slot, with the loop shift and whether symbol s + 2
  // is in the same packet; ank_pilot reads it from the build's last pair.
  typedef struct packed {
    logic                          valid;
    logic                          slot;
    logic [ANT_IDX_W-1:0]          stream;
    logic signed [PILOT_TAP_W-1:0] t_re;
    logic signed [PILOT_TAP_W-1:0] t_im;
    logic                          last;
    logic [PILOT_GAIN_W-1:0]       gain;
    logic                          ahead;
  } pilot_tap_t;

  // One PILOT_PHASE write, ank_pilot to the register file
  typedef struct packed {
    logic                 we;
    logic [ANT_IDX_W-1:0] stream;
    logic [ANG_W-1:0]     theta;
  } pilot_phase_wr_t;

  // Prior beat of one vector, ingest to rotator: the port's bytes, stream j in
  // bytes 8j to 8j+7 in the packet's bit order, and the framing fault flag
  typedef struct packed {
    logic [ANT_MAX-1:0][PRIOR_BYTES-1:0][LLR_W-1:0] bytes;
    logic                                           perr;
  } prior_beat_t;

  // Priors of one real dimension of one stream, label bit b at index b
  typedef logic [BITS_PER_DIM_MAX-1:0][LLR_W-1:0] prior_dim_t;

  // Priors of the stream of one stage pair's row, in detection order
  typedef struct packed {
    prior_dim_t q;
    prior_dim_t i;
  } prior_row_t;

  // Per-tone meta word: perm[m] is the stream detected on row m
  typedef struct packed {
    logic [ANT_MAX-1:0][ANT_IDX_W-1:0] perm;
    logic signed [EXP_W-1:0] e_t;
    logic                    rank_def;
  } meta_t;

  localparam int unsigned META_W = $bits(meta_t);

  // R slice p: R_mm and the entries R_m,m+k for k = 1 to p-1
  typedef struct packed {
    cplx16_t [ANT_MAX-2:0]  off;
    logic signed [IQ_W-1:0] rmm;
  } r_slice_t;

  localparam int unsigned R_SLICE_W = $bits(r_slice_t);

  // One write into a store slice
  typedef struct packed {
    logic              we;
    logic              bank;
    logic [TONE_W-1:0] tone;
  } store_wr_t;

  // One read of a store slice; data follows one clock later
  typedef struct packed {
    logic              re;
    logic              bank;
    logic [TONE_W-1:0] tone;
  } store_rd_t;

  // Sideband of a vector through the detection chain
  typedef struct packed {
    logic                   bank;
    logic [TONE_W-1:0]      tone;
    logic [SYMBOL_W-1:0]    symbol;
    logic                   first;
    logic                   last;
    logic [STREAMS_W-1:0]             nstreams;
    kmode_e                 kmode;
    logic                   kauto;
    qam_e [ANT_MAX-1:0]     row_qam;
    meta_t                  meta;
    logic                   zsat;
    logic                   perr;
    cplx_z_t [ANT_MAX-1:0]  z;
    logic signed [IQ_W-1:0] rmm;
    // Penalty conversion of the packet and tone
    logic                          apriori;
    llr_std_e                      llr_std;
    logic [PEN_MANT_W-1:0]         pen_mant;
    logic signed [PEN_SHIFT_W-1:0] pen_shift;
    pilot_sb_t                     pilot;
  } vec_sb_t;

  // One surviving path in a list lane
  typedef struct packed {
    logic                                 valid;
    logic [PED_W-1:0]                     ped;
    logic [LAYERS_MAX-1:0][PAM_IDX_W-1:0] hist;
    logic signed [U_W-1:0]                u_pend;
  } path_t;

  typedef path_t [LANES-1:0] list_t;

  // One expanded branch; parent rank then branch rank order the PED ties
  typedef struct packed {
    logic             valid;
    logic [PED_W-1:0] ped;
    logic [3:0]       parent;
    logic [2:0]       branch;
  } cand_t;

  // An empty sorter entry sorts after every candidate
  localparam cand_t CAND_NONE = '{valid: 1'b0, ped: '1, parent: '1, branch: '1};

  // MCU output of one lane: branches in ascending order with their symbols
  typedef struct packed {
    cand_t [B_MAX-1:0]               cand;
    logic [B_MAX-1:0][PAM_IDX_W-1:0] sym;
  } lane_exp_t;

  // Max-log LLRs of one vector per stream, label bit 0 is the MSB
  typedef struct packed {
    logic signed [ANT_MAX-1:0][BITS_PER_DIM_MAX-1:0][LLR_W-1:0] llr_i;
    logic signed [ANT_MAX-1:0][BITS_PER_DIM_MAX-1:0][LLR_W-1:0] llr_q;
  } llr_vec_t;

  // Vector flags carried to the output tuser
  typedef struct packed {
    logic perr;
    logic llr_clip;
    logic ped_sat;
    logic zsat;
    logic rank_def;
  } vec_flags_t;

  typedef struct packed {
    logic                bank;
    logic [TONE_W-1:0]   tone;
    logic [SYMBOL_W-1:0] symbol;
    logic                last;
    logic [STREAMS_W-1:0]          nstreams;
    qam_e [ANT_MAX-1:0]  qam;
    llr_std_e            llr_std;
    logic                extr;
    logic                pilot;
    // Per-tone K: kfield is the tuser K code, zero unless kauto
    logic                kauto;
    logic [1:0]          kfield;
    vec_flags_t          flags;
  } llr_sb_t;

  // Statistics and interrupt events. Each is at most one a clock, except the
  // protocol errors, where all three input streams can fault in the same clock.
  localparam int unsigned PROTO_ERR_W = 2;

  typedef struct packed {
    logic                   vector_out;
    logic                   packet_done;
    logic                   rank_def_tone;
    logic                   ped_sat;
    logic                   llr_clip;
    logic                   zsat;
    logic [PROTO_ERR_W-1:0] proto_err;
    logic                   ctx_taken;
    logic                   stall_cycle;
    logic                   auto_k4;
    logic                   auto_k16;
  } events_t;

  // Branch counts per list rank: K=4, K=8, and the second K=16 half
  localparam int unsigned BRANCHES_K4[LANES] = '{3, 3, 2, 2, 0, 0, 0, 0};
  localparam int unsigned BRANCHES_K8[LANES] = '{6, 6, 4, 4, 3, 3, 2, 2};
  localparam int unsigned BRANCHES_K16_HI[LANES] = '{3, 3, 2, 2, 2, 2, 1, 1};
  localparam int unsigned BRANCHES_SLOT[LANES] = '{6, 6, 4, 4, 3, 3, 2, 2};

  function automatic int unsigned bits_per_dim(qam_e q);
    return int'(q) + 1;
  endfunction

  function automatic int unsigned pam_levels(qam_e q);
    return 2 << int'(q);
  endfunction

  function automatic int unsigned k_value(kmode_e k);
    return 4 << int'(k);
  endfunction

  // Sizes of a build below the limits. The types above stay at the limits,
  // and a smaller build drives every field beyond these sizes with zero.
  function automatic int unsigned list_lanes(int unsigned kmax);
    return (kmax < LANES) ? kmax : LANES;
  endfunction

  function automatic int unsigned pam_idx_bits(int unsigned qam_max);
    return qam_max + 1;
  endfunction

  function automatic int unsigned perm_bits(int unsigned n_ant);
    return (n_ant > 2) ? $clog2(n_ant) : 1;
  endfunction

  function automatic int unsigned llr_bytes(int unsigned qam_max);
    return 2 * (qam_max + 1);
  endfunction

  // Normalization of a build: the largest component of the extended matrix
  // lies in [2^norm_top, 2^(norm_top+1)), one octave lower at eight antennas,
  // and e_t = e_t_base - floor(log2(largest raw component))
  function automatic int unsigned norm_top(int unsigned n_ant);
    return (n_ant > 4) ? NORM_TOP - 1 : NORM_TOP;
  endfunction

  function automatic int unsigned e_t_base(int unsigned n_ant);
    return (n_ant > 4) ? E_T_BASE - 1 : E_T_BASE;
  endfunction

  // Output FIFO of a build, deeper than its admission-to-FIFO latency
  function automatic int unsigned out_fifo_depth(int unsigned n_ant);
    return (n_ant > 4) ? OUT_FIFO_DEPTH_8 : OUT_FIFO_DEPTH;
  endfunction

  function automatic int unsigned credit_w(int unsigned n_ant);
    return $clog2(out_fifo_depth(n_ant) + 1);
  endfunction

  // Store words of a build. Every RAM word is sized from the build's own
  // antenna count. The meta word keeps ANT_W entries of clog2(ANT_W) bits,
  // which is the four-antenna word in the smaller builds.
  function automatic int unsigned meta_perm_bits(int unsigned n_ant);
    return $clog2(ant_w(n_ant));
  endfunction

  function automatic int unsigned meta_w(int unsigned n_ant);
    return ant_w(n_ant) * meta_perm_bits(n_ant) + EXP_W + 1;
  endfunction

  // Sorter and stage latency of a build. Only K=16 needs the halves node
  // (SORTER_LAT), the tree alone takes 8 clocks with eight lanes and 4 with
  // four, where the two lane groups go straight into the final merge.
  function automatic int unsigned sorter_lat(int unsigned kmax);
    if (kmax > LANES) return SORTER_LAT;
    return (kmax > 4) ? 8 : 4;
  endfunction

  function automatic int unsigned layer_lat(int unsigned kmax);
    return MCU_LAT + SORTNET_LAT + sorter_lat(kmax) + PATHS_LAT;
  endfunction

  // Rotator latency of a build, with the phase multiply in every build and
  // mode. Eight antennas take one more clock in the adder tree of z.
  function automatic int unsigned rot_lat(int unsigned n_ant);
    return ((n_ant > 4) ? ROT_LAT + 1 : ROT_LAT) + ROT_PILOT_LAT;
  endfunction

  // Settings above the build's largest never arrive, because a commit with
  // them is refused, so the limits only tell synthesis what can occur
  function automatic qam_e qam_limit(qam_e qam, int unsigned qam_max);
    return (32'(qam) > qam_max) ? qam_e'(qam_max) : qam;
  endfunction

  function automatic kmode_e kmode_limit(kmode_e kmode, int unsigned kmax);
    kmode_e limited;
    if (kmax <= 4) begin
      limited = KMODE_4;
    end else if (kmax <= 8) begin
      limited = (kmode == KMODE_8) ? KMODE_8 : KMODE_4;
    end else begin
      limited = kmode;
    end
    return limited;
  endfunction

  // A list with only the lanes, history slots and level bits of a build
  function automatic list_t list_limit(list_t list, int unsigned n_ant, int unsigned qam_max,
                                       int unsigned kmax);
    list_t cut;
    cut = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (l < list_lanes(kmax)) begin
        cut[l].valid  = list[l].valid;
        cut[l].ped    = list[l].ped;
        cut[l].u_pend = list[l].u_pend;
        for (int unsigned s = 0; s < LAYERS_MAX; s++) begin
          if (s < 2 * n_ant) begin
            cut[l].hist[s] = list[l].hist[s] & PAM_IDX_W'((1 << pam_idx_bits(qam_max)) - 1);
          end
        end
      end
    end
    return cut;
  endfunction

  // A vector sideband with only the rows, K modes and constellations of a build
  function automatic vec_sb_t sb_limit(vec_sb_t sb, int unsigned n_ant, int unsigned qam_max,
                                       int unsigned kmax);
    vec_sb_t cut;
    cut       = sb;
    cut.kmode = kmode_limit(sb.kmode, kmax);
    for (int unsigned m = 0; m < ANT_MAX; m++) begin
      if (m < n_ant) begin
        cut.row_qam[m]   = qam_limit(sb.row_qam[m], qam_max);
        cut.meta.perm[m] = sb.meta.perm[m] & ANT_IDX_W'((1 << perm_bits(n_ant)) - 1);
      end else begin
        cut.row_qam[m]   = QAM4;
        cut.meta.perm[m] = '0;
        cut.z[m]         = '0;
      end
    end
    return cut;
  endfunction

  // Build J memory port and job formats
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_LOG2 = 6;
  localparam int unsigned BURST_BEATS_MAX = 16;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned READS_OUT_MAX = 16;
  localparam int unsigned WRITES_OUT_MAX = 16;
  localparam int unsigned H_LAND_BEATS = 128;
  localparam int unsigned Y_LAND_BEATS = 128;
  localparam int unsigned P_LAND_BEATS = 128;
  localparam int unsigned L_LAND_BEATS = 32;
  localparam int unsigned LLR_BUF_BEATS = 64;
  localparam int unsigned RING_IDX_W = 12;
  localparam int unsigned JOB_SLOTS = 8;
  localparam int unsigned VEC_COUNT_W = TONE_W + SYMBOL_W + 1;

  localparam logic [AXI_ID_W-1:0] AXI_ID_DESC = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_H = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_Y = 4'd2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_PRIOR = 4'd3;
  localparam logic [AXI_ID_W-1:0] AXI_ID_LIST = 4'd4;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WRITE = 4'd0;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Descriptor byte offsets
  localparam int unsigned DESC_H_ADDR = 0;
  localparam int unsigned DESC_Y_ADDR = 8;
  localparam int unsigned DESC_LLR_ADDR = 16;
  localparam int unsigned DESC_MODE = 24;
  localparam int unsigned DESC_QAM = 28;
  localparam int unsigned DESC_N0 = 32;
  localparam int unsigned DESC_SIZE = 36;
  localparam int unsigned DESC_RANK_THRESH = 40;
  localparam int unsigned DESC_PILOT_COUNT = 44;
  // Per-tone K settings in the QAM and RANK_THRESH words, bit offsets
  localparam int unsigned DESC_T16_LSB = 16;
  localparam int unsigned DESC_T4_LSB = 24;
  localparam int unsigned DESC_SHARE16_LSB = 16;
  localparam int unsigned DESC_STATUS = 48;
  localparam int unsigned DESC_PRIOR_ADDR = 56;

  // Job status word, written at DESC_STATUS
  typedef struct packed {
    logic [31:0] vectors;
    logic [15:0] zero_hi;
    logic        pilot_err;
    logic        pilot;
    logic        extr;
    vec_flags_t  flags;
    logic        list_err;
    logic        prior_err;
    logic        llr_err;
    logic        y_err;
    logic        h_err;
    logic        desc_err;
    logic        illegal;
    logic        done;
  } job_status_t;

  // Settings that a commit or a descriptor may not carry. AUTO is legal in
  // every build, with its three settings checked, and only there.
  function automatic logic ctx_illegal(ctx_t ctx, int unsigned n_ant, int unsigned qam_max,
                                       int unsigned kmax);
    logic bad;
    bad = (ctx.nstreams == '0) || (32'(ctx.nstreams) > n_ant);
    if (ctx.kmode == KMODE_AUTO) begin
      bad |= (32'(ctx.t16) > KSEL_MAX) || (32'(ctx.t4) > KSEL_MAX) ||
             (32'(ctx.share16) > KSEL_MAX);
    end else begin
      bad |= (k_value(ctx.kmode) > kmax);
    end
    bad |= (ctx.clip == '0);
    for (int j = 0; j < ANT_MAX; j++) begin
      if ((j < 32'(ctx.nstreams)) && (32'(ctx.qam[j]) > qam_max)) begin
        bad = 1'b1;
      end
    end
    return bad;
  endfunction

  // Build J job table and bursts
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_LOG2;
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned PAGE_OFF_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_LEN_W = $clog2(BURST_BEATS_MAX + 1);
  localparam int unsigned SLOT_W = $clog2(JOB_SLOTS);
  localparam int unsigned JOB_PTR_W = SLOT_W + 1;
  localparam int unsigned JOB_BEATS_W = VEC_COUNT_W;
  localparam int unsigned LLR_FLAGS_LSB = TONE_W + SYMBOL_W;

  // One read or write burst: beat address and beat count, 1 to BURST_BEATS_MAX
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
  } burst_t;

  // Next burst of a buffer: at most 16 beats, the rest of the buffer and the rest of the page
  function automatic logic [BURST_LEN_W-1:0] burst_len(logic [PAGE_OFF_W-1:0] page_off,
                                                       logic [JOB_BEATS_W-1:0] remain);
    logic [PAGE_OFF_W:0] page_room;
    logic [BURST_LEN_W-1:0] len_buf;
    page_room = (PAGE_OFF_W + 1)'(PAGE_BEATS) - (PAGE_OFF_W + 1)'(page_off);
    len_buf = (remain >= JOB_BEATS_W'(BURST_BEATS_MAX)) ? BURST_LEN_W'(BURST_BEATS_MAX) :
              BURST_LEN_W'(remain);
    return ((PAGE_OFF_W + 1)'(len_buf) > page_room) ? BURST_LEN_W'(page_room) : len_buf;
  endfunction

  // Job at a walk pointer: allocated and its descriptor in
  function automatic logic job_waiting(logic [JOB_PTR_W-1:0] ptr, logic [JOB_PTR_W-1:0] alloc_ptr,
                                       logic [JOB_SLOTS-1:0] ready);
    return (ptr != alloc_ptr) && ready[ptr[SLOT_W-1:0]];
  endfunction

  // Pilot list entries: vector index in bits 31:0, pilot codes of streams 0 to 3 from bit 32
  localparam int unsigned LIST_ENTRY_W = 64;
  localparam int unsigned LIST_VECTOR_W = 32;
  localparam int unsigned LIST_CODES_W = 4 * PILOT_CODE_W;
  localparam int unsigned LIST_PER_BEAT = AXI_DATA_W / LIST_ENTRY_W;

  // A job as its descriptor gave it; beat counts are those of the four buffers
  typedef struct packed {
    logic [RING_IDX_W-1:0]  ring_idx;
    logic                   desc_err;
    logic                   illegal;
    ctx_t                   ctx;
    logic [BEAT_ADDR_W-1:0] h_addr;
    logic [BEAT_ADDR_W-1:0] y_addr;
    logic [BEAT_ADDR_W-1:0] llr_addr;
    logic [BEAT_ADDR_W-1:0] prior_addr;
    logic [BEAT_ADDR_W-1:0] list_addr;
    logic [JOB_BEATS_W-1:0] h_beats;
    logic [JOB_BEATS_W-1:0] y_beats;
    logic [JOB_BEATS_W-1:0] llr_beats;
    logic [JOB_BEATS_W-1:0] prior_beats;
    logic [JOB_BEATS_W-1:0] list_beats;
    logic [VEC_COUNT_W-1:0] list_entries;
    logic [VEC_COUNT_W-1:0] vectors;
  } job_t;

endpackage
