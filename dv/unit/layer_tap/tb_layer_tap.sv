// Unit testbench of the R rotation and the pilot tap of every pair, against
// the bit-true model's vectors from gen.py
module tb_layer_tap #(
    parameter int N_ANT = 4
);
  import ank_pkg::*;

  localparam int VECTORS_MAX = 1024;
  localparam int SLICE_WORDS = 1 + 2 * (N_ANT - 1);
  localparam int WORDS = 5 + 3 * N_ANT + 2 * N_ANT + 2 * N_ANT * SLICE_WORDS + 4 * N_ANT;
  localparam int WATCHDOG_CYCLES = 20000;

  // Word offsets of a vector line
  localparam int PERM_AT = 5;
  localparam int QAM_AT = PERM_AT + N_ANT;
  localparam int CODE_AT = QAM_AT + N_ANT;
  localparam int Z_AT = CODE_AT + N_ANT;
  localparam int SLICE_AT = Z_AT + 2 * N_ANT;
  localparam int TURNED_AT = SLICE_AT + N_ANT * SLICE_WORDS;
  localparam int TAP_AT = TURNED_AT + N_ANT * SLICE_WORDS;

  // Latencies of the stage: the vector follows its look-ahead, the store data
  // comes one clock after the read, and the tap record PILOT_TAP_LAT after
  localparam int SLICE_OUT = ROT_PILOT_LAT + 1;
  localparam int TAP_OUT = ROT_PILOT_LAT + PILOT_TAP_LAT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;

  int sections = 0;
  int section = 0;
  int count = 0;
  int line[VECTORS_MAX][WORDS];
  pilot_entry_t [1:0] table_entries;

  vec_ahead_t ahead = '0;
  logic in_valid = 1'b0;
  vec_sb_t in_sb = '0;
  r_slice_t slice_in[N_ANT];
  r_slice_t slice_out[N_ANT];
  pilot_tap_t tap_out[N_ANT];

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: bench still running after %0d cycles", cycle);
  end

  for (genvar p = 1; p <= N_ANT; p++) begin : g_pair
    ank_layer_rrot #(
        .PAIR (p),
        .N_ANT(N_ANT)
    ) u_rrot (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_ahead(ahead),
        .i_table(table_entries),
        .i_slice(slice_in[p-1]),
        .o_slice(slice_out[p-1])
    );

    ank_pilot_tap #(
        .PAIR (p),
        .N_ANT(N_ANT)
    ) u_tap (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .i_half (1'b0),
        .i_sb   (in_sb),
        .i_off  (slice_out[p-1].off),
        .o_tap  (tap_out[p-1])
    );
  end

  // One section of the vector file: its count, its table line and its vectors
  function automatic bit load(input int fd);
    int word;
    if ($fscanf(fd, "%d", count) != 1) return 1'b0;
    table_entries = '0;
    for (int e = 0; e < 2; e++) begin
      for (int k = 0; k < N_ANT; k++) begin
        if ($fscanf(fd, "%d", word) != 1) return 1'b0;
        table_entries[e].stream[k].re = PH_W'(word);
        if ($fscanf(fd, "%d", word) != 1) return 1'b0;
        table_entries[e].stream[k].im = PH_W'(word);
      end
      for (int a = 0; a < N_ANT; a++) begin
        for (int b = a + 1; b < N_ANT; b++) begin
          if ($fscanf(fd, "%d", word) != 1) return 1'b0;
          table_entries[e].pair[pilot_pair(a, b)].re = PH_W'(word);
          if ($fscanf(fd, "%d", word) != 1) return 1'b0;
          table_entries[e].pair[pilot_pair(a, b)].im = PH_W'(word);
        end
      end
    end
    if (count <= 0 || count > VECTORS_MAX) return 1'b0;
    for (int n = 0; n < count; n++) begin
      for (int w = 0; w < WORDS; w++) begin
        if ($fscanf(fd, "%d", word) != 1) return 1'b0;
        line[n][w] = word;
      end
    end
    return 1'b1;
  endfunction

  function automatic r_slice_t slice_of(int n, int at);
    r_slice_t slice;
    slice     = '0;
    slice.rmm = IQ_W'(line[n][at]);
    for (int k = 0; k < N_ANT - 1; k++) begin
      slice.off[k].re = IQ_W'(line[n][at+1+2*k]);
      slice.off[k].im = IQ_W'(line[n][at+2+2*k]);
    end
    return slice;
  endfunction

  // The loop shift and the symbol flags are not in the model's tap, so the
  // bench draws them from the vector number and checks that they pass through
  function automatic vec_sb_t sb_of(int n);
    vec_sb_t sb;
    int nstreams;
    sb = '0;
    nstreams = line[n][0];
    sb.nstreams = STREAMS_W'(nstreams);
    sb.pilot.parity = 1'(line[n][1]);
    sb.pilot.tracked = 1'(line[n][2]);
    sb.pilot.mark = 1'(line[n][3]);
    sb.pilot.amp = 1'(line[n][4]);
    sb.pilot.gain = PILOT_GAIN_W'(n);
    sb.pilot.symbol_last = sb.pilot.tracked && (n % 5 == 0);
    sb.pilot.symbol_ahead = 1'(n / 3);
    sb.tone = TONE_W'(n);
    for (int m = 0; m < N_ANT; m++) begin
      sb.meta.perm[m] = ANT_IDX_W'(line[n][PERM_AT+m]);
      sb.row_qam[m] = qam_e'(line[n][QAM_AT+m]);
      sb.z[m].re = Z_W'(line[n][Z_AT+2*m]);
      sb.z[m].im = Z_W'(line[n][Z_AT+2*m+1]);
      if (m < nstreams && sb.pilot.mark) begin
        sb.pilot.codes[m] = PILOT_CODE_W'(line[n][CODE_AT+line[n][PERM_AT+m]]);
      end
    end
    return sb;
  endfunction

  function automatic vec_ahead_t ahead_of(int n);
    vec_sb_t sb;
    vec_ahead_t early;
    sb             = sb_of(n);
    early          = '0;
    early.valid    = 1'b1;
    early.tone     = sb.tone;
    early.nstreams = sb.nstreams;
    early.perm     = sb.meta.perm;
    early.tracked  = sb.pilot.tracked;
    early.parity   = sb.pilot.parity;
    return early;
  endfunction

  task automatic check_slices(int n);
    for (int p = 1; p <= N_ANT; p++) begin
      r_slice_t want;
      bit same;
      want = slice_of(n, TURNED_AT + (p - 1) * SLICE_WORDS);
      same = slice_out[p-1].rmm == want.rmm;
      for (int k = 0; k < p - 1; k++) same &= slice_out[p-1].off[k] == want.off[k];
      if (same) begin
        passed++;
      end else begin
        failed++;
        $error("section %0d vector %0d pair %0d: turned slice differs from the model", section, n,
               p);
        for (int k = 0; k < p - 1; k++) begin
          $display("  entry %0d: seen (%0d, %0d), expected (%0d, %0d)", k + 1,
                   slice_out[p-1].off[k].re, slice_out[p-1].off[k].im, want.off[k].re,
                   want.off[k].im);
        end
      end
    end
  endtask

  task automatic check_taps(int n);
    vec_sb_t sb;
    sb = sb_of(n);
    for (int p = 1; p <= N_ANT; p++) begin
      int at;
      bit want_valid;
      bit same;
      at = TAP_AT + 4 * (p - 1);
      want_valid = line[n][at] != 0;
      same = (tap_out[p-1].valid == want_valid) &&
             (tap_out[p-1].last == sb.pilot.symbol_last);
      if (want_valid) begin
        same &= (int'(tap_out[p-1].stream) == line[n][at+1]) &&
                (tap_out[p-1].slot == sb.pilot.parity) &&
                (int'(tap_out[p-1].t_re) == line[n][at+2]) &&
                (int'(tap_out[p-1].t_im) == line[n][at+3]);
      end
      if (want_valid || sb.pilot.symbol_last) begin
        same &= (tap_out[p-1].gain == sb.pilot.gain) &&
                (tap_out[p-1].ahead == sb.pilot.symbol_ahead);
      end
      if (same) begin
        passed++;
      end else begin
        failed++;
        $error("section %0d vector %0d pair %0d: tap record differs from the model", section, n, p);
        $display("  seen v=%0b last=%0b stream=%0d slot=%0b t=(%0d, %0d)", tap_out[p-1].valid,
                 tap_out[p-1].last, tap_out[p-1].stream, tap_out[p-1].slot, tap_out[p-1].t_re,
                 tap_out[p-1].t_im);
        $display("  expected v=%0b last=%0b stream=%0d slot=%0b t=(%0d, %0d)", want_valid,
                 sb.pilot.symbol_last, line[n][at+1], sb.pilot.parity, line[n][at+2],
                 line[n][at+3]);
      end
    end
  endtask

  initial begin
    string vecdir;
    string name;
    string rest;
    int fd;
    name = $sformatf("layer_tap_vectors_%0d.txt", N_ANT);
    if (!$value$plusargs("vecdir=%s", vecdir)) $fatal(1, "no +vecdir for %s", name);
    fd = $fopen({vecdir, "/", name}, "r");
    if (fd == 0 || $fscanf(fd, "%d", sections) != 1 || sections <= 0) begin
      $fatal(1, "cannot read %s", name);
    end
    for (int p = 0; p < N_ANT; p++) slice_in[p] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The table changes only between sections, with no vector in flight
    for (section = 0; section < sections; section++) begin
      if (!load(fd)) $fatal(1, "cannot read section %0d of %s", section, name);

      // One vector a clock: its look-ahead, then its store data, then the vector
      for (int c = 0; c < count + TAP_OUT + 1; c++) begin
        @(negedge clk);
        if (c - SLICE_OUT >= 0 && c - SLICE_OUT < count) check_slices(c - SLICE_OUT);
        if (c - TAP_OUT >= 0 && c - TAP_OUT < count) check_taps(c - TAP_OUT);
        ahead = (c < count) ? ahead_of(c) : '0;
        for (int p = 0; p < N_ANT; p++) begin
          slice_in[p] = (c >= 1 && c - 1 < count) ? slice_of(c - 1, SLICE_AT + p * SLICE_WORDS) :
              '0;
        end
        in_valid = (c >= ROT_PILOT_LAT) && (c - ROT_PILOT_LAT < count);
        in_sb = in_valid ? sb_of(c - ROT_PILOT_LAT) : '0;
      end
      $display("section %0d: %0d vectors", section, count);
    end
    if ($fscanf(fd, "%s", rest) == 1) $fatal(1, "%s holds more than %0d sections", name, sections);
    $fclose(fd);

    $display("RESULT: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
