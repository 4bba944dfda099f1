// Per-tone K checks and tests, included into tb_top

// From the model: per packet whether it is AUTO, its LIMIT and CUT, and per
// tone its code, its K code and its flags (bit 0 H all zero, bit 1 rank flag)
bit kcut_auto [int];
int kcut_limit[int];
int kcut_cut  [int];
int tone_code [int][int];
int tone_kcode[int][int];
int tone_flags[int][int];
bit kauto_files = 1'b0;

// Seen per packet: K=16 tones of symbol 0 and the K codes met
int k16_tones_seen[int];
int k_codes_seen  [int];

int unsigned kfield_errors = 0;
int unsigned limit_errors = 0;
int unsigned spacing_errors = 0;

function automatic bit ksel_legal(logic [31:0] ksel);
  return ksel[6:0] <= 7'd64 && ksel[14:8] <= 7'd64 && ksel[22:16] <= 7'd64;
endfunction

function automatic bit packet_auto(int n);
  return int'(packets[n].mode[5:4]) == K_CODE_AUTO;
endfunction

// An AUTO packet with T16 = 0 and T4 = 64 against a K=8 packet (DR30)
function automatic bit auto_k8_pair(int a, int b);
  int auto_one;
  int fixed_one;
  auto_one  = packet_auto(a) ? a : b;
  fixed_one = packet_auto(a) ? b : a;
  return packet_auto(auto_one) && packets[fixed_one].mode[5:4] == 2'd1 &&
      packets[auto_one].ksel[6:0] == 7'd0 && packets[auto_one].ksel[14:8] == 7'd64;
endfunction

// Largest K code of the build, which limits every AUTO tone
function automatic int kmax_code();
  return (KMAX >= 16) ? 2 : (KMAX >= 8) ? 1 : 0;
endfunction

task automatic load_kauto_files();
  int fd;
  string line;
  int items;
  int n;
  int tone;
  int code;
  int kcode;
  int flags;
  int is_auto;
  int l_n0;
  int limit;
  int cut;
  int summary_k4;
  int summary_k16;
  int beats_k4;
  int beats_k16;

  if (!kauto_case) return;
  fd = $fopen({vecdir, "/cuts.txt"}, "r");
  if (fd != 0) begin
    forever begin
      if ($fgets(line, fd) == 0) break;
      items = $sscanf(line, "%d %d %h %h %h", n, is_auto, l_n0, limit, cut);
      if (items != 5) break;
      kcut_auto[n]  = is_auto != 0;
      kcut_limit[n] = limit;
      kcut_cut[n]   = cut;
    end
    $fclose(fd);
  end
  fd = $fopen({vecdir, "/codes.txt"}, "r");
  if (fd != 0) begin
    forever begin
      if ($fgets(line, fd) == 0) break;
      items = $sscanf(line, "%d %h %h %d %d", n, tone, code, kcode, flags);
      if (items != 5) break;
      tone_code[n][tone]  = code;
      tone_kcode[n][tone] = kcode;
      tone_flags[n][tone] = flags;
    end
    $fclose(fd);
  end
  kauto_files = kcut_cut.num() == packets.size() && tone_code.num() == packets.size();
  check(kauto_files, $sformatf(
        "cuts.txt and codes.txt from the model for every packet of the case (%0d and %0d of %0d)",
        kcut_cut.num(), tone_code.num(), packets.size()));
  if (!kauto_files) return;

  // The files, the settings and the expected beats must tell one story
  foreach (packets[p]) begin
    check(kcut_auto[p] == packet_auto(p) && tone_code[p].num() == packets[p].tones, $sformatf(
          "packet %0d: cuts.txt and codes.txt match its K code and its %0d tones", p,
          packets[p].tones));
  end
  beats_k4 = 0;
  beats_k16 = 0;
  foreach (llr_expected[i]) begin
    n = out_beat_packet[i];
    tone = int'(llr_expected[i].user[9:0]);
    kcode = int'(llr_expected[i].user[TUSER_K+:2]);
    if (!packet_auto(n)) begin
      if (kcode != 0) check(1'b0, $sformatf("llr.hex beat %0d of fixed-K packet %0d has K code %0d", i, n, kcode));
      continue;
    end
    if (tone_kcode[n].exists(tone) && tone_kcode[n][tone] != kcode)
      check(1'b0, $sformatf("llr.hex beat %0d: K code %0d, codes.txt gives tone %0d of packet %0d K code %0d",
                            i, kcode, tone, n, tone_kcode[n][tone]));
    beats_k4 += kcode == 0;
    beats_k16 += kcode == 2;
  end
  summary_k4 = summary_total("k4");
  summary_k16 = summary_total("k16");
  check(summary.size() == 0 || (summary_k4 == beats_k4 && summary_k16 == beats_k16), $sformatf(
        "the summary's K=4 and K=16 vectors (%0d, %0d) are those of llr.hex (%0d, %0d)", summary_k4,
        summary_k16, beats_k4, beats_k16));
