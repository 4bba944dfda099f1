// Proof harness of output ordering and release, on ank_out or on its FIFO alone
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs and free inputs outside the properties are left open
module fv_out_order
  import ank_pkg::*;
#(
    parameter bit          WHOLE_OUT  = 1'b1,
    parameter int unsigned FIFO_DEPTH = 4
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_offer,
    input logic    i_ready,
    input llr_sb_t i_sb
);

  localparam int unsigned DEPTH = FIFO_DEPTH;
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 3;
  localparam int unsigned CREDIT_COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned FIFO_LEVEL_W = $clog2(DEPTH + 3);

  // A beat written into an empty FIFO is presented three clocks later, after
  // the RAM write, the read into the head queue and the head register load
  localparam int unsigned PRESENT_LAT = 3;

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Admission against credits, as the rotator does. We push in the admission
  // clock because any pipeline latency would only delay the push.
  logic [CREDIT_COUNT_W-1:0] credits_r;
  logic                      push;
  logic                      pop;
  logic                      valid;
  logic                      credit_return;

  assign push = i_rst_n && i_offer && (credits_r != '0);
  assign pop  = valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= CREDIT_COUNT_W'(DEPTH);
    end else begin
      credits_r <= credits_r - CREDIT_COUNT_W'(push) + CREDIT_COUNT_W'(credit_return);
    end
  end

  // Sequence numbers: pushed, popped, and pushed at least PRESENT_LAT clocks ago
  logic [COUNT_W-1:0] pushed_r;
  logic [COUNT_W-1:0] popped_r;
  logic [COUNT_W-1:0] pushed_history_r[PRESENT_LAT-1];
  logic [COUNT_W-1:0] settled;
  logic [COUNT_W-1:0] settled_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
      popped_r <= '0;
      for (int d = 0; d < PRESENT_LAT - 1; d++) begin
        pushed_history_r[d] <= '0;
      end
    end else begin
      pushed_r <= pushed_r + COUNT_W'(push);
      popped_r <= popped_r + COUNT_W'(pop);
      pushed_history_r[0] <= pushed_r;
      for (int d = 1; d < PRESENT_LAT - 1; d++) begin
        pushed_history_r[d] <= pushed_history_r[d-1];
      end
    end
  end

  assign settled      = pushed_history_r[PRESENT_LAT-2];
  assign settled_next = pushed_history_r[PRESENT_LAT-3];

  // Each beat carries its sequence number and its last flag as a tag
  localparam int unsigned TAG_W = COUNT_W + 1;

  logic [TAG_W-1:0] tag_in;
  logic [TAG_W-1:0] tag_out;
  logic             last_out;
  logic             release_valid;
  logic             release_bank;

  assign tag_in = {i_sb.last, pushed_r};

  if (WHOLE_OUT) begin : g_out
    llr_sb_t                 sb;
    logic    [O_TDATA_W-1:0] tdata;
    logic    [O_TKEEP_W-1:0] tkeep;
    logic    [O_TUSER_W-1:0] tuser;
    logic                    ev_vector_out;
    logic                    ev_packet_done;
    logic                    ev_ped_sat;
    logic                    ev_llr_clip;
    logic                    ev_stall;
    logic                    ev_auto_k4;
    logic                    ev_auto_k16;
    logic                    empty;

    // Tag in the tone and the low symbol bits. The LLRs and the stream
    // settings are tied to zero so that the byte formatting folds away, since
    // only the tag, tlast and the bank reach the properties.
    always_comb begin
      sb        = '0;
      sb.bank   = i_sb.bank;
      sb.last   = i_sb.last;
      sb.tone   = TONE_W'(tag_in);
      sb.symbol = SYMBOL_W'((TONE_W + TAG_W)'(tag_in) >> TONE_W);
    end

    ank_out #(
        .FIFO_DEPTH(FIFO_DEPTH)
    ) u_dut (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_valid         (push),
        .i_llr           ('0),
        .i_sb            (sb),
        .o_llr_tvalid    (valid),
        .i_llr_tready    (i_ready),
        .o_llr_tdata     (tdata),
        .o_llr_tkeep     (tkeep),
        .o_llr_tuser     (tuser),
        .o_llr_tlast     (last_out),
        .o_credit_return (credit_return),
        .o_release       (release_valid),
        .o_release_bank  (release_bank),
        .o_ev_vector_out (ev_vector_out),
        .o_ev_packet_done(ev_packet_done),
        .o_ev_ped_sat    (ev_ped_sat),
        .o_ev_llr_clip   (ev_llr_clip),
        .o_ev_stall      (ev_stall),
        .o_ev_auto_k4    (ev_auto_k4),
        .o_ev_auto_k16   (ev_auto_k16),
        .o_empty         (empty)
    );

    assign tag_out = TAG_W'(tuser);

    // The FIFO never holds more than its depth
    always_comb begin
      if (started_r && i_rst_n) begin
        assert (u_dut.level <= FIFO_LEVEL_W'(DEPTH));
        assert (empty == (pushed_r == popped_r));
      end
    end

  end else begin : g_fifo
    logic [FIFO_LEVEL_W-1:0] level;
    logic [       TAG_W-1:0] data_out;
    logic                    credit_r;
    logic                    release_r;
    logic                    release_bank_r;

    ank_out_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(TAG_W)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (push),
        .i_data (tag_in),
        .o_valid(valid),
        .i_ready(i_ready),
        .o_data (data_out),
        .o_level(level)
    );

    // Credit and release as ank_out registers them
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r       <= 1'b0;
        release_r      <= 1'b0;
        release_bank_r <= 1'b0;
      end else begin
        credit_r       <= pop;
        release_r      <= push && i_sb.last;
        release_bank_r <= i_sb.bank;
      end
    end

    assign tag_out       = data_out;
    assign last_out      = data_out[TAG_W-1];
    assign credit_return = credit_r;
    assign release_valid = release_r;
    assign release_bank  = release_bank_r;

    // The FIFO never holds more than its depth
    always_comb begin
      if (started_r && i_rst_n) begin
        assert (level <= FIFO_LEVEL_W'(DEPTH));
        assert (u_dut.ram_level_r <= ($clog2(DEPTH) + 1)'(DEPTH));
        assert (level == FIFO_LEVEL_W'(pushed_r - popped_r));
      end
    end
  end

  // Order: every beat leaves once, in the order it came, with its own tlast
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] settled_held;

  assign held         = pushed_r - popped_r;
  assign settled_held = settled - popped_r;

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (held <= COUNT_W'(DEPTH));
      if (valid) begin
        assert (held != '0);
        assert (tag_out[COUNT_W-1:0] == popped_r);
        assert (last_out == tag_out[TAG_W-1]);
      end
    end
  end

  // Release bound: a beat that has waited PRESENT_LAT clocks is presented,
  // so it is taken in the first clock ready is high, and the beat behind it
  // is presented in the next clock
  always_comb begin
    if (started_r && i_rst_n && (settled_held != '0) && !settled_held[COUNT_W-1]) begin
      assert (valid);
    end
  end

  logic pop_prev_r = 1'b0;
  logic next_settled_r = 1'b0;

  always_ff @(posedge i_clk) begin
    pop_prev_r     <= i_rst_n && pop;
    next_settled_r <= i_rst_n && ((settled_next - popped_r) >= COUNT_W'(2));
  end

  always_comb begin
    if (i_rst_n && pop_prev_r && next_settled_r) begin
      assert (valid);
    end
  end

  // Held while stalled
  logic [TAG_W-1:0] tag_prev_r;
  logic             stall_prev_r = 1'b0;

  always_ff @(posedge i_clk) begin
    tag_prev_r   <= tag_out;
    stall_prev_r <= i_rst_n && valid && !i_ready;
  end

  always_comb begin
    if (i_rst_n && stall_prev_r) begin
      assert (valid);
      assert (tag_out == tag_prev_r);
    end
  end

  // Credits: one back per beat taken, never more than the depth
  logic pop_credit_r = 1'b0;
  logic push_last_r = 1'b0;
  logic push_bank_r;

  always_ff @(posedge i_clk) begin
    pop_credit_r <= i_rst_n && pop;
    push_last_r  <= i_rst_n && push && i_sb.last;
    push_bank_r  <= i_sb.bank;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (credit_return == pop_credit_r);
      assert (credits_r <= CREDIT_COUNT_W'(DEPTH));
      assert (32'(credits_r) + 32'(held) + 32'(credit_return) == DEPTH);
    end
  end

  // The bank is released in the clock after the packet's last beat is written
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (release_valid == push_last_r);
      if (release_valid) begin
        assert (release_bank == push_bank_r);
      end
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (started_r && i_rst_n) begin
      cover ((held == COUNT_W'(DEPTH)) && stall_prev_r);
      cover (i_offer && (credits_r == '0));
      cover (pop_prev_r && next_settled_r && pop);
      cover (release_valid && stall_prev_r);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
