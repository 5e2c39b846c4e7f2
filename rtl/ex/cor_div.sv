// Iterative divider

`include "cor_assert.svh"

module cor_div
  import cor_pkg::*;
(
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Divide in EX1
    input logic  valid_i,
    input logic  hold_i,
    input logic  kill_i,
    input op_e   op_i,
    input word_t a_i,
    input word_t b_i,
    input word_t pc_i,
    input slot_t slot_i,

    // Saved result control
    input logic reuse_ok_i,
    input logic flush_i,

    output logic  busy_o,
    output word_t result_o
);

  localparam int unsigned COUNT_W = $clog2(XLEN);
  localparam logic [COUNT_W-1:0] LAST_STEP = COUNT_W'(XLEN - 1);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_BUSY,
    DIV_DONE
  } div_state_e;

  div_state_e               state_q;
  div_state_e               state_d;
  logic       [COUNT_W-1:0] step_q;

  // Saved divide
  logic                     saved_valid_q;
  op_e                      saved_op_q;
  word_t                    saved_a_q;
  word_t                    saved_b_q;
  word_t                    saved_pc_q;
  slot_t                    saved_slot_q;
  word_t                    saved_result_q;

  // Working registers
  word_t                    remainder_q;
  word_t                    quotient_q;
  word_t                    divisor_q;
  logic                     negate_quotient_q;
  logic                     negate_remainder_q;
  logic                     zero_divisor_q;

  logic                     signed_op;
  logic                     match;
  logic                     hit;
  logic                     start;
  logic                     last_step;
  logic       [     XLEN:0] shifted;
  logic       [     XLEN:0] trial;
  word_t                    final_result;

  assign signed_op = (op_i == OP_DIV) || (op_i == OP_REM);

  // Compare with the saved divide
  assign match = saved_valid_q && (op_i == saved_op_q) && (a_i == saved_a_q) && (b_i == saved_b_q)
      && (pc_i == saved_pc_q) && (slot_i == saved_slot_q);
  assign hit = match && reuse_ok_i;

  assign start = (state_q == DIV_IDLE) && valid_i && !kill_i && !hit;
  assign last_step = step_q == LAST_STEP;
  assign busy_o = valid_i && !kill_i && (((state_q == DIV_IDLE) && !hit) || (state_q == DIV_BUSY));

  // Next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DIV_IDLE: begin
        if (start) begin
          state_d = DIV_BUSY;
        end
      end
      DIV_BUSY: begin
        if (kill_i) begin
          state_d = DIV_IDLE;
        end else if (last_step) begin
          state_d = DIV_DONE;
        end
      end
      DIV_DONE: begin
        if (kill_i || !hold_i) begin
          state_d = DIV_IDLE;
        end
      end
      default: state_d = DIV_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      step_q  <= '0;
    end else begin
      state_q <= state_d;
      if (start) begin
        step_q <= '0;
      end else if (state_q == DIV_BUSY) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Track whether the saved result may be reused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_valid_q <= 1'b0;
    end else if (flush_i || start) begin
      saved_valid_q <= 1'b0;
    end else if ((state_q == DIV_BUSY) && last_step && !kill_i) begin
      saved_valid_q <= 1'b1;
    end
  end

  // Latch the operands at the start
  always_ff @(posedge clk_i) begin
    if (start) begin
      saved_op_q         <= op_i;
      saved_a_q          <= a_i;
      saved_b_q          <= b_i;
      saved_pc_q         <= pc_i;
      saved_slot_q       <= slot_i;
      negate_quotient_q  <= signed_op && (a_i[XLEN-1] ^ b_i[XLEN-1]);
      negate_remainder_q <= signed_op && a_i[XLEN-1];
      zero_divisor_q     <= b_i == '0;
    end
  end

  // Do one restoring step per cycle on the magnitudes
  assign shifted = {remainder_q, quotient_q[XLEN-1]};
  assign trial   = shifted - {1'b0, divisor_q};

  always_ff @(posedge clk_i) begin
    if (start) begin
      remainder_q <= '0;
      quotient_q  <= (signed_op && a_i[XLEN-1]) ? -a_i : a_i;
      divisor_q   <= (signed_op && b_i[XLEN-1]) ? -b_i : b_i;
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

  // Fix signs and the divide-by-zero results
  always_comb begin
    if (saved_op_q == OP_DIV || saved_op_q == OP_DIVU) begin
      if (zero_divisor_q) begin
        final_result = '1;
      end else begin
        final_result = negate_quotient_q ? -quotient_q : quotient_q;
      end
    end else begin
      if (zero_divisor_q) begin
        final_result = saved_a_q;
      end else begin
        final_result = negate_remainder_q ? -remainder_q : remainder_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DIV_DONE) begin
      saved_result_q <= final_result;
    end
  end

  assign result_o = (state_q == DIV_DONE) ? final_result : saved_result_q;

  `COR_ASSERT(a_div_busy_needs_divide, (state_q != DIV_IDLE) |-> valid_i)
  `COR_ASSERT(a_div_stall_needs_divide, busy_o |-> valid_i)
  `COR_ASSERT_KNOWN(a_div_state_known, {state_q, step_q, saved_valid_q})

endmodule
