// Integer ALU

`include "cor_assert.svh"

module cor_alu
  import cor_pkg::*;
  import cor_ex_pkg::*;
(
    input  op_e   op_i,
    input  word_t a_i,
    input  word_t b_i,
    input  word_t pc_i,
    output word_t result_o
);

  localparam int unsigned SHAMT_W = 5;

  logic  [SHAMT_W-1:0] shamt;
  word_t               sum;
  word_t               difference;
  // The carry out of the sum is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                sum_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                no_borrow;
  logic                less_signed;
  logic                less_unsigned;

  assign shamt = b_i[SHAMT_W-1:0];

  // Add and subtract over explicit carry networks, and compare from the difference
  assign {sum_carry, sum} = prefix_add(a_i, b_i, 1'b0);
  assign {no_borrow, difference} = prefix_add(a_i, ~b_i, 1'b1);
  assign less_unsigned = !no_borrow;
  assign less_signed = (a_i[XLEN-1] != b_i[XLEN-1]) ? a_i[XLEN-1] : difference[XLEN-1];

  // Select the operation
  always_comb begin
    unique case (op_i)
      OP_ADD:   result_o = sum;
      OP_SUB:   result_o = difference;
      OP_SLL:   result_o = a_i << shamt;
      OP_SLT:   result_o = word_t'(less_signed);
      OP_SLTU:  result_o = word_t'(less_unsigned);
      OP_XOR:   result_o = a_i ^ b_i;
      OP_SRL:   result_o = a_i >> shamt;
      OP_SRA:   result_o = word_t'($signed(a_i) >>> shamt);
      OP_OR:    result_o = a_i | b_i;
      OP_AND:   result_o = a_i & b_i;
      OP_LUI:   result_o = b_i;
      OP_AUIPC: result_o = pc_i + b_i;
      default:  result_o = '0;
    endcase
  end

  `COR_STATIC_ASSERT(gen_xlen_check, XLEN == 32, "cor_alu: the shifter takes a 5-bit amount")

endmodule
