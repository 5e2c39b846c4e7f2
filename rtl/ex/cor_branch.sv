// Branch unit

`include "cor_assert.svh"

module cor_branch
  import cor_pkg::*;
(
    input  op_e   op_i,
    input  word_t a_i,
    input  word_t b_i,
    input  word_t imm_i,
    input  word_t pc_i,
    output logic  taken_o,
    output word_t target_o,
    output word_t link_o,
    output logic  misaligned_o
);

  logic  equal;
  logic  less_signed;
  logic  less_unsigned;
  word_t pc_target;
  word_t register_target;

  assign equal = a_i == b_i;
  assign less_signed = $signed(a_i) < $signed(b_i);
  assign less_unsigned = a_i < b_i;

  // Compute the targets
  assign pc_target = pc_i + imm_i;
  assign register_target = (a_i + imm_i) & ~word_t'(1);
  assign link_o = pc_i + word_t'(4);

  // Resolve the condition
  always_comb begin
    unique case (op_i)
      OP_BEQ:  taken_o = equal;
      OP_BNE:  taken_o = !equal;
      OP_BLT:  taken_o = less_signed;
      OP_BGE:  taken_o = !less_signed;
      OP_BLTU: taken_o = less_unsigned;
      OP_BGEU: taken_o = !less_unsigned;
      OP_JAL:  taken_o = 1'b1;
      OP_JALR: taken_o = 1'b1;
      default: taken_o = 1'b0;
    endcase
  end

  assign target_o = (op_i == OP_JALR) ? register_target : pc_target;

  // Only a taken branch can fault on its target
  assign misaligned_o = taken_o && (target_o[1:0] != 2'b00);

  `COR_STATIC_ASSERT(gen_xlen_check, XLEN == 32, "cor_branch: the link is pc + 4")

endmodule
