// Rotator testbench at eight antennas
module tb_rotate_eight;

  tb_rotate #(.N_ANT(8)) u_bench ();

endmodule
