// Speculative hardware-loop counts

`include "cor_assert.svh"

module cor_hwloop
  import cor_pkg::*;
  import cor_sys_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Committed registers
    input loop_regs_t committed_i,

    // Restores with a fetch redirect
    input logic                  wb_restore_i,
    input logic                  ex1_restore_i,
    input word_t [NUM_LOOPS-1:0] ex1_count_i,
    input word_t [NUM_LOOPS-1:0] ex1_through_i,
    input logic                  ex1_taken_i,

    // Bundle in F1, whose slot offset is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t f1_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  f1_fire_i,
    input  logic  f1_predicted_i,
    output word_t f1_seq_pc_o,

    // State and loop branch of the bundle in F2
    output loop_state_t f2_state_o,
    output logic        f2_back_o,
    output word_t       f2_target_o
);

  localparam int unsigned BUNDLE_SHIFT = $clog2(4 * NUM_SLOTS);

  word_t       [NUM_LOOPS-1:0] count_q;
  word_t       [NUM_LOOPS-1:0] count_d;
  word_t       [NUM_LOOPS-1:0] count_now;
  word_t                       bundle_pc;
  loop_step_t                  step;
  loop_state_t                 f2_state_q;
  logic                        f2_back_q;
  word_t                       f2_target_q;

  // Pick the counts the F1 bundle is fetched with
  // A branch group that falls through its loop end restores the counts after that bundle's own
  // count-down, which the core computes ahead of the redirect.
  always_comb begin
    if (wb_restore_i) begin
      count_now = committed_i.count;
    end else if (ex1_restore_i) begin
      count_now = ex1_taken_i ? ex1_count_i : ex1_through_i;
    end else begin
      count_now = count_q;
    end
  end

  // Match the loop ends
  assign bundle_pc = {f1_pc_i[XLEN-1:BUNDLE_SHIFT], {BUNDLE_SHIFT{1'b0}}};
  assign step = loop_step(bundle_pc, count_now, committed_i.start, committed_i.last);
  assign f1_seq_pc_o = step.back ? step.target
                                 : {f1_pc_i[XLEN-1:BUNDLE_SHIFT] + 1'b1, {BUNDLE_SHIFT{1'b0}}};

  // Count down unless the BTB sends the bundle elsewhere
  always_comb begin
    count_d = count_now;
    if (f1_fire_i && !f1_predicted_i) begin
      for (int unsigned i = 0; i < NUM_LOOPS; i++) begin
        if (step.counted[i]) begin
          count_d[i] = count_now[i] - word_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Hand the state to F2 with the bundle
  always_ff @(posedge clk_i) begin
    if (f1_fire_i) begin
      f2_state_q.counted <= step.counted;
      f2_state_q.count   <= count_now;
      f2_back_q          <= step.back;
      f2_target_q        <= step.target;
    end
  end

  assign f2_state_o  = f2_state_q;
  assign f2_back_o   = f2_back_q;
  assign f2_target_o = f2_target_q;

  `COR_ASSERT(one_restore, !(wb_restore_i && ex1_restore_i))
  `COR_ASSERT(count_down_only_at_end, count_d != count_now |-> f1_fire_i && |step.counted)
  `COR_ASSERT(back_needs_count, step.back |-> |step.counted)
  `COR_ASSERT(back_inner_first, step.counted[0] && count_now[0] != word_t'(1) |-> !step.counted[1])
  `COR_ASSERT(target_word_aligned, step.back |-> f1_seq_pc_o[1:0] == 2'b00)
  `COR_ASSERT_KNOWN(counts_known, count_q)

endmodule
