// A data register without reset whose upper bit only ever loads 0, read by a
// RAM macro whose enable is reset. Synthesis drops that bit, so the RAM's data
// pin shows 0 in the first clock after reset where the RTL shows the
// power-up value, while the RAM is not enabled.
module eq_selftest (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic        i_select,
    input  logic [ 7:0] i_addr,
    output logic [31:0] o_rdata
);

  logic       valid_r;
  logic       valid_q;
  logic [1:0] column_r;
  logic [1:0] column_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      valid_r <= i_valid;
      valid_q <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      column_r <= {1'b0, i_select};
    end
    column_q <= column_r;
  end

  fakeram7_256x32 u_sram (
      .clk    (i_clk),
      .ce_in  (valid_q),
      .we_in  (valid_q),
      .addr_in(i_addr),
      .wd_in  ({30'd0, column_q}),
      .rd_out (o_rdata)
  );

endmodule
