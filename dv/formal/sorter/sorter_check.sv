// K-best property of ank_sorter, shared by the proof and the unit testbench
module sorter_check
  import ank_pkg::*;
#(
    parameter int unsigned LAT = SORTER_LAT
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_half,
    input  kmode_e                        i_kmode,
    input  cand_t  [LANES-1:0][B_MAX-1:0] i_cand,
    input  logic                          i_out_valid,
    input  logic                          i_out_half,
    input  cand_t  [LANES-1:0]            i_out_cand,
    output logic                          o_ok
);

  localparam int unsigned KEY_W = $bits(cand_t);
  localparam int unsigned SET = 2 * LANES * B_MAX;
  localparam int unsigned DEPTH = LAT + 1;

  typedef logic [KEY_W-1:0] key_t;

  function automatic key_t key_of(cand_t c);
    return c.valid ? {1'b0, c.ped, c.parent, c.branch} : '1;
  endfunction

  // Input window, tap d holds the input of d clocks ago
  logic   [DEPTH:1]                       tap_valid_r;
  logic   [DEPTH:1]                       tap_half_r;
  kmode_e [DEPTH:1]                       tap_kmode_r;
  cand_t  [DEPTH:1][LANES-1:0][B_MAX-1:0] tap_cand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r <= '0;
    end else begin
      tap_valid_r <= {tap_valid_r[DEPTH-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tap_half_r  <= {tap_half_r[DEPTH-1:1], i_half};
    tap_kmode_r <= {tap_kmode_r[DEPTH-1:1], i_kmode};
    tap_cand_r  <= {tap_cand_r[DEPTH-1:1], i_cand};
  end

  // Candidates of the vector that leaves now
  logic             due_valid;
  logic             due_half;
  kmode_e           due_kmode;
  key_t   [SET-1:0] vector_keys;

  assign due_valid = tap_valid_r[LAT];
  assign due_half  = tap_half_r[LAT];
  assign due_kmode = tap_kmode_r[LAT];

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned b = 0; b < B_MAX; b++) begin
        if (due_half) begin
          vector_keys[l*B_MAX+b]         = key_of(tap_cand_r[LAT+1][l][b]);
          vector_keys[(LANES+l)*B_MAX+b] = key_of(tap_cand_r[LAT][l][b]);
        end else begin
          vector_keys[l*B_MAX+b] = key_of(tap_cand_r[LAT][l][b]);
          vector_keys[(LANES+l)*B_MAX+b] = (due_kmode == KMODE_16) ?
              key_of(tap_cand_r[LAT-1][l][b]) : '1;
        end
      end
    end
  end

  // Output keys of the vector so far; ranks 0..7 of a K=16 vector are one beat old
  key_t        [2*LANES-1:0] out_keys;
  key_t        [  LANES-1:0] first_beat_r;
  int unsigned               ranked;
  int unsigned               last_rank;

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      first_beat_r[l] <= key_of(i_out_cand[l]);
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      out_keys[l]       = due_half ? first_beat_r[l] : key_of(i_out_cand[l]);
      out_keys[LANES+l] = due_half ? key_of(i_out_cand[l]) : '1;
    end
  end

  assign ranked    = (k_value(due_kmode) < LANES) ? k_value(due_kmode) : LANES;
  assign last_rank = due_half ? 2 * LANES - 1 : ranked - 1;

  // Candidate keys are unique, so the K best are exactly a list that is in
  // strict order, taken from the vector, and that leaves out only candidates
  // above its last rank. We state it without counting, which the solvers
  // handle far better.
  logic beat_ok;
  logic kept_ok;

  always_comb begin
    beat_ok = 1'b1;
    for (int unsigned l = 0; l < LANES; l++) begin
      key_t key;
      logic found;
      key   = key_of(i_out_cand[l]);
      found = 1'b0;
      for (int unsigned n = 0; n < SET; n++) begin
        found |= (vector_keys[n] == key);
      end
      if (l >= ranked) begin
        beat_ok &= !i_out_cand[l].valid;
      end else if (i_out_cand[l].valid) begin
        beat_ok &= found;
      end
      if (l > 0 && l < ranked && i_out_cand[l].valid) begin
        beat_ok &= key_of(i_out_cand[l-1]) < key;
      end
    end
    if (due_half && i_out_cand[0].valid) begin
      beat_ok &= first_beat_r[LANES-1] < key_of(i_out_cand[0]);
    end
  end

  always_comb begin
    kept_ok = 1'b1;
    if (due_half || due_kmode != KMODE_16) begin
      for (int unsigned n = 0; n < SET; n++) begin
        logic kept;
        kept = 1'b0;
        for (int unsigned r = 0; r < 2 * LANES; r++) begin
          kept |= (out_keys[r] == vector_keys[n]);
        end
        if (vector_keys[n] != '1) begin
          kept_ok &= kept || (vector_keys[n] > out_keys[last_rank]);
        end
      end
    end
  end

  assign o_ok = (i_out_valid == due_valid) &&
      (!due_valid || ((i_out_half == due_half) && beat_ok && kept_ok));

  // Checked from the first reset on
  logic armed_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b1;
    end
  end

  a_k_best :
  assert property (@(posedge i_clk) !armed_r || !i_rst_n || o_ok);

endmodule
