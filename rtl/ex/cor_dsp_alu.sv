// Saturating DSP unit

`include "cor_assert.svh"

module cor_dsp_alu
  import cor_pkg::*;
(
    input  op_e   op_i,
    input  word_t a_i,
    input  word_t b_i,
    output word_t result_o
);

  localparam int unsigned SHAMT_W = 5;
  localparam word_t SAT_MAX = 32'h7fff_ffff;
  localparam word_t SAT_MIN = 32'h8000_0000;

  logic signed [     XLEN:0] wide_sum;
  logic signed [     XLEN:0] wide_difference;
  logic signed [     XLEN:0] wide_negative;
  word_t                     sat_sum;
  word_t                     sat_difference;
  word_t                     sat_negative;
  word_t                     sat_absolute;

  logic        [SHAMT_W-1:0] shamt;
  word_t                     shifted;
  logic                      shift_overflow;
  word_t                     sat_shift;

  logic        [SHAMT_W-1:0] clip_bits;
  word_t                     clip_high;
  word_t                     clip_low;
  word_t                     clipped;

  logic                      sign_found;
  logic        [SHAMT_W-1:0] sign_count;
  word_t                     minimum;
  word_t                     maximum;
  word_t                     minimum_unsigned;
  word_t                     maximum_unsigned;

  // Saturate a 33-bit sum to 32 bits
  function automatic word_t saturate33(logic signed [XLEN:0] value);
    if (value[XLEN] != value[XLEN-1]) begin
      return value[XLEN] ? SAT_MIN : SAT_MAX;
    end
    return value[XLEN-1:0];
  endfunction

  // Add, subtract, negate
  assign wide_sum = $signed({a_i[XLEN-1], a_i}) + $signed({b_i[XLEN-1], b_i});
  assign wide_difference = $signed({a_i[XLEN-1], a_i}) - $signed({b_i[XLEN-1], b_i});
  assign wide_negative = -$signed({a_i[XLEN-1], a_i});
  assign sat_sum = saturate33(wide_sum);
  assign sat_difference = saturate33(wide_difference);
  assign sat_negative = saturate33(wide_negative);
  assign sat_absolute = a_i[XLEN-1] ? sat_negative : a_i;

  // Shift left and detect lost sign bits
  assign shamt = b_i[SHAMT_W-1:0];
  assign shifted = a_i << shamt;
  assign shift_overflow = word_t'($signed(shifted) >>> shamt) != a_i;
  assign sat_shift = shift_overflow ? (a_i[XLEN-1] ? SAT_MIN : SAT_MAX) : shifted;

  // Clip to a signed range of clip_bits + 1 bits
  assign clip_bits = b_i[SHAMT_W-1:0];
  assign clip_high = (word_t'(1) << clip_bits) - word_t'(1);
  assign clip_low = ~clip_high;
  always_comb begin
    if ($signed(a_i) > $signed(clip_high)) begin
      clipped = clip_high;
    end else if ($signed(a_i) < $signed(clip_low)) begin
      clipped = clip_low;
    end else begin
      clipped = a_i;
    end
  end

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

  // Compare for minimum and maximum
  assign minimum = ($signed(a_i) < $signed(b_i)) ? a_i : b_i;
  assign maximum = ($signed(a_i) < $signed(b_i)) ? b_i : a_i;
  assign minimum_unsigned = (a_i < b_i) ? a_i : b_i;
  assign maximum_unsigned = (a_i < b_i) ? b_i : a_i;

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
