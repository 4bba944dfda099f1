// Output testbench at eight antennas: 512-bit beats and a 512-entry FIFO
module tb_out_eight;

  tb_out #(
      .N_ANT  (8),
      .QAM_MAX(3)
  ) u_bench ();

endmodule
