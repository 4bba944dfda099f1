// QRD testbench run on the two-antenna build
module tb_qrd_small;
  tb_qrd #(.N_ANT(2)) u_bench ();
endmodule
