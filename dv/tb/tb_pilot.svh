// Pilot tracking checks of tb_top: PILOT_PHASE, hard decisions and the admission stall

task automatic load_pilot_files();
  int fd;
  int items;
  int packet;
  int symbol;
  int stream;
  logic [7:0] touched;
  logic [15:0] regs[8];
  logic [15:0] value;
  logic [KEEP_W-1:0] mask;
  logic [KEEP_W-1:0] ones;
  bit marks;

  marks = 1'b0;
  foreach (packets[n]) pilot_case |= mode_pilot(packets[n].mode);
  foreach (y_beats[i]) marks |= y_beats[i].user[Y_USER_W-1:Y_INDEX_W] != 0;
  if ((pilot_case || marks) && Y_PORT_USER_W < Y_USER_W)
    $fatal(1, "the y port takes %0d bits of tuser, and the case's pilot marks need %0d",
           Y_PORT_USER_W, Y_USER_W);

  fd = $fopen({vecdir, "/phases.txt"}, "r");
  if (fd == 0) begin
    if (pilot_case) $fatal(1, "cannot open %s/phases.txt, which a case with PILOT packets needs", vecdir);
    return;
  end
  forever begin
    items = $fscanf(fd, "%d %h %h %h %h %h %h %h %h %h\n", packet, touched, regs[0], regs[1], regs[2],
                    regs[3], regs[4], regs[5], regs[6], regs[7]);
    if (items != 10) break;
    if (packet != phase_after.size()) $fatal(1, "phases.txt: packet %0d out of order", packet);
    phase_touched.push_back(touched);
    phase_after.push_back({regs[7], regs[6], regs[5], regs[4], regs[3], regs[2], regs[1], regs[0]});
  end
  $fclose(fd);
  if (phase_after.size() != packets.size())
    $fatal(1, "phases.txt holds %0d packets, packets.txt %0d", phase_after.size(), packets.size());

  fd = open_vector_file("estimates.txt");
  forever begin
    items = $fscanf(fd, "%d %d %d %h\n", packet, symbol, stream, value);
    if (items != 4) break;
    phase_estimates[(longint'(packet) * 4096 + symbol) * 8 + stream] = value;
  end
  $fclose(fd);

  fd = open_vector_file("decide.txt");
  forever begin
    items = $fscanf(fd, "%h %h\n", mask, ones);
    if (items != 2) break;
    decide_mask.push_back(mask);
    decide_ones.push_back(ones);
  end
  $fclose(fd);
  if (decide_mask.size() != llr_expected.size())
    $fatal(1, "decide.txt holds %0d lines for %0d LLR beats", decide_mask.size(), llr_expected.size());
  pilot_files = 1'b1;
  phase_reset_all();
endtask

// Hard decisions of the checked bytes: positive for a bit sent as 0, negative
// for a bit sent as 1
function automatic void check_decisions(llr_beat_t seen, int index);
  logic signed [7:0] value;
  bit right;
  for (int i = 0; i < int'(KEEP_W); i++) begin
    if (!decide_mask[index][i]) continue;
    value = seen.data[8*i+:8];
    right = decide_ones[index][i] ? value < 0 : value > 0;
    decide_checked++;
    if (!right) begin
      decide_wrong++;
      if (decide_wrong <= 10)
        $error("beat %0d byte %0d: LLR %0d, the bit sent was %0d", index, i, value,
               decide_ones[index][i]);
    end
  end
endfunction

// Expected PILOT_PHASE registers
function automatic void phase_reset_all();
  for (int k = 0; k < 8; k++) begin
    phase_expected[k] = 16'h0;
    phase_at_reset[k] = 16'h0;
  end
  phase_pending.delete();
  phase_reset_clock = cycle;
endfunction

function automatic void phase_settle(int packet);
  if (!pilot_files) return;
  for (int k = 0; k < 8; k++)
    if (phase_touched[packet][k]) phase_expected[k] = phase_after[packet][16*k+:16];
endfunction

function automatic void phase_done(int packet);
  phase_pending.push_back(packet);
endfunction

function automatic void phase_settle_pending();
  while (phase_pending.size() > 0) phase_settle(phase_pending.pop_front());
endfunction

function automatic bit pilot_in_flight();
  foreach (packets[p])
    if (mode_pilot(packets[p].mode) && (y_taken.exists(p) || h_taken.exists(p)) &&
        expect_index < packets[p].out_first + packets[p].out_count)
      return 1'b1;
  return 1'b0;
endfunction

// i_rst_n clears the registers
function automatic void phase_hard_reset();
  if (pilot_in_flight()) cover_hit("pilot_reset");
  phase_reset_all();
endfunction

// PILOT_PHASE writes of the tracked symbols whose last vector was admitted
// since the last reset, in the order of their updates, each with its clock.
// Admissions are taken after the first clock of the last reset only, so an
// admission in the CTRL write's access clock that the monitor logs after the
// soft reset was taken stays with the updates before it.
typedef struct {
  longint clock;
  int packet;
  int symbol;
  int stream;
  logic [15:0] value;
} phase_write_t;

// A tracked symbol, by the clock of its last admission
typedef struct {
  longint last_admit;
  int packet;
  int symbol;
} tracked_t;

function automatic void phase_writes(ref phase_write_t writes[$]);
  tracked_t tracked[$];
  longint ended;
  longint key;
  int last;

  writes.delete();
  foreach (packets[p]) begin
    if (!mode_pilot(packets[p].mode)) continue;
    for (int s = 0; s < packets[p].symbols; s++) begin
      last = packets[p].out_first + (s + 1) * packets[p].tones - 1;
      if (admit_vector_cycle.exists(last) && admit_vector_cycle[last] > phase_reset_clock)
        tracked.push_back('{admit_vector_cycle[last], p, s});
    end
  end
  tracked.sort() with (item.last_admit);
  ended = -1;
  foreach (tracked[g]) begin
    ended = update_end(tracked[g].last_admit, ended);
    for (int k = 0; k < int'(N_ANT); k++) begin
      key = (longint'(tracked[g].packet) * 4096 + tracked[g].symbol) * 8 + k;
      if (phase_estimates.exists(key))
        writes.push_back('{phase_write_clock(ended, k), tracked[g].packet, tracked[g].symbol, k,
                           phase_estimates[key]});
    end
  end
endfunction

// A soft reset keeps the registers. The data path reset, from the clock after
// the CTRL write's access clock, ends the update that runs: its writes up to
// that clock take effect, and its later writes and every update behind it are
// dropped. So each register holds the last write of its stream in that clock
// or earlier since the last reset, or its value from before.
int unsigned phase_writes_kept = 0;
int unsigned phase_writes_dropped = 0;
int unsigned phase_updates_split = 0;

function automatic void phase_soft_reset(longint at);
  phase_write_t writes[$];
  int kept;
  int dropped;
  int split_symbol;
  int split_packet;

  if (pilot_in_flight()) cover_hit("pilot_reset");
  if (!pilot_files) return;
  phase_writes(writes);
  phase_expected = phase_at_reset;
  kept = 0;
  dropped = 0;
  split_packet = -1;
  foreach (writes[i]) begin
    if (writes[i].clock <= at + 1) begin
      phase_expected[writes[i].stream] = writes[i].value;
      kept++;
      split_packet = writes[i].packet;
      split_symbol = writes[i].symbol;
    end else begin
      dropped++;
      if (writes[i].packet == split_packet && writes[i].symbol == split_symbol) begin
        phase_updates_split++;
        split_packet = -1;
      end
      if (dropped <= 8)
        $display("soft reset at clock %0d drops the PILOT_PHASE%0d write of packet %0d symbol %0d at clock %0d",
                 at, writes[i].stream, writes[i].packet, writes[i].symbol, writes[i].clock);
    end
  end
  $display("soft reset at clock %0d: %0d PILOT_PHASE writes since the last reset kept, %0d dropped",
           at, kept, dropped);
  phase_writes_kept += kept;
  phase_writes_dropped += dropped;
  phase_at_reset = phase_expected;
  phase_pending.delete();
  phase_reset_clock = at + 1;
endfunction

// Reads PILOT_PHASE0 to 7, the first read set up no earlier than clock from
task automatic phase_check(string when, longint from = -1);
  logic [31:0] value;
  bit ok;
  for (int k = 0; k < 8; k++) begin
    apb_read(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), value);
    if (k == 0 && from >= 0) begin
      if (u_apb.setup_cycle < from)
        $fatal(1, "PILOT_PHASE0 read set up at clock %0d, before clock %0d", u_apb.setup_cycle, from);
      $display("PILOT_PHASE read %s set up at clock %0d, %0d after the settling clock %0d", when,
               u_apb.setup_cycle, u_apb.setup_cycle - from, from);
    end
    ok = value === {16'h0, phase_expected[k]};
    phase_reads++;
    if (!ok) phase_failures++;
    check(ok, $sformatf("PILOT_PHASE%0d %s: expected 0x%04h, seen 0x%08h", k, when, phase_expected[k], value));
  end
endtask

// STATUS.IDLE stays low while an update runs, so PILOT_PHASE read after a
// STATUS read with IDLE set holds every estimate of the packets done
task automatic phase_check_idle(string when);
  logic [31:0] status;
  int polls;
  polls = 0;
  forever begin
    apb_read(REG_STATUS, status);
    if (status[STATUS_IDLE_BIT]) break;
    polls++;
    if (polls > 4 * PILOT_UPD_LAT) begin
      check(1'b0, $sformatf("STATUS.IDLE set %s (STATUS 0x%08h)", when, status));
      break;
    end
  end
  phase_settle_pending();
  phase_check(when);
endtask

// End of the update of a tracked symbol, the first clock in which the first
// vector of G + 2 can be admitted: PILOT_UPD_LAT - 1 clocks after the admission
// of G's last vector, or PILOT_QUEUE_LAT after the end of the update before if
// that is later
function automatic longint update_end(longint last_admit, longint previous_end);
  longint unqueued;
  unqueued = last_admit + PILOT_UPD_LAT - 1;
  if (previous_end >= 0 && previous_end + PILOT_QUEUE_LAT > unqueued) return previous_end + PILOT_QUEUE_LAT;
  return unqueued;
endfunction

// Clock of the PILOT_PHASE write of a stream in an update that ends at end_clock.
// A read set up in the clock after it returns the new value.
function automatic longint phase_write_clock(longint end_clock, int stream);
  return end_clock - PILOT_PHASORS - 20 * (int'(N_ANT) - 1 - stream);
endfunction

// After one packet alone: PILOT_PHASE read in the first clock at which the
// specification has the packet's last update ended. Its admissions are the
// last of the core's, and earlier packets' updates ended long before.
task automatic phase_check_at_update(int packet);
  longint from;
  int base;
  if (admit_cycle.size() < packets[packet].out_count)
    $fatal(1, "the PILOT_PHASE check needs the admissions of the core");
  base = admit_cycle.size() - packets[packet].out_count;
  from = -1;
  for (int s = 0; s < packets[packet].symbols; s++)
    from = update_end(admit_cycle[base+(s+1)*packets[packet].tones-1], from);
  while (cycle + 1 < from) @(posedge clk);
  phase_settle_pending();
  phase_check($sformatf("after packet %0d", packet), from);
endtask

// Tracked symbols in order: their first and last vectors, tones and clocks per vector
int tracked_first[$];
int tracked_last[$];
int tracked_packet[$];

function automatic void list_tracked_symbols();
  tracked_first.delete();
  tracked_last.delete();
  tracked_packet.delete();
  foreach (packets[p]) begin
    if (!mode_pilot(packets[p].mode)) continue;
    for (int s = 0; s < packets[p].symbols; s++) begin
      tracked_first.push_back(packets[p].out_first + s * packets[p].tones);
      tracked_last.push_back(packets[p].out_first + (s + 1) * packets[p].tones - 1);
      tracked_packet.push_back(p);
    end
  end
endfunction

// STATUS reads with their setup clocks, kept while status_log is set, so that
// the bank states of a run can be set against its admissions
bit status_log = 1'b0;
longint status_read_cycle[$];
logic [2*STATUS_BANK_W-1:0] status_read_banks[$];

function automatic void log_status_read(longint at, logic [31:0] value);
  if (!status_log) return;
  status_read_cycle.push_back(at);
  status_read_banks.push_back(value[2*STATUS_BANK_W-1:0]);
endfunction

// One fill of a bank as STATUS showed it: the last read with the bank FILLING,
// the first read after that, the last read that showed it READY and the first
// that showed it ACTIVE, -1 where there was none. Packets take the banks in
// turn from bank 0 after reset, so packet p is fill p / 2 of bank p mod 2.
typedef struct {
  longint filling_last;
  longint after_filling;
  longint ready_last;
  longint active_first;
} bank_fill_t;

function automatic bit bank_fill(int packet, output bank_fill_t fill);
  int bank;
  int fills;
  logic [STATUS_BANK_W-1:0] state;
  logic [STATUS_BANK_W-1:0] previous;

  bank = packet % 2;
  fills = -1;
  previous = STATUS_BANK_FREE;
  fill = '{-1, -1, -1, -1};
  foreach (status_read_cycle[i]) begin
    state = status_read_banks[i][STATUS_BANK_W*bank+:STATUS_BANK_W];
    if (state == STATUS_BANK_FILLING && previous != STATUS_BANK_FILLING) fills++;
    previous = state;
    if (fills != packet / 2) continue;
    if (state == STATUS_BANK_FILLING) begin
      fill.filling_last = status_read_cycle[i];
      continue;
    end
    if (fill.after_filling < 0) fill.after_filling = status_read_cycle[i];
    if (state == STATUS_BANK_READY) fill.ready_last = status_read_cycle[i];
    if (state == STATUS_BANK_ACTIVE && fill.active_first < 0) fill.active_first = status_read_cycle[i];
  end
  return fill.filling_last >= 0 && fill.after_filling >= 0;
endfunction

function automatic longint later(longint first, longint second);
  return first > second ? first : second;
endfunction

// Admission of the first vector of tracked symbol G + 2. With y always valid
// and every credit free, the rotator admits it in the first clock in which
// all of these hold:
//
// * its slot: the clock after the vector before it, two after a K=16 vector;
// * the update of G has ended (update_end);
// * at a packet change, the next packet's bank is READY. STATUS is read every
//   other clock, so READY begins after the last read that showed the bank
//   FILLING and no later than the read after it. A read that shows it READY
//   puts the admission no earlier, and one that shows it ACTIVE later.
//
// Every boundary is checked, packet changes included. y's output register
// takes the next beat in the clock its vector is admitted, so the transfer of
// the beat after the first vector of G + 2 must fall in the same clock.
int unsigned upd_checked = 0;
int unsigned upd_exact = 0;
int unsigned upd_bound = 0;
int unsigned upd_queued = 0;
int unsigned upd_bank = 0;
int unsigned upd_change = 0;
int unsigned upd_port = 0;

task automatic check_update_stall();
  int a;
  int b;
  int packet;
  int c;
  longint seen;
  longint slot;
  longint beat;
  longint bank_least;
  longint bank_most;
  longint least;
  longint most;
  longint ended;
  bit port;
  bit change;
  bit queued;
  bank_fill_t fill;
  string decided;

  if (status_read_cycle.size() == 0) $fatal(1, "the admission check needs the STATUS reads of the run");
  list_tracked_symbols();
  port = y_error_beat.num() == 0;
  ended = -1;
  for (int g = 0; g + 2 < tracked_first.size(); g++) begin
    a = tracked_last[g];
    b = tracked_first[g+2];
    packet = tracked_packet[g+2];
    if (b >= admit_cycle.size()) begin
      check(1'b0, $sformatf("%0d admissions seen, tracked symbol %0d needs vector %0d", admit_cycle.size(),
                            g + 2, b));
      break;
    end
    seen = admit_cycle[b];

    // Slot after the vector before
    c = packets[out_beat_packet[b-1]].mode[5:4] == 2'd2 ? 2 : 1;
    slot = admit_cycle[b-1] + c;
    beat = (port && y_take_at.exists(b)) ? y_take_at[b] + 1 : -1;

    // End of the update of G
    ended = update_end(admit_cycle[a], ended);
    queued = ended > admit_cycle[a] + PILOT_UPD_LAT - 1;

    // Bank of the next packet
    change = tracked_packet[g] != packet;
    if (change) upd_change++;
    bank_least = -1;
    bank_most = -1;
    if (b == packets[packet].out_first) begin
      if (!bank_fill(packet, fill)) begin
        check(1'b0, $sformatf("packet %0d: STATUS never showed its bank %0d FILLING and then past it", packet,
                              packet % 2));
        continue;
      end
      bank_least = later(fill.filling_last + 1, fill.ready_last);
      bank_most = fill.after_filling;
      check(seen > fill.filling_last && seen >= fill.ready_last && fill.active_first > seen, $sformatf(
            "packet %0d: first vector admitted at clock %0d, STATUS showed bank %0d FILLING last at %0d, READY last at %0d, ACTIVE first at %0d",
            packet, seen, packet % 2, fill.filling_last, fill.ready_last, fill.active_first));
    end

    least = later(later(slot, beat), later(ended, bank_least));
    most = later(later(slot, beat), later(ended, bank_most));
    upd_checked++;
    if (least == most) upd_exact++;
    if (queued) upd_queued++;
    if (bank_least > later(later(slot, beat), ended)) begin
      decided = "the bank";
      upd_bank++;
      cover_hit("pilot_bank");
    end else if (ended > later(later(slot, beat), bank_most)) begin
      decided = queued ? "the queued update" : "the update";
      upd_bound++;
      cover_hit("pilot_stall");
    end else if (later(ended, bank_most) <= later(slot, beat)) begin
      decided = "the slot";
    end else begin
      decided = "the update or the bank";
    end
    check(least <= seen && seen <= most, $sformatf(
          "tracked symbol %0d (vector %0d, packet %0d): admitted at clock %0d, expected %0d to %0d (slot %0d, update %0d, bank %0d to %0d)",
          g + 2, b, packet, seen, least, most, slot, ended, bank_least, bank_most));
    if (port && y_take_at.exists(b + 1) && out_beat_packet[b+1] == packet) begin
      upd_port++;
      check(y_take_at[b+1] == seen, $sformatf(
            "tracked symbol %0d: y beat %0d taken at clock %0d, vector %0d admitted at %0d", g + 2, b + 1,
            y_take_at[b+1], b, seen));
    end
    $display("STAT %s: tracked symbol %0d of packet %0d admitted %0d clocks after symbol %0d's last, expected %0d to %0d, set by %s%s",
             test_name, g + 2, packet, seen - admit_cycle[a], g, least - admit_cycle[a],
             most - admit_cycle[a], decided, bank_least < 0 ? (change ? " (packet change)" : "") :
             $sformatf(" (first of the packet, bank READY from %0d to %0d)", bank_least - admit_cycle[a],
                       bank_most - admit_cycle[a]));
  end
  $display("STAT %s: %0d symbol boundaries checked, %0d at a packet change, %0d to the clock, %0d held by the update (%0d queued updates in all), %0d by the next packet's bank, %0d also at the y port",
           test_name, upd_checked, upd_change, upd_exact, upd_bound, upd_queued, upd_bank, upd_port);
  check(upd_bound > 0, "some tracked symbol was short enough for the update to hold the next but one");
  check(upd_bank > 0, "some packet change where the next packet's bank became READY after the update had ended");
endtask

// Checks at the end of every test
task automatic pilot_checks();
  check(pilot_mismatches == 0, $sformatf(
        "tuser bit 28 as the model gives it on every beat (%0d beats differ)", pilot_mismatches));
  if (decide_check)
    check(pilot_files && decide_checked > 0 && decide_wrong == 0, $sformatf(
          "hard decisions from the settling symbol on: %0d checked, %0d wrong", decide_checked,
          decide_wrong));
  if (pilot_case) phase_check_idle("at the end");
  if (pilot_files)
    $display("STAT %s: %0d PILOT_PHASE reads, %0d wrong, %0d hard decisions checked, %0d wrong, %0d writes kept and %0d dropped by soft resets, %0d updates split",
             test_name, phase_reads, phase_failures, decide_checked, decide_wrong, phase_writes_kept,
             phase_writes_dropped, phase_updates_split);
endtask
