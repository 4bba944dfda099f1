// Two-entry context queue with the noise derivation behind it.
//
// Committed contexts enter at the tail and leave at the head when an H packet
// takes one. The derivation unit works through the entries in order, and an
// entry is marked derived when its results are written back. Only a derived
// head is offered to the H intake.
module ank_ctx_queue
  import ank_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_push,
    input  ctx_t           i_ctx,
    input  logic           i_pop,
    output logic     [1:0] o_level,
    output logic           o_head_valid,
    output ctx_der_t       o_head,
    output logic           o_busy
);

  localparam int unsigned DEPTH = CTX_QUEUE_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  ctx_der_t    [     DEPTH-1:0] entry_r;
  logic        [     PTR_W-1:0] head_r;
  logic        [   LEVEL_W-1:0] level_r;
  logic        [   LEVEL_W-1:0] derived_r;
  logic        [     PTR_W-1:0] derive_slot_r;

  // Noise derivation
  logic                         derive_start;
  logic                         derive_busy;
  logic                         derive_done;
  logic        [ SQRT_N0_W-1:0] sqrt_n0;
  logic        [INV_MANT_W-1:0] inv_mant;
  logic signed [     EXP_W-1:0] inv_exp;
  logic                         n0_zero;
  logic        [   KCODE_W-1:0] l_n0;
  logic        [  KLIMIT_W-1:0] limit;
  logic        [     PTR_W-1:0] next_slot;

  assign next_slot = PTR_W'(head_r + PTR_W'(derived_r));
  assign derive_start = !derive_busy && !derive_done && (derived_r < level_r);

  ank_noise_derive u_derive (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (derive_start),
      .i_n0      (entry_r[next_slot].cfg.n0),
      .i_tones_m1(entry_r[next_slot].cfg.tones_m1),
      .i_share16 (entry_r[next_slot].cfg.share16),
      .o_busy    (derive_busy),
      .o_done    (derive_done),
      .o_sqrt_n0 (sqrt_n0),
      .o_inv_mant(inv_mant),
      .o_inv_exp (inv_exp),
      .o_n0_zero (n0_zero),
      .o_l_n0    (l_n0),
      .o_limit   (limit)
  );

  // Queue pointers
  logic             push;
  logic             pop;
  logic [PTR_W-1:0] tail;

  assign push = i_push && (level_r < LEVEL_W'(DEPTH));
  assign pop  = i_pop && (derived_r != '0);
  assign tail = PTR_W'(head_r + PTR_W'(level_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      level_r <= '0;
      derived_r <= '0;
      derive_slot_r <= '0;
    end else begin
      if (pop) begin
        head_r <= head_r + PTR_W'(1);
      end
      level_r   <= level_r + LEVEL_W'(push) - LEVEL_W'(pop);
      derived_r <= derived_r + LEVEL_W'(derive_done) - LEVEL_W'(pop);
      if (derive_start) begin
        derive_slot_r <= next_slot;
      end
    end
  end

  // Entry data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
    end else begin
      if (push) begin
        entry_r[tail].cfg <= i_ctx;
        entry_r[tail].cut <= '0;
      end
      if (derive_done) begin
        entry_r[derive_slot_r].sqrt_n0  <= sqrt_n0;
        entry_r[derive_slot_r].inv_mant <= inv_mant;
        entry_r[derive_slot_r].inv_exp  <= inv_exp;
        entry_r[derive_slot_r].n0_zero  <= n0_zero;
        entry_r[derive_slot_r].l_n0     <= l_n0;
        entry_r[derive_slot_r].limit    <= limit;
      end
    end
  end

  assign o_level = 2'(level_r);
  assign o_head_valid = (derived_r != '0);
  assign o_head = entry_r[head_r];
  assign o_busy = derive_busy || derive_done;

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (level_r < LEVEL_W'(DEPTH)));

  a_pop_only_derived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_derived_within_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) derived_r <= level_r);
`endif

endmodule
