// Stuck commit-gate compare for the checker self-test

module tb_gate_stuck;

  localparam int unsigned KIND_GATE = 2;

  int unsigned kind;

  // Hold the fault for the whole run when +selftest_stuck=2
  initial begin
    if (!$value$plusargs("selftest_stuck=%d", kind)) kind = 0;
    if (kind == KIND_GATE) begin
      force cor_commit_gate.pair_differs[0] = 1'b0;
      $display("selftest force: control compare of pair 0 in the gate stuck at 0");
    end
  end

endmodule

bind cor_commit_gate tb_gate_stuck u_gate_stuck ();
