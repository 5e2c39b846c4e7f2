// Stuck checker comparator for the checker self-test

module tb_selftest_force
  import cor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned KIND_NONE = 0;
  localparam int unsigned KIND_COMPARATOR = 1;
  localparam int unsigned KIND_GATE = 2;

  int unsigned kind;
  bit          fatal_seen;

  // Hold the fault for the whole run, chosen by +selftest_stuck
  initial begin
    if (!$value$plusargs("selftest_stuck=%d", kind)) kind = KIND_NONE;
    if (kind == KIND_COMPARATOR) begin
      force cor_checker.diff[0][FLD_RESULT] = 1'b0;
      $display("selftest force: result comparator of pair 0 stuck at 0");
    end else if (kind > 6) begin
      $error("selftest force: no stuck-at fault of kind %0d", kind);
    end
  end

  // Once raised, the fatal output must stay high until the core reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_seen <= 1'b0;
    end else if (kind != KIND_NONE) begin
      if (tb_top.dut.fault_fatal_o && !fatal_seen) begin
        $display("selftest force: fault_fatal_o rose at %0t", $time);
        fatal_seen <= 1'b1;
      end else if (fatal_seen && !tb_top.dut.fault_fatal_o) begin
        $error("selftest force: fault_fatal_o fell at %0t before a core reset", $time);
      end
    end
  end

endmodule

bind cor_checker tb_selftest_force u_selftest_force (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
