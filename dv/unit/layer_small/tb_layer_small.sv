// Layer stage testbench at the small build's parameters
module tb_layer_small;

  tb_layer #(
      .N_ANT  (2),
      .QAM_MAX(1),
      .KMAX   (4)
  ) u_bench ();

endmodule
