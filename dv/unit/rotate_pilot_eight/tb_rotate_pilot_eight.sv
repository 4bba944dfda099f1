// Pilot tracking rotator testbench at eight antennas
module tb_rotate_pilot_eight;

  tb_rotate_pilot #(.N_ANT(8)) u_bench ();

endmodule
