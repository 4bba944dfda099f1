// DMA testbench at the small build's parameters
module tb_jobdma_small;

  tb_jobdma u_bench ();

endmodule
