// Pilot lists and PILOT_PHASE checks of tb_top_j

bit pilot_case = 1'b0;
bit pilot_files = 1'b0;
logic [7:0] phase_touched[int];
logic [127:0] phase_after[int];
logic [15:0] phase_estimates[longint];
int unsigned phase_reads = 0;
int unsigned phase_failures = 0;

// PILOT_PHASE as the bench expects it, the jobs retired whose updates are
// still to be taken into it, and the registers as they were at the last reset
logic [15:0] phase_expected[8];
logic [15:0] phase_at_reset[8];
longint phase_reset_clock = -1;
int phase_pending[$];

function automatic bit job_pilot(int n);
  return jobs[n].desc[8*DESC_MODE+MODE_PILOT_BIT];
endfunction

function automatic int job_pilot_count(int n);
  return int'(jobs[n].desc[8*PILOT_COUNT_BYTE+:32]);
endfunction

task automatic load_pilot_files();
  int fd;
  int items;
  int n;
  int symbol;
  int stream;
  tb_addr_t addr;
  int beats;
  logic [7:0] touched;
  logic [15:0] regs[8];
  logic [15:0] value;
  int want;

  // Lists, each checked against the job's descriptor
  fd = open_vector_file("pilots.txt");
  forever begin
    items = $fscanf(fd, "%h %h %h\n", n, addr, beats);
    if (items != 3) break;
    if (n < 0 || n >= jobs.size()) $fatal(1, "pilots.txt names job %0d", n);
    jobs[n].list_addr  = addr;
    jobs[n].list_beats = beats;
  end
  $fclose(fd);
  foreach (jobs[j]) begin
    if (jobs[j].kind & KIND_DATA) pilot_case |= job_pilot(j);
    want = ((jobs[j].kind & KIND_DATA) && job_pilot(j)) ? (8 * job_pilot_count(j) + 63) / 64 : 0;
    check(jobs[j].list_beats == want, $sformatf(
          "job %0d: %0d list beats in pilots.txt, %0d from the descriptor",
          j,
          jobs[j].list_beats,
          want
          ));
    if (want > 0)
      check(jobs[j].list_addr == jobs[j].y_addr + tb_addr_t'(BEAT_BYTES * jobs[j].y_beats),
            $sformatf(
            "job %0d: list at 0x%010h, the y buffer ends at 0x%010h",
            j,
            jobs[j].list_addr,
            jobs[j].y_addr + tb_addr_t'(BEAT_BYTES * jobs[j].y_beats)
            ));
  end

  fd = open_vector_file("phases.txt");
  forever begin
    items = $fscanf(
        fd,
        "%d %h %h %h %h %h %h %h %h %h\n",
        n,
        touched,
        regs[0],
        regs[1],
        regs[2],
        regs[3],
        regs[4],
        regs[5],
        regs[6],
        regs[7]
    );
    if (items != 10) break;
    phase_touched[n] = touched;
    phase_after[n]   = {regs[7], regs[6], regs[5], regs[4], regs[3], regs[2], regs[1], regs[0]};
  end
  $fclose(fd);
  foreach (jobs[j])
    if ((jobs[j].kind & KIND_DATA) && job_pilot(j) && !phase_after.exists(j))
      $fatal(1, "phases.txt has no line for PILOT job %0d", j);

  fd = open_vector_file("estimates.txt");
  forever begin
    items = $fscanf(fd, "%d %d %d %h\n", n, symbol, stream, value);
    if (items != 4) break;
    phase_estimates[(longint'(n) * 4096 + symbol) * 8 + stream] = value;
  end
  $fclose(fd);
  pilot_files = 1'b1;
  phase_reset_all();
endtask

// Admissions as the vector order checker in the core sees them, given in turn
// to the legal data jobs in the order of their fetch
longint job_admit_cycle[int][$];
int admit_job = 0;
int unsigned admit_unplaced = 0;

function automatic bit job_takes_admission(int n);
  return jobs[n].fetched && jobs[n].state != JOB_CANCELLED && (jobs[n].kind & KIND_DATA) != 0 &&
      jobs[n].legal && (!job_admit_cycle.exists(n) || job_admit_cycle[n].size() < jobs[n].tones * jobs[n].symbols);
endfunction

always @(posedge clk) begin : admission_monitor
  int n;
  if (rst_n && u_dut.u_core.u_pipeline_order_sva.i_admit === 1'b1) begin
    n = admit_job;
    while (n < jobs.size() && !job_takes_admission(n)) n++;
    if (n < jobs.size()) begin
      job_admit_cycle[n].push_back(cycle);
      admit_job = n;
    end else begin
      admit_unplaced++;
    end
  end
end

// Expected PILOT_PHASE registers
function automatic void phase_reset_all();
  for (int k = 0; k < 8; k++) begin
    phase_expected[k] = 16'h0;
    phase_at_reset[k] = 16'h0;
  end
  phase_pending.delete();
  phase_reset_clock = cycle;
endfunction

function automatic void phase_settle(int n);
  for (int k = 0; k < 8; k++)
    if (phase_touched[n][k]) phase_expected[k] = phase_after[n][16*k+:16];
endfunction

function automatic void phase_done(int n);
  phase_pending.push_back(n);
endfunction

function automatic void phase_settle_pending();
  while (phase_pending.size() > 0) phase_settle(phase_pending.pop_front());
endfunction

// End of the update of a tracked symbol: PILOT_UPD_LAT - 1 clocks after the
// admission of its last vector, or PILOT_QUEUE_LAT after the end of the update
// before if that is later. Stream k's write falls PILOT_PHASORS + 20 (N_ANT - 1
// - k) clocks before the end.
function automatic longint update_end(longint last_admit, longint previous_end);
  longint unqueued;
  unqueued = last_admit + PILOT_UPD_LAT - 1;
  if (previous_end >= 0 && previous_end + PILOT_QUEUE_LAT > unqueued) return previous_end + PILOT_QUEUE_LAT;
  return unqueued;
endfunction

// A soft reset keeps the registers. The data path reset ends the update that
// runs: its writes up to the reset's first clock take effect, and its later
// writes and every update behind it are dropped. Each register holds the last
// write of its stream in that clock or earlier since the last reset, or its
// value from before. Admissions are taken after the first clock of the last
// reset only.
int unsigned phase_writes_kept = 0;
int unsigned phase_writes_dropped = 0;

// A tracked symbol, by the clock of its last admission
typedef struct {
  longint last_admit;
  int job;
  int symbol;
} tracked_t;

function automatic void phase_soft_reset(longint first_reset_clock);
  tracked_t tracked[$];
  longint ended;
  longint written;
  longint key;
  int last;
  int kept;
  int dropped;

  if (!pilot_files) return;
  foreach (jobs[n]) begin
    if (!(jobs[n].kind & KIND_DATA) || !job_pilot(n) || !job_admit_cycle.exists(n)) continue;
    for (int s = 0; s < jobs[n].symbols; s++) begin
      last = (s + 1) * jobs[n].tones - 1;
      if (last < job_admit_cycle[n].size() && job_admit_cycle[n][last] > phase_reset_clock)
        tracked.push_back('{job_admit_cycle[n][last], n, s});
    end
  end
  tracked.sort() with (item.last_admit);

  phase_expected = phase_at_reset;
  kept = 0;
  dropped = 0;
  ended = -1;
  foreach (tracked[g]) begin
    ended = update_end(tracked[g].last_admit, ended);
    for (int k = 0; k < int'(N_ANT); k++) begin
      key = (longint'(tracked[g].job) * 4096 + tracked[g].symbol) * 8 + k;
      if (!phase_estimates.exists(key)) continue;
      written = ended - PILOT_PHASORS - 20 * (int'(N_ANT) - 1 - k);
      if (written <= first_reset_clock) begin
        phase_expected[k] = phase_estimates[key];
        kept++;
      end else begin
        dropped++;
      end
    end
  end
  $display("soft reset from clock %0d: %0d PILOT_PHASE writes of %0d tracked symbols since the last reset kept, %0d dropped",
           first_reset_clock, kept, tracked.size(), dropped);
  phase_writes_kept += kept;
  phase_writes_dropped += dropped;
  phase_at_reset = phase_expected;
  phase_pending.delete();
  phase_reset_clock = first_reset_clock;
endfunction

task automatic phase_check(string when);
  logic [31:0] value;
  bit ok;
  for (int k = 0; k < 8; k++) begin
    apb_read(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), value);
    ok = value === {16'h0, phase_expected[k]};
    phase_reads++;
    if (!ok) phase_failures++;
    check(ok, $sformatf("PILOT_PHASE%0d %s: expected 0x%04h, seen 0x%08h", k, when, phase_expected[k],
                        value));
  end
endtask

// STATUS.IDLE stays low while an update runs, so PILOT_PHASE read after a
// STATUS read with IDLE set holds every estimate of the jobs retired
task automatic phase_check_idle(string when);
  logic [31:0] status;
  int polls = 0;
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
