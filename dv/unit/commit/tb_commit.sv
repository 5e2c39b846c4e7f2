// Checker and commit gate unit testbench

module tb_commit;
  import cor_pkg::*;

  logic done_large, done_small, done_tiny;
  int unsigned errors_large, errors_small, errors_tiny;

  tb_commit_env #(
      .NUM_SLOTS (8),
      .SCHEME    (SCHEME_PAIRED),
      .NUM_CYCLES(40000),
      .SEED      (1),
      .NAME      ("paired8")
  ) u_large (
      .done_o  (done_large),
      .errors_o(errors_large)
  );

  tb_commit_env #(
      .NUM_SLOTS (4),
      .SCHEME    (SCHEME_DEDICATED),
      .NUM_CYCLES(20000),
      .SEED      (2),
      .NAME      ("dedicated4")
  ) u_small (
      .done_o  (done_small),
      .errors_o(errors_small)
  );

  tb_commit_env #(
      .NUM_SLOTS (2),
      .SCHEME    (SCHEME_PAIRED),
      .NUM_CYCLES(20000),
      .SEED      (3),
      .NAME      ("paired2")
  ) u_tiny (
      .done_o  (done_tiny),
      .errors_o(errors_tiny)
  );

  // Wait for every configuration and give the verdict
  initial begin
    wait (done_large === 1'b1 && done_small === 1'b1 && done_tiny === 1'b1);
    if (errors_large + errors_small + errors_tiny != 0) begin
      $display("TEST FAILED: %0d errors", errors_large + errors_small + errors_tiny);
      $fatal(1, "commit unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #50ms;
    $display("TEST FAILED: timeout");
    $fatal(1, "commit unit test timed out");
  end

endmodule
