// Beat buffer of the DMA: a 1R1W RAM FIFO with a two-entry head queue.
//
// Beats are written into the RAM as they arrive and read out ahead of use
// into a small queue, so the head is presented without a gap at one beat a
// clock. The RAM's read register serves as a third place: while the queue is
// empty, the head is taken straight from the RAM in the clock after its read.
module ank_job_land #(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned WIDTH   = 512,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 4)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push,
    input logic [WIDTH-1:0] i_data,

    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_pop,

    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned QUEUE_DEPTH = 2;

  // RAM side
  logic [ ADDR_W-1:0] wptr_r;
  logic [ ADDR_W-1:0] rptr_r;
  logic [   ADDR_W:0] ram_count_r;
  logic               ram_read;
  logic [  WIDTH-1:0] ram_rdata;

  // Head queue
  logic [  WIDTH-1:0] queue_r       [QUEUE_DEPTH];
  logic [        1:0] queue_count_r;
  logic               inflight_r;
  logic               pop;
  logic [        1:0] after_pop;
  logic [COUNT_W-1:0] count_r;

  ank_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(wptr_r),
      .i_wdata(i_data),
      .i_re   (ram_read),
      .i_raddr(rptr_r),
      .o_rdata(ram_rdata)
  );

  assign o_valid = (queue_count_r != 2'd0) || inflight_r;
  assign o_data = (queue_count_r != 2'd0) ? queue_r[0] : ram_rdata;
  assign pop = i_pop && o_valid;

  // Read ahead while the queue and the beat in flight leave room for one more
  assign after_pop = queue_count_r + 2'(inflight_r) - 2'(pop);
  assign ram_read = (ram_count_r != '0) && (after_pop <= 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r        <= '0;
      rptr_r        <= '0;
      ram_count_r   <= '0;
      queue_count_r <= '0;
      inflight_r    <= 1'b0;
      count_r       <= '0;
    end else begin
      if (i_push) begin
        wptr_r <= (32'(wptr_r) == DEPTH - 1) ? '0 : wptr_r + ADDR_W'(1);
      end
      if (ram_read) begin
        rptr_r <= (32'(rptr_r) == DEPTH - 1) ? '0 : rptr_r + ADDR_W'(1);
      end
      ram_count_r   <= ram_count_r + (ADDR_W + 1)'(i_push) - (ADDR_W + 1)'(ram_read);
      queue_count_r <= after_pop;
      inflight_r    <= ram_read;
      count_r       <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  // Queue contents: the queued beats then the RAM beat, less the popped head
  logic [WIDTH-1:0] first;
  logic [WIDTH-1:0] second;

  assign first  = (queue_count_r != 2'd0) ? queue_r[0] : ram_rdata;
  assign second = (queue_count_r == 2'd2) ? queue_r[1] : ram_rdata;

  always_ff @(posedge i_clk) begin
    queue_r[0] <= pop ? second : first;
    queue_r[1] <= pop ? ram_rdata : second;
  end

  // Beats held, kept in a register of its own to keep the sum off the ready paths
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (32'(ram_count_r) < DEPTH));

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ram_count_r) <= DEPTH);

  a_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= 2'(QUEUE_DEPTH));

  a_count_is_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(count_r) == 32'(ram_count_r) + 32'(queue_count_r) + 32'(inflight_r));

  a_pop_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_pop |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
