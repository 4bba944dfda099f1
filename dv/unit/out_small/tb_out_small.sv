// Output testbench at the small build's parameters
module tb_out_small;

  tb_out #(
      .N_ANT  (2),
      .QAM_MAX(1)
  ) u_bench ();

endmodule
