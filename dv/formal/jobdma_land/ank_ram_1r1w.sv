// Stand-in for the 1R1W RAM wrapper, used by the prior reader proof only. No
// property reads the data, so the stand-in holds none and returns zeros.
/* verilator lint_off UNUSEDSIGNAL */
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

  assign o_rdata = '0;

endmodule
