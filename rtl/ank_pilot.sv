// Pilot phase tracking: accumulators, the update after each tracked symbol and
// the phasor table
//
// Every pair's first stage sends one tap record a clock into the accumulators
// of its pair, stream and slot. When the build's last pair marks the last
// vector of a tracked symbol, the update sums the slot over the pairs stream by
// stream, takes each angle with one shared CORDIC, runs the loop and writes
// PILOT_PHASE. It then writes the table entry of tracked symbol G + 2 and
// clears the slot. Updates run one at a time in order of G, and their count
// gates the rotator's admission.
module ank_pilot
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tap records, pair p at index p - 1
    /* verilator lint_off UNUSEDSIGNAL */
    input pilot_tap_t [ANT_MAX-1:0] i_tap,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table entries by parity, and the updates finished since reset
    output pilot_entry_t [            1:0] o_table,
    output logic         [PILOT_CNT_W-1:0] o_updates,

    output pilot_phase_wr_t o_phase_wr,
    output logic            o_busy
);

  localparam int unsigned STREAM_W = perm_bits(N_ANT);
  localparam int unsigned FRAME = 20;
  localparam int unsigned FRAME_W = $clog2(FRAME);

  typedef logic [ANG_W-1:0] angle_t;

  // The build's last pair marks the last vector of each tracked symbol. The
  // accumulators register the records, so the request is registered with them.
  logic                    request_r;
  logic                    request_slot_r;
  logic [PILOT_GAIN_W-1:0] request_gain_r;
  logic                    request_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= 1'b0;
    end else begin
      request_r <= i_tap[N_ANT-1].last;
    end
  end

  always_ff @(posedge i_clk) begin
    request_slot_r  <= i_tap[N_ANT-1].slot;
    request_gain_r  <= i_tap[N_ANT-1].gain;
    request_ahead_r <= i_tap[N_ANT-1].ahead;
  end

  // Requests: the one running and at most one waiting
  logic                    pend_valid_r;
  logic                    pend_slot_r;
  logic [PILOT_GAIN_W-1:0] pend_gain_r;
  logic                    pend_ahead_r;
  logic                    run_valid_r;
  logic                    run_slot_r;
  logic [PILOT_GAIN_W-1:0] run_gain_r;
  logic                    run_ahead_r;
  logic                    start;
  logic                    finish;

  assign start = pend_valid_r && !run_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (request_r) begin
      pend_valid_r <= 1'b1;
    end else if (start) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_r) begin
      pend_slot_r  <= request_slot_r;
      pend_gain_r  <= request_gain_r;
      pend_ahead_r <= request_ahead_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
    end else if (start) begin
      run_valid_r <= 1'b1;
    end else if (finish) begin
      run_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      run_slot_r  <= pend_slot_r;
      run_gain_r  <= pend_gain_r;
      run_ahead_r <= pend_ahead_r;
    end
  end

  // Sum requests, one stream every FRAME clocks from the start
  logic                sum;
  logic                sum_slot;
  logic [STREAM_W-1:0] sum_stream;
  logic                sum_more_r;
  logic [STREAM_W-1:0] sum_next_r;
  logic [ FRAME_W-1:0] sum_gap_r;

  always_comb begin
    if (start) begin
      sum        = 1'b1;
      sum_slot   = pend_slot_r;
      sum_stream = '0;
    end else begin
      sum        = sum_more_r && (sum_gap_r == '0);
      sum_slot   = run_slot_r;
      sum_stream = sum_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_more_r <= 1'b0;
      sum_next_r <= '0;
      sum_gap_r  <= '0;
    end else if (sum) begin
      sum_more_r <= (32'(sum_stream) < N_ANT - 1);
      sum_next_r <= sum_stream + 1'b1;
      sum_gap_r  <= FRAME_W'(FRAME - 1);
    end else if (sum_gap_r != '0) begin
      sum_gap_r <= sum_gap_r - 1'b1;
    end
  end

  // Stream of each sum, along with the accumulators' two clocks
  logic [STREAM_W-1:0] sum_stream_d1_r;
  logic [STREAM_W-1:0] sum_stream_d2_r;

  always_ff @(posedge i_clk) begin
    sum_stream_d1_r <= sum_stream;
    sum_stream_d2_r <= sum_stream_d1_r;
  end

  logic                          c_valid;
  logic signed [PILOT_ACC_W-1:0] c_re;
  logic signed [PILOT_ACC_W-1:0] c_im;
  logic                          table_last;

  ank_pilot_acc #(
      .N_ANT(N_ANT)
  ) u_acc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tap       (i_tap[N_ANT-1:0]),
      .i_sum       (sum),
      .i_sum_slot  (sum_slot),
      .i_sum_stream(sum_stream),
      .o_sum_valid (c_valid),
      .o_c_re      (c_re),
      .o_c_im      (c_im),
      .i_clear     (finish),
      .i_clear_slot(run_slot_r)
  );

  // Angle of each stream's sum
  logic                    angle_round;
  logic                    angle_done;
  logic                    angle_found;
  logic signed [ANG_W-1:0] delta;

  ank_pilot_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(c_valid),
      .i_c_re (c_re),
      .i_c_im (c_im),
      .o_round(angle_round),
      .o_done (angle_done),
      .o_found(angle_found),
      .o_delta(delta)
  );

  // Loop phases by parity: phase_r[G mod 2] is the phase in force for tracked
  // symbol G until its update overwrites it with that of G + 2
  angle_t [         1:0][N_ANT-1:0] phase_r;

  // Loop terms of the stream in the CORDIC. We take Psi(s) and Psi(s) - Phi(s+1)
  // while the CORDIC starts, so that the loop step after it is two adds deep.
  logic   [STREAM_W-1:0]            loop_stream_r;
  angle_t                           applied_r;
  angle_t                           next_r;
  angle_t                           offset_r;
  angle_t                           applied;
  angle_t                           next_phase;

  always_comb begin
    applied    = phase_r[run_slot_r][sum_stream_d2_r] + ANG_W'(1 << (ANG_W - PH_ANG_W - 1));
    applied    = {applied[ANG_W-1-:PH_ANG_W], (ANG_W - PH_ANG_W)'(0)};
    next_phase = phase_r[!run_slot_r][sum_stream_d2_r];
  end

  always_ff @(posedge i_clk) begin
    if (c_valid) begin
      loop_stream_r <= sum_stream_d2_r;
      applied_r     <= applied;
      next_r        <= next_phase;
      offset_r      <= applied - next_phase;
    end
  end

  // Loop step: theta = Psi(s) + delta and Phi(s+2) = Phi(s+1) + ((theta - Phi(s+1)) >>> g)
  angle_t theta;
  angle_t error;
  angle_t stepped;
  angle_t loop_phase;

  always_comb begin
    theta      = applied_r + delta;
    error      = offset_r + delta;
    stepped    = angle_t'($signed(error) >>> run_gain_r);
    loop_phase = angle_found ? next_r + stepped : next_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (angle_done) begin
      phase_r[run_slot_r][loop_stream_r] <= run_ahead_r ? loop_phase : '0;
    end
  end

  pilot_phase_wr_t phase_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_wr_r <= '0;
    end else begin
      phase_wr_r.we     <= angle_done && angle_found;
      phase_wr_r.stream <= ANT_IDX_W'(loop_stream_r);
      phase_wr_r.theta  <= theta;
    end
  end

  // Phasors. The walk starts while the last stream rounds its angle, because it
  // reads that stream's phase only from its second clock on.
  logic table_start;

  assign table_start = angle_round && (32'(loop_stream_r) == N_ANT - 1);

  ank_pilot_table #(
      .N_ANT(N_ANT)
  ) u_table (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(table_start),
      .i_entry(run_slot_r),
      .i_phase(phase_r[run_slot_r]),
      .o_last (table_last),
      .o_table(o_table)
  );

  // The entry write, the slot clear and the count share one clock edge
  logic [PILOT_CNT_W-1:0] updates_r;

  assign finish = table_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      updates_r <= '0;
    end else if (finish) begin
      updates_r <= updates_r + 1'b1;
    end
  end

  assign o_updates  = updates_r;
  assign o_phase_wr = phase_wr_r;
  assign o_busy     = request_r || pend_valid_r || run_valid_r;

`ifndef SYNTHESIS
  // Slot of the next request, in order of G
  logic expect_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_slot_r <= 1'b0;
    end else if (request_r) begin
      expect_slot_r <= !request_slot_r;
    end
  end

  a_updates_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_r |-> (request_slot_r == expect_slot_r));

  // A request never finds both places taken, so G + 2 was held back
  a_request_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_r |-> !pend_valid_r || start);

  // Ownership: after the last vector of a slot's symbol has tapped, nothing taps
  // into the slot until its update has cleared it, and the entry of a slot is
  // written only by the update that owns it
  logic [1:0] owned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (i_tap[N_ANT-1].last && (i_tap[N_ANT-1].slot == 1'(s))) begin
          owned_r[s] <= 1'b1;
        end else if (finish && (run_slot_r == 1'(s))) begin
          owned_r[s] <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < N_ANT; p++) begin : g_owned
    a_no_tap_into_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tap[p].valid |-> !owned_r[i_tap[p].slot]);
  end

  a_entry_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_table.valid_r |-> run_valid_r && owned_r[run_slot_r] && (u_table.entry_r == run_slot_r));
`endif

endmodule
