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
  localparam int unsigned OPERAND_W = XLEN + 1;
  localparam int unsigned ROW_W = OPERAND_W + 1;
  localparam int unsigned SUM_W = 2 * OPERAND_W;
  localparam int unsigned NUM_DIGITS = (OPERAND_W + 1) / 2;
  localparam int unsigned NUM_ROWS = NUM_DIGITS + 1;
  localparam int unsigned SHIFT_W = 6;

  typedef logic [OPERAND_W-1:0] operand_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Rows left after each level of 3:2 compressors
  function automatic int unsigned rows_at(int unsigned level);
    int unsigned rows;
    rows = NUM_ROWS;
    for (int unsigned step = 0; step < level; step++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned count_levels();
    int unsigned level;
    level = 0;
    while (rows_at(
        level
    ) > 2) begin
      level++;
    end
    return level;
  endfunction

  // First row of each level in the node array
  function automatic int unsigned level_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned step = 0; step < level; step++) begin
      base += rows_at(step);
    end
    return base;
  endfunction

  localparam int unsigned TREE_LEVELS = count_levels();
  localparam int unsigned NUM_NODES = level_base(TREE_LEVELS + 1);

  // Sign-extension constant of the partial product rows
  // Each row carries its sign bit inverted, which adds 2^33 at its weight. The sum of those
  // terms is taken off once here, so no row needs its sign copied up to the top.
  function automatic sum_t sign_constant();
    sum_t value;
    value = '0;
    for (int unsigned digit = 0; digit < NUM_DIGITS; digit++) begin
      value = value - (sum_t'(1) << (2 * digit + OPERAND_W));
    end
    return value;
  endfunction

  // Add two words with a Kogge-Stone carry network
  // Synthesis trades an adder it builds itself for area down to a ripple chain wherever its own
  // layout estimate has time, so the carries are written out as a tree here.
  function automatic sum_t prefix_add(sum_t x, sum_t y);
    sum_t generate_bits;
    sum_t propagate_bits;
    sum_t half_sum;
    half_sum = x ^ y;
    generate_bits = x & y;
    propagate_bits = half_sum;
    for (int unsigned span = 1; span < SUM_W; span = 2 * span) begin
      for (int unsigned bit_index = SUM_W - 1; bit_index >= span; bit_index--) begin
        generate_bits[bit_index] = generate_bits[bit_index]
            | (propagate_bits[bit_index] & generate_bits[bit_index-span]);
        propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
      end
    end
    return half_sum ^ {generate_bits[SUM_W-2:0], 1'b0};
  endfunction

  function automatic sum_t majority(sum_t x, sum_t y, sum_t z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  function automatic logic is_mac_op(op_e op);
    return (op >= OP_MUL) && (op <= OP_ACCCLR);
  endfunction

  // EX1 operands and partial products
  logic                      signed_a;
  logic                      signed_b;
  logic                      q15_op;
  logic                      negate;
  operand_t                  multiplicand;
  operand_t                  multiplier;
  logic     [ OPERAND_W+1:0] booth_bits;
  row_t                      multiplicand_one;
  row_t                      multiplicand_two;
  logic     [NUM_DIGITS-1:0] digit_one;
  logic     [NUM_DIGITS-1:0] digit_two;
  logic     [NUM_DIGITS-1:0] digit_neg;
  row_t     [NUM_DIGITS-1:0] digit_row;
  sum_t     [ NUM_NODES-1:0] node;

  // Stage register
  sum_t                      sum_q;
  sum_t                      carry_q;
  logic     [   SHIFT_W-1:0] shift_q;
  dword_t                    write_value_q;

  // EX2 sum and result
  logic                      acc_op;
  sum_t                      addend;
  sum_t                      merged_sum;
  sum_t                      merged_carry;
  sum_t                      sum;
  word_t                     q15_result;
  word_t                     q31_result;
  dword_t                    sat_sum;
  dword_t                    acc_shifted;
  logic     [   SHIFT_W-1:0] round_index;
  logic                      round_bit;
  word_t                     round_result;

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

  // Extend the operands to 33 bits, the multiplicand of MULQ15 from its low half
  // MULQ15 clears the Booth digits above the low half instead of extending the multiplier, so
  // that no select sits between the multiplier's bypass and its recoding.
  assign q15_op = ex1_op_i == OP_MULQ15;
  assign negate = (ex1_op_i == OP_MSU) || (ex1_op_i == OP_MSUS);

  assign multiplicand[HALF_W-1:0] = ex1_a_i[HALF_W-1:0];
  assign multiplicand[XLEN-1:HALF_W] = q15_op ? {HALF_W{ex1_a_i[HALF_W-1]}} : ex1_a_i[XLEN-1:HALF_W];
  assign multiplicand[XLEN] = q15_op ? ex1_a_i[HALF_W-1] : signed_a & ex1_a_i[XLEN-1];
  assign multiplier = {signed_b & ex1_b_i[XLEN-1], ex1_b_i};

  // Recode the multiplier in radix-4 Booth digits
  // An MSU or MSUS flips the sign of every digit, so the rows sum to the negated product and EX2
  // always adds. A zero digit with its sign flipped still contributes zero.
  assign booth_bits = {multiplier[OPERAND_W-1], multiplier, 1'b0};
  assign multiplicand_one = {multiplicand[OPERAND_W-1], multiplicand};
  assign multiplicand_two = {multiplicand, 1'b0};

  for (genvar digit = 0; digit < NUM_DIGITS; digit++) begin : gen_digit
    logic [2:0] bits;

    assign bits = booth_bits[2*digit+:3];

    if (digit < HALF_W / 2) begin : gen_low
      assign digit_one[digit] = bits[1] ^ bits[0];
      assign digit_two[digit] = (bits == 3'b011) || (bits == 3'b100);
    end else begin : gen_high
      assign digit_one[digit] = !q15_op && (bits[1] ^ bits[0]);
      assign digit_two[digit] = !q15_op && ((bits == 3'b011) || (bits == 3'b100));
    end

    assign digit_neg[digit] = bits[2] ^ negate;
    assign digit_row[digit] = ({ROW_W{digit_one[digit]}} & multiplicand_one
                               | {ROW_W{digit_two[digit]}} & multiplicand_two)
                              ^ {ROW_W{digit_neg[digit]}};
  end

  // Place the partial product rows
  // The negation carry of a digit sits in the two free bits below the next row, and the last
  // one in the constant row.
  for (genvar digit = 0; digit < NUM_DIGITS; digit++) begin : gen_place
    sum_t row;

    assign row = sum_t'({~digit_row[digit][ROW_W-1], digit_row[digit][ROW_W-2:0]}) << (2 * digit);

    if (digit == 0) begin : gen_first
      assign node[digit] = row;
    end else begin : gen_later
      assign node[digit] = row | (sum_t'(digit_neg[digit-1]) << (2 * digit - 2));
    end
  end

  always_comb begin
    node[NUM_DIGITS] = sign_constant();
    node[NUM_DIGITS][2*NUM_DIGITS-2] = digit_neg[NUM_DIGITS-1];
  end

  // Reduce the rows to a sum and carry vector with rows of 3:2 compressors
  for (genvar level = 0; level < TREE_LEVELS; level++) begin : gen_level
    localparam int unsigned IN_BASE = level_base(level);
    localparam int unsigned OUT_BASE = level_base(level + 1);
    localparam int unsigned GROUPS = rows_at(level) / 3;
    localparam int unsigned LEFT = rows_at(level) % 3;

    for (genvar group = 0; group < GROUPS; group++) begin : gen_group
      sum_t x;
      sum_t y;
      sum_t z;

      assign x = node[IN_BASE+3*group];
      assign y = node[IN_BASE+3*group+1];
      assign z = node[IN_BASE+3*group+2];
      assign node[OUT_BASE+2*group] = x ^ y ^ z;
      assign node[OUT_BASE+2*group+1] = majority(x, y, z) << 1;
    end

    for (genvar row = 0; row < LEFT; row++) begin : gen_pass
      assign node[OUT_BASE+2*GROUPS+row] = node[IN_BASE+3*GROUPS+row];
    end
  end

  // Register the carry-save product
  always_ff @(posedge clk_i) begin
    if (load_i && is_mac_op(ex1_op_i)) begin
      sum_q         <= node[NUM_NODES-2];
      carry_q       <= node[NUM_NODES-1];
      shift_q       <= ex1_b_i[SHIFT_W-1:0];
      write_value_q <= {ex1_b_i, ex1_a_i};
    end
  end

  // Pick the addend
  // The MULQ15 and MULQ31 rounding constants enter as the addend, so one adder serves every
  // operation.
  assign acc_op = ex2_op_i inside {OP_MAC, OP_MSU, OP_MACS, OP_MSUS};

  always_comb begin
    addend = '0;
    if (acc_op) begin
      addend = {{(SUM_W - 64) {ex2_acc_i[63]}}, ex2_acc_i};
    end else if (ex2_op_i == OP_MULQ15) begin
      addend[HALF_W-2] = 1'b1;
    end else if (ex2_op_i == OP_MULQ31) begin
      addend[XLEN-2] = 1'b1;
    end
  end

  // Merge the addend in carry-save form and resolve the carries
  assign merged_sum = addend ^ sum_q ^ carry_q;
  assign merged_carry = majority(addend, sum_q, carry_q) << 1;
  assign sum = prefix_add(merged_sum, merged_carry);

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

  `COR_STATIC_ASSERT(gen_tree_check, rows_at(TREE_LEVELS) == 2,
                     "cor_mac: tree must end in two rows")

  `COR_ASSERT(a_mac_products_known, ex2_valid_i && is_mac_op(ex2_op_i) |-> !$isunknown({sum_q,
                                                                                        carry_q}))

`ifndef SYNTHESIS
  // Check the reduced rows against the exact product of the extended operands
  logic signed [   HALF_W-1:0] check_low;
  logic signed [OPERAND_W-1:0] check_a;
  logic signed [OPERAND_W-1:0] check_b;
  sum_t                        check_product;

  assign check_low = ex1_b_i[HALF_W-1:0];
  assign check_a = multiplicand;
  assign check_b = q15_op ? OPERAND_W'(check_low) : multiplier;
  assign check_product = sum_t'(check_a) * sum_t'(check_b);

  `COR_ASSERT(
      a_mac_carry_save_exact,
      load_i && is_mac_op(ex1_op_i) && !$isunknown({ex1_a_i, ex1_b_i})
      |-> node[NUM_NODES-2] + node[NUM_NODES-1] == (negate ? -check_product : check_product))
`endif

endmodule
