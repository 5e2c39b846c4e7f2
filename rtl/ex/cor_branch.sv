// Branch unit

`include "cor_assert.svh"

module cor_branch
  import cor_pkg::*;
(
    input  op_e     op_i,
    input  word_t   a_i,
    input  word_t   b_i,
    input  word_t   imm_i,
    input  word_t   pc_i,
    input  br_pre_t pre_i,
    output logic    taken_o,
    output word_t   target_o,
    output word_t   link_o,
    output logic    misaligned_o,
    output logic    agrees_o
);

  logic  equal;
  logic  less_signed;
  logic  less_unsigned;
  logic  is_jalr;
  word_t register_sum;
  word_t register_target;
  word_t expected;
  logic  [XLEN-2:0] carries;
  logic  jalr_agrees;

  // Add two words with a Kogge-Stone carry tree
  function automatic word_t prefix_add(word_t x, word_t y);
    word_t generate_bits;
    word_t propagate_bits;
    word_t next_generate;
    word_t next_propagate;
    generate_bits  = x & y;
    propagate_bits = x ^ y;
    for (int distance = 1; distance < XLEN; distance = distance * 2) begin
      next_generate  = generate_bits;
      next_propagate = propagate_bits;
      for (int bit_index = distance; bit_index < XLEN; bit_index++) begin
        next_generate[bit_index] = generate_bits[bit_index]
                                   | (propagate_bits[bit_index] & generate_bits[bit_index-distance]);
        next_propagate[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-distance];
      end
      generate_bits  = next_generate;
      propagate_bits = next_propagate;
    end
    return (x ^ y) ^ {generate_bits[XLEN-2:0], 1'b0};
  endfunction

  assign equal = a_i == b_i;
  assign less_signed = $signed(a_i) < $signed(b_i);
  assign less_unsigned = a_i < b_i;
  assign is_jalr = op_i == OP_JALR;

  // Take the direct target from RR, add only the register target
  // The sum is formed as a parallel prefix, because synthesis builds a plain add as a ripple
  // chain, and the register target reaches the mispredict PC register in the same cycle.
  assign register_sum = prefix_add(a_i, imm_i);
  assign register_target = register_sum & ~word_t'(1);
  assign link_o = pc_i + word_t'(4);

  // Compare the register target with the prediction beside the add
  // The sum equals the expected word exactly when the carry each bit needs is the carry that the
  // bit below produces, so no carry chain sits in front of the compare. Bit 0 is cleared by JALR
  // and is therefore taken from the operands.
  assign expected = {pre_i.predicted[XLEN-1:1], a_i[0] ^ imm_i[0]};
  assign carries = (a_i[XLEN-2:0] & imm_i[XLEN-2:0])
                   | ((a_i[XLEN-2:0] | imm_i[XLEN-2:0]) & ~expected[XLEN-2:0]);
  assign jalr_agrees = (a_i ^ imm_i ^ expected) == {carries, 1'b0};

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

  assign target_o = is_jalr ? register_target : pre_i.target;

  // Only a taken branch can fault on its target
  assign misaligned_o = taken_o && (is_jalr ? register_sum[1] : pre_i.target_misaligned);

  // Pick the precomputed agreement of the outcome
  always_comb begin
    if (is_jalr) begin
      agrees_o = jalr_agrees;
    end else if (taken_o) begin
      agrees_o = pre_i.target_agrees;
    end else begin
      agrees_o = pre_i.fall_agrees;
    end
  end

  `COR_STATIC_ASSERT(gen_xlen_check, XLEN == 32, "cor_branch: the link is pc + 4")

endmodule
