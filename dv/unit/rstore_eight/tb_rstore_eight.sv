// Store testbench at eight antennas
module tb_rstore_eight;

  tb_rstore #(.N_ANT(8)) u_bench ();

endmodule
