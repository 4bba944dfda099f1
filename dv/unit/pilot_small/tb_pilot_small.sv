// Pilot unit testbench at the small build
module tb_pilot_small;

  tb_pilot #(.N_ANT(2)) u_bench ();

endmodule
