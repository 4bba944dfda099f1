// LLR testbench at eight antennas: 64 LLRs per vector and eight-entry permutations
module tb_llr_eight;

  tb_llr #(.N_ANT(8)) u_bench ();

endmodule
