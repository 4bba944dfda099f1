// Phase multiply testbench at two, four and eight antennas
module tb_rotate_phase;

  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  int passed[3];
  int failed[3];
  bit done  [3];

  tb_rotate_phase_bench #(
      .N_ANT(2)
  ) u_two (
      .clk   (clk),
      .rst_n (rst_n),
      .passed(passed[0]),
      .failed(failed[0]),
      .done  (done[0])
  );

  tb_rotate_phase_bench #(
      .N_ANT(4)
  ) u_four (
      .clk   (clk),
      .rst_n (rst_n),
      .passed(passed[1]),
      .failed(failed[1]),
      .done  (done[1])
  );

  tb_rotate_phase_bench #(
      .N_ANT(8)
  ) u_eight (
      .clk   (clk),
      .rst_n (rst_n),
      .passed(passed[2]),
      .failed(failed[2]),
      .done  (done[2])
  );

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    void'($urandom(1));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (done[0] && done[1] && done[2]);
    $display("RESULT: %0d passed, %0d failed", passed[0] + passed[1] + passed[2],
             failed[0] + failed[1] + failed[2]);
    $finish;
  end

endmodule
