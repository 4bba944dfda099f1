// Phasor table of pilot tracking: two entries by parity, written one phasor a
// clock from the loop phases
//
// A start walks the stream phasors P_k and then the pair phasors Q_ab of the
// build, one a clock. The first clock takes the phasor angle (-psi_k, or
// psi_b - psi_a), and the second reads the quarter-wave table and writes the
// phasor into the entry. o_last is high in the clock of the entry's last write.
// We turn P_k = conj(T(psi_k)) into T(-psi_k), which the table gives exactly,
// so every phasor takes the same path.
module ank_pilot_table
  import ank_pkg::*;
  import ank_pilot_cos::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic                                i_entry,
    input  logic         [N_ANT-1:0][ANG_W-1:0] i_phase,
    output logic                                o_last,
    output pilot_entry_t [      1:0]            o_table
);

  localparam int unsigned PAIRS = N_ANT * (N_ANT - 1) / 2;
  localparam int unsigned PHASORS = N_ANT + PAIRS;
  localparam int unsigned INDEX_W = $clog2(PILOT_PAIRS_MAX);
  localparam int unsigned STREAM_W = perm_bits(N_ANT);
  localparam int unsigned QUARTER_W = PH_ANG_W - 2;
  localparam int unsigned COS_INDEX_W = QUARTER_W + 1;
  localparam int unsigned COUNT_W = $clog2(PHASORS + 1);

  // Walk over the phasors: stream k, then pair (a, b) at its place in the entry
  logic                busy_r;
  logic                entry_r;
  logic                on_pairs_r;
  logic [ COUNT_W-1:0] left_r;
  logic [STREAM_W-1:0] a_r;
  logic [STREAM_W-1:0] b_r;
  logic [ INDEX_W-1:0] pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (left_r == COUNT_W'(1)) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      entry_r    <= i_entry;
      on_pairs_r <= 1'b0;
      left_r     <= COUNT_W'(PHASORS);
      a_r        <= '0;
      b_r        <= '0;
      pair_r     <= '0;
    end else if (busy_r) begin
      left_r <= left_r - 1'b1;
      if (!on_pairs_r) begin
        if (32'(a_r) == N_ANT - 1) begin
          on_pairs_r <= 1'b1;
          a_r        <= '0;
          b_r        <= STREAM_W'(1);
        end else begin
          a_r <= a_r + 1'b1;
        end
      end else if (32'(b_r) == N_ANT - 1) begin
        a_r    <= a_r + 1'b1;
        b_r    <= a_r + STREAM_W'(2);
        pair_r <= pair_r + INDEX_W'(ANT_MAX - N_ANT + 1);
      end else begin
        b_r    <= b_r + 1'b1;
        pair_r <= pair_r + 1'b1;
      end
    end
  end

  // Phasor angles, 12 bits
  function automatic logic [PH_ANG_W-1:0] phasor_angle(logic [ANG_W-1:0] phi);
    return PH_ANG_W'((phi + ANG_W'(1 << (ANG_W - PH_ANG_W - 1))) >> (ANG_W - PH_ANG_W));
  endfunction

  logic [PH_ANG_W-1:0] psi_a;
  logic [PH_ANG_W-1:0] psi_b;
  logic [PH_ANG_W-1:0] angle;

  always_comb begin
    psi_a = phasor_angle(i_phase[a_r]);
    psi_b = phasor_angle(i_phase[b_r]);
    angle = on_pairs_r ? psi_b - psi_a : -psi_a;
  end

  logic                valid_r;
  logic                last_r;
  logic                write_pair_r;
  logic [ INDEX_W-1:0] write_index_r;
  logic [PH_ANG_W-1:0] angle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      last_r  <= 1'b0;
    end else begin
      valid_r <= busy_r;
      last_r  <= busy_r && (left_r == COUNT_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r) begin
      angle_r       <= angle;
      write_pair_r  <= on_pairs_r;
      write_index_r <= on_pairs_r ? pair_r : INDEX_W'(a_r);
    end
  end

  // Quarter-wave table
  logic    [QUARTER_W-1:0] quarter_index;
  logic    [PILOT_COS_W:0] cos_word;
  logic    [PILOT_COS_W:0] sin_word;
  phasor_t                 phasor;

  always_comb begin
    quarter_index = angle_r[QUARTER_W-1:0];
    cos_word = {1'b0, PILOT_COS[{1'b0, quarter_index}]};
    sin_word = {1'b0, PILOT_COS[COS_INDEX_W'(PILOT_COS_LEN-1)-{1'b0, quarter_index}]};
    case (angle_r[PH_ANG_W-1-:2])
      2'd0: phasor = '{re: PH_W'(cos_word), im: PH_W'(sin_word)};
      2'd1: phasor = '{re: -PH_W'(sin_word), im: PH_W'(cos_word)};
      2'd2: phasor = '{re: -PH_W'(cos_word), im: -PH_W'(sin_word)};
      default: phasor = '{re: PH_W'(sin_word), im: -PH_W'(cos_word)};
    endcase
  end

  // Entries, angle 0 after reset
  pilot_entry_t entry_table_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_table_r[0] <= pilot_entry_zero(N_ANT);
      entry_table_r[1] <= pilot_entry_zero(N_ANT);
    end else if (valid_r) begin
      for (int unsigned k = 0; k < N_ANT; k++) begin
        if (!write_pair_r && (32'(write_index_r) == k)) begin
          entry_table_r[entry_r].stream[k] <= phasor;
        end
      end
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned b = a + 1; b < N_ANT; b++) begin
          if (write_pair_r && (32'(write_index_r) == pilot_pair(a, b))) begin
            entry_table_r[entry_r].pair[pilot_pair(a, b)] <= phasor;
          end
        end
      end
    end
  end

  assign o_table[0] = entry_table_r[0];
  assign o_table[1] = entry_table_r[1];

  assign o_last = last_r;

`ifndef SYNTHESIS
  // One walk at a time, and the walk ends on the build's last pair
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r && !valid_r);

  a_walk_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && (left_r == COUNT_W'(1)) |-> (N_ANT == 1) || (on_pairs_r
      && (32'(a_r) == N_ANT - 2) && (32'(b_r) == N_ANT - 1)
      && (32'(pair_r) == pilot_pair(
      N_ANT - 2, N_ANT - 1
  ))));
`endif

endmodule
