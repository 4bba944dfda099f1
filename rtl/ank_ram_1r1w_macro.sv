// One tile of a 1R1W RAM: the ASAP7 register-file macro of the given size
module ank_ram_1r1w_macro #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_regfile (
        .wclk     (i_clk),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ('1),
        .rclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_regfile (
        .wclk     (i_clk),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ('1),
        .rclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_regfile (
        .wclk     (i_clk),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ('1),
        .rclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata)
    );
  end else begin : g_no_macro
    $error("ank_ram_1r1w_macro: no register-file macro of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
