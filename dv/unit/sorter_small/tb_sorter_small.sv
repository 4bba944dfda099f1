// Sorter testbench at the small build's KMAX
module tb_sorter_small;

  tb_sorter #(.KMAX(4)) u_bench ();

endmodule
