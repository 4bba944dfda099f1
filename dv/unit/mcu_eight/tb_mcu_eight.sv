// MCU testbench at eight antennas: sixteen stages, u over up to seven decided symbols
module tb_mcu_eight;

  tb_mcu #(
      .N_ANT  (8),
      .QAM_MAX(3),
      .KMAX   (16)
  ) u_bench ();

endmodule
