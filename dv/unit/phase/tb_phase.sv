// Phase table testbench

module tb_phase;

  logic [2:0] done;
  int         errors[3];

  phase_env #(
      .NUM_SLOTS    (8),
      .PHASE_ENTRIES(64),
      .SEED         (11),
      .NAME         ("8 slots, 64 entries")
  ) u_large (
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  phase_env #(
      .NUM_SLOTS    (4),
      .PHASE_ENTRIES(12),
      .SEED         (12),
      .NAME         ("4 slots, 12 entries")
  ) u_middle (
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  phase_env #(
      .NUM_SLOTS    (2),
      .PHASE_ENTRIES(8),
      .SEED         (13),
      .NAME         ("2 slots, 8 entries")
  ) u_small (
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // Report once every build has finished
  initial begin
    wait (&done);
    if (errors[0] + errors[1] + errors[2] == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors[0] + errors[1] + errors[2]);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
