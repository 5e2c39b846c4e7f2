// Multiply-accumulate unit

`include "cor_assert.svh"

module cor_mac
  import cor_pkg::*;
(
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // EX1 side
    input logic  load_i,
    input op_e   ex1_op_i,
    input word_t ex1_a_i,
    input word_t ex1_b_i,

    // EX2 side
    input  logic   ex2_valid_i,
    input  op_e    ex2_op_i,
    input  dword_t ex2_acc_i,
    output word_t  ex2_result_o,
    output dword_t ex2_acc_result_o
);

  localparam int unsigned HALF_W = XLEN / 2;
  localparam int unsigned PART_W = HALF_W + 1;
  localparam int unsigned PP_W = 2 * PART_W;
  localparam int unsigned SUM_W = 2 * XLEN + 2;
  localparam int unsigned SHIFT_W = 6;

  localparam int unsigned SPLIT = 8;
  localparam int unsigned SLICE_W = PART_W - SPLIT;
  localparam int unsigned HALF_PP_W = PART_W + SLICE_W;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SLICE_W-1:0] slice_t;
  typedef logic signed [HALF_PP_W-1:0] half_pp_t;
  typedef logic signed [PP_W-1:0] pp_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    half_pp_t low;
    half_pp_t high;
  } split_pp_t;

  // Multiply a 17-bit signed part by the low 8 bits and by the signed high 9 bits of another.
  // The two halves are added in EX2, so that EX1 holds only a 17 x 9 multiplier behind the
  // operand bypass.
  function automatic split_pp_t multiply_split(part_t x, part_t y);
    half_pp_t  x_wide;
    half_pp_t  low_wide;
    half_pp_t  high_wide;
    split_pp_t result;
    x_wide = {{SLICE_W{x[PART_W-1]}}, x};
    low_wide = {{(HALF_PP_W - SPLIT) {1'b0}}, y[SPLIT-1:0]};
    high_wide = {{PART_W{y[PART_W-1]}}, slice_t'(y[PART_W-1:SPLIT])};
    result.low = x_wide * low_wide;
    result.high = x_wide * high_wide;
    return result;
  endfunction

  // Join the two halves of a product
  function automatic pp_t join_split(split_pp_t value);
    pp_t low;
    pp_t high;
    low  = {{(PP_W - HALF_PP_W) {value.low[HALF_PP_W-1]}}, value.low};
    high = {{(PP_W - HALF_PP_W) {value.high[HALF_PP_W-1]}}, value.high};
    return low + (high <<< SPLIT);
  endfunction

  // Widen a partial product to the sum width
  function automatic sum_t widen(pp_t value);
    return {{(SUM_W - PP_W) {value[PP_W-1]}}, value};
  endfunction

  function automatic logic is_mac_op(op_e op);
    return (op >= OP_MUL) && (op <= OP_ACCCLR);
  endfunction

  // EX1 operand preparation
  logic                    signed_a;
  logic                    signed_b;
  logic                    q15_op;
  part_t                   a_high;
  part_t                   a_low;
  part_t                   b_high;
  part_t                   b_low;

  // Stage register
  split_pp_t               pp_low_low_q;
  split_pp_t               pp_low_high_q;
  split_pp_t               pp_high_low_q;
  split_pp_t               pp_high_high_q;
  logic      [SHIFT_W-1:0] shift_q;
  dword_t                  write_value_q;

  // EX2 sum and result
  logic                    keep_high;
  sum_t                    product;
  sum_t                    addend;
  sum_t                    sum;
  logic                    subtract;
  word_t                   q15_result;
  word_t                   q31_result;
  dword_t                  sat_sum;
  dword_t                  acc_shifted;
  logic      [SHIFT_W-1:0] round_index;
  logic                    round_bit;
  word_t                   round_result;

  // Select operand signedness
  always_comb begin
    unique case (ex1_op_i)
      OP_MULHU: begin
        signed_a = 1'b0;
        signed_b = 1'b0;
      end
      OP_MULHSU: begin
        signed_a = 1'b1;
        signed_b = 1'b0;
      end
      default: begin
        signed_a = 1'b1;
        signed_b = 1'b1;
      end
    endcase
  end

  // Split 33-bit operands into a signed high part and an unsigned low part
  // MULQ15 only signs the low parts and EX2 takes the low product alone, which keeps a wide
  // operand multiplexer out of the multiplier inputs.
  assign q15_op = ex1_op_i == OP_MULQ15;
  assign a_high = {signed_a & ex1_a_i[XLEN-1], ex1_a_i[XLEN-1:HALF_W]};
  assign b_high = {signed_b & ex1_b_i[XLEN-1], ex1_b_i[XLEN-1:HALF_W]};
  assign a_low  = {q15_op & ex1_a_i[HALF_W-1], ex1_a_i[HALF_W-1:0]};
  assign b_low  = {q15_op & ex1_b_i[HALF_W-1], ex1_b_i[HALF_W-1:0]};

  // Register the partial products
  always_ff @(posedge clk_i) begin
    if (load_i && is_mac_op(ex1_op_i)) begin
      pp_low_low_q   <= multiply_split(a_low, b_low);
      pp_low_high_q  <= multiply_split(a_low, b_high);
      pp_high_low_q  <= multiply_split(a_high, b_low);
      pp_high_high_q <= multiply_split(a_high, b_high);
      shift_q        <= ex1_b_i[SHIFT_W-1:0];
      write_value_q  <= {ex1_b_i, ex1_a_i};
    end
  end

  // Sum the partial products
  assign keep_high = ex2_op_i != OP_MULQ15;
  assign product = widen(
      join_split(pp_low_low_q)
  ) + (keep_high ? ((widen(
      join_split(pp_low_high_q)
  ) + widen(
      join_split(pp_high_low_q)
  )) <<< HALF_W) + (widen(
      join_split(pp_high_high_q)
  ) <<< XLEN) : '0);

  // Pick the addend
  // The MULQ15 and MULQ31 rounding constants enter as the addend, so one adder serves every
  // operation.
  always_comb begin
    unique case (ex2_op_i)
      OP_MULQ15: addend = sum_t'(1) <<< (HALF_W - 2);
      OP_MULQ31: addend = sum_t'(1) <<< (XLEN - 2);
      OP_MAC, OP_MSU, OP_MACS, OP_MSUS: addend = {{(SUM_W - 64) {ex2_acc_i[63]}}, ex2_acc_i};
      default: addend = '0;
    endcase
  end

  assign subtract = (ex2_op_i == OP_MSU) || (ex2_op_i == OP_MSUS);
  assign sum = subtract ? addend - product : addend + product;

  // Saturate the Q15 product
  always_comb begin
    if (sum[SUM_W-1:XLEN-2] == '0 || sum[SUM_W-1:XLEN-2] == '1) begin
      q15_result = {{HALF_W{sum[XLEN-2]}}, sum[XLEN-2:HALF_W-1]};
    end else begin
      q15_result = sum[SUM_W-1] ? 32'hffff_8000 : 32'h0000_7fff;
    end
  end

  // Saturate the Q31 product
  always_comb begin
    if (sum[SUM_W-1:2*XLEN-2] == '0 || sum[SUM_W-1:2*XLEN-2] == '1) begin
      q31_result = sum[2*XLEN-2:XLEN-1];
    end else begin
      q31_result = sum[SUM_W-1] ? 32'h8000_0000 : 32'h7fff_ffff;
    end
  end

  // Saturate the accumulation
  always_comb begin
    if (sum[SUM_W-1:63] == '0 || sum[SUM_W-1:63] == '1) begin
      sat_sum = sum[63:0];
    end else begin
      sat_sum = sum[SUM_W-1] ? 64'h8000_0000_0000_0000 : 64'h7fff_ffff_ffff_ffff;
    end
  end

  // Shift the accumulator read and round half up
  always_comb begin
    acc_shifted = $signed(ex2_acc_i) >>> shift_q;
    round_index = shift_q - 1'b1;
    round_bit   = (shift_q != '0) && ex2_acc_i[round_index];
    if (acc_shifted[63:XLEN-1] == '0 || acc_shifted[63:XLEN-1] == '1) begin
      if (acc_shifted[XLEN-1:0] == 32'h7fff_ffff && round_bit) begin
        round_result = 32'h7fff_ffff;
      end else begin
        round_result = acc_shifted[XLEN-1:0] + word_t'(round_bit);
      end
    end else begin
      round_result = acc_shifted[63] ? 32'h8000_0000 : 32'h7fff_ffff;
    end
  end

  // Select the GPR result
  always_comb begin
    unique case (ex2_op_i)
      OP_MUL:    ex2_result_o = sum[XLEN-1:0];
      OP_MULH, OP_MULHSU, OP_MULHU: ex2_result_o = sum[2*XLEN-1:XLEN];
      OP_MULQ15: ex2_result_o = q15_result;
      OP_MULQ31: ex2_result_o = q31_result;
      OP_ACCRD:  ex2_result_o = round_result;
      OP_ACCRDL: ex2_result_o = ex2_acc_i[XLEN-1:0];
      OP_ACCRDH: ex2_result_o = ex2_acc_i[2*XLEN-1:XLEN];
      default:   ex2_result_o = '0;
    endcase
  end

  // Select the accumulator result
  always_comb begin
    unique case (ex2_op_i)
      OP_MAC, OP_MSU:   ex2_acc_result_o = sum[63:0];
      OP_MACS, OP_MSUS: ex2_acc_result_o = sat_sum;
      OP_ACCWR:         ex2_acc_result_o = write_value_q;
      default:          ex2_acc_result_o = '0;
    endcase
  end

  `COR_ASSERT(a_mac_products_known, ex2_valid_i && is_mac_op(ex2_op_i) |-> !$isunknown
                                    ({pp_low_low_q, pp_low_high_q, pp_high_low_q, pp_high_high_q}))

endmodule
