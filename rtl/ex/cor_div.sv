// Divider engine

`include "cor_assert.svh"

module cor_div
  import cor_pkg::*;
  import cor_ex_pkg::*;
(
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Start a divide, or take a kept result
    input logic  start_i,
    input op_e   op_i,
    input word_t a_i,
    input word_t b_i,
    input logic  preload_i,
    input word_t preload_result_i,

    // Drop the divide, or hand the result over
    input logic abort_i,
    input logic release_i,

    output div_state_e state_o,
    output word_t      result_o
);

  localparam int unsigned COUNT_W = $clog2(XLEN);
  localparam logic [COUNT_W-1:0] LAST_STEP = COUNT_W'(XLEN - 1);

  div_state_e               state_q;
  div_state_e               state_d;
  logic       [COUNT_W-1:0] step_q;

  // Working registers
  word_t                    remainder_q;
  word_t                    quotient_q;
  word_t                    divisor_q;
  logic                     quotient_wanted_q;
  logic                     negate_quotient_q;
  logic                     negate_remainder_q;
  logic                     zero_divisor_q;
  logic                     preloaded_q;
  word_t                    preload_q;

  logic                     signed_op;
  logic                     last_step;
  logic       [     XLEN:0] shifted;
  logic       [     XLEN:0] trial;
  word_t                    final_result;
  word_t                    a_magnitude;
  word_t                    b_magnitude;
  word_t                    quotient_negated;
  word_t                    remainder_negated;

  // Negate over an explicit carry network
  // Synthesis builds a plain negation as a ripple chain, and a restart after the pair's
  // compare negates a result and then the new operands in one cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t negate(word_t value);
    logic [XLEN:0] sum;
    sum = prefix_add(~value, '0, 1'b1);
    return sum[XLEN-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign signed_op = (op_i == OP_DIV) || (op_i == OP_REM);
  assign last_step = step_q == LAST_STEP;
  assign a_magnitude = (signed_op && a_i[XLEN-1]) ? negate(a_i) : a_i;
  assign b_magnitude = (signed_op && b_i[XLEN-1]) ? negate(b_i) : b_i;
  assign quotient_negated = negate(quotient_q);
  assign remainder_negated = negate(remainder_q);

  // Next state, a start wins over a release of the previous result
  // An upset into the unused encoding returns to idle, where the owner sees the engine as lost
  // and restarts it.
  always_comb begin
    state_d = state_q;
    if (start_i) begin
      state_d = DIV_BUSY;
    end else if (preload_i) begin
      state_d = DIV_DONE;
    end else if (abort_i || release_i) begin
      state_d = DIV_IDLE;
    end else if (state_q == DIV_BUSY && last_step) begin
      state_d = DIV_DONE;
    end else if (!(state_q inside {DIV_IDLE, DIV_BUSY, DIV_DONE})) begin
      state_d = DIV_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      step_q  <= '0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        step_q <= '0;
      end else if (state_q == DIV_BUSY) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Latch the operands as magnitudes with their signs
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      remainder_q        <= '0;
      quotient_q         <= a_magnitude;
      divisor_q          <= b_magnitude;
      quotient_wanted_q  <= (op_i == OP_DIV) || (op_i == OP_DIVU);
      negate_quotient_q  <= signed_op && (a_i[XLEN-1] ^ b_i[XLEN-1]);
      negate_remainder_q <= signed_op && a_i[XLEN-1];
      zero_divisor_q     <= b_i == '0;
    end else if (state_q == DIV_BUSY) begin
      if (!trial[XLEN]) begin
        remainder_q <= trial[XLEN-1:0];
        quotient_q  <= {quotient_q[XLEN-2:0], 1'b1};
      end else begin
        remainder_q <= shifted[XLEN-1:0];
        quotient_q  <= {quotient_q[XLEN-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preloaded_q <= 1'b0;
    end else if (start_i || preload_i) begin
      preloaded_q <= preload_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (preload_i) begin
      preload_q <= preload_result_i;
    end
  end

  // Do one restoring step per cycle on the magnitudes
  // With a zero divisor every step subtracts nothing, so the remainder ends as the dividend's
  // magnitude and the remainder result needs no special case.
  assign shifted = {remainder_q, quotient_q[XLEN-1]};
  assign trial   = shifted - {1'b0, divisor_q};

  // Fix the signs
  always_comb begin
    if (preloaded_q) begin
      final_result = preload_q;
    end else if (quotient_wanted_q) begin
      if (zero_divisor_q) begin
        final_result = '1;
      end else begin
        final_result = negate_quotient_q ? quotient_negated : quotient_q;
      end
    end else begin
      final_result = negate_remainder_q ? remainder_negated : remainder_q;
    end
  end

  assign state_o  = state_q;
  assign result_o = final_result;

  // A divide that its group leaves behind, because an older slot will trap or retry, is still
  // running when the next bundle's divide takes the engine in the cycle of the release.
  `COR_ASSERT(a_div_start_when_free, start_i |-> state_q != DIV_BUSY || release_i || abort_i)
  `COR_ASSERT(a_div_release_when_running, release_i && !start_i |-> state_q != DIV_IDLE)
  `COR_ASSERT(
      a_div_fixed_latency,
      start_i ##1 (state_q == DIV_BUSY && !start_i && !abort_i) [* DIV_CYCLES - 1] |=> state_q == DIV_DONE)
  `COR_ASSERT_KNOWN(a_div_state_known, {state_q, step_q})

endmodule
