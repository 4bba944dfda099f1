// One-port RAM wrapper with a registered read.
//
// Arrays of up to 4,096 bits are flops. Larger ones are tiled from the
// one-port ASAP7 SRAM macros in width and depth, and we pick the macro whose
// tiling has the smallest placed footprint, counting the placement halo. The
// read data is valid in the clock after a read and undefined after a write.
module ank_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_BITS_MAX;

  // Macro table, sizes in words, bits and nm
  localparam int unsigned MACRO_COUNT = 9;
  localparam int unsigned MACRO_DEPTH[MACRO_COUNT] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int unsigned MACRO_WIDTH[MACRO_COUNT] = '{39, 256, 34, 32, 64, 256, 28, 25, 21};
  localparam int unsigned MACRO_X_NM[MACRO_COUNT] = '{
      20330,
      33250,
      8930,
      8360,
      16720,
      33250,
      14630,
      13110,
      5510
  };
  localparam int unsigned MACRO_Y_NM[MACRO_COUNT] = '{
      166600,
      84000,
      42000,
      42000,
      21600,
      46800,
      6000,
      6000,
      11200
  };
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
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [COLS*TILE_WIDTH-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] rdata_wide;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(i_addr >> TILE_ADDR_W);

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_r <= row;
        end
      end
    end else begin : g_one_row
      assign row   = '0;
      assign row_r = '0;
    end
    assign tile_addr  = TILE_ADDR_W'(i_addr);
    assign wdata_wide = (COLS * TILE_WIDTH)'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        ank_ram_sp_macro #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (i_en && (row == ROW_W'(r))),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .o_rdata(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign o_rdata = WIDTH'(rdata_wide[row_r]);
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("ank_ram_sp: address %0d beyond depth %0d", i_addr, DEPTH);

`endif

endmodule
