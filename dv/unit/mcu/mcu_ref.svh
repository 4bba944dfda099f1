// Reference of one layer stage's expansion, written from the specification
// (Detection, and Penalties and Branch metrics of the A priori input). The
// including bench gives N_ANT.

localparam longint PED_LIMIT = (64'd1 << PED_W) - 1;

// Branch counts per rank, typed in from the specification
localparam int COUNT_K4[LANES] = '{3, 3, 2, 2, 0, 0, 0, 0};
localparam int COUNT_K8[LANES] = '{6, 6, 4, 4, 3, 3, 2, 2};
localparam int COUNT_K16_HI[LANES] = '{3, 3, 2, 2, 2, 2, 1, 1};

function automatic int levels_of(qam_e qam);
  return 2 << int'(qam);
endfunction

function automatic longint level_of(int idx, int levels);
  return longint'(2 * idx - (levels - 1));
endfunction

function automatic longint abs64(longint value);
  return (value < 0) ? -value : value;
endfunction

// True when level a goes before level b for this u and R
function automatic bit goes_first(longint u, longint r, longint a, longint b);
  bit sign_neg;
  longint dist_a;
  longint dist_b;
  sign_neg = (u < 0) != (r < 0);
  if (r == 0) begin
    // Spec rule for R = 0: the order of the top region, signed by sign(u)
    return sign_neg ? (a < b) : (a > b);
  end
  dist_a = abs64(u - r * a);
  dist_b = abs64(u - r * b);
  if (dist_a != dist_b) return dist_a < dist_b;
  if (abs64(a) != abs64(b)) return abs64(a) > abs64(b);
  return (a < 0) == sign_neg;
endfunction

// Level indices of the row in ascending distance
function automatic void sort_levels(longint u, longint r, int levels, output int order[PAM_MAX]);
  for (int n = 0; n < PAM_MAX; n++) order[n] = n;
  for (int n = 1; n < levels; n++) begin
    int pick;
    int pos;
    pick = order[n];
    pos  = n;
    while (pos > 0 && goes_first(
        u, r, level_of(pick, levels), level_of(order[pos-1], levels)
    )) begin
      order[pos] = order[pos-1];
      pos--;
    end
    order[pos] = pick;
  end
endfunction

// pen(a) = min(rnd(|a| nm, PEN_SHIFT), 2^20 - 1), a left shift for PEN_SHIFT <= 0
function automatic longint pen_of(logic [LLR_W-1:0] prior, longint mant, int shift);
  longint product;
  longint pen;
  product = abs64(longint'($signed(prior))) * mant;
  if (product == 0) return 0;
  if (shift > 0) pen = (product + (64'sd1 <<< (shift - 1))) >>> shift;
  else if (-shift >= 40) pen = PED_LIMIT;
  else pen = product <<< (-shift);
  return (pen > PED_LIMIT) ? PED_LIMIT : pen;
endfunction

// Label bit b of a level index: the Gray code on q bits, bit 0 the MSB,
// complemented in 38.211
function automatic int label_bit(int idx, int q, llr_std_e standard, int b);
  int gray;
  int value;
  gray  = idx ^ (idx >> 1);
  value = (gray >> (q - 1 - b)) & 1;
  return (standard == LLR_STD_38211) ? 1 - value : value;
endfunction

// Sum of the pens of the label bits that disagree with their priors
function automatic longint penalty_of(int idx, qam_e qam, vec_sb_t sb, prior_dim_t prior);
  int q;
  longint sum;
  if (!sb.apriori) return 0;
  q   = int'(qam) + 1;
  sum = 0;
  for (int b = 0; b < q; b++) begin
    longint a;
    int label;
    a = longint'($signed(prior[b]));
    label = label_bit(idx, q, sb.llr_std, b);
    if ((label == 1 && a > 0) || (label == 0 && a < 0)) begin
      sum += pen_of(prior[b], longint'(sb.pen_mant), int'($signed(sb.pen_shift)));
    end
  end
  return sum;
endfunction

function automatic longint ped_of(longint parent, longint u, longint r, longint level,
                                  longint penalty);
  longint e;
  longint sum;
  e   = u - r * level;
  sum = parent + ((e * e) >>> PED_SHIFT) + penalty;
  return (sum > PED_LIMIT) ? PED_LIMIT : sum;
endfunction

function automatic int count_of(kmode_e kmode, logic half, int lane);
  case (kmode)
    KMODE_4: return COUNT_K4[lane];
    KMODE_8: return COUNT_K8[lane];
    default: return half ? COUNT_K16_HI[lane] : COUNT_K8[lane];
  endcase
endfunction

// Expected outputs of one stage's expansion: branches in distance order
function automatic void model_stage(input int stage, input logic half, input vec_sb_t sb,
                                    input list_t list, input r_slice_t slice,
                                    input prior_dim_t prior, output vec_sb_t sb_out,
                                    output list_t list_out, output lane_exp_t [LANES-1:0] exp_out);
  int pair;
  bit first;
  int row;
  int levels;
  int k_value;
  longint r;
  int order[PAM_MAX];

  pair     = (stage + 1) / 2;
  first    = (stage % 2) == 1;
  sb_out   = sb;
  list_out = list;
  exp_out  = '0;

  if (pair > int'(sb.nstreams)) begin
    for (int l = 0; l < LANES; l++) begin
      list_out[l].u_pend        = '0;
      exp_out[l].cand[0].valid  = list[l].valid;
      exp_out[l].cand[0].ped    = list[l].ped;
      exp_out[l].cand[0].parent = 4'(8 * int'(half) + l);
      exp_out[l].cand[0].branch = '0;
      exp_out[l].sym[0]         = '0;
    end
    return;
  end

  row     = int'(sb.nstreams) - pair;
  levels  = levels_of(sb.row_qam[row]);
  k_value = 4 << int'(sb.kmode);
  r       = first ? longint'($signed(slice.rmm)) : longint'($signed(sb.rmm));
  if (first) sb_out.rmm = slice.rmm;

  for (int l = 0; l < LANES; l++) begin
    longint u;
    longint u_im;

    if (first) begin
      u    = longint'(sb.z[row].re);
      u_im = longint'(sb.z[row].im);
      for (int k = 1; k < pair; k++) begin
        int lk;
        longint s_i;
        longint s_q;
        longint a;
        longint b;
        lk   = levels_of(sb.row_qam[row+k]);
        s_i  = level_of(int'(list[l].hist[2*(pair-k)-2]), lk);
        s_q  = level_of(int'(list[l].hist[2*(pair-k)-1]), lk);
        a    = longint'(slice.off[k-1].re);
        b    = longint'(slice.off[k-1].im);
        u    = u - (a * s_i - b * s_q);
        u_im = u_im - (a * s_q + b * s_i);
      end
      list_out[l].u_pend = U_W'(u_im);
    end else begin
      u = longint'(list[l].u_pend);
      list_out[l].u_pend = '0;
    end

    sort_levels(u, r, levels, order);

    if (stage == 1) begin
      int rank;
      bit valid;
      rank = 8 * int'(half) + l;
      valid = (rank < k_value) && (rank < levels);
      list_out[l].valid = valid;
      list_out[l].ped = '0;
      list_out[l].hist = '0;
      exp_out[l].cand[0].valid = valid;
      if (valid) begin
        longint level;
        longint pen;
        level = level_of(order[rank], levels);
        pen = penalty_of(order[rank], sb.row_qam[row], sb, prior);
        exp_out[l].cand[0].ped = PED_W'(ped_of(0, u, r, level, pen));
        exp_out[l].cand[0].parent = 4'(rank);
        exp_out[l].sym[0] = PAM_IDX_W'(order[rank]);
      end
    end else begin
      int count;
      count = count_of(sb.kmode, half, l);
      if (count > levels) count = levels;
      for (int b = 0; b < B_MAX; b++) begin
        bit valid;
        valid = list[l].valid && (b < count);
        exp_out[l].cand[b].valid = valid;
        if (valid) begin
          longint level;
          longint pen;
          level = level_of(order[b], levels);
          pen = penalty_of(order[b], sb.row_qam[row], sb, prior);
          exp_out[l].cand[b].ped = PED_W'(ped_of(longint'(list[l].ped), u, r, level, pen));
          exp_out[l].cand[b].parent = 4'(8 * int'(half) + l);
          exp_out[l].cand[b].branch = 3'(b);
          exp_out[l].sym[b] = PAM_IDX_W'(order[b]);
        end
      end
    end
  end
endfunction
