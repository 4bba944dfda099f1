// RAM wrapper with one write port and one registered read port.
//
// Arrays of up to 4,096 bits are flops. Larger ones are tiled from the 1R1W
// ASAP7 register-file macros in width and depth, picking the macro whose
// tiling has the smallest placed footprint. A read and a write of the same
// address in one clock give undefined read data.
module ank_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_BITS_MAX;

  // Macro table, sizes in words, bits and nm
  localparam int unsigned MACRO_COUNT = 3;
  localparam int unsigned MACRO_DEPTH[MACRO_COUNT] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[MACRO_COUNT] = '{64, 64, 46};
  localparam int unsigned MACRO_X_NM[MACRO_COUNT] = '{8360, 8360, 6080};
  localparam int unsigned MACRO_Y_NM[MACRO_COUNT] = '{33600, 28000, 16800};
  localparam int unsigned HALO_NM = 2000;

  function automatic int unsigned best_macro();
    longint unsigned best_cost = '1;
    int unsigned best = 0;
    for (int m = 0; m < MACRO_COUNT; m++) begin
      int unsigned rows = (DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m];
      int unsigned cols = (WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m];
      int unsigned x_nm = MACRO_X_NM[m] + 2 * HALO_NM;
      int unsigned y_nm = MACRO_Y_NM[m] + 2 * HALO_NM;
      longint unsigned cost;
      cost = longint'(rows) * longint'(cols) * longint'(x_nm) * longint'(y_nm);
      if (cost < best_cost) begin
        best_cost = cost;
        best = m;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = best_macro();
  localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [COLS*TILE_WIDTH-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] rdata_wide;

    // Address split
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] rrow_r;

      assign wrow = ROW_W'(i_waddr >> TILE_ADDR_W);
      assign rrow = ROW_W'(i_raddr >> TILE_ADDR_W);

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rrow_r <= rrow;
        end
      end

      assign o_rdata = WIDTH'(rdata_wide[rrow_r]);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
      assign o_rdata = WIDTH'(rdata_wide[0]);
    end
    assign wdata_wide = (COLS * TILE_WIDTH)'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        ank_ram_1r1w_macro #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_macro (
            .i_clk  (i_clk),
            .i_we   (i_we && (wrow == ROW_W'(r))),
            .i_waddr(TILE_ADDR_W'(i_waddr)),
            .i_wdata(wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .i_re   (i_re && (rrow == ROW_W'(r))),
            .i_raddr(TILE_ADDR_W'(i_raddr)),
            .o_rdata(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH))
  else $error("ank_ram_1r1w: write address %0d beyond depth %0d", i_waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH))
  else $error("ank_ram_1r1w: read address %0d beyond depth %0d", i_raddr, DEPTH);

  a_no_collision :
  assert property (@(posedge i_clk) (i_we && i_re) |-> (i_waddr != i_raddr))
  else $error("ank_ram_1r1w: read and write of address %0d in one clock", i_raddr);
`endif

endmodule
