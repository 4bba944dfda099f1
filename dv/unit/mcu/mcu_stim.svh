// Stimulus of the layer stage benches: random sidebands, lists, R slices and
// priors within the specification's ranges, cut to the build. The including
// bench gives N_ANT, QAM_MAX and KMAX.

localparam int KMODE_TOP = (KMAX >= 16) ? 2 : ((KMAX >= 8) ? 1 : 0);
localparam int LIST_LANES = (KMAX < LANES) ? KMAX : LANES;
localparam int LEVELS_MAX = 2 << QAM_MAX;
// Off-diagonal entries of R drawn at full range would take the seven-term
// u of eight antennas past U_W, which the QRD's row norm rules out, so they
// keep within one bit less there
localparam int OFF_W = (N_ANT > 4) ? IQ_W - 1 : IQ_W;
localparam longint OFF_MAX = (64'd1 << (OFF_W - 1)) - 1;
// PEN_SHIFT range of the build, from INV_EXP of -16 (N0 = 0) to 16 and e_t
// over its 33 values, whose lowest is -2, or -3 at eight antennas
localparam int E_T_LOW = (N_ANT > 4) ? -3 : -2;
localparam int PEN_SHIFT_MIN = 20 - 16 - 2 * (E_T_LOW + 32);
localparam int PEN_SHIFT_MAX = 20 + 16 - 2 * E_T_LOW;

// A smaller build drives every field beyond its antennas, list size and
// constellations with zero, both what it takes in and what it gives out
function automatic vec_sb_t build_sb(vec_sb_t sb);
  for (int m = N_ANT; m < ANT_MAX; m++) begin
    sb.z[m]         = '0;
    sb.row_qam[m]   = QAM4;
    sb.meta.perm[m] = '0;
  end
  for (int m = 0; m < N_ANT; m++) begin
    sb.meta.perm[m] = sb.meta.perm[m] & ANT_IDX_W'((1 << perm_bits(N_ANT)) - 1);
  end
  return sb;
endfunction

function automatic list_t build_list(list_t list);
  for (int l = 0; l < LANES; l++) begin
    if (l >= LIST_LANES) list[l] = '0;
    for (int s = 0; s < LAYERS_MAX; s++) begin
      if (s >= 2 * N_ANT) list[l].hist[s] = '0;
      else list[l].hist[s] = list[l].hist[s] & PAM_IDX_W'(LEVELS_MAX - 1);
    end
  end
  return list;
endfunction

// Random stimulus
function automatic longint sign_extend(longint value, int width);
  return (value <<< (64 - width)) >>> (64 - width);
endfunction

function automatic longint pick_signed(int width);
  longint raw;
  raw = longint'({$urandom, $urandom});
  case ($urandom_range(
      0, 3
  ))
    0: return sign_extend(raw, width);
    1: return longint'($urandom_range(0, 64)) - 32;
    2: return sign_extend(raw, width) >>> $urandom_range(1, width - 4);
    default: return sign_extend(raw, width) >>> 4;
  endcase
endfunction

function automatic logic [IQ_W-1:0] pick_r();
  case ($urandom_range(
      0, 7
  ))
    0: return '0;
    1: return IQ_W'($urandom_range(1, 8));
    2: return IQ_W'(-$urandom_range(1, 8));
    3: return IQ_W'(-$urandom_range(1, 32768));
    4: return 16'h8000;
    default: return IQ_W'($urandom_range(4096, 32767));
  endcase
endfunction

function automatic logic [PED_W-1:0] pick_ped();
  case ($urandom_range(
      0, 3
  ))
    0: return PED_W'(PED_LIMIT - $urandom_range(0, 4096));
    1: return '0;
    default: return PED_W'($urandom_range(0, 200000));
  endcase
endfunction

function automatic vec_sb_t random_sb();
  vec_sb_t sb;
  for (int n = 0; n < $bits(vec_sb_t); n += 32) sb[n+:32] = $urandom;
  sb.nstreams = STREAMS_W'($urandom_range(1, N_ANT));
  sb.kmode = kmode_e'($urandom_range(0, KMODE_TOP));
  for (int m = 0; m < ANT_MAX; m++) begin
    sb.row_qam[m] = qam_e'($urandom_range(0, QAM_MAX));
    sb.z[m].re = Z_W'(pick_signed(Z_W));
    sb.z[m].im = Z_W'(pick_signed(Z_W));
  end
  sb.rmm = pick_r();
  sb.apriori = 1'b0;
  sb.pen_mant = '0;
  sb.pen_shift = PEN_SHIFT_W'($urandom_range(0, PEN_SHIFT_MAX - PEN_SHIFT_MIN) + PEN_SHIFT_MIN);
  return sb;
endfunction

// Penalty conversion of a packet with priors: nm normalized, PEN_SHIFT mostly
// where the pens neither vanish nor saturate
function automatic vec_sb_t with_priors(vec_sb_t sb);
  sb.apriori = 1'b1;
  case ($urandom_range(
      0, 7
  ))
    0: sb.pen_mant = '0;
    1: sb.pen_mant = 16'h8000;
    2: sb.pen_mant = 16'hffff;
    default: sb.pen_mant = PEN_MANT_W'($urandom_range(32768, 65535));
  endcase
  case ($urandom_range(
      0, 7
  ))
    0:
    sb.pen_shift = PEN_SHIFT_W'($urandom_range(0, PEN_SHIFT_MAX - PEN_SHIFT_MIN) + PEN_SHIFT_MIN);
    1: sb.pen_shift = PEN_SHIFT_W'((($urandom_range(0, 1) == 1) ? PEN_SHIFT_MAX : PEN_SHIFT_MIN));
    default: sb.pen_shift = PEN_SHIFT_W'($urandom_range(0, 31) - 6);
  endcase
  return sb;
endfunction

function automatic logic [LLR_W-1:0] pick_prior();
  case ($urandom_range(
      0, 7
  ))
    0: return '0;
    1: return 8'h80;
    2: return 8'h7f;
    3: return LLR_W'($urandom_range(0, 2) - 1);
    default: return LLR_W'($urandom);
  endcase
endfunction

function automatic prior_dim_t random_prior();
  prior_dim_t prior;
  for (int b = 0; b < BITS_PER_DIM_MAX; b++) prior[b] = pick_prior();
  return prior;
endfunction

// Decided levels are legal for the row each stage detected
function automatic list_t random_list(vec_sb_t sb);
  list_t list;
  for (int l = 0; l < LANES; l++) begin
    list[l].valid  = ($urandom_range(0, 7) != 0);
    list[l].ped    = pick_ped();
    list[l].u_pend = U_W'(pick_signed(U_W));
    for (int s = 0; s < LAYERS_MAX; s++) begin
      int row;
      row = int'(sb.nstreams) - (s / 2 + 1);
      if (row >= 0) list[l].hist[s] = PAM_IDX_W'($urandom_range(0, levels_of(sb.row_qam[row]) - 1));
      else list[l].hist[s] = PAM_IDX_W'($urandom_range(0, 15));
    end
  end
  return list;
endfunction

function automatic r_slice_t random_slice();
  r_slice_t slice;
  slice.rmm = pick_r();
  for (int k = 0; k < ANT_MAX - 1; k++) begin
    slice.off[k].re = IQ_W'(pick_signed(OFF_W));
    slice.off[k].im = IQ_W'(pick_signed(OFF_W));
  end
  return slice;
endfunction

function automatic list_t full_list(list_t list);
  for (int l = 0; l < LANES; l++) list[l].valid = 1'b1;
  return list;
endfunction
