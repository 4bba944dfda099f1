// Rotator testbench, with the real store and models of the QRD, ingest and output FIFO
module tb_rotate #(
    parameter int N_ANT = 4,
    parameter int QAM_MAX = 3,
    parameter int KMAX = 16
);
  import ank_pkg::*;

  localparam int ROT_LAT = rot_lat(N_ANT);
  localparam int CREDITS = out_fifo_depth(N_ANT);

  // Rows, antennas and meta entries that the build's words carry
  localparam int ANT_W = ant_w(N_ANT);
  localparam int PKT_MAX = 12;
  localparam int TONE_MAX = 256;
  localparam int WATCHDOG_CYCLES = 200000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Store ports
  logic claim;
  logic claim_bank;
  ctx_der_t claim_ctx;
  store_wr_t [ANT_MAX-1:0] qh_wr;
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] qh_wdata;
  store_wr_t [ANT_MAX-1:0] r_wr;
  r_slice_t [ANT_MAX-1:0] r_wdata;
  store_wr_t meta_wr;
  meta_t meta_wdata;
  logic done;
  logic done_bank;
  logic take;
  logic take_bank;
  logic release_valid;
  logic release_bank;
  store_rd_t qh_rd;
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] qh_rdata;
  meta_t meta_rdata;
  store_rd_t [ANT_MAX-1:0] r_rd;
  r_slice_t [ANT_MAX-1:0] r_rdata;
  bank_state_e [1:0] bank_state;
  ctx_der_t [1:0] bank_ctx;
  store_wr_t code_wr;
  logic [KCODE_W-1:0] code_wdata;
  logic [KSEL_W-1:0] done_cut;
  store_rd_t code_rd;
  logic [KCODE_W-1:0] code_rdata;

  // Rotator ports
  logic y_valid;
  logic y_ready;
  y_vec_t y;
  logic p_valid;
  logic p_ready;
  prior_beat_t p;
  prior_row_t [ANT_MAX-1:0] rot_rows;
  llr_vec_t rot_streams;
  logic credit_return;
  logic rot_valid;
  logic rot_half;
  vec_sb_t rot_sb;
  logic ev_zsat;
  logic drained;

  // Pilot tracking stays off here, with the table at angle 0
  pilot_entry_t [1:0] pilot_table;
  vec_ahead_t ahead;

  assign pilot_table = {2{pilot_entry_zero(N_ANT)}};

  assign r_wr    = '0;
  assign r_wdata = '0;
  assign r_rd    = '0;

  ank_rstore #(
      .N_ANT(N_ANT)
  ) u_rstore (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_claim       (claim),
      .i_claim_bank  (claim_bank),
      .i_claim_ctx   (claim_ctx),
      .i_done        (done),
      .i_done_bank   (done_bank),
      .i_take        (take),
      .i_take_bank   (take_bank),
      .i_release     (release_valid),
      .i_release_bank(release_bank),
      .i_qh_wr       (qh_wr),
      .i_qh_wdata    (qh_wdata),
      .i_r_wr        (r_wr),
      .i_r_wdata     (r_wdata),
      .i_meta_wr     (meta_wr),
      .i_meta_wdata  (meta_wdata),
      .i_qh_rd       (qh_rd),
      .o_qh_rdata    (qh_rdata),
      .o_meta_rdata  (meta_rdata),
      .i_r_rd        (r_rd),
      .o_r_rdata     (r_rdata),
      .i_code_wr     (code_wr),
      .i_code_wdata  (code_wdata),
      .i_done_cut    (done_cut),
      .i_code_rd     (code_rd),
      .o_code_rdata  (code_rdata),
      .o_bank_state  (bank_state),
      .o_bank_ctx    (bank_ctx)
  );

  ank_rotate #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_rotate (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_y_valid      (y_valid),
      .o_y_ready      (y_ready),
      .i_y            (y),
      .i_p_valid      (p_valid),
      .o_p_ready      (p_ready),
      .i_p            (p),
      .i_bank_state   (bank_state),
      .i_bank_ctx     (bank_ctx),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_qh_rd        (qh_rd),
      .i_qh_rdata     (qh_rdata),
      .i_meta_rdata   (meta_rdata),
      .o_code_rd      (code_rd),
      .i_code_rdata   (code_rdata),
      .i_credit_return(credit_return),
      .i_pilot_table  (pilot_table),
      .i_pilot_updates('0),
      .o_ahead        (ahead),
      .o_valid        (rot_valid),
      .o_half         (rot_half),
      .o_sb           (rot_sb),
      .o_prior_rows   (rot_rows),
      .o_prior_streams(rot_streams),
      .o_ev_zsat      (ev_zsat),
      .o_drained      (drained)
  );

  // Checks
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Packets of the running phase
  typedef struct {
    int       tones;
    int       symbols;
    logic     bank;
    ctx_der_t ctx;
    int       cut;
  } packet_t;

  packet_t packets[PKT_MAX];
  logic [KCODE_W-1:0] packet_code[PKT_MAX][TONE_MAX];
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] packet_qh[PKT_MAX][TONE_MAX];
  meta_t packet_meta[PKT_MAX][TONE_MAX];
  longint packet_target[PKT_MAX][TONE_MAX][ANT_MAX];

  // Vectors from the bit-true model, one tone each
  int model_count = 0;
  int model_checked = 0;
  cplx16_t [ANT_MAX-1:0][ANT_MAX-1:0] model_qh[TONE_MAX];
  cplx16_t [ANT_MAX-1:0] model_y[TONE_MAX];
  cplx_z_t [ANT_MAX-1:0] model_z[TONE_MAX];
  logic signed [EXP_W-1:0] model_e_t[TONE_MAX];
  logic model_zsat[TONE_MAX];

  // A line holds e_t, Q^H, y, z and the saturation flag of N_ANT antennas
  function automatic bit load_model(input string path);
    localparam int QH_AT = 1;
    localparam int Y_AT = QH_AT + 2 * N_ANT * N_ANT;
    localparam int Z_AT = Y_AT + 2 * N_ANT;
    localparam int SAT_AT = Z_AT + 2 * N_ANT;
    int fd;
    int words[$];
    int word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return 1'b0;
    end
    void'($fscanf(fd, "%d", model_count));
    for (int t = 0; t < model_count && t < TONE_MAX; t++) begin
      words.delete();
      for (int w = 0; w <= SAT_AT; w++) begin
        void'($fscanf(fd, "%d", word));
        words.push_back(word);
      end
      model_e_t[t] = EXP_W'(words[0]);
      model_qh[t]  = '0;
      model_y[t]   = '0;
      model_z[t]   = '0;
      for (int i = 0; i < N_ANT; i++) begin
        for (int r = 0; r < N_ANT; r++) begin
          model_qh[t][i][r].re = IQ_W'(words[QH_AT+2*N_ANT*i+2*r]);
          model_qh[t][i][r].im = IQ_W'(words[QH_AT+2*N_ANT*i+2*r+1]);
        end
        model_y[t][i].re = IQ_W'(words[Y_AT+2*i]);
        model_y[t][i].im = IQ_W'(words[Y_AT+2*i+1]);
        model_z[t][i].re = Z_W'(words[Z_AT+2*i]);
        model_z[t][i].im = Z_W'(words[Z_AT+2*i+1]);
      end
      model_zsat[t] = 1'(words[SAT_AT]);
    end
    $fclose(fd);
    return (model_count > 0) && (model_count <= TONE_MAX);
  endfunction
  int   packet_count = 0;
  logic bank_base = 1'b0;

  // Phase settings; apriori_pick of 0 or 1 sets APRIORI of the packets added,
  // and -1 draws it
  int   apriori_pick = -1;
  bit   first_prior_perr = 1'b0;
  int   prior_pct = 100;
  int   valid_pct = 100;
  int   ready_pct = 100;
  int   fifo_latency = 20;
  int   stall_until = 0;
  int   stall_end = 0;
  int   data_mode = 0;
  int   phase_number = 0;
  logic restart = 1'b0;

  // Per-tone K: the last tone of each AUTO packet added gets K=16 when set
  bit   force_last_k16 = 1'b0;

  // A cut or T4 of 0 or 64 now and then, else anything from 0 to 64
  function automatic int random_threshold();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return KSEL_MAX;
      default: return $urandom_range(KSEL_MAX);
    endcase
  endfunction

  // Codes often on the cut and T4 or next to them
  function automatic logic [KCODE_W-1:0] random_code(input int cut, input int t4);
    int code;
    case ($urandom_range(
        6
    ))
      0: code = cut - 1;
      1: code = cut;
      2: code = cut + 1;
      3: code = t4 - 1;
      4: code = t4;
      5: code = t4 + 1;
      default: code = $urandom_range(63);
    endcase
    if (code < 0) code = 0;
    if (code > 63) code = 63;
    return KCODE_W'(code);
  endfunction

  function automatic logic signed [IQ_W-1:0] random_value(input int mode);
    int bits;
    int value;
    if (mode == 1) begin
      case ($urandom_range(
          3
      ))
        0: return 16'sh7FFF;
        1: return -16'sh8000;
        2: return -16'sh7FFF;
        default: return IQ_W'($urandom);
      endcase
    end
    bits  = $urandom_range(16, 1);
    value = int'($urandom) >>> (32 - bits);
    return IQ_W'(value);
  endfunction

  // Rows 0 and 1 of Q^H take 2^14 times antenna 2i plus antenna 2i + 1, so each
  // component of z[0] and z[1] hits a chosen value next to a saturation bound
  task automatic make_boundary(input int n, input int t);
    int shift;
    bit unsaturated_only;
    longint bound[4];
    shift = QONE_LOG2 - int'(packet_meta[n][t].e_t);
    if (shift <= 0) begin
      bound[0] = (longint'(1) <<< (Z_W - 1 + shift)) - 1;
      bound[2] = -(longint'(1) <<< (Z_W - 1 + shift));
    end else begin
      bound[0] = (longint'(1) <<< (Z_W - 1 + shift)) - (longint'(1) <<< (shift - 1)) - 1;
      bound[2] = -(longint'(1) <<< (Z_W - 1 + shift)) - (longint'(1) <<< (shift - 1));
    end
    bound[1] = bound[0] + 1;
    bound[3] = bound[2] - 1;
    unsaturated_only = 1'($urandom);
    packet_qh[n][t] = '0;
    for (int i = 0; i < ANT_W; i++) begin
      packet_target[n][t][i] = unsaturated_only ? bound[2*$urandom_range(1)] :
          bound[$urandom_range(3)];
    end
    packet_qh[n][t][0][0].re = IQ_W'(1 << QONE_LOG2);
    packet_qh[n][t][0][1].re = IQ_W'(1);
    packet_qh[n][t][1][2].re = IQ_W'(1 << QONE_LOG2);
    packet_qh[n][t][1][3].re = IQ_W'(1);
  endtask

  // N0 at zero, at the ends of its range and in between, and the noise terms
  // that ingest derives from it (specification, Packet settings)
  function automatic logic [N0_W-1:0] random_n0();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return N0_W'($urandom_range(64, 1));
      2: return N0_W'(1) << $urandom_range(31);
      3: return '1;
      default: return N0_W'($urandom);
    endcase
  endfunction

  function automatic void set_noise(inout ctx_der_t ctx, input logic [N0_W-1:0] n0);
    int lz;
    ctx.cfg.n0 = n0;
    if (n0 == 0) begin
      ctx.inv_exp = EXP_W'(-16);
      ctx.n0_zero = 1'b1;
    end else begin
      lz = 0;
      while ((64'd1 << (lz + 1)) <= 64'(n0)) lz++;
      ctx.inv_exp = EXP_W'(lz - 15);
      ctx.n0_zero = 1'b0;
    end
  endfunction

  // nm of a packet: 2^15 <= nm < 2^16 unless N0 is zero
  function automatic longint noise_mant(input ctx_der_t ctx);
    int e;
    e = int'(ctx.inv_exp);
    if (ctx.n0_zero) return 0;
    return (e >= 0) ? (longint'(ctx.cfg.n0) >> e) : (longint'(ctx.cfg.n0) << -e);
  endfunction

  // Fill packet n with random settings and store contents
  task automatic make_packet(input int n, input int tones, input int symbols, input int kcode);
    int perm[];
    perm = new[ANT_W];
    packets[n].tones = tones;
    packets[n].symbols = symbols;
    packets[n].bank = bank_base ^ 1'(n);
    packets[n].ctx = ctx_der_t'({$urandom, $urandom, $urandom, $urandom});
    packets[n].ctx.cfg.nstreams = STREAMS_W'($urandom_range(N_ANT, 1));
    packets[n].ctx.cfg.kmode = kmode_e'(kcode);
    packets[n].ctx.cfg.apriori = (apriori_pick < 0) ? ($urandom_range(3) != 0) : 1'(apriori_pick);
    packets[n].ctx.cfg.pilot = 1'b0;
    packets[n].ctx.cfg.tones_m1 = TONE_W'(tones - 1);
    packets[n].ctx.cfg.symbols_m1 = SYMBOL_W'(symbols - 1);
    packets[n].ctx.cfg.t4 = KSEL_W'(random_threshold());
    packets[n].cut = random_threshold();
    set_noise(packets[n].ctx, random_n0());

    // Every packet gets codes and a cut, which only an AUTO packet reads. The
    // context's cut from the queue is replaced at done.
    for (int t = 0; t < tones; t++) begin
      packet_code[n][t] = random_code(packets[n].cut, int'(packets[n].ctx.cfg.t4));
    end
    if (force_last_k16 && (kcode == int'(KMODE_AUTO))) begin
      if (packets[n].cut == 0) packets[n].cut = 1;
      packet_code[n][tones-1] = KCODE_W'($urandom_range(packets[n].cut - 1));
    end

    // The four words above leave the constellations of streams 5 to 7 at zero
    if (N_ANT > 4) begin
      for (int j = 0; j < ANT_MAX; j++) begin
        packets[n].ctx.cfg.qam[j] = qam_e'($urandom_range(3));
      end
    end
    for (int t = 0; t < tones; t++) begin
      packet_meta[n][t] = '0;
      packet_qh[n][t]   = '0;
      for (int i = 0; i < ANT_W; i++) begin
        perm[i] = i;
      end
      perm.shuffle();
      for (int i = 0; i < ANT_W; i++) begin
        packet_meta[n][t].perm[i] = ANT_IDX_W'(perm[i]);
        for (int r = 0; r < ANT_W; r++) begin
          packet_qh[n][t][i][r].re = random_value(data_mode);
          packet_qh[n][t][i][r].im = random_value(data_mode);
        end
      end
      if (data_mode == 3) begin
        packet_qh[n][t] = model_qh[t];
        packet_meta[n][t].e_t = model_e_t[t];
      end else if (data_mode == 1) begin
        packet_meta[n][t].e_t = ($urandom_range(1)) ? EXP_W'(E_T_MAX) : EXP_W'(E_T_MIN);
      end else if (data_mode == 2) begin
        packet_meta[n][t].e_t = EXP_W'($urandom_range(E_T_MAX, QONE_LOG2 - 2));
        make_boundary(n, t);
      end else begin
        packet_meta[n][t].e_t = EXP_W'($urandom_range(E_T_MAX - E_T_MIN) + E_T_MIN);
      end
      packet_meta[n][t].rank_def = 1'($urandom);
    end
  endtask

  // QRD model: claims the packet's bank once it is FREE, writes every tone, then done
  typedef enum int {
    QRD_IDLE,
    QRD_WRITE,
    QRD_DONE
  } qrd_state_e;

  qrd_state_e qrd_state;
  int qrd_packet;
  int qrd_tone;
  int bank_packet[2];

  always @(posedge clk) begin
    claim   <= 1'b0;
    done    <= 1'b0;
    qh_wr   <= '0;
    meta_wr <= '0;
    code_wr <= '0;
    if (!rst_n || restart) begin
      qrd_state  <= QRD_IDLE;
      qrd_packet <= 0;
    end else begin
      case (qrd_state)
        QRD_IDLE: begin
          if ((qrd_packet < packet_count) &&
              (bank_state[packets[qrd_packet].bank] == BANK_FREE)) begin
            claim                                 <= 1'b1;
            claim_bank                            <= packets[qrd_packet].bank;
            claim_ctx                             <= packets[qrd_packet].ctx;
            bank_packet[packets[qrd_packet].bank] <= qrd_packet;
            qrd_tone                              <= 0;
            qrd_state                             <= QRD_WRITE;
          end
        end
        QRD_WRITE: begin
          for (int i = 0; i < ANT_MAX; i++) begin
            qh_wr[i].we   <= 1'b1;
            qh_wr[i].bank <= packets[qrd_packet].bank;
            qh_wr[i].tone <= TONE_W'(qrd_tone);
          end
          qh_wdata     <= packet_qh[qrd_packet][qrd_tone];
          meta_wr.we   <= 1'b1;
          meta_wr.bank <= packets[qrd_packet].bank;
          meta_wr.tone <= TONE_W'(qrd_tone);
          meta_wdata   <= packet_meta[qrd_packet][qrd_tone];
          code_wr.we   <= 1'b1;
          code_wr.bank <= packets[qrd_packet].bank;
          code_wr.tone <= TONE_W'(qrd_tone);
          code_wdata   <= packet_code[qrd_packet][qrd_tone];
          qrd_tone     <= qrd_tone + 1;
          if (qrd_tone == packets[qrd_packet].tones - 1) begin
            qrd_state <= QRD_DONE;
          end
        end
        default: begin
          done       <= 1'b1;
          done_bank  <= packets[qrd_packet].bank;
          done_cut   <= KSEL_W'(packets[qrd_packet].cut);
          qrd_packet <= qrd_packet + 1;
          qrd_state  <= QRD_IDLE;
        end
      endcase
    end
  end

  // Reference rotation on 64-bit integers
  typedef struct {
    int                       cycle;
    int                       packet;
    vec_sb_t                  sb;
    prior_row_t [ANT_MAX-1:0] rows;
    llr_vec_t                 streams;
  } expect_t;

  // Priors of a vector from the specification's rules. Stream j's byte 8j + n
  // holds I bit n for n < q and Q bit n - q after (802.11), or I bit n at
  // 8j + 2n and Q bit n at 8j + 2n + 1 (38.211). Pair p works on row N - p,
  // which holds stream perm[N - p]. Ignored bytes and absent rows are zero.
  function automatic void reference_priors(input int n, input meta_t meta, input prior_beat_t beat,
                                           output prior_row_t [ANT_MAX-1:0] rows,
                                           output llr_vec_t streams);
    int nstreams;
    int q;
    int j;
    rows     = '0;
    streams  = '0;
    nstreams = int'(packets[n].ctx.cfg.nstreams);
    if (!packets[n].ctx.cfg.apriori) return;
    for (int s = 0; s < nstreams; s++) begin
      q = int'(build_qam(packets[n].ctx.cfg.qam[s])) + 1;
      for (int b = 0; b < q; b++) begin
        if (packets[n].ctx.cfg.llr_std == LLR_STD_80211) begin
          streams.llr_i[s][b] = beat.bytes[s][b];
          streams.llr_q[s][b] = beat.bytes[s][q+b];
        end else begin
          streams.llr_i[s][b] = beat.bytes[s][2*b];
          streams.llr_q[s][b] = beat.bytes[s][2*b+1];
        end
      end
    end
    for (int pair = 1; pair <= nstreams; pair++) begin
      j = int'(meta.perm[nstreams-pair]);
      rows[pair-1].i = streams.llr_i[j];
      rows[pair-1].q = streams.llr_q[j];
    end
  endfunction

  // K of a vector by the specification's selection: K=16 below the cut, else
  // K=4 from T4 up, else K=8, then the build's largest K
  function automatic kmode_e auto_k(input int n, input int tone);
    int code;
    kmode_e k;
    code = int'(packet_code[n][tone]);
    if (code < packets[n].cut) begin
      k = KMODE_16;
    end else if (code >= int'(packets[n].ctx.cfg.t4)) begin
      k = KMODE_4;
    end else begin
      k = KMODE_8;
    end
    if (KMAX <= 4) begin
      k = KMODE_4;
    end
    return k;
  endfunction

  function automatic bit is_auto(input int n);
    return packets[n].ctx.cfg.kmode == KMODE_AUTO;
  endfunction

  function automatic kmode_e vector_k(input int n, input int tone);
    return is_auto(n) ? auto_k(n, tone) : packets[n].ctx.cfg.kmode;
  endfunction

  function automatic qam_e build_qam(input qam_e qam);
    return (int'(qam) > QAM_MAX) ? qam_e'(QAM_MAX) : qam;
  endfunction

  expect_t expected[$];
  int bound_unsaturated_seen = 0;
  int e_t_seen[E_T_MAX-E_T_MIN+1];
  int sat_high_seen = 0;
  int sat_low_seen = 0;
  int unsaturated_seen = 0;

  function automatic vec_sb_t reference(input int n, input int tone, input int symbol,
                                        input logic first, input logic last, input logic perr,
                                        input cplx16_t [ANT_MAX-1:0] yv);
    vec_sb_t sb;
    meta_t meta;
    longint acc[2];
    longint v;
    int shift;
    bit at_bound;
    at_bound     = 1'b0;
    meta         = packet_meta[n][tone];
    sb           = '0;
    sb.bank      = packets[n].bank;
    sb.tone      = TONE_W'(tone);
    sb.symbol    = SYMBOL_W'(symbol);
    sb.first     = first;
    sb.last      = last;
    sb.perr      = perr;
    sb.nstreams  = packets[n].ctx.cfg.nstreams;
    sb.kmode     = vector_k(n, tone);
    sb.kauto     = is_auto(n);
    sb.meta      = meta;
    sb.apriori   = packets[n].ctx.cfg.apriori;
    sb.llr_std   = packets[n].ctx.cfg.llr_std;
    sb.pen_mant  = sb.apriori ? PEN_MANT_W'(noise_mant(packets[n].ctx)) : '0;
    sb.pen_shift = PEN_SHIFT_W'(PEN_BASE - int'(packets[n].ctx.inv_exp) - 2 * int'(meta.e_t));
    for (int m = 0; m < N_ANT; m++) begin
      sb.row_qam[m] = build_qam(packets[n].ctx.cfg.qam[meta.perm[m]]);
    end
    shift = QONE_LOG2 - int'(meta.e_t);
    for (int i = 0; i < N_ANT; i++) begin
      acc[0] = 0;
      acc[1] = 0;
      for (int r = 0; r < N_ANT; r++) begin
        acc[0] += longint'(packet_qh[n][tone][i][r].re) * longint'(yv[r].re) -
                  longint'(packet_qh[n][tone][i][r].im) * longint'(yv[r].im);
        acc[1] += longint'(packet_qh[n][tone][i][r].re) * longint'(yv[r].im) +
                  longint'(packet_qh[n][tone][i][r].im) * longint'(yv[r].re);
      end
      for (int c = 0; c < 2; c++) begin
        if (shift > 0) begin
          v = (acc[c] + (longint'(1) <<< (shift - 1))) >>> shift;
        end else begin
          v = acc[c] <<< (-shift);
        end
        if ((v == (longint'(1) <<< (Z_W - 1)) - 1) || (v == -(longint'(1) <<< (Z_W - 1)))) begin
          at_bound = 1'b1;
        end
        if (v > (longint'(1) <<< (Z_W - 1)) - 1) begin
          v = (longint'(1) <<< (Z_W - 1)) - 1;
          sb.zsat = 1'b1;
        end else if (v < -(longint'(1) <<< (Z_W - 1))) begin
          v = -(longint'(1) <<< (Z_W - 1));
          sb.zsat = 1'b1;
        end
        if (c == 0) begin
          sb.z[i].re = Z_W'(v);
        end else begin
          sb.z[i].im = Z_W'(v);
        end
      end
    end
    if (at_bound && !sb.zsat) begin
      bound_unsaturated_seen++;
    end
    return sb;
  endfunction

  // Ingest model and the expected admission
  int   ingest_packet;
  int   ingest_index;
  logic model_hold;
  logic model_bank;
  logic model_pace;
  int   outstanding;
  int   outstanding_peak;
  int   first_waits_on_active;
  int   admitted_k8_run;
  int   admitted_k8_run_peak;

  // Code look-ahead by the specification: codes are read in vector order, one
  // a clock, with at most CODES_AHEAD read and not yet used. A packet's first
  // code is read in a clock in which its bank is READY, a fixed-K packet is
  // passed over in such a clock, and a code is usable two clocks after its read.
  localparam int CODES_AHEAD = 3;
  localparam int CODE_READ_LAT = 2;
  int look_packet;
  int look_index;
  int code_usable[$];
  int code_read_packet;
  int code_read_tone;
  logic code_read_check;
  int ready_since[2];
  int auto_k_seen[3];
  int auto_vectors;
  int code_at_cut;
  int code_at_t4;
  int auto_first_earliest;
  int k16_last_then_first;
  int auto_after_fixed;
  int fixed_after_auto;
  int codes_checked;
  int last_admit_cycle;
  int last_admit_packet;
  bit last_admit_k16_last;

  // Prior source: one beat per vector of the APRIORI packets, in order, with
  // random bytes everywhere, ignored ones included
  int prior_packet;
  int prior_index;
  int prior_tag_packet;
  int prior_tag_index;
  int priors_taken;
  int apriori_admitted;
  int prior_waits;
  int perr_from_prior;
  int perr_ignored;

  // A packet's first prior often waits while ordinary vectors pass, so it
  // carries perr more often, which those vectors must ignore
  function automatic prior_beat_t make_prior(input int index);
    prior_beat_t beat;
    for (int j = 0; j < ANT_MAX; j++) begin
      for (int b = 0; b < PRIOR_BYTES; b++) begin
        beat.bytes[j][b] = LLR_W'($urandom);
      end
    end
    beat.perr = (index == 0) ?
        (first_prior_perr || ($urandom_range(1) == 0)) : ($urandom_range(7) == 0);
    return beat;
  endfunction

  function automatic y_vec_t make_beat(input int n, input int index);
    y_vec_t beat;
    longint target_re;
    longint target_im;
    beat         = '0;
    beat.tone    = TONE_W'(index % packets[n].tones);
    beat.symbol  = SYMBOL_W'(index / packets[n].tones);
    beat.first   = (index == 0);
    beat.last    = (index == packets[n].tones * packets[n].symbols - 1);
    beat.perr    = ($urandom_range(15) == 0);
    beat.apriori = packets[n].ctx.cfg.apriori;
    for (int r = 0; r < ANT_W; r++) begin
      if (data_mode == 3) begin
        beat.y[r] = model_y[int'(beat.tone)][r];
      end else if (data_mode == 2) begin
        target_re = packet_target[n][int'(beat.tone)][2*(r/2)];
        target_im = packet_target[n][int'(beat.tone)][2*(r/2)+1];
        if (r % 2 == 0) begin
          beat.y[r].re = IQ_W'(target_re >>> QONE_LOG2);
          beat.y[r].im = IQ_W'(target_im >>> QONE_LOG2);
        end else begin
          beat.y[r].re = IQ_W'(target_re & ((1 << QONE_LOG2) - 1));
          beat.y[r].im = IQ_W'(target_im & ((1 << QONE_LOG2) - 1));
        end
      end else begin
        beat.y[r].re = random_value(data_mode);
        beat.y[r].im = random_value(data_mode);
      end
    end
    return beat;
  endfunction

  always @(posedge clk) begin
    logic admit;
    logic ready_expected;
    int   n;
    int   index;
    if (!rst_n) begin
      check(!y_ready, "ready to ingest while in reset");
      check(!p_ready, "prior taken while in reset");
      y_valid         <= 1'b0;
      p_valid         <= 1'b0;
      prior_packet    <= 0;
      prior_index     <= 0;
      ingest_packet   <= 0;
      ingest_index    <= 0;
      model_hold      <= 1'b0;
      model_bank      <= 1'b0;
      model_pace      <= 1'b0;
      outstanding     <= 0;
      admitted_k8_run <= 0;
      look_packet     <= 0;
      look_index      <= 0;
      code_usable.delete();
      expected.delete();
    end else if (restart) begin
      restart       <= 1'b0;
      ingest_packet <= 0;
      ingest_index  <= 0;
      look_packet   <= 0;
      look_index    <= 0;
      check(code_usable.size() == 0, "codes left over at the end of a phase");
      code_usable.delete();
      prior_packet <= 0;
      prior_index  <= 0;
    end else begin
      // Expected code read
      begin
        int ln;
        bit read_expected;
        read_expected = 1'b0;
        ln = look_packet;
        if ((ln < packet_count) &&
            ((look_index != 0) || (bank_state[packets[ln].bank] == BANK_READY))) begin
          if (!is_auto(ln)) begin
            look_packet <= ln + 1;
          end else if (code_usable.size() < CODES_AHEAD) begin
            read_expected = 1'b1;
            check(
                code_rd.re && (code_rd.bank == packets[ln].bank) &&
                  (int'(code_rd.tone) == look_index % packets[ln].tones),
                $sformatf(
                "code read of bank %0d tone %0d, expected %0b of bank %0d tone %0d",
                code_rd.bank,
                code_rd.tone,
                code_rd.re,
                packets[ln].bank,
                look_index % packets[ln].tones
                ));
            code_usable.push_back(cycle + CODE_READ_LAT);
            if (look_index + 1 == packets[ln].tones * packets[ln].symbols) begin
              look_packet <= ln + 1;
              look_index  <= 0;
            end else begin
              look_index <= look_index + 1;
            end
          end
        end
        if (!read_expected) begin
          check(!code_rd.re, $sformatf(
                "code read of bank %0d tone %0d out of turn", code_rd.bank, code_rd.tone));
        end
      end

      // Expected admission
      ready_expected = (outstanding < CREDITS) && !model_pace &&
                       (model_hold || (bank_state[model_bank] == BANK_READY)) &&
                       (!y.apriori || p_valid) &&
                       ((bank_ctx[model_bank].cfg.kmode != KMODE_AUTO) ||
                        ((code_usable.size() > 0) && (code_usable[0] <= cycle)));
      check(y_ready == ready_expected, $sformatf(
            "ready %0b, expected %0b (outstanding %0d, hold %0b, bank %0d state %0d)",
            y_ready,
            ready_expected,
            outstanding,
            model_hold,
            model_bank,
            bank_state[model_bank]
            ));
      if (y_valid && y.first && !model_hold && (bank_state[model_bank] == BANK_ACTIVE)) begin
        first_waits_on_active <= first_waits_on_active + 1;
      end

      admit = y_valid && y_ready;
      index = ingest_index;
      n     = ingest_packet;
      check(p_ready == (admit && y.apriori), $sformatf(
            "prior ready %0b with admission %0b of an APRIORI %0b vector", p_ready, admit, y.apriori
            ));
      if (y_valid && y.apriori && !p_valid && ready_expected == 1'b0) begin
        prior_waits <= prior_waits + 1;
      end
      if (admit && !y.apriori && p_valid && p.perr) perr_ignored <= perr_ignored + 1;
      if (admit) begin
        check(packets[n].bank == model_bank, "packet bank against the alternation");
        check(qh_rd.re && (qh_rd.bank == model_bank) && (qh_rd.tone == y.tone),
              "Q^H read request in the admission clock");
        check(take == !model_hold, "take pulse on the packet's first vector only");
        if (!model_hold) begin
          check(bank_state[model_bank] == BANK_READY, "first vector takes a READY bank");
          if (is_auto(n)) begin
            check(cycle >= ready_since[model_bank] + CODE_READ_LAT, $sformatf(
                  "AUTO packet's first vector %0d clocks after its bank turned READY",
                  cycle - ready_since[model_bank]
                  ));
            if (cycle == ready_since[model_bank] + CODE_READ_LAT) begin
              auto_first_earliest <= auto_first_earliest + 1;
            end
          end
          if ((n > 0) && (is_auto(n) != is_auto(n - 1))) begin
            if (is_auto(n)) auto_after_fixed <= auto_after_fixed + 1;
            else fixed_after_auto <= fixed_after_auto + 1;
          end
          if (last_admit_k16_last && (last_admit_packet == n - 1) &&
              (cycle == last_admit_cycle + 2)) begin
            k16_last_then_first <= k16_last_then_first + 1;
          end
        end
        if (is_auto(n)) begin
          kmode_e k;
          k = auto_k(n, int'(y.tone));
          check(code_usable.size() > 0, "AUTO vector admitted without a code read");
          void'(code_usable.pop_front());
          auto_vectors <= auto_vectors + 1;
          auto_k_seen[int'(k)] <= auto_k_seen[int'(k)] + 1;
          if (int'(packet_code[n][int'(y.tone)]) == packets[n].cut) code_at_cut <= code_at_cut + 1;
          if (int'(packet_code[n][int'(y.tone)]) == int'(packets[n].ctx.cfg.t4)) begin
            code_at_t4 <= code_at_t4 + 1;
          end
        end
        last_admit_cycle    <= cycle;
        last_admit_packet   <= n;
        last_admit_k16_last <= y.last && (vector_k(n, int'(y.tone)) == KMODE_16);
        begin
          expect_t e;
          e.cycle  = cycle;
          e.packet = n;
          e.sb     = reference(n, int'(y.tone), int'(y.symbol), y.first, y.last, y.perr, y.y);
          reference_priors(n, packet_meta[n][int'(y.tone)], p, e.rows, e.streams);
          if (y.apriori) begin
            apriori_admitted <= apriori_admitted + 1;
            check((prior_tag_packet == n) && (prior_tag_index == index), $sformatf(
                  "prior of packet %0d vector %0d taken with vector %0d of packet %0d",
                  prior_tag_packet,
                  prior_tag_index,
                  index,
                  n
                  ));
            if (p.perr && !y.perr) perr_from_prior <= perr_from_prior + 1;
            e.sb.perr = y.perr || p.perr;
          end
          expected.push_back(e);
        end
        model_hold <= !y.last;
        if (y.last) begin
          model_bank <= !model_bank;
        end
        model_pace <= (vector_k(n, int'(y.tone)) == KMODE_16);
        if (vector_k(n, int'(y.tone)) != KMODE_16) begin
          admitted_k8_run <= admitted_k8_run + 1;
          if (admitted_k8_run + 1 > admitted_k8_run_peak) begin
            admitted_k8_run_peak <= admitted_k8_run + 1;
          end
        end else begin
          admitted_k8_run <= 0;
        end
        index++;
        if (index == packets[n].tones * packets[n].symbols) begin
          index = 0;
          n++;
        end
      end else begin
        model_pace <= 1'b0;
        admitted_k8_run <= 0;
        check(!take && !qh_rd.re, "take or read without an admission");
      end
      outstanding <= outstanding + int'(admit) - int'(credit_return);
      if (outstanding + int'(admit) - int'(credit_return) > outstanding_peak) begin
        outstanding_peak <= outstanding + int'(admit) - int'(credit_return);
      end
      check(drained == (outstanding == 0), $sformatf(
            "drained %0b with %0d outstanding", drained, outstanding));

      ingest_packet <= n;
      ingest_index  <= index;
      if (!y_valid || admit) begin
        if ((n < packet_count) && ($urandom_range(99) < valid_pct)) begin
          y_valid <= 1'b1;
          y       <= make_beat(n, index);
        end else begin
          y_valid <= 1'b0;
        end
      end

      // Next prior beat, skipping the packets without APRIORI
      begin
        int pn;
        int pi;
        pn = prior_packet;
        pi = prior_index;
        if (p_valid && p_ready) begin
          priors_taken <= priors_taken + 1;
          pi++;
          if (pi == packets[pn].tones * packets[pn].symbols) begin
            pi = 0;
            pn++;
          end
        end
        while ((pn < packet_count) && !packets[pn].ctx.cfg.apriori) pn++;
        prior_packet <= pn;
        prior_index  <= pi;
        if (!p_valid || p_ready) begin
          if ((pn < packet_count) && ($urandom_range(99) < prior_pct)) begin
            p_valid          <= 1'b1;
            p                <= make_prior(pi);
            prior_tag_packet <= pn;
            prior_tag_index  <= pi;
          end else begin
            p_valid <= 1'b0;
          end
        end
      end
    end
  end

  // Code reads return the code that the QRD model wrote for the bank's packet,
  // and a bank's first READY clock is kept for the AUTO admission timing
  logic [KCODE_W-1:0] code_expected;
  bank_state_e [1:0] bank_state_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_read_check <= 1'b0;
      bank_state_prev <= {2{BANK_FREE}};
    end else begin
      if (code_read_check) begin
        check(code_rdata == code_expected, $sformatf(
              "code of packet %0d tone %0d read as %0d, written as %0d",
              code_read_packet,
              code_read_tone,
              code_rdata,
              code_expected
              ));
        codes_checked <= codes_checked + 1;
      end
      code_read_check <= code_rd.re;
      if (code_rd.re) begin
        check((bank_state[code_rd.bank] == BANK_READY) || (bank_state[code_rd.bank] == BANK_ACTIVE),
              $sformatf("code read of bank %0d in state %0d", code_rd.bank, bank_state[code_rd.bank]
              ));
        code_read_packet <= bank_packet[code_rd.bank];
        code_read_tone   <= int'(code_rd.tone);
        code_expected    <= packet_code[bank_packet[code_rd.bank]][int'(code_rd.tone)];
      end
      for (int b = 0; b < 2; b++) begin
        if ((bank_state[b] == BANK_READY) && (bank_state_prev[b] != BANK_READY)) begin
          ready_since[b] <= cycle;
        end
      end
      bank_state_prev <= bank_state;
    end
  end

  // Output monitor and the output FIFO model
  typedef struct {
    int   cycle;
    logic last;
    logic bank;
  } fifo_entry_t;

  fifo_entry_t entering[$];
  int fifo_count;
  logic second_expected;
  vec_sb_t second_sb;
  prior_row_t [ANT_MAX-1:0] second_rows;
  llr_vec_t second_streams;
  int apriori_checked;
  int vectors_checked;
  int k16_checked;

  always @(posedge clk) begin
    expect_t e;
    int count;
    credit_return <= 1'b0;
    release_valid <= 1'b0;
    if (!rst_n) begin
      entering.delete();
      fifo_count      <= 0;
      second_expected <= 1'b0;
    end else begin
      // Output vectors
      if (rot_valid && !rot_half) begin
        check(!second_expected, "second half of a K=16 vector missing");
        if (expected.size() == 0) begin
          check(1'b0, "vector out with none admitted");
        end else begin
          e = expected.pop_front();
          check(cycle == e.cycle + ROT_LAT, $sformatf(
                "latency %0d, expected %0d", cycle - e.cycle, ROT_LAT));
          check(rot_sb.z == e.sb.z, $sformatf(
                "z of packet %0d tone %0d symbol %0d: %p, expected %p",
                e.packet,
                e.sb.tone,
                e.sb.symbol,
                rot_sb.z,
                e.sb.z
                ));
          check(
              rot_sb == e.sb, $sformatf(
              "sideband of packet %0d tone %0d: %p, expected %p", e.packet, e.sb.tone, rot_sb, e.sb
              ));
          check(ev_zsat == e.sb.zsat, "z saturation event");
          check((rot_rows == e.rows) && (rot_streams == e.streams), $sformatf(
                "priors of packet %0d tone %0d symbol %0d: rows %p streams %p, expected %p %p",
                e.packet,
                e.sb.tone,
                e.sb.symbol,
                rot_rows,
                rot_streams,
                e.rows,
                e.streams
                ));
          if (e.sb.apriori) apriori_checked++;
          // The model's arrays are read at the expected tone, which lies
          // inside them, never at a tone that the rotator drives
          if (data_mode == 3) begin
            check(
                (rot_sb.z == model_z[int'(e.sb.tone)]) &&
                      (rot_sb.zsat == model_zsat[int'(e.sb.tone)]),
                $sformatf(
                "z of model vector %0d: %p, model %p", e.sb.tone, rot_sb.z, model_z[int'(e.sb.tone)]
                ));
            model_checked++;
          end
          e_t_seen[int'(e.sb.meta.e_t)-E_T_MIN]++;
          for (int i = 0; i < N_ANT; i++) begin
            if (e.sb.z[i].re == {1'b0, {(Z_W - 1) {1'b1}}} ||
                e.sb.z[i].im == {1'b0, {(Z_W - 1) {1'b1}}}) begin
              sat_high_seen++;
            end
            if (e.sb.z[i].re == {1'b1, {(Z_W - 1) {1'b0}}} ||
                e.sb.z[i].im == {1'b1, {(Z_W - 1) {1'b0}}}) begin
              sat_low_seen++;
            end
          end
          if (!e.sb.zsat) begin
            unsaturated_seen++;
          end
          vectors_checked++;
          second_expected <= (e.sb.kmode == KMODE_16);
          second_sb       <= e.sb;
          second_rows     <= e.rows;
          second_streams  <= e.streams;
          entering.push_back('{cycle: cycle + fifo_latency, last: e.sb.last, bank: e.sb.bank});
        end
      end else if (rot_valid && rot_half) begin
        check(second_expected && (rot_sb == second_sb), "second half of a K=16 vector");
        check((rot_rows == second_rows) && (rot_streams == second_streams),
              "priors held on the second half of a K=16 vector");
        check(!ev_zsat, "z saturation event on a second half");
        second_expected <= 1'b0;
        k16_checked++;
      end else begin
        check(!second_expected, "K=16 halves on consecutive clocks");
        check(!ev_zsat, "z saturation event without a vector");
        second_expected <= 1'b0;
      end

      // FIFO entry, with the bank released by its packet's last vector
      count = fifo_count;
      if ((entering.size() > 0) && (entering[0].cycle <= cycle)) begin
        if (entering[0].last) begin
          release_valid <= 1'b1;
          release_bank  <= entering[0].bank;
        end
        void'(entering.pop_front());
        count++;
      end

      // FIFO exit returns a credit
      if ((count > 0) && (cycle >= stall_end) && ($urandom_range(99) < ready_pct)) begin
        count--;
        credit_return <= 1'b1;
      end
      fifo_count <= count;
    end
  end

  // Phases
  function automatic bit phase_over();
    return (ingest_packet == packet_count) && (expected.size() == 0) && (entering.size() == 0) &&
        (fifo_count == 0) && (outstanding == 0) && (bank_state[0] == BANK_FREE) &&
        (bank_state[1] == BANK_FREE) && !credit_return;
  endfunction

  task automatic run_phase(input string name, input int reset_after);
    int start;
    phase_number++;
    $display("phase %0d: %s, %0d packets, cycle %0d", phase_number, name, packet_count, cycle);
    restart = 1'b1;
    @(posedge clk);
    start = cycle;
    // The output stalls for stall_until clocks from the phase's start
    stall_end = stall_until + cycle;
    while (!phase_over()) begin
      @(posedge clk);
      if ((reset_after > 0) && (cycle - start == reset_after)) begin
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        bank_base = 1'b0;
        return;
      end
    end
    @(posedge clk);
    bank_base = bank_base ^ 1'(packet_count);
    packet_count = 0;
  endtask

  // A fixed K above the build's largest is refused at commit, so the small
  // build runs those packets at K=4
  task automatic add_packet(input int tones, input int symbols, input int kcode);
    if ((kcode != int'(KMODE_AUTO)) && (KMAX <= 4)) begin
      kcode = int'(KMODE_4);
    end
    make_packet(packet_count, tones, symbols, kcode);
    packet_count++;
  endtask

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display(
        "ingest %0d/%0d index %0d, qrd %0d state %0d, banks %0d %0d, outstanding %0d, fifo %0d, entering %0d, expected %0d",
        ingest_packet, packet_count, ingest_index, qrd_packet, qrd_state, bank_state[0],
        bank_state[1], outstanding, fifo_count, entering.size(), expected.size());
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    string vecdir;
    void'($urandom(1));
    first_waits_on_active = 0;
    outstanding_peak = 0;
    admitted_k8_run_peak = 0;
    vectors_checked = 0;
    k16_checked = 0;
    apriori_checked = 0;
    priors_taken = 0;
    apriori_admitted = 0;
    prior_waits = 0;
    perr_from_prior = 0;
    perr_ignored = 0;
    auto_k_seen = '{0, 0, 0};
    auto_vectors = 0;
    code_at_cut = 0;
    code_at_t4 = 0;
    auto_first_earliest = 0;
    k16_last_then_first = 0;
    auto_after_fixed = 0;
    fixed_after_auto = 0;
    codes_checked = 0;
    last_admit_k16_last = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Mixed settings with gaps on both sides, priors with gaps of their own
    valid_pct = 70;
    prior_pct = 70;
    ready_pct = 80;
    fifo_latency = 20;
    stall_until = 0;
    for (int p = 0; p < 8; p++) begin
      add_packet($urandom_range(24, 1), $urandom_range(4, 1), $urandom_range(1));
    end
    run_phase("mixed K=4 and K=8 with valid and ready gaps", 0);

    // Priors far behind y, so vectors of APRIORI packets wait at the join
    valid_pct = 100;
    prior_pct = 15;
    for (int p = 0; p < 4; p++) begin
      add_packet($urandom_range(12, 1), $urandom_range(3, 1), $urandom_range(2));
    end
    run_phase("priors behind y", 0);
    check(prior_waits > 0, "no vector waited for its prior");

    // Ordinary packets between APRIORI ones: each passes the next packet's
    // first prior, which waits with perr set
    prior_pct = 100;
    first_prior_perr = 1'b1;
    for (int p = 0; p < 5; p++) begin
      apriori_pick = (p % 2 == 0) ? 1 : 0;
      add_packet($urandom_range(8, 2), $urandom_range(2, 1), $urandom_range(1));
    end
    run_phase("ordinary packets past a waiting prior", 0);
    apriori_pick = -1;
    first_prior_perr = 1'b0;

    // K=16 pacing at full input rate
    valid_pct = 100;
    prior_pct = 100;
    ready_pct = 100;
    for (int p = 0; p < 8; p++) begin
      add_packet($urandom_range(20, 1), $urandom_range(3, 1), $urandom_range(2));
    end
    add_packet(5, 2, 2);
    add_packet(12, 3, 1);
    run_phase("K=4, 8 and 16 back to back at full rate", 0);

    // A short packet between two long ones: the third must wait for READY
    fifo_latency = 80;
    add_packet(16, 4, 1);
    add_packet(2, 1, 1);
    add_packet(16, 2, 2);
    add_packet(1, 1, 0);
    run_phase("short packet between long ones", 0);
    check(first_waits_on_active > 0, "a first vector waited on an ACTIVE bank");

    // Every credit taken, then returned
    fifo_latency = 20;
    stall_until = 600 * CREDITS / 256;
    ready_pct = 50;
    add_packet(64, 5 * CREDITS / 256, 1);
    add_packet(30, 2, 2);
    run_phase("credit exhaustion", 0);
    stall_until = 0;
    check(outstanding_peak == CREDITS, $sformatf(
          "outstanding peak %0d, expected %0d", outstanding_peak, CREDITS));

    // Per-tone K: AUTO packets at full rate, codes on and about the cut and T4
    valid_pct = 100;
    ready_pct = 100;
    for (int p = 0; p < 8; p++) begin
      add_packet($urandom_range(24, 1), $urandom_range(4, 1), KMODE_AUTO);
    end
    run_phase("AUTO packets at full rate", 0);

    // AUTO and fixed-K packets alternating, each AUTO packet ending on a K=16
    // tone that the next packet's first vector follows at once
    force_last_k16 = 1'b1;
    for (int p = 0; p < 10; p++) begin
      add_packet($urandom_range(9, 1), $urandom_range(2, 1),
                 (p % 2 == 0) ? int'(KMODE_AUTO) : $urandom_range(2));
    end
    run_phase("AUTO and fixed K alternating", 0);
    for (int p = 0; p < 6; p++) begin
      add_packet($urandom_range(6, 1), $urandom_range(2, 1), KMODE_AUTO);
    end
    run_phase("AUTO packets back to back, each ending at K=16", 0);
    force_last_k16 = 1'b0;

    // AUTO with gaps on both sides and the output stalled in mid-packet
    valid_pct = 70;
    ready_pct = 40;
    stall_until = 300;
    for (int p = 0; p < 6; p++) begin
      add_packet($urandom_range(40, 1), $urandom_range(3, 1), ($urandom_range(2
                 ) == 0) ? $urandom_range(2) : int'(KMODE_AUTO));
    end
    run_phase("AUTO with gaps and stalls", 0);
    stall_until = 0;
    valid_pct   = 100;
    ready_pct   = 100;

    // Full-scale values at the extreme exponents
    ready_pct   = 100;
    data_mode   = 1;
    add_packet(32, 3, 1);
    add_packet(32, 2, 0);
    run_phase("saturation", 0);
    // The bound pattern pairs antennas 0 and 1 with 2 and 3
    if (N_ANT >= 4) begin
      data_mode = 2;
      add_packet(48, 2, 1);
      run_phase("values next to the saturation bounds", 0);
    end
    data_mode = 0;

    // The bit-true model's own vectors
    if ($value$plusargs("vecdir=%s", vecdir) && ((N_ANT == 4) || (N_ANT == 8))) begin
      check(load_model($sformatf("%s/rotate_vectors_%0d.txt", vecdir, N_ANT)), $sformatf(
            "model vectors in %s", vecdir));
      if (model_count > 0) begin
        data_mode = 3;
        add_packet(model_count, 1, 1);
        run_phase("vectors of the bit-true model", 0);
        data_mode = 0;
        check(model_checked == model_count, $sformatf(
              "%0d of %0d model vectors checked", model_checked, model_count));
      end
    end

    // Reset in mid-traffic, then a packet from the first clock after it
    valid_pct = 90;
    ready_pct = 70;
    add_packet(40, 4, 1);
    add_packet(20, 2, 2);
    add_packet(30, 3, KMODE_AUTO);
    run_phase("reset in mid-traffic", 150);
    packet_count = 0;
    add_packet(10, 3, KMODE_AUTO);
    add_packet(12, 2, 1);
    add_packet(8, 2, 0);
    add_packet(9, 2, KMODE_AUTO);
    run_phase("traffic from the first clock after reset", 0);

    // Coverage of the corners
    for (int e = E_T_MIN; e <= E_T_MAX; e++) begin
      check(e_t_seen[e-E_T_MIN] > 0, $sformatf("no vector with e_t = %0d", e));
    end
    check(sat_high_seen > 0, "no z saturated at the top");
    check(sat_low_seen > 0, "no z saturated at the bottom");
    check(unsaturated_seen > 0, "no unsaturated vector");
    if (N_ANT >= 4) begin
      check(bound_unsaturated_seen > 0, "no z exactly at a bound without saturation");
    end
    if (KMAX >= 16) begin
      check(k16_checked > 0, "no K=16 vector");
    end
    check(apriori_checked > 0, "no vector of an APRIORI packet");
    check(priors_taken == apriori_admitted, $sformatf(
          "%0d priors taken for %0d APRIORI vectors admitted", priors_taken, apriori_admitted));
    check(perr_from_prior > 0, "no perr from a prior beat alone");
    check(perr_ignored > 0, "no ordinary vector passed a waiting prior with perr");
    check(auto_k_seen[0] > 0, "no AUTO vector at K=4");
    if (KMAX >= 16) begin
      check((auto_k_seen[1] > 0) && (auto_k_seen[2] > 0), "no AUTO vector at K=8 or at K=16");
      check(k16_last_then_first > 0, "no K=16 last vector followed at once by a first vector");
    end else begin
      check((auto_k_seen[1] == 0) && (auto_k_seen[2] == 0), "AUTO vector above the build's K");
    end
    check(code_at_cut > 0, "no AUTO vector with its code at the cut");
    check(code_at_t4 > 0, "no AUTO vector with its code at T4");
    check(auto_first_earliest > 0, "no AUTO packet admitted as early as its code allows");
    check((auto_after_fixed > 0) && (fixed_after_auto > 0),
          "AUTO and fixed-K packets not alternated");
    check(codes_checked > 0, "no code read checked");
    check(admitted_k8_run_peak >= 32, $sformatf(
          "longest run of back-to-back admissions %0d", admitted_k8_run_peak));
    $display("vectors checked %0d, K=16 vectors %0d, credit peak %0d, DR8 waits %0d",
             vectors_checked, k16_checked, outstanding_peak, first_waits_on_active);
    $display("APRIORI vectors %0d, waits for a prior %0d", apriori_checked, prior_waits);
    $display("AUTO vectors %0d at K=4 %0d, K=8 %0d, K=16 %0d, codes read %0d", auto_vectors,
             auto_k_seen[0], auto_k_seen[1], auto_k_seen[2], codes_checked);
    $display("antennas %0d", N_ANT);
    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
