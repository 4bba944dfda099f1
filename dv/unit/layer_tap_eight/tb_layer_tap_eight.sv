// R rotation and pilot tap testbench at eight antennas
module tb_layer_tap_eight;

  tb_layer_tap #(.N_ANT(8)) u_bench ();

endmodule
