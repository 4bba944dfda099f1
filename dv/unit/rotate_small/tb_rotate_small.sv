// Rotator testbench at the small build's parameters
module tb_rotate_small;

  tb_rotate #(
      .N_ANT  (2),
      .QAM_MAX(1),
      .KMAX   (4)
  ) u_bench ();

endmodule