endtask

// Every beat: the K code of tuser bits 30:29 against the model's selection of
// its tone in an AUTO packet and zero in any other (DR33), and the counts
task automatic kauto_beat(llr_beat_t seen, llr_beat_t expected, int packet);
  int tone;
  int symbol;
  int seen_k;
  int model_k;

  // A packet sent again after a reset counts its K=16 tones afresh
  if (expect_index == packets[packet].out_first) begin
    k16_tones_seen.delete(packet);
    k_codes_seen.delete(packet);
  end

  seen_k = int'(seen.user[TUSER_K+:2]);
  if (!packet_auto(packet)) begin
    if (seen_k != 0) begin
      kfield_errors++;
      if (kfield_errors <= 10)
        $error("beat %0d of fixed-K packet %0d: tuser bits 30:29 are %0d, zero outside AUTO",
               expect_index, packet, seen_k);
    end
    return;
  end

  tone = int'(expected.user[9:0]);
  symbol = int'(expected.user[21:10]);
  model_k = int'(expected.user[TUSER_K+:2]);
  if (kauto_files && tone_kcode[packet].exists(tone)) model_k = tone_kcode[packet][tone];
  if (seen_k != model_k || seen_k > kmax_code()) begin
    kfield_errors++;
    if (kfield_errors <= 10)
      $error("packet %0d tone %0d symbol %0d: K code %0d, the model selects %0d (code %0d, cut %0d, T4 %0d, build's largest %0d)",
             packet, tone, symbol, seen_k, model_k,
             tone_code[packet].exists(tone) ? tone_code[packet][tone] : -1,
             kcut_cut.exists(packet) ? kcut_cut[packet] : -1, packets[packet].ksel[14:8],
             kmax_code());
  end

  case (int'(expected.user[TUSER_K+:2]))
    0: begin
      total_k4++;
      cover_hit("auto_k4");
    end
    1: cover_hit("auto_k8");
    2: begin
      total_k16++;
      cover_hit("auto_k16");
    end
    default: ;
  endcase
  if (symbol == 0 && seen_k == 2) k16_tones_seen[packet] = count_of(k16_tones_seen, packet) + 1;
  k_codes_seen[packet] = count_of(k_codes_seen, packet) | (1 << seen_k);
endtask

function automatic int ones(int value);
  int count = 0;
  for (int i = 0; i < 32; i++) count += (value >> i) & 1;
  return count;
endfunction

// A packet whose last beat has been checked: no more K=16 tones than LIMIT,
// and the cover points of its settings and codes
task automatic kauto_packet_done(int packet);
  int t16;
  int t4;
  int share16;
  int cut;
  int at_cut;
  int below_cut;

  if (packet > 0 && packet_auto(packet) != packet_auto(packet - 1)) cover_hit("auto_fixed_switch");
  if (!packet_auto(packet)) return;
  if (ones(count_of(k_codes_seen, packet)) > 1) cover_hit("auto_mixed_k");
  if (packets[packet].tones == 1) cover_hit("auto_one_tone");
  if (packets[packet].n0 == 0) cover_hit("auto_n0_zero");
  if (mode_apriori(packets[packet].mode)) cover_hit("auto_apriori");
  if (mode_pilot(packets[packet].mode)) cover_hit("auto_pilot");
  if (summary_proto(packet) > 0) cover_hit("auto_proto");
  t16 = int'(packets[packet].ksel[6:0]);
  t4 = int'(packets[packet].ksel[14:8]);
  share16 = int'(packets[packet].ksel[22:16]);
  if (t16 == 0) cover_hit("auto_t16_0");
  if (t4 == 64) cover_hit("auto_t4_64");
  if (share16 == 0) cover_hit("auto_share_0");
  if (share16 == 64) cover_hit("auto_share_64");
  if (!kauto_files) return;

  if (count_of(k16_tones_seen, packet) > kcut_limit[packet]) begin
    limit_errors++;
    $error("packet %0d: %0d tones of symbol 0 at K=16, LIMIT is %0d", packet,
           count_of(k16_tones_seen, packet), kcut_limit[packet]);
  end
  cut = kcut_cut[packet];
  at_cut = 0;
  below_cut = 0;
  for (int t = 0; t < packets[packet].tones; t++) begin
    if (!tone_code[packet].exists(t)) continue;
    if (tone_code[packet][t] == t16) cover_hit("code_t16");
    if (tone_code[packet][t] == t4) cover_hit("code_t4");
    if (tone_code[packet][t] == cut && cut > 0) cover_hit("code_cut");
    if (tone_flags[packet][t] & 1) cover_hit("auto_zero_h");
    if (tone_flags[packet][t] & 2) cover_hit("auto_rank");
    at_cut += tone_code[packet][t] == cut;
    below_cut += tone_code[packet][t] < cut;
  end
  if (cut == 64) cover_hit("auto_cut_64");
  if (cut < t16) cover_hit("cut_binds");
  if (cut < t16 && at_cut >= 2 && below_cut < kcut_limit[packet]) cover_hit("tie_cut");
endtask

// A vector at K=16 takes two admission slots, so nothing is admitted in the
// clock after it. Admissions pair with the expected beats only in a run
// without a reset.
function automatic bit vector_k16(int index);
  int packet = out_beat_packet[index];
  if (packet_auto(packet)) return llr_expected[index].user[TUSER_K+:2] == 2'd2;
  return packets[packet].mode[5:4] == 2'd2;
endfunction

task automatic kauto_checks();
  longint gap;
  int packet;
  bit paired;

  if (!kauto_case) return;
  check(kfield_errors == 0, $sformatf(
        "K code in tuser bits 30:29 of every beat as the model selects it, zero outside AUTO (%0d beats differ)",
        kfield_errors));
  check(limit_errors == 0, $sformatf("no AUTO packet with more K=16 tones than LIMIT (%0d had)",
                                     limit_errors));
  paired = reset_first_clock < 0 && admit_cycle.size() == llr_expected.size();
  if (!paired) return;
  for (int i = 0; i + 1 < admit_cycle.size(); i++) begin
    if (!vector_k16(i)) continue;
    gap = admit_cycle[i+1] - admit_cycle[i];
    packet = out_beat_packet[i];
    if (gap < 2) begin
      spacing_errors++;
      if (spacing_errors <= 10)
        $error("vector %0d at K=16 admitted at clock %0d and the next at %0d", i, admit_cycle[i],
               admit_cycle[i+1]);
    end
    if (i == packets[packet].out_first + packets[packet].out_count - 1) begin
      $display("STAT %s: packet %0d ends with a K=16 vector, the next packet's first vector admitted %0d clocks later",
               test_name, packet, gap);
      if (gap == 2) cover_hit("k16_last_next");
    end
  end
  check(spacing_errors == 0, $sformatf(
        "no admission in the clock after a K=16 vector's (%0d were)", spacing_errors));
endtask

// CFG_KSEL, CNT_K4, CNT_K16 and BUILD bit 17, illegal AUTO commits, a fixed-K
// commit with fields above 64, the packets of the case, then CFG_KSEL through
// a soft reset and i_rst_n
task automatic test_kregs();
  logic [31:0] value;
  logic [31:0] illegal_ksel[5] = '{
      32'h0010_2841,
      32'h0010_7F40,
      32'h0041_2840,
      32'h007F_7F7F,
      32'h0040_4064
  };
  logic [31:0] auto_mode;
  int last;

  if (packets.size() < 2 || packet_auto(0) || ksel_legal(packets[0].ksel))
    $fatal(1, "top_kregs needs a fixed-K packet 0 with a CFG_KSEL field above 64");

  // Reset values and access types
  read_check(REG_BUILD, BUILD_VALUE, "BUILD");
  apb_read(REG_BUILD, value);
  check(value[17] === 1'b1, "BUILD bit 17 set in every build");
  read_check(REG_CFG_KSEL, CFG_KSEL_RESET, "CFG_KSEL reset (T16 64, T4 18, SHARE16 16)");
  read_check(REG_CNT_K4, 32'h0, "CNT_K4 reset");
  read_check(REG_CNT_K16, 32'h0, "CNT_K16 reset");
  apb_write(REG_CFG_KSEL, 32'hFFFF_FFFF);
  read_check(REG_CFG_KSEL, CFG_KSEL_MASK, "CFG_KSEL writable bits");
  apb_write(REG_CFG_KSEL, 32'h0040_4040);
  read_check(REG_CFG_KSEL, 32'h0040_4040, "CFG_KSEL with every field at 64");
  apb_write(REG_CFG_KSEL, 32'h0000_0000);
  read_check(REG_CFG_KSEL, 32'h0000_0000, "CFG_KSEL with every field at 0");
  apb_write(REG_CNT_K4, 32'h5);
  read_check(REG_CNT_K4, 32'h0, "CNT_K4 after a write");
  apb_write(REG_CNT_K16, 32'h5);
  read_check(REG_CNT_K16, 32'h0, "CNT_K16 after a write");

  // K code 3 with a field from 65 to 127 is refused, in every build
  auto_mode = 32'h007F_0031;
  apb_write(REG_CFG_MODE, auto_mode);
  apb_write(REG_CFG_QAM, 32'h0);
  cfg_shadow[0] = auto_mode;
  cfg_shadow[1] = 32'h0;
  foreach (illegal_ksel[i]) begin
    apb_write(REG_CFG_KSEL, illegal_ksel[i]);
    cfg_shadow[5] = illegal_ksel[i];
    commit_expect(RESULT_ILLEGAL, $sformatf("AUTO commit with CFG_KSEL 0x%08h", illegal_ksel[i]));
    cover_hit("commit_illegal_ksel");
  end
  apb_read(REG_STATUS, value);
  check(value[STATUS_QUEUE_LSB+:2] == 2'd0, "no context queued by the illegal AUTO commits");
  read_counter(REG_CNT_REFUSED);
  check(counter_sum[int'(REG_CNT_REFUSED)] == 5, "CNT_REFUSED counts five illegal AUTO commits");
  read_check(REG_INT_STATUS, 32'h1 << INT_COMMIT_REFUSED, "INT_STATUS after the refused commits");
  apb_write(REG_INT_STATUS, 32'h1 << INT_COMMIT_REFUSED);
  seen_refused = 1'b0;

  // Packet 0 has a fixed K and fields above 64, which the commit ignores
  for (int n = 0; n < packets.size(); n++) begin
    commit(n);
    read_check(REG_CFG_KSEL, packets[n].ksel & CFG_KSEL_MASK, $sformatf(
               "CFG_KSEL of packet %0d read back after its commit", n));
  end
  wait_outputs(expect_end);

  // A soft reset keeps CFG_KSEL and i_rst_n restores its reset value, read in
  // the first clock after it
  last = packets.size() - 1;
  apb_write(REG_CFG_KSEL, 32'h0005_1A2B);
  cfg_shadow[5] = 32'h0005_1A2B;
  soft_reset_into(last);
  read_check(REG_CFG_KSEL, 32'h0005_1A2B, "CFG_KSEL kept through the soft reset");
  commit(last);
  wait_outputs(expect_end);
  hard_reset_into(last);
  read_check(REG_CFG_KSEL, CFG_KSEL_RESET, "CFG_KSEL in the first clock after i_rst_n");
  check_first_clock("CFG_KSEL read after i_rst_n");
  read_check(REG_CNT_K4, 32'h0, "CNT_K4 cleared by i_rst_n");
  read_check(REG_CNT_K16, 32'h0, "CNT_K16 cleared by i_rst_n");
  commit(last);
  wait_outputs(expect_end);
  finish_checks();
endtask
