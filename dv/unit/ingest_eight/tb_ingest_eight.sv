// Ingest testbench run on the eight-antenna build, with the model's tones
module tb_ingest_eight;
  tb_ingest #(
      .DUT_ANT      (8),
      .MODEL_VECTORS(1'b1)
  ) u_bench ();
endmodule
