// Two-word stand-in for the one-port RAM wrapper, used by the ownership proof only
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

  localparam int unsigned WORDS = 2;

  logic [WIDTH-1:0] mem[WORDS];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem[i_addr[0]] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      rdata_r <= mem[i_addr[0]];
    end
  end

  assign o_rdata = rdata_r;

  // The harness keeps every tone below WORDS
  always_comb begin
    if (i_en) begin
      assert (32'(i_addr) < WORDS);
    end
  end

endmodule
