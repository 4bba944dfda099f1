// Ingest testbench run on the two-antenna build
module tb_ingest_small;
  tb_ingest #(
      .DUT_ANT    (2),
      .DUT_QAM_MAX(1)
  ) u_bench ();
endmodule
