// Pilot unit testbench at eight antennas
module tb_pilot_eight;

  tb_pilot #(.N_ANT(8)) u_bench ();

endmodule
