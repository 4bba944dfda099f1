// Prior line testbench at the small build's parameters
module tb_prior_line_small;

  tb_prior_line #(
      .N_ANT  (2),
      .QAM_MAX(1),
      .KMAX   (4)
  ) u_bench ();

endmodule
