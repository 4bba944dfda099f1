// MCU testbench at the small build's parameters
module tb_mcu_small;

  tb_mcu #(
      .N_ANT  (2),
      .QAM_MAX(1),
      .KMAX   (4)
  ) u_bench ();

endmodule
