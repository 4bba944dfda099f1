// Output ordering and release properties of ank_out for simulation, bound into it
module out_order_sva
  import ank_pkg::*;
#(
    parameter int unsigned DEPTH   = OUT_FIFO_DEPTH,
    parameter int unsigned TDATA_W = O_TDATA_W,
    parameter int unsigned TKEEP_W = O_TKEEP_W
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_valid,
    // Only the fields that reach tuser, tlast and the release are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input llr_sb_t                 i_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [  TDATA_W-1:0] i_tdata_in,
    input logic    [  TKEEP_W-1:0] i_tkeep_in,
    input logic                    i_tvalid,
    input logic                    i_tready,
    input logic    [  TDATA_W-1:0] i_tdata,
    input logic    [  TKEEP_W-1:0] i_tkeep,
    input logic    [O_TUSER_W-1:0] i_tuser,
    input logic                    i_tlast,
    input logic                    i_credit_return,
    input logic                    i_release,
    input logic                    i_release_bank
);

  // A written beat is presented this many clocks later when nothing is ahead
  localparam int unsigned PRESENT_LAT = 3;

  typedef struct {
    logic [TDATA_W-1:0]   tdata;
    logic [TKEEP_W-1:0]   tkeep;
    logic [O_TUSER_W-1:0] tuser;
    logic                 tlast;
    longint unsigned      written;
  } beat_t;

  // Expected beats in write order
  beat_t           queue        [$];
  longint unsigned now;
  logic            pop;
  logic            head_settled;
  logic            next_settled;
  logic            head_match;
  logic            overflow_r;

  assign pop = i_tvalid && i_tready;

  always_comb begin
    head_settled = (queue.size() > 0) && (now >= queue[0].written + 64'(PRESENT_LAT));
    next_settled = (queue.size() > 1) && (now + 1 >= queue[1].written + 64'(PRESENT_LAT));
    head_match   = 1'b0;
    if (queue.size() > 0) begin
      head_match = (i_tdata == queue[0].tdata) && (i_tkeep == queue[0].tkeep) &&
                   (i_tuser == queue[0].tuser) && (i_tlast == queue[0].tlast);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue.delete();
      now        <= 0;
      overflow_r <= 1'b0;
    end else begin
      now        <= now + 1;
      overflow_r <= i_valid && (queue.size() - int'(pop) >= DEPTH);
      if (pop && (queue.size() > 0)) begin
        void'(queue.pop_front());
      end
      if (i_valid) begin
        queue.push_back('{tdata: i_tdata_in, tkeep: i_tkeep_in,
                        tuser:
                        O_TUSER_W
                        '(
                        {
                          i_sb.kauto ? i_sb.kfield : 2'd0,
                          i_sb.pilot,
                          i_sb.extr,
                          i_sb.flags.perr,
                          i_sb.flags.llr_clip,
                          i_sb.flags.ped_sat,
                          i_sb.flags.zsat,
                          i_sb.flags.rank_def,
                          i_sb.symbol,
                          i_sb.tone
                        }
                        ),
                        tlast: i_sb.last, written: now});
      end
    end
  end

  // Every beat leaves once, in write order, with its own sideband
  a_no_phantom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> (queue.size() > 0))
  else $error("out_order: beat presented with nothing written");

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> head_match)
  else $error("out_order: presented tuser %h, oldest written %h", i_tuser, queue[0].tuser);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow_r)
  else $error("out_order: beat written with %0d entries already held", DEPTH);

  // Release bound of one clock
  a_settled_presented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_settled |-> i_tvalid)
  else $error("out_order: beat waiting %0d clocks is not presented", PRESENT_LAT);

  a_next_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && next_settled |=> i_tvalid)
  else $error("out_order: gap after the head was taken");

  a_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tvalid && !i_tready |=> i_tvalid && $stable(
      i_tuser
  ) && $stable(
      i_tdata
  ))
  else $error("out_order: beat changed before it was taken");

  // Credits and bank release
  a_credit_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |=> i_credit_return)
  else $error("out_order: beat taken without a credit back");

  a_credit_only_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pop |=> !i_credit_return)
  else $error("out_order: credit back without a beat taken");

  a_release_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_sb.last |=> i_release && (i_release_bank == $past(
      i_sb.bank
  )))
  else $error("out_order: last beat of bank %0d written without a release", $past(i_sb.bank));

  a_release_only_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_sb.last) |=> !i_release)
  else $error("out_order: release without a last beat written");

endmodule
