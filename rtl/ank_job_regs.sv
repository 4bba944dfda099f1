// Ring registers of the DMA on APB, with the head, tail and fetch pointers.
//
// ank_regs owns the APB response and takes our read data and error in the
// setup clock of an access. We decide a refusal in that clock too and keep it
// for the access clock, where accepted writes land. During a soft reset
// ENABLE is held clear. From the first clock of the data path reset to the end
// of the soft reset RING_TAIL and RING_FETCH follow RING_HEAD, which cancels
// every job that has not retired.
module ank_job_regs
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB, observed
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_ext_rdata,
    output logic                  o_ext_err,

    // Soft reset
    input logic i_soft_req,
    input logic i_soft_rst,

    // Job progress
    input logic                 i_fetch_advance,
    input logic                 i_retire,
    input logic [JOB_PTR_W-1:0] i_jobs,
    input logic                 i_busy,

    // Ring state
    output logic                   o_enable,
    output logic [BEAT_ADDR_W-1:0] o_base,
    output logic [ RING_IDX_W-1:0] o_head,
    output logic [ RING_IDX_W-1:0] o_fetch,
    output logic                   o_ring_empty,
    output logic                   o_issue_stop
);

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_SIZE = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_HEAD = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_TAIL = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_CTRL = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_FETCH = 12'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOB_STATUS = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:6] RING_WINDOW = ADDR_RING_BASE_LO[APB_ADDR_W-1:6];

  localparam int unsigned BASE_LO_W = 32 - BEAT_LOG2;
  localparam int unsigned BASE_HI_W = BEAT_ADDR_W - BASE_LO_W;
  localparam int unsigned JOB_STATUS_BUSY = 8;

  // APB phases
  logic setup;
  logic write_access;
  logic in_window;

  assign setup = i_psel && !i_penable;
  assign write_access = i_psel && i_penable && i_pwrite;
  assign in_window = (i_paddr[APB_ADDR_W-1:6] == RING_WINDOW);

  // State
  logic [BEAT_ADDR_W-1:0] base_r;
  logic [ RING_IDX_W-1:0] size_r;
  logic [ RING_IDX_W-1:0] head_r;
  logic [ RING_IDX_W-1:0] head_nxt;
  logic [ RING_IDX_W-1:0] tail_r;
  logic [ RING_IDX_W-1:0] tail_next;
  logic [ RING_IDX_W-1:0] fetch_r;
  logic                   enable_r;
  logic                   refused_r;
  logic                   cancelled_r;

  // Decode and refusals in the setup clock
  logic                   mapped;
  logic                   refused;
  logic                   locked;

  always_comb begin
    unique case (i_paddr)
      ADDR_RING_BASE_LO, ADDR_RING_BASE_HI, ADDR_RING_SIZE, ADDR_RING_HEAD, ADDR_RING_TAIL,
      ADDR_RING_CTRL, ADDR_RING_FETCH, ADDR_JOB_STATUS:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // Every unretired job is cancelled at the end of a soft reset, so the ring
  // may be moved during its drain
  assign locked = enable_r || (i_busy && !i_soft_req);

  always_comb begin
    refused = 1'b0;
    if (i_pwrite) begin
      unique case (i_paddr)
        ADDR_RING_BASE_LO, ADDR_RING_BASE_HI, ADDR_RING_SIZE: refused = locked;
        ADDR_RING_HEAD: refused = (i_pwdata[RING_IDX_W-1:0] > size_r);
        ADDR_RING_CTRL: refused = i_pwdata[0] && i_soft_req;
        default: refused = 1'b0;
      endcase
    end
  end

  assign o_ext_err = setup && in_window && (!mapped || refused);

  always_comb begin
    o_ext_rdata = '0;
    if (setup && !i_pwrite) begin
      unique case (i_paddr)
        ADDR_RING_BASE_LO: o_ext_rdata = {base_r[BASE_LO_W-1:0], BEAT_LOG2'(0)};
        ADDR_RING_BASE_HI: o_ext_rdata = APB_DATA_W'(base_r[BEAT_ADDR_W-1:BASE_LO_W]);
        ADDR_RING_SIZE: o_ext_rdata = APB_DATA_W'(size_r);
        ADDR_RING_HEAD: o_ext_rdata = APB_DATA_W'(head_r);
        ADDR_RING_TAIL: o_ext_rdata = APB_DATA_W'(tail_r);
        ADDR_RING_CTRL: o_ext_rdata = APB_DATA_W'(enable_r);
        ADDR_RING_FETCH: o_ext_rdata = APB_DATA_W'(fetch_r);
        ADDR_JOB_STATUS: begin
          o_ext_rdata[JOB_PTR_W-1:0]   = i_jobs;
          o_ext_rdata[JOB_STATUS_BUSY] = i_busy;
        end
        default: o_ext_rdata = '0;
      endcase
    end
  end

  // Writes in the access clock
  logic write_ok;
  logic write_base_lo;
  logic write_base_hi;
  logic write_size;
  logic write_head;
  logic write_ctrl;

  assign write_ok = write_access && !refused_r;
  assign write_base_lo = write_ok && (i_paddr == ADDR_RING_BASE_LO);
  assign write_base_hi = write_ok && (i_paddr == ADDR_RING_BASE_HI);
  assign write_size = write_ok && (i_paddr == ADDR_RING_SIZE);
  assign write_head = write_ok && (i_paddr == ADDR_RING_HEAD);
  assign write_ctrl = write_ok && (i_paddr == ADDR_RING_CTRL);

  // A new ring size starts the ring over at slot 0
  always_comb begin
    head_nxt = head_r;
    if (write_size) begin
      head_nxt = '0;
    end else if (write_head) begin
      head_nxt = i_pwdata[RING_IDX_W-1:0];
    end
  end

  assign tail_next = (tail_r == size_r) ? '0 : tail_r + RING_IDX_W'(1);

  logic soft_write;

  assign soft_write = write_access && (i_paddr == ADDR_CTRL) && i_pwdata[0];

  // Cancel: from the first clock of the data path reset to the end of the soft reset
  logic follow_head;

  assign follow_head = i_soft_rst || (i_soft_req && cancelled_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r      <= '0;
      size_r      <= '0;
      head_r      <= '0;
      tail_r      <= '0;
      fetch_r     <= '0;
      enable_r    <= 1'b0;
      refused_r   <= 1'b0;
      cancelled_r <= 1'b0;
    end else begin
      refused_r   <= setup && refused;
      cancelled_r <= i_soft_req && (cancelled_r || i_soft_rst || write_size);

      if (write_base_lo) begin
        base_r[BASE_LO_W-1:0] <= i_pwdata[APB_DATA_W-1:BEAT_LOG2];
      end
      if (write_base_hi) begin
        base_r[BEAT_ADDR_W-1:BASE_LO_W] <= i_pwdata[BASE_HI_W-1:0];
      end
      if (write_size) begin
        size_r <= i_pwdata[RING_IDX_W-1:0];
      end
      head_r <= head_nxt;

      if (i_soft_req || soft_write) begin
        enable_r <= 1'b0;
      end else if (write_ctrl) begin
        enable_r <= i_pwdata[0];
      end

      if (follow_head || write_size) begin
        tail_r  <= head_nxt;
        fetch_r <= head_nxt;
      end else begin
        if (i_retire) begin
          tail_r <= tail_next;
        end
        if (i_fetch_advance) begin
          fetch_r <= (fetch_r == size_r) ? '0 : fetch_r + RING_IDX_W'(1);
        end
      end
    end
  end

  assign o_enable = enable_r;
  assign o_base = base_r;
  assign o_head = head_r;
  assign o_fetch = fetch_r;
  assign o_ring_empty = i_retire && !follow_head && (tail_next == head_r) && (i_jobs == JOB_PTR_W'(1));

  // Address issue stops from the clock after a SOFT_RESET write's access
  // clock, the first clock of i_soft_req, to one clock after the soft reset.
  // We decode the write ourselves so the stop comes from a register and not
  // through the arbitration and W paths from i_soft_req.
  logic issue_stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_stop_r <= 1'b0;
    end else begin
      issue_stop_r <= i_soft_req || (write_access && (i_paddr == ADDR_CTRL) && i_pwdata[0]);
    end
  end

  assign o_issue_stop = issue_stop_r;

`ifndef SYNTHESIS
  // Ring distance, without a divide
  function automatic int unsigned ring_distance(
      logic [RING_IDX_W-1:0] from, logic [RING_IDX_W-1:0] to, logic [RING_IDX_W-1:0] size);
    return (to >= from) ? int'(to) - int'(from) : int'(to) + int'(size) + 1 - int'(from);
  endfunction

  a_tail_not_past_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_req)
                   i_retire |-> (i_jobs != '0) && (tail_r != fetch_r));

  a_fetch_not_past_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_req)
                   i_fetch_advance |-> (fetch_r != head_r));

  a_jobs_match_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_req || follow_head)
                   (32'(i_jobs) == ring_distance(
      tail_r, fetch_r, size_r
  )));

  a_no_fetch_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_advance |-> enable_r);

  a_stop_covers_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_req |-> issue_stop_r);

  a_enable_clear_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_req |=> !enable_r);
`endif

endmodule
