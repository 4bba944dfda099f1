// Phase multiply of one antenna count against the bit-true model's vectors
module tb_rotate_phase_bench #(
    parameter int N_ANT = 4
) (
    input  logic clk,
    input  logic rst_n,
    output int   passed,
    output int   failed,
    output bit   done
);
  import ank_pkg::*;

  localparam int VECTORS_MAX = 1024;
  localparam int LAT = ROT_PILOT_LAT;

  // One line: tracked, parity, zsat in, perm, both entries, z, turned z and flag
  localparam int PERM_AT = 3;
  localparam int TABLE_AT = PERM_AT + N_ANT;
  localparam int Z_AT = TABLE_AT + 4 * N_ANT;
  localparam int OUT_AT = Z_AT + 2 * N_ANT;
  localparam int SAT_AT = OUT_AT + 2 * N_ANT;

  typedef struct {
    logic                              tracked;
    logic                              parity;
    logic                              zsat;
    logic [ANT_MAX-1:0][ANT_IDX_W-1:0] perm;
    pilot_entry_t [1:0]                table_entries;
    cplx_z_t [ANT_MAX-1:0]             z;
    cplx_z_t [ANT_MAX-1:0]             turned;
    logic                              turned_sat;
  } vector_t;

  vector_t vectors[VECTORS_MAX];
  int count;

  function automatic bit load(input string path);
    int fd;
    int words[$];
    int word;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    void'($fscanf(fd, "%d", count));
    if (count <= 0 || count > VECTORS_MAX) return 1'b0;
    for (int n = 0; n < count; n++) begin
      vector_t v;
      words.delete();
      for (int w = 0; w <= SAT_AT; w++) begin
        if ($fscanf(fd, "%d", word) != 1) return 1'b0;
        words.push_back(word);
      end
      v.tracked = 1'(words[0]);
      v.parity = 1'(words[1]);
      v.zsat = 1'(words[2]);
      v.perm = '0;
      v.table_entries = '0;
      v.z = '0;
      v.turned = '0;
      for (int m = 0; m < N_ANT; m++) begin
        v.perm[m] = ANT_IDX_W'(words[PERM_AT+m]);
        for (int e = 0; e < 2; e++) begin
          v.table_entries[e].stream[m].re = PH_W'(words[TABLE_AT+2*N_ANT*e+2*m]);
          v.table_entries[e].stream[m].im = PH_W'(words[TABLE_AT+2*N_ANT*e+2*m+1]);
        end
        v.z[m].re = Z_W'(words[Z_AT+2*m]);
        v.z[m].im = Z_W'(words[Z_AT+2*m+1]);
        v.turned[m].re = Z_W'(words[OUT_AT+2*m]);
        v.turned[m].im = Z_W'(words[OUT_AT+2*m+1]);
      end
      v.turned_sat = 1'(words[SAT_AT]);
      vectors[n]   = v;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Unit under test
  logic                       valid;
  vector_t                    current;
  cplx_z_t      [ANT_MAX-1:0] z_out;
  logic                       zsat_out;
  pilot_entry_t [        1:0] table_entries;

  // The table changes only while no vector is inside, as ank_pilot keeps it
  ank_rotate_phase #(
      .N_ANT(N_ANT)
  ) u_phase (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (valid),
      .i_z      (current.z),
      .i_zsat   (current.zsat),
      .i_tracked(current.tracked),
      .i_parity (current.parity),
      .i_perm   (current.perm),
      .i_table  (table_entries),
      .o_z      (z_out),
      .o_zsat   (zsat_out)
  );

  // Vectors at random gaps, checked LAT clocks after they were offered
  int sent;
  int checked;
  int sat_seen;
  int untracked_seen;
  int in_flight[$];
  int offered_at[$];
  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    string vecdir;
    passed = 0;
    failed = 0;
    done = 1'b0;
    sent = 0;
    checked = 0;
    sat_seen = 0;
    untracked_seen = 0;
    cycle = 0;
    valid = 1'b0;
    current = '{default: '0};
    table_entries = '0;
    if (!$value$plusargs(
            "vecdir=%s", vecdir
        ) || !load(
            $sformatf("%s/phase_vectors_%0d.txt", vecdir, N_ANT)
        )) begin
      failed++;
      $error("%0d antennas: no model vectors", N_ANT);
      done = 1'b1;
    end else begin
      @(posedge clk iff rst_n);
      while (checked < count) begin
        @(posedge clk);
        #1;
        valid = 1'b0;
        if ((sent < count) && ($urandom_range(3) != 0)) begin
          current = vectors[sent];
          table_entries = vectors[sent].table_entries;
          valid = 1'b1;
          in_flight.push_back(sent);
          offered_at.push_back(cycle);
          sent++;
        end
        if ((offered_at.size() > 0) && (cycle - offered_at[0] == LAT)) begin
          vector_t v;
          int n;
          n = in_flight.pop_front();
          void'(offered_at.pop_front());
          v = vectors[n];
          if ((z_out[N_ANT-1:0] == v.turned[N_ANT-1:0]) && (zsat_out == v.turned_sat)) begin
            passed++;
          end else begin
            failed++;
            $error("%0d antennas, vector %0d: z %p flag %0b, model %p flag %0b", N_ANT, n,
                   z_out[N_ANT-1:0], zsat_out, v.turned[N_ANT-1:0], v.turned_sat);
          end
          if (v.turned_sat && !v.zsat) sat_seen++;
          if (!v.tracked) untracked_seen++;
          checked++;
        end
      end
      if (sat_seen > 0) passed++;
      else begin
        failed++;
        $error("%0d antennas: no saturation by the phase multiply", N_ANT);
      end
      if (untracked_seen > 0) passed++;
      else begin
        failed++;
        $error("%0d antennas: no untracked vector", N_ANT);
      end
      $display("antennas %0d: %0d vectors, %0d saturated by the multiply, %0d untracked", N_ANT,
               checked, sat_seen, untracked_seen);
      done = 1'b1;
    end
  end

endmodule
