// AXI4-Stream transfer rules at one port
module tb_axis_rules #(
    parameter int unsigned WIDTH = 8,
    parameter string       NAME  = "axis"
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_off,
    input logic             i_valid,
    input logic             i_ready,
    input logic [WIDTH-1:0] i_payload
);

  int unsigned failures = 0;

  // i_off covers a flush, where a reset source or a soft reset may drop valid
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else begin
    failures++;
    $error("%s: valid is X", NAME);
  end

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_ready))
  else begin
    failures++;
    $error("%s: ready is X", NAME);
  end

  a_payload_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_payload))
  else begin
    failures++;
    $error("%s: payload has X while valid", NAME);
  end

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_off) i_valid && !i_ready |=> i_valid)
  else begin
    failures++;
    $error("%s: valid dropped before the beat was accepted", NAME);
  end

  a_payload_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_off) i_valid && !i_ready |=> $stable(
      i_payload
  ))
  else begin
    failures++;
    $error("%s: payload changed before the beat was accepted", NAME);
  end

endmodule
