// Pilot lists and PILOT_PHASE checks of tb_top_j

bit pilot_case = 1'b0;
bit pilot_files = 1'b0;
logic [7:0] phase_touched[int];
logic [127:0] phase_after[int];
logic [15:0] phase_estimates[int][$];
logic [15:0] phase_allowed[8][$];
int phase_pending[$];
bit phase_cut_seen[int];
int unsigned phase_reads = 0;
int unsigned phase_failures = 0;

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
    phase_estimates[8*n+stream].push_back(value);
  end
  $fclose(fd);
  pilot_files = 1'b1;
  phase_reset_all();
endtask

// Values each PILOT_PHASE register may hold
function automatic void phase_allow(int stream, logic [15:0] value);
  for (int i = 0; i < phase_allowed[stream].size(); i++)
  if (phase_allowed[stream][i] === value) return;
  phase_allowed[stream].push_back(value);
endfunction

function automatic void phase_reset_all();
  for (int k = 0; k < 8; k++) begin
    phase_allowed[k].delete();
    phase_allowed[k].push_back(16'h0);
  end
  phase_pending.delete();
endfunction

function automatic void phase_settle(int n);
  for (int k = 0; k < 8; k++) begin
    if (!phase_touched[n][k]) continue;
    phase_allowed[k].delete();
    phase_allowed[k].push_back(phase_after[n][16*k+:16]);
  end
endfunction

// A job cut by a reset, or retired just before one, may have made any of its
// estimates or none
function automatic void phase_partial(int n);
  if (phase_cut_seen.exists(n)) return;
  phase_cut_seen[n] = 1'b1;
  for (int k = 0; k < 8; k++)
  if (phase_estimates.exists(8 * n + k))
    for (int i = 0; i < phase_estimates[8*n+k].size(); i++)
    phase_allow(k, phase_estimates[8*n+k][i]);
endfunction

function automatic void phase_done(int n);
  phase_pending.push_back(n);
endfunction

function automatic void phase_settle_pending();
  while (phase_pending.size() > 0) phase_settle(phase_pending.pop_front());
endfunction

// A soft reset keeps the registers. The last updates of a job retired less
// than two update latencies before it may be lost, which covers an update
// that queued behind the one before it.
function automatic void phase_soft_reset(longint at);
  int n;
  if (!pilot_files) return;
  while (phase_pending.size() > 0) begin
    n = phase_pending.pop_front();
    if (jobs[n].status_b_cycle + 2 * PILOT_UPD_LAT < at) phase_settle(n);
    else phase_partial(n);
  end
  foreach (jobs[j])
  if (jobs[j].state == JOB_POSTED && phase_after.exists(j) && jobs[j].fetched) phase_partial(j);
endfunction

function automatic string phase_text(int stream);
  string text = "";
  for (int i = 0; i < phase_allowed[stream].size(); i++)
  text = {text, $sformatf("%s0x%04h", i ? " or " : "", phase_allowed[stream][i])};
  return text;
endfunction

task automatic phase_check(string when);
  logic [31:0] value;
  bit ok;
  for (int k = 0; k < 8; k++) begin
    apb_read(REG_PILOT_PHASE0 + APB_ADDR_W'(4 * k), value);
    ok = 1'b0;
    if (value[31:16] == 0)
      for (int i = 0; i < phase_allowed[k].size(); i++) ok |= value[15:0] === phase_allowed[k][i];
    phase_reads++;
    if (!ok) phase_failures++;
    check(ok, $sformatf("PILOT_PHASE%0d %s: expected %s, seen 0x%08h", k, when, phase_text(k), value
          ));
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
