// Saturating DSP unit

`include "cor_assert.svh"

module cor_dsp_alu
  import cor_pkg::*;
  import cor_ex_pkg::*;
(
    input  op_e   op_i,
    input  word_t a_i,
    input  word_t b_i,
    output word_t result_o
);

  localparam int unsigned SHAMT_W = 5;
  localparam word_t SAT_MAX = 32'h7fff_ffff;
  localparam word_t SAT_MIN = 32'h8000_0000;

  word_t                     sum;
  word_t                     difference;
  word_t                     negative;
  // Only the borrow of the difference is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      sum_carry;
  logic                      negative_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      no_borrow;
  logic                      less_signed;
  logic                      less_unsigned;
  word_t                     sat_sum;
  word_t                     sat_difference;
  word_t                     sat_negative;
  word_t                     sat_absolute;

  logic        [SHAMT_W-1:0] shamt;
  word_t                     shifted;
  word_t                     lost_bits;
  logic                      shift_overflow;
  word_t                     sat_shift;

  logic        [SHAMT_W-1:0] clip_bits;
  word_t                     clip_high;
  word_t                     clip_low;
  logic                      clip_over;
  logic                      clip_under;
  word_t                     clipped;

  logic                      sign_found;
  logic        [SHAMT_W-1:0] sign_count;
  word_t                     minimum;
  word_t                     maximum;
  word_t                     minimum_unsigned;
  word_t                     maximum_unsigned;

  // Add, subtract and negate over explicit carry networks, and saturate on a signed overflow
  // Synthesis builds its own adders and compares as ripple chains wherever its layout estimate
  // shows time, which the EX1 operand path does not have.
  assign {sum_carry, sum} = prefix_add(a_i, b_i, 1'b0);
  assign {no_borrow, difference} = prefix_add(a_i, ~b_i, 1'b1);
  assign {negative_carry, negative} = prefix_add(~a_i, '0, 1'b1);
  assign sat_sum = (a_i[XLEN-1] == b_i[XLEN-1] && sum[XLEN-1] != a_i[XLEN-1])
                   ? (a_i[XLEN-1] ? SAT_MIN : SAT_MAX) : sum;
  assign sat_difference = (a_i[XLEN-1] != b_i[XLEN-1] && difference[XLEN-1] != a_i[XLEN-1])
                          ? (a_i[XLEN-1] ? SAT_MIN : SAT_MAX) : difference;
  assign sat_negative = (a_i == SAT_MIN) ? SAT_MAX : negative;
  assign sat_absolute = a_i[XLEN-1] ? sat_negative : a_i;

  // Compare from the difference
  assign less_unsigned = !no_borrow;
  assign less_signed = (a_i[XLEN-1] != b_i[XLEN-1]) ? a_i[XLEN-1] : difference[XLEN-1];

  // Shift left and detect lost sign bits
  // The shift overflows when one of the bits it moves into or through the sign differs from
  // the sign.
  assign shamt = b_i[SHAMT_W-1:0];
  assign shifted = a_i << shamt;
  assign lost_bits = ~(SAT_MAX >> shamt) & SAT_MAX;
  assign shift_overflow = |((a_i ^ {XLEN{a_i[XLEN-1]}}) & lost_bits);
  assign sat_shift = shift_overflow ? (a_i[XLEN-1] ? SAT_MIN : SAT_MAX) : shifted;

  // Clip to a signed range of clip_bits + 1 bits
  // A word is out of range when a bit above clip_bits differs from its sign.
  assign clip_bits = b_i[SHAMT_W-1:0];
  assign clip_high = ~({XLEN{1'b1}} << clip_bits);
  assign clip_low = ~clip_high;
  assign clip_over = !a_i[XLEN-1] && |(a_i[XLEN-2:0] & ~clip_high[XLEN-2:0]);
  assign clip_under = a_i[XLEN-1] && |(~a_i[XLEN-2:0] & ~clip_high[XLEN-2:0]);
  assign clipped = clip_over ? clip_high : clip_under ? clip_low : a_i;

  // Count redundant sign bits
  always_comb begin
    sign_found = 1'b0;
    sign_count = '0;
    for (int i = XLEN - 2; i >= 0; i--) begin
      if (a_i[i] != a_i[XLEN-1]) begin
        sign_found = 1'b1;
      end
      if (!sign_found) begin
        sign_count = sign_count + 1'b1;
      end
    end
  end

  // Pick the minimum and maximum
  assign minimum = less_signed ? a_i : b_i;
  assign maximum = less_signed ? b_i : a_i;
  assign minimum_unsigned = less_unsigned ? a_i : b_i;
  assign maximum_unsigned = less_unsigned ? b_i : a_i;

  // Select the operation
  always_comb begin
    unique case (op_i)
      OP_SADD: result_o = sat_sum;
      OP_SSUB: result_o = sat_difference;
      OP_SNEG: result_o = sat_negative;
      OP_SABS: result_o = sat_absolute;
      OP_SSLL: result_o = sat_shift;
      OP_MIN:  result_o = minimum;
      OP_MAX:  result_o = maximum;
      OP_MINU: result_o = minimum_unsigned;
      OP_MAXU: result_o = maximum_unsigned;
      OP_CLIP: result_o = clipped;
      OP_CLS:  result_o = word_t'(sign_count);
      OP_MOV:  result_o = a_i;
      default: result_o = '0;
    endcase
  end

  `COR_STATIC_ASSERT(gen_xlen_check, XLEN == 32, "cor_dsp_alu: saturation bounds are 32-bit")

endmodule
