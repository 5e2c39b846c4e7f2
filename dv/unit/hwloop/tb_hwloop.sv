// Speculative hardware-loop unit testbench

module tb_hwloop;
  import cor_pkg::*;
  import cor_sys_pkg::*;

  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned RANDOM_CYCLES = 50000;
  localparam word_t BASE = 32'h0000_1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  int unsigned loop_backs = 0;
  int unsigned exits = 0;
  int unsigned ex1_restores = 0;
  int unsigned wb_restores = 0;
  int unsigned nested_ends = 0;

  loop_regs_t committed;
  logic wb_restore;
  logic ex1_restore;
  loop_state_t ex1_state;
  word_t [NUM_LOOPS-1:0] ex1_through;
  logic ex1_taken;
  word_t f1_pc;
  logic f1_fire;
  logic f1_predicted;
  word_t f1_seq_pc;
  loop_state_t f2_state;
  logic f2_back;
  word_t f2_target;

  cor_hwloop #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .committed_i   (committed),
      .wb_restore_i  (wb_restore),
      .ex1_restore_i (ex1_restore),
      .ex1_count_i   (ex1_state.count),
      .ex1_through_i (ex1_through),
      .ex1_taken_i   (ex1_taken),
      .f1_pc_i       (f1_pc),
      .f1_fire_i     (f1_fire),
      .f1_predicted_i(f1_predicted),
      .f1_seq_pc_o   (f1_seq_pc),
      .f2_state_o    (f2_state),
      .f2_back_o     (f2_back),
      .f2_target_o   (f2_target)
  );

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // Reference counts and the F2 record they predict
  word_t       model_count  [NUM_LOOPS];
  loop_state_t model_f2;
  logic        model_back;
  word_t       model_target;

  // Count down the loops that end on a bundle, loop 0 first, written out apart from the RTL
  function automatic void model_step(input word_t pc, input word_t count[NUM_LOOPS],
                                     output logic [NUM_LOOPS-1:0] counted, output logic back,
                                     output word_t target);
    word_t bundle;
    bundle = pc & ~word_t'(BUNDLE_BYTES - 1);
    counted = '0;
    back = 1'b0;
    target = '0;
    if (bundle == committed.last[0] && count[0] != 0) begin
      counted[0] = 1'b1;
      if (count[0] > 1) begin
        back   = 1'b1;
        target = committed.start[0];
      end
    end
    if (!back && bundle == committed.last[1] && count[1] != 0) begin
      counted[1] = 1'b1;
      if (count[1] > 1) begin
        back   = 1'b1;
        target = committed.start[1];
      end
    end
  endfunction

  function automatic word_t pick_pc();
    unique case ($urandom_range(
        0, 5
    ))
      0: return committed.last[0] + 4 * $urandom_range(0, NUM_SLOTS - 1);
      1: return committed.last[1];
      2: return committed.start[0];
      default:
      return BASE + BUNDLE_BYTES * $urandom_range(0, 15) + 4 * $urandom_range(0, NUM_SLOTS - 1);
    endcase
  endfunction

  function automatic word_t small_count();
    return (word_t'($urandom_range(0, 9)) == 0) ? $urandom() : $urandom_range(0, 4);
  endfunction

  word_t fixed_pc;
  bit    use_fixed_pc = 1'b0;

  // Drive one cycle, check the outputs before the edge and the state after it
  task automatic cycle_once(input bit fire, input bit predicted, input bit wb, input bit ex1);
    word_t now[NUM_LOOPS];
    logic [NUM_LOOPS-1:0] counted;
    logic back;
    word_t target;
    word_t expected_seq;

    @(negedge clk);
    f1_pc = use_fixed_pc ? fixed_pc : pick_pc();
    f1_fire = fire;
    f1_predicted = predicted;
    wb_restore = wb;
    ex1_restore = ex1 && !wb;
    ex1_state.count[0] = small_count();
    ex1_state.count[1] = small_count();
    ex1_state.counted = NUM_LOOPS'($urandom_range(0, 3));
    ex1_taken = $urandom_range(0, 1);
    for (int i = 0; i < NUM_LOOPS; i++) begin
      ex1_through[i] = ex1_state.count[i] - word_t'(ex1_state.counted[i]);
    end

    // Pick the counts the bundle sees
    for (int i = 0; i < NUM_LOOPS; i++) begin
      if (wb) begin
        now[i] = committed.count[i];
      end else if (ex1_restore) begin
        now[i] = ex1_state.count[i] - word_t'(!ex1_taken && ex1_state.counted[i]);
      end else begin
        now[i] = model_count[i];
      end
    end
    if (wb) wb_restores++;
    if (ex1_restore) ex1_restores++;

    model_step(f1_pc, now, counted, back, target);
    expected_seq = back ? target : (f1_pc & ~word_t'(BUNDLE_BYTES - 1)) + BUNDLE_BYTES;
    #1;
    check(f1_seq_pc == expected_seq, $sformatf(
          "next PC of %h: %h expected %h", f1_pc, f1_seq_pc, expected_seq));

    @(posedge clk);
    if (fire) begin
      model_f2.count[0] = now[0];
      model_f2.count[1] = now[1];
      model_f2.counted = counted;
      model_back = back;
      model_target = target;
      if (back) loop_backs++;
      if (counted != '0 && !back) exits++;
      if (counted == 2'b11) nested_ends++;
    end
    for (int i = 0; i < NUM_LOOPS; i++) begin
      model_count[i] = (fire && !predicted && counted[i]) ? now[i] - 1 : now[i];
    end
    #1;
    check(u_dut.count_q[0] == model_count[0] && u_dut.count_q[1] == model_count[1], $sformatf(
          "counts %0d %0d expected %0d %0d",
          u_dut.count_q[0],
          u_dut.count_q[1],
          model_count[0],
          model_count[1]
          ));
    if (fire) begin
      check(f2_state == model_f2, "F2 loop state");
      check(f2_back == model_back && (!model_back || f2_target == model_target), "F2 loop branch");
    end
  endtask

  // Set the committed registers as a setup would, both ends on one bundle now and then
  task automatic new_loops();
    committed.start[1] = BASE + BUNDLE_BYTES;
    committed.last[1] = committed.start[1] + BUNDLE_BYTES * $urandom_range(0, 6);
    committed.start[0] = committed.start[1] + BUNDLE_BYTES * $urandom_range(0, 1);
    committed.last[0] = ($urandom_range(0, 2) == 0) ? committed.last[1] :
        committed.start[0] + BUNDLE_BYTES * $urandom_range(0, 3);
    committed.count[0] = small_count();
    committed.count[1] = small_count();
  endtask

  initial begin
    committed = '0;
    wb_restore = 1'b0;
    ex1_restore = 1'b0;
    ex1_state = '0;
    ex1_through = '0;
    ex1_taken = 1'b0;
    f1_pc = BASE;
    f1_fire = 1'b0;
    f1_predicted = 1'b0;
    model_count = '{default: '0};
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    $display("hwloop: a one-bundle body counts down once a fetch");
    committed.start[0] = BASE;
    committed.last[0] = BASE;
    committed.count[0] = 3;
    fixed_pc = BASE;
    use_fixed_pc = 1'b1;
    cycle_once(1'b1, 1'b0, 1'b1, 1'b0);
    check(f2_back && f2_target == BASE && f2_state.count[0] == 3, "first pass goes back");
    cycle_once(1'b1, 1'b0, 1'b0, 1'b0);
    check(f2_back && f2_state.count[0] == 2, "second pass goes back");
    cycle_once(1'b1, 1'b0, 1'b0, 1'b0);
    check(!f2_back && f2_state.count[0] == 1 && f2_state.counted[0], "third pass falls through");
    cycle_once(1'b1, 1'b0, 1'b0, 1'b0);
    check(!f2_back && f2_state.count[0] == 0 && !f2_state.counted[0], "spent loop is left alone");
    use_fixed_pc = 1'b0;

    $display("hwloop: random fetch, prediction and restores, %0d cycles", RANDOM_CYCLES);
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      if (n % 500 == 0) new_loops();
      cycle_once($urandom_range(0, 3) != 0, $urandom_range(0, 7) == 0, $urandom_range(0, 15) == 0,
                 $urandom_range(0, 7) == 0);
    end

    $display("hwloop: a flipped count travels with the bundle and a WB restore clears it");
    committed.start[0] = BASE;
    committed.last[0]  = BASE + BUNDLE_BYTES;
    committed.count[0] = 5;
    committed.count[1] = 0;
    cycle_once(1'b0, 1'b0, 1'b1, 1'b0);
    force u_dut.count_q[0] = 32'd9;
    @(negedge clk);
    f1_pc = BASE;
    f1_fire = 1'b1;
    wb_restore = 1'b0;
    ex1_restore = 1'b0;
    @(posedge clk);
    release u_dut.count_q[0];
    #1;
    check(f2_state.count[0] == 9, "the flipped count is carried for the gate to compare");
    use_fixed_pc = 1'b1;
    cycle_once(1'b1, 1'b0, 1'b1, 1'b0);
    check(f2_state.count[0] == 5 && u_dut.count_q[0] == 5, "WB restore takes the committed count");

    $display("hwloop: %0d loop backs, %0d exits, %0d nested ends, %0d EX1 and %0d WB restores",
             loop_backs, exits, nested_ends, ex1_restores, wb_restores);
    check(loop_backs > 1000 && exits > 1000 && nested_ends > 50,
          "random run reached too few loop ends");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "hardware-loop unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
