// Prior line testbench at eight antennas
module tb_prior_line_eight;

  tb_prior_line #(.N_ANT(8)) u_bench ();

endmodule
