// First-word-fall-through FIFO on a 1R1W RAM with a two-entry head queue
//
// Entries are written into the RAM and read ahead into a head queue of two
// registers, so the RAM's one-clock read latency is hidden. A read is issued
// whenever the queue, counting the read in flight and the beat that leaves
// this clock, would still have room for it. At full rate one beat leaves and
// one lands every clock, and after a stall the second queue entry is
// presented on the clock after the head is taken.
module ank_out_fifo #(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 3)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int unsigned HEAD_DEPTH = 2;

  logic [ADDR_W-1:0] write_ptr_r;
  logic [ADDR_W-1:0] read_ptr_r;
  logic [  ADDR_W:0] ram_level_r;
  logic              in_flight_r;
  logic [       1:0] head_level_r;
  logic [ WIDTH-1:0] head_r         [HEAD_DEPTH];
  logic [ WIDTH-1:0] ram_rdata;
  logic              pop;
  logic              issue;
  logic [       1:0] head_after_pop;

  assign o_valid = (head_level_r != 2'd0);
  assign o_data = head_r[0];
  assign pop = o_valid && i_ready;
  assign head_after_pop = head_level_r - 2'(pop);
  assign issue = (ram_level_r != '0) && ((head_after_pop + 2'(in_flight_r)) < 2'(HEAD_DEPTH));
  assign o_level = LEVEL_W'(ram_level_r) + LEVEL_W'(in_flight_r) + LEVEL_W'(head_level_r);

  ank_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(write_ptr_r),
      .i_wdata(i_data),
      .i_re   (issue),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata)
  );

  // Pointers and levels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      ram_level_r  <= '0;
      in_flight_r  <= 1'b0;
      head_level_r <= '0;
    end else begin
      write_ptr_r  <= write_ptr_r + ADDR_W'(i_push);
      read_ptr_r   <= read_ptr_r + ADDR_W'(issue);
      ram_level_r  <= ram_level_r + (ADDR_W + 1)'(i_push) - (ADDR_W + 1)'(issue);
      in_flight_r  <= issue;
      head_level_r <= head_after_pop + 2'(in_flight_r);
    end
  end

  // Head queue
  always_ff @(posedge i_clk) begin
    if (pop) begin
      head_r[0] <= head_r[1];
    end
    if (in_flight_r) begin
      head_r[head_after_pop[0]] <= ram_rdata;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> ram_level_r < (ADDR_W + 1)'(DEPTH))
  else $error("ank_out_fifo: write into a full RAM");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> ram_level_r != '0)
  else $error("ank_out_fifo: read from an empty RAM");

  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_level_r + 2'(in_flight_r) <= 2'(HEAD_DEPTH))
  else $error("ank_out_fifo: head queue overrun");

  a_no_same_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && issue |-> write_ptr_r != read_ptr_r)
  else $error("ank_out_fifo: read and write of one address in one clock");

  // Release bound: with a second beat queued or landing, it follows on the next clock
  a_release_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop && ((head_level_r == 2'd2) || in_flight_r) |=> o_valid)
  else $error("ank_out_fifo: gap after the head was taken");

  a_stable_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("ank_out_fifo: head changed while stalled");
`endif

endmodule
