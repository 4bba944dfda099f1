// Proof harness of the output FIFO at a small depth
module out_fifo_formal (
    input logic i_clk,
    input logic i_push_request,
    input logic i_ready
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned WIDTH = 8;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 3);

  logic               started_r = 1'b0;
  logic               checking_r = 1'b0;
  logic               push;
  logic               valid;
  logic [  WIDTH-1:0] data;
  logic [LEVEL_W-1:0] level;
  logic               pop;

  // Writes only against a free entry, as the credits allow
  assign push = i_push_request && (level < LEVEL_W'(DEPTH)) && started_r;
  assign pop  = valid && i_ready && started_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    checking_r <= started_r;
  end

  // Sequence numbers in, sequence numbers expected out
  logic [WIDTH-1:0] pushed_r = '0;
  logic [WIDTH-1:0] popped_r = '0;
  logic [WIDTH-1:0] old_pushed_r = '0;
  logic [      1:0] push_delay_r = '0;

  always_ff @(posedge i_clk) begin
    pushed_r     <= pushed_r + WIDTH'(push);
    popped_r     <= popped_r + WIDTH'(pop);
    push_delay_r <= {push_delay_r[0], push};
    old_pushed_r <= old_pushed_r + WIDTH'(push_delay_r[1]);
  end

  ank_out_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(started_r),
      .i_push (push),
      .i_data (pushed_r),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data),
      .o_level(level)
  );

  // Beats taken on consecutive clocks
  logic [2:0] streak_r = '0;

  always_ff @(posedge i_clk) begin
    streak_r <= pop ? streak_r + ((streak_r == '1) ? 3'd0 : 3'd1) : '0;
  end

  // Held beat of the previous clock
  logic             stalled_r = 1'b0;
  logic [WIDTH-1:0] held_r = '0;

  always_ff @(posedge i_clk) begin
    stalled_r <= valid && !i_ready && started_r;
    held_r    <= data;
  end

  always_ff @(posedge i_clk) begin
    if (checking_r) begin
      // in order, nothing lost or duplicated
      assert (!pop || (data == popped_r));
      // a beat written three clocks ago or earlier is presented
      assert ((old_pushed_r == popped_r) || valid);
      // nothing presented that was not written
      assert (!valid || (pushed_r != popped_r));
      // valid and data hold while stalled
      assert (!stalled_r || (valid && (data == held_r)));
      // never more entries than the writer was allowed
      assert (level <= LEVEL_W'(DEPTH));

      // reachable corners
      cover (level == LEVEL_W'(DEPTH));
      cover (stalled_r && pop && (WIDTH'(pushed_r - popped_r) >= WIDTH'(3)));
      cover (streak_r == 3'(DEPTH + 2));
    end
  end

endmodule
