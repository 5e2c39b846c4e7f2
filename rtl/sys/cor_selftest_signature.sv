// Checker self-test signature register

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_selftest_signature
  import cor_pkg::*;
  import cor_selftest_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Take the outputs in the test group's WB cycle, and fold them in the next
    input logic     capture_i,
    input observe_t observed_i,
    input logic     step_i,
    input logic     clear_i,

    // Bundle PC of the test group, and a pattern whose PC words are left out
    input word_t base_pc_i,
    input logic  pc_flip_i,

    input  logic [SIG_W-1:0] expected_i,
    output logic [SIG_W-1:0] signature_o,
    output logic             match_o
);

  // Observed outputs, registered so that the gate's paths end here
  observe_t observed_d, observed_q;

  assign observed_d = capture_i ? observed_i : observed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      observed_q <= '0;
    end else begin
      observed_q <= observed_d;
    end
  end

  // Take the PC words relative to the bundle PC, or drop them
  observe_t relative;

  always_comb begin
    relative = observed_q;
    relative.trap_epc = observed_q.trap_epc - base_pc_i;
    relative.btb_pc = observed_q.btb_pc - base_pc_i;
    relative.next_pc = observed_q.next_pc - base_pc_i;
    relative.btb_target = observed_q.flags[0] ? observed_q.btb_target - base_pc_i
                                              : observed_q.btb_target;
    relative.commit_pc = observed_q.flags[12] ? observed_q.commit_pc - base_pc_i
                                              : observed_q.commit_pc;
    if (pc_flip_i) begin
      relative.trap_epc = '0;
      relative.btb_pc = '0;
      relative.next_pc = '0;
      relative.btb_target = '0;
      relative.commit_pc = '0;
    end
  end

  // Compact into the signature
  logic [SIG_W-1:0] signature_d, signature_q;
  logic [SIG_W-1:0] signature_next;

  assign signature_next = misr_step(signature_q, fold(relative));

  always_comb begin
    signature_d = signature_q;
    if (clear_i) begin
      signature_d = '0;
    end else if (step_i) begin
      signature_d = signature_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signature_q <= '0;
    end else begin
      signature_q <= signature_d;
    end
  end

  assign signature_o = signature_q;
  assign match_o = signature_next == expected_i;

  `COR_ASSERT(a_step_after_capture, step_i |-> $past(capture_i))

endmodule
