// Divider pair testbench

`include "cor_assert.svh"

module tb_div;

  import cor_pkg::*;
  import cor_ex_pkg::*;

  localparam int unsigned LANES = 2;
  localparam int unsigned WAIT_LIMIT = 4 * DIV_CYCLES;
  localparam int unsigned RANDOM_RUNS = 200;

  logic clk;
  logic rst_n;

  // Inputs of both lanes
  logic hold_ex1;
  logic hold_ex2;
  logic kill;
  logic second;
  word_t slot_address;
  logic withhold;
  logic entry;
  logic discard;
  logic [LANES-1:0] ex1_div;
  logic [LANES-1:0] ecc_err;
  op_e [LANES-1:0] op;
  word_t [LANES-1:0] a;
  word_t [LANES-1:0] b;
  word_t [LANES-1:0] where;
  logic [LANES-1:0][6:0] a_check;
  logic [LANES-1:0][6:0] b_check;
  logic [LANES-1:0] leave;

  // Outputs
  logic [LANES-1:0] ex2_div;
  logic [LANES-1:0] ex2_wait;
  word_t [LANES-1:0] ex2_result;
  div_peer_t [LANES-1:0] peer;

  int errors;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cor_div_unit u_div (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .hold_ex1_i   (hold_ex1),
        .rr_a_check_i (a_check[lane]),
        .rr_b_check_i (b_check[lane]),
        .ex1_div_i    (ex1_div[lane]),
        .ex1_op_i     (op[lane]),
        .ex1_a_i      (a[lane]),
        .ex1_b_i      (b[lane]),
        .ex1_ecc_err_i(ecc_err[lane]),
        .ex1_where_i  (where[lane]),
        .ex1_second_i (second),
        .ex1_checked_i(1'b1),
        .ex1_block_i  (1'b0),
        .ex1_leave_i  (leave[lane]),
        .kill_ex1_i   (kill),
        .hold_ex2_i   (hold_ex2),
        .kill_ex2_i   (kill),
        .ex2_skip_i   (1'b0),
        .ex2_cut_i    (1'b0),
        .ex2_div_o    (ex2_div[lane]),
        .ex2_wait_o   (ex2_wait[lane]),
        .ex2_result_o (ex2_result[lane]),
        .peer_i       (peer[LANES-1-lane]),
        .peer_o       (peer[lane]),
        .withhold_i   (withhold),
        .entry_i      (entry),
        .discard_i    (discard)
    );
  end

  // The pair shares its EX2 hold
  assign hold_ex2 = |ex2_wait;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Expected result of an unsigned divide or remainder
  function automatic word_t reference(op_e kind, word_t dividend, word_t divisor);
    if (divisor == 0) return (kind == OP_DIVU) ? '1 : dividend;
    return (kind == OP_DIVU) ? dividend / divisor : dividend % divisor;
  endfunction

  // Check bits of a register-file word
  function automatic logic [6:0] check_bits(word_t data);
    cw32_t cw = tb_lane_ref_pkg::dtcm_encode(data, '0);
    return cw[38:32];
  endfunction

  task automatic fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endtask

  // One divide of both lanes from EX1 to the cycle it leaves EX2
  // The upset runs once the divide has started: 0 none, 1 a stuck quotient bit in lane 1's
  // first engine, 2 a different first operand in lane 1, 3 a stuck quotient bit in lane 1's
  // second engine. Flag marks a corrected read of the first
  // operand in both lanes. The result is the number of EX2 cycles and the two results.
  task automatic run_divide(op_e kind, word_t dividend, word_t divisor, int upset, bit flag,
                            output int cycles, output word_t result_main,
                            output word_t result_shadow);
    // Register read with the check bits of the file words
    @(negedge clk);
    hold_ex1 = 1'b0;
    a_check = {2{check_bits(dividend)}};
    b_check = {2{check_bits(divisor)}};
    @(negedge clk);

    // EX1, with the operands as read
    ex1_div = '1;
    leave = '1;
    op = {2{kind}};
    a = {2{flag ? dividend ^ 32'h0000_0100 : dividend}};
    if (upset == 2) a[1] = dividend ^ 32'h0001_0000;
    b = {2{divisor}};
    where = {2{slot_address}};
    ecc_err = {2{flag}};
    hold_ex1 = 1'b1;
    @(negedge clk);
    ex1_div = '0;
    leave = '0;
    ecc_err = '0;
    a = {2{32'hdead_beef}};
    if (upset == 1) force g_lane[1].u_div.gen_engine[0].u_engine.quotient_q[3] = 1'b1;
    if (upset == 3) force g_lane[1].u_div.gen_engine[1].u_engine.quotient_q[3] = 1'b1;

    // EX2 until the shared hold drops
    cycles = 1;
    while (hold_ex2 && cycles < WAIT_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
    result_main = ex2_result[0];
    result_shadow = ex2_result[1];
    if (cycles >= WAIT_LIMIT) fail($sformatf("a divide waited %0d cycles in EX2", cycles));
    @(negedge clk);
    if (upset == 1) release g_lane[1].u_div.gen_engine[0].u_engine.quotient_q[3];
    if (upset == 3) release g_lane[1].u_div.gen_engine[1].u_engine.quotient_q[3];
  endtask

  // Mark the kept results for reuse, as a withhold does
  task automatic pulse_withhold();
    @(negedge clk);
    withhold = 1'b1;
    @(negedge clk);
    withhold = 1'b0;
  endtask

  // Mark the kept results for reuse by their own lanes, as an interrupt or halt entry does
  task automatic pulse_entry();
    @(negedge clk);
    entry = 1'b1;
    @(negedge clk);
    entry = 1'b0;
  endtask

  task automatic expect_run(string what, int cycles, int want_cycles, word_t got_main,
                            word_t got_shadow, word_t want_main, word_t want_shadow);
    if (cycles != want_cycles) fail($sformatf("%s: %0d EX2 cycles, expected %0d", what, cycles, want_cycles));
    if (got_main != want_main || got_shadow != want_shadow) begin
      fail($sformatf("%s: results %h %h, expected %h %h", what, got_main, got_shadow, want_main,
                     want_shadow));
    end
    $display("tb_div: %s: %0d EX2 cycles, results %h %h", what, cycles, got_main, got_shadow);
  endtask

  initial begin
    int cycles;
    int restarts;
    word_t main_result, shadow_result, want, upset_want;
    errors = 0;
    rst_n = 1'b0;
    hold_ex1 = 1'b0;
    kill = 1'b0;
    second = 1'b0;
    slot_address = 32'h0000_1040;
    withhold = 1'b0;
    entry = 1'b0;
    discard = 1'b0;
    ex1_div = '0;
    leave = '0;
    ecc_err = '0;
    op = {2{OP_DIVU}};
    a = '0;
    b = '0;
    where = '0;
    a_check = '0;
    b_check = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // A clean divide takes the compare cycle after its result
    want = reference(OP_DIVU, 32'd1000003, 32'd97);
    run_divide(OP_DIVU, 32'd1000003, 32'd97, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("clean divide", cycles, DIV_CYCLES + 1, main_result, shadow_result, want, want);

    // Both lanes reuse their kept results after a withhold
    pulse_withhold();
    run_divide(OP_DIVU, 32'd1000003, 32'd97, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("replay of the clean divide", cycles, 2, main_result, shadow_result, want, want);

    // After an entry both lanes reuse their own kept results, once
    want = reference(OP_REMU, 32'd100, 32'd7);
    run_divide(OP_REMU, 32'd100, 32'd7, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("divide before an entry", cycles, DIV_CYCLES + 1, main_result, shadow_result, want,
               want);
    pulse_entry();
    run_divide(OP_REMU, 32'd100, 32'd7, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("same divide after the entry", cycles, 2, main_result, shadow_result, want, want);
    run_divide(OP_REMU, 32'd100, 32'd7, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("same divide again", cycles, DIV_CYCLES + 1, main_result, shadow_result, want,
               want);

    // An entry offers no lane its partner's result, so a lane whose own kept result does not
    // match divides again and the pair waits for it
    want = reference(OP_DIVU, 32'h0135_7531, 32'd5);
    upset_want = reference(OP_DIVU, 32'h0135_7531 ^ 32'h0001_0000, 32'd5);
    run_divide(OP_DIVU, 32'h0135_7531, 32'd5, 2, 1'b0, cycles, main_result, shadow_result);
    expect_run("operand upset in lane 1 before an entry", cycles, DIV_CYCLES + 1, main_result,
               shadow_result, want, upset_want);
    pulse_entry();
    run_divide(OP_DIVU, 32'h0135_7531, 32'd5, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("lane 1 divides again after the entry", cycles, DIV_CYCLES + 1, main_result,
               shadow_result, want, want);

    // A stuck engine restarts once, then goes on with the pair's results different
    want = reference(OP_REMU, 32'hfedc_ba98, 32'd1234567);
    run_divide(OP_REMU, 32'hfedc_ba98, 32'd1234567, 1, 1'b0, cycles, main_result, shadow_result);
    restarts = int'(g_lane[0].u_div.restarted_q[0]) + int'(g_lane[1].u_div.restarted_q[0]);
    if (restarts != 2) fail($sformatf("stuck engine: %0d lanes restarted, expected 2", restarts));
    if (cycles != 2 * DIV_CYCLES + 1) begin
      fail($sformatf("stuck engine: %0d EX2 cycles, expected %0d", cycles, 2 * DIV_CYCLES + 1));
    end
    if (main_result != want) fail("stuck engine: the healthy lane's result differs");
    if (shadow_result == want) fail("stuck engine: the stuck bit did not change the result");
    $display("tb_div: stuck engine: %0d EX2 cycles, one restart, results %h %h go to CK", cycles,
             main_result, shadow_result);

    // A different operand in one lane restarts nothing, and the replay takes the partner's result
    want = reference(OP_DIVU, 32'h0765_4321, 32'd3);
    upset_want = reference(OP_DIVU, 32'h0765_4321 ^ 32'h0001_0000, 32'd3);
    run_divide(OP_DIVU, 32'h0765_4321, 32'd3, 2, 1'b0, cycles, main_result, shadow_result);
    expect_run("operand upset in lane 1", cycles, DIV_CYCLES + 1, main_result, shadow_result, want,
               upset_want);
    pulse_withhold();
    run_divide(OP_DIVU, 32'h0765_4321, 32'd3, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("replay with lane 1 taking lane 0's result", cycles, 2, main_result, shadow_result,
               want, want);

    // A slot address upset in both lanes alike leaves the operation and operands, so the replay
    // at the right address still takes the kept result
    want = reference(OP_REMU, 32'h0bad_f00d, 32'd41);
    slot_address = 32'h0000_5044;
    run_divide(OP_REMU, 32'h0bad_f00d, 32'd41, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("divide at an upset slot address", cycles, DIV_CYCLES + 1, main_result,
               shadow_result, want, want);
    slot_address = 32'h0000_1040;
    pulse_withhold();
    run_divide(OP_REMU, 32'h0bad_f00d, 32'd41, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("replay at the right slot address", cycles, 2, main_result, shadow_result, want,
               want);

    // A corrected read divides from the corrected word, so its replay finds the kept result
    want = reference(OP_DIVU, 32'h1357_9bdf, 32'd77);
    run_divide(OP_DIVU, 32'h1357_9bdf, 32'd77, 0, 1'b1, cycles, main_result, shadow_result);
    expect_run("corrected operand", cycles, DIV_CYCLES + 1, main_result, shadow_result, want, want);
    pulse_withhold();
    run_divide(OP_DIVU, 32'h1357_9bdf, 32'd77, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("replay after the corrected read", cycles, 2, main_result, shadow_result, want,
               want);

    // Marking the pair faulty drops the kept results
    @(negedge clk);
    discard = 1'b1;
    @(negedge clk);
    discard = 1'b0;
    pulse_withhold();
    run_divide(OP_DIVU, 32'h1357_9bdf, 32'd77, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("divide after a discard", cycles, DIV_CYCLES + 1, main_result, shadow_result, want,
               want);

    // A split bundle keeps one result per engine. The second group's divide on the second engine
    // leaves the first group's result in place, and after a withhold both replays reuse their own.
    want = reference(OP_DIVU, 32'h0246_8ace, 32'd13);
    upset_want = reference(OP_REMU, 32'h0246_8ace, 32'd13);
    run_divide(OP_DIVU, 32'h0246_8ace, 32'd13, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("first group of a split bundle", cycles, DIV_CYCLES + 1, main_result,
               shadow_result, want, want);
    second = 1'b1;
    slot_address = 32'h0000_1050;
    run_divide(OP_REMU, 32'h0246_8ace, 32'd13, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("second group of a split bundle", cycles, DIV_CYCLES + 1, main_result,
               shadow_result, upset_want, upset_want);
    second = 1'b0;
    pulse_withhold();
    slot_address = 32'h0000_1040;
    run_divide(OP_DIVU, 32'h0246_8ace, 32'd13, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("replay of the first group", cycles, 2, main_result, shadow_result, want, want);
    slot_address = 32'h0000_1050;
    run_divide(OP_REMU, 32'h0246_8ace, 32'd13, 0, 1'b0, cycles, main_result, shadow_result);
    expect_run("replay of the second group", cycles, 2, main_result, shadow_result, upset_want,
               upset_want);
    slot_address = 32'h0000_1040;

    // A stuck second engine fails a second group. Its replay issues as a first group, takes
    // the second engine of its kept result and fails again, so the pair's failures add up.
    want = reference(OP_DIVU, 32'h00ab_cdef, 32'd19);
    second = 1'b1;
    run_divide(OP_DIVU, 32'h00ab_cdef, 32'd19, 3, 1'b0, cycles, main_result, shadow_result);
    second = 1'b0;
    if (cycles != 2 * DIV_CYCLES + 1) begin
      fail($sformatf("stuck second engine: %0d EX2 cycles, expected %0d", cycles,
                     2 * DIV_CYCLES + 1));
    end
    if (main_result != want || shadow_result == want) begin
      fail($sformatf("stuck second engine: results %h %h, expected %h and another", main_result,
                     shadow_result, want));
    end
    pulse_withhold();
    run_divide(OP_DIVU, 32'h00ab_cdef, 32'd19, 3, 1'b0, cycles, main_result, shadow_result);
    if (main_result != want || shadow_result == want) begin
      fail($sformatf("replay on the stuck second engine: results %h %h, expected %h and another",
                     main_result, shadow_result, want));
    end
    $display("tb_div: replay of a second group on its stuck engine: %0d EX2 cycles, results %h %h",
             cycles, main_result, shadow_result);
    pulse_withhold();
    run_divide(OP_DIVU, 32'h00ab_cdef, 32'd19, 0, 1'b0, cycles, main_result, shadow_result);
    if (main_result != shadow_result) begin
      fail("divide after the stuck second engine was released: results differ");
    end

    // Random unsigned divides and remainders, every one checked against the reference
    for (int run = 0; run < RANDOM_RUNS; run++) begin
      automatic op_e kind = ($urandom_range(0, 1) == 0) ? OP_DIVU : OP_REMU;
      automatic word_t dividend = $urandom();
      automatic word_t divisor = ($urandom_range(0, 9) == 0) ? '0 : $urandom() >> $urandom_range(0, 31);
      want = reference(kind, dividend, divisor);
      run_divide(kind, dividend, divisor, 0, 1'(run % 3 == 0), cycles, main_result, shadow_result);
      if (cycles != DIV_CYCLES + 1 && cycles != 2) fail($sformatf("random divide took %0d cycles", cycles));
      if (main_result != want || shadow_result != want) begin
        fail($sformatf("random %s %h by %h: results %h %h, expected %h", kind.name(), dividend,
                       divisor, main_result, shadow_result, want));
      end
    end
    $display("tb_div: %0d random divides checked", RANDOM_RUNS);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
