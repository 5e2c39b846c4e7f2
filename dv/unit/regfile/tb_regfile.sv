// Register-file unit testbench

module tb_regfile;

  localparam time PERIOD = 10ns;

  logic clk;
  logic rst_n;
  logic large_done;
  logic small_done;
  logic acc_done;

  // Large and small register files and the accumulators
  tb_regfile_env #(
      .NUM_REGS(64),
      .NUM_RD  (16),
      .NUM_WR  (8),
      .NAME    ("large")
  ) u_large (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(large_done)
  );

  tb_regfile_env #(
      .NUM_REGS(32),
      .NUM_RD  (16),
      .NUM_WR  (4),
      .NAME    ("small")
  ) u_small (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(small_done)
  );

  tb_accfile_env #(
      .NUM_RD(4),
      .NUM_WR(4),
      .NAME  ("acc")
  ) u_acc (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(acc_done)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  end

  // Finish when every environment is done
  initial begin
    fork
      wait (large_done && small_done && acc_done);
      begin
        #(PERIOD * 200000);
        $fatal(1, "TEST FAILED: timeout");
      end
    join_any
    $display("TEST PASSED");
    $finish;
  end

endmodule
