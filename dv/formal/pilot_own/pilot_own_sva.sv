// Pilot table and slot ownership, for simulation, bound into the core
module pilot_own_sva
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4,
    parameter int unsigned KMAX  = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Admission at the rotator, with the packet's PILOT bit and the place
    input logic i_admit,
    input logic i_tracked,
    input logic i_tone_first,
    input logic i_tone_last,
    input logic i_k16,

    // Rotator output and its phase multiply
    input logic i_rotate_valid,
    input logic i_rotate_half,
    input logic i_rotate_tracked,
    input logic i_rotate_parity,
    input logic i_phase_valid,
    input logic i_phase_tracked,
    input logic i_phase_parity,

    // ank_pilot: table writes, accumulator hits, sum requests, slot clears and the count
    input logic                                   i_table_write,
    input logic                                   i_table_entry,
    input logic [N_ANT-1:0][2*N_ANT-1:0]          i_hit,
    input logic                                   i_sum,
    input logic                                   i_sum_slot,
    input logic                                   i_clear,
    input logic                                   i_clear_slot,
    input logic [PILOT_CNT_W-1:0]                 i_updates
);

  localparam int unsigned ROTATE_LAT = rot_lat(N_ANT);
  localparam int unsigned PAIR_GAP = 2 * layer_lat(KMAX);
  // Admission to the last pair's first stage, second half included, and to
  // each pair's accumulator hit
  localparam int unsigned USE_END = ROTATE_LAT + (N_ANT - 1) * PAIR_GAP + 1;
  localparam int unsigned LAST_HIT_AT = ROTATE_LAT + (N_ANT - 1) * PAIR_GAP + PILOT_TAP_LAT;
  localparam int unsigned HISTORY = LAST_HIT_AT + 1;
  localparam int unsigned PHASORS = N_ANT + N_ANT * (N_ANT - 1) / 2;
  // The phase multiply reads the table this many clocks after admission
  localparam int unsigned PHASE_AT = ROTATE_LAT - ROT_PILOT_LAT - 1;

  typedef logic [PILOT_CNT_W-1:0] count_t;

  typedef struct packed {
    logic   valid;
    logic   tracked;
    logic   k16;
    count_t symbol;
  } age_t;

  // Tracked symbols admitted and updates cleared, as we count them
  count_t symbols_r;
  count_t done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbols_r <= '0;
      done_r    <= '0;
    end else begin
      if (i_admit && i_tracked && i_tone_last) begin
        symbols_r <= symbols_r + 1'b1;
      end
      if (i_clear) begin
        done_r <= done_r + 1'b1;
      end
    end
  end

  // Admitted vectors by age, age[d] admitted d + 1 clocks ago
  age_t admit_age;
  age_t age_r[HISTORY];

  always_comb begin
    admit_age.valid   = i_admit;
    admit_age.tracked = i_admit && i_tracked;
    admit_age.k16     = i_k16;
    admit_age.symbol  = symbols_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '{default: '0};
    end else begin
      age_r[0] <= admit_age;
      for (int d = 1; d < HISTORY; d++) begin
        age_r[d] <= age_r[d-1];
      end
    end
  end

  function automatic count_t owner(logic slot, count_t done);
    return done + count_t'(slot != done[0]);
  endfunction

  // A tracked vector of a parity between admission and its last phasor read
  logic [1:0] parity_in_use;
  // A tracked vector of the oldest uncleared symbol whose taps can still land
  logic       oldest_in_flight;

  always_comb begin
    parity_in_use = '0;
    oldest_in_flight = admit_age.tracked && (admit_age.symbol == done_r);
    if (admit_age.tracked) begin
      parity_in_use[admit_age.symbol[0]] = 1'b1;
    end
    for (int d = 0; d < HISTORY; d++) begin
      if (age_r[d].tracked && ((d < USE_END - 1) || ((d == USE_END - 1) && age_r[d].k16))) begin
        parity_in_use[age_r[d].symbol[0]] = 1'b1;
      end
      if (age_r[d].tracked && (age_r[d].symbol == done_r) && (d <= LAST_HIT_AT)) begin
        oldest_in_flight = 1'b1;
      end
    end
  end

  // Table writes of the running update
  int unsigned writes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      writes_r <= 0;
    end else if (i_table_write) begin
      writes_r <= writes_r + 1;
    end
  end

  // The rotator carries our parity, and its phase multiply reads that entry
  a_rotate_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rotate_valid && !i_rotate_half |->
      (i_rotate_tracked == age_r[ROTATE_LAT-1].tracked) &&
      (!i_rotate_tracked || (i_rotate_parity == age_r[ROTATE_LAT-1].symbol[0])))
  else $error("pilot_own: rotator output of the wrong tracked symbol");

  a_phase_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_phase_valid && i_phase_tracked |-> (i_phase_parity == age_r[PHASE_AT-1].symbol[0]))
  else $error("pilot_own: phase multiply reads entry %0d", i_phase_parity);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_updates == done_r)
  else $error("pilot_own: update count %0d, %0d slots cleared", i_updates, done_r);

  // (a) No entry is written while a vector of its parity still reads it
  a_entry_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_table_write |-> !parity_in_use[i_table_entry])
  else $error("pilot_own: entry %0d written while a vector of its symbol reads it", i_table_entry);

  // (b) A tap lands in the slot of its own symbol while that symbol owns it,
  // and a slot is cleared only after every tap of its symbol has landed
  for (genvar p = 0; p < N_ANT; p++) begin : g_hit
    localparam int unsigned HIT_AT = ROTATE_LAT + p * PAIR_GAP + PILOT_TAP_LAT;

    for (genvar k = 0; k < N_ANT; k++) begin : g_stream
      for (genvar s = 0; s < 2; s++) begin : g_slot
        a_hit_owner :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_hit[p][2*k+s] |-> age_r[HIT_AT].tracked && (age_r[HIT_AT].symbol == owner(1'(s), done_r)))
        else $error("pilot_own: pair %0d tap into slot %0d of another symbol", p + 1, s);
      end
    end
  end

  a_clear_after_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> !oldest_in_flight && (symbols_r != done_r) &&
                (writes_r + 32'(i_table_write) == PHASORS))
  else $error("pilot_own: slot %0d cleared before its taps or its entry were done", i_clear_slot);

  // (c) The first vector of tracked symbol G + 2 waits for the update of G
  a_admit_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit && i_tracked && i_tone_first |-> count_t'(symbols_r - done_r) <= count_t'(1))
  else $error("pilot_own: tracked symbol %0d admitted after %0d updates", symbols_r, done_r);

  // (d) Updates run in order of G, each after the last tap of its symbol
  a_updates_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_t'(symbols_r - done_r) <= count_t'(2))
  else $error("pilot_own: %0d tracked symbols with %0d updates", symbols_r, done_r);

  a_update_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_clear -> (i_clear_slot == done_r[0])) && (i_table_write -> (i_table_entry == done_r[0])) &&
    (i_sum -> (i_sum_slot == done_r[0])))
  else $error("pilot_own: update out of the order of G");

  a_sum_after_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sum |-> !oldest_in_flight && (symbols_r != done_r))
  else $error("pilot_own: update of slot %0d started before its taps landed", i_sum_slot);

endmodule
