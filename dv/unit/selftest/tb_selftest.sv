// Checker self-test testbench

`timescale 1ns / 1ps

module tb_selftest_build
  import cor_pkg::*;
  import cor_sys_pkg::*;
  import cor_selftest_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter bit FULL = 1'b1
) (
    output bit finished,
    output int errors
);

  localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;
  localparam int unsigned NUM_PAIRS = NUM_LANES / 2;
  localparam int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2;
  localparam int unsigned NUM_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS;
  localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4;
  localparam int unsigned INC_W = $clog2(MAX_SLOTS + 1);
  localparam logic [11:0] BASE = 12'he00;
  localparam int unsigned SEQUENCE_TESTS = 2 * REC_W + PC_FLIPS + NUM_SWEEP + NUM_VERDICT + LOOP_W
                                           + NUM_TRAP + NUM_IRQ
                                           + NUM_COMMIT + REC_W;
  localparam int unsigned SEQUENCE_CYCLES = 8 * SEQUENCE_TESTS;
  localparam int unsigned NUM_UPSETS = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  word_t boot_addr;
  reg_req_t req;
  reg_rsp_t rsp;

  always #5 clk = ~clk;

  // Checker, gate and self-test, wired as in the core. CK holds no real group.
  ck_rec_t [NUM_LANES-1:0] ck_idle;
  priv_e core_priv;
  ck_rec_t [NUM_LANES-1:0] ck_rec;
  logic test_ck;
  logic test_wb;
  logic gap;
  wb_rec_t [NUM_LANES-1:0] wb_rec;
  logic [NUM_LANES-1:0] wb_valid;
  word_t [NUM_MEM-1:0] wb_st_data;
  logic [NUM_MEM-1:0][3:0] wb_st_strb;
  logic [NUM_PAIRS-1:0] compared;
  logic [NUM_PAIRS-1:0] mismatch;
  field_mask_t [NUM_PAIRS-1:0] mask;
  logic ck_fail;
  logic [1:0] wb_div_commit;
  logic wb_div_go;
  logic ck_copy_err;
  fwd_t [NUM_LANES-1:0] wb_fwd;
  acc_fwd_t [NUM_LANES-1:0] wb_acc_fwd;
  logic [NUM_PAIRS-1:0] gate_compared;
  logic [NUM_PAIRS-1:0] gate_mismatch;
  logic gate_ck_fail;
  logic irq_valid;
  irq_id_t irq_source;
  logic irq_enable;
  logic irq_hold;
  priv_e priv;
  word_t mtvec;
  word_t mepc;
  loop_regs_t gate_loop;
  logic dbg_halt_req;
  logic dbg_ebreak_en;
  gpr_wr_t [NUM_WR-1:0] gpr_wr;
  acc_wr_t [NUM_MAC-1:0] acc_wr;
  logic [NUM_MEM-1:0] commit_st;
  logic csr_we;
  logic [CSR_W-1:0] csr_waddr;
  word_t csr_wdata;
  logic trap;
  logic [XLEN-1:0] trap_cause;
  word_t trap_epc;
  word_t trap_tval;
  logic mret;
  logic serialize;
  logic fence_i;
  logic [INC_W-1:0] instret_inc;
  logic fatal;
  logic commit_valid;
  logic withhold;
  withhold_e withhold_cause;
  logic withhold_fast;
  logic irq_take;
  logic dbg_take;
  logic dbg_ebreak;
  logic bundle_done;
  logic loop_setup;
  logic [CSR_W-1:0] loop_setup_field;
  word_t loop_setup_count;
  logic [NUM_LOOPS-1:0] loop_counted;
  logic btb_upd_valid;
  word_t btb_upd_pc;
  logic btb_upd_taken;
  word_t btb_upd_target;
  word_t arch_pc;
  logic replay_pending;
  word_t next_pc;
  logic gate_copy_err;
  commit_t commit_rec;
  logic [NUM_PAIRS-1:0] faulty;
  logic fail;
  word_t fail_pattern;
  logic copy_err;

  assign ck_idle = '0;
  assign core_priv = PRIV_U;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      wb_valid[l] = wb_rec[l].valid;
    end
  end

  cor_checker #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_checker (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ck_i        (ck_rec),
      .hold_ck_i   (1'b0),
      .kill_ck_i   (1'b0),
      .wb_o        (wb_rec),
      .wb_st_data_o(wb_st_data),
      .wb_st_strb_o(wb_st_strb),
      .compared_o  (compared),
      .mismatch_o  (mismatch),
      .mask_o      (mask),
      .ck_fail_o   (ck_fail),
      .copy_err_o  (ck_copy_err),
      .wb_fwd_o    (wb_fwd),
      .wb_acc_fwd_o(wb_acc_fwd)
  );

  cor_ck_divide #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_ck_divide (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ck_i           (ck_idle),
      .hold_ck_i      (1'b0),
      .kill_ck_i      (1'b0),
      .wb_div_commit_o(wb_div_commit)
  );

  // Pick the divide flag by the core's privilege level
  assign wb_div_go = core_priv == PRIV_M ? wb_div_commit[1] : wb_div_commit[0];

  cor_commit_gate #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_gate (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .boot_addr_i       (boot_addr),
      .fetch_enable_i    (1'b1),
      .wb_i              (wb_rec),
      .wb_st_data_i      (wb_st_data),
      .wb_st_strb_i      (wb_st_strb),
      .compared_i        (gate_compared),
      .mismatch_i        (gate_mismatch),
      .ck_fail_i         (gate_ck_fail),
      .wb_div_commit_i   (wb_div_go),
      .mtvec_i           (mtvec),
      .mepc_i            (mepc),
      .priv_i            (priv),
      .irq_valid_i       (irq_valid),
      .irq_source_i      (irq_source),
      .irq_enable_i      (irq_enable),
      .irq_hold_i        (irq_hold),
      .loop_i            (gate_loop),
      .dbg_halt_req_i    (dbg_halt_req),
      .dbg_ebreak_en_i   (dbg_ebreak_en),
      .dbg_pc_we_i       (1'b0),
      .dbg_pc_i          ('0),
      .dbg_take_o        (dbg_take),
      .dbg_ebreak_o      (dbg_ebreak),
      .bundle_done_o     (bundle_done),
      .test_i            (test_wb),
      .gpr_wr_o          (gpr_wr),
      .acc_wr_o          (acc_wr),
      .commit_st_o       (commit_st),
      .csr_we_o          (csr_we),
      .csr_waddr_o       (csr_waddr),
      .csr_wdata_o       (csr_wdata),
      .trap_o            (trap),
      .trap_cause_o      (trap_cause),
      .trap_epc_o        (trap_epc),
      .trap_tval_o       (trap_tval),
      .mret_o            (mret),
      .irq_take_o        (irq_take),
      .serialize_o       (serialize),
      .fence_i_o         (fence_i),
      .instret_inc_o     (instret_inc),
      .fatal_o           (fatal),
      .loop_setup_o      (loop_setup),
      .loop_setup_field_o(loop_setup_field),
      .loop_setup_count_o(loop_setup_count),
      .loop_counted_o    (loop_counted),
      .commit_valid_o    (commit_valid),
      .withhold_o        (withhold),
      .withhold_cause_o  (withhold_cause),
      .withhold_fast_o   (withhold_fast),
      .btb_upd_valid_o   (btb_upd_valid),
      .btb_upd_pc_o      (btb_upd_pc),
      .btb_upd_taken_o   (btb_upd_taken),
      .btb_upd_target_o  (btb_upd_target),
      .arch_pc_o         (arch_pc),
      .commit_o          (commit_rec),
      .replay_pending_o  (replay_pending),
      .next_pc_o         (next_pc),
      .copy_err_o        (gate_copy_err)
  );

  cor_selftest #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_selftest (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .reg_req_i         (req),
      .reg_rsp_o         (rsp),
      .fetch_enable_i    (1'b1),
      .arch_pc_i         (arch_pc),
      .replay_pending_i  (replay_pending),
      .faulty_pairs_i    (faulty),
      .gap_o             (gap),
      .ck_i              (ck_idle),
      .wb_valid_i        (wb_valid),
      .busy_i            (1'b0),
      .ck_o              (ck_rec),
      .test_ck_o         (test_ck),
      .test_wb_o         (test_wb),
      .compared_i        (compared),
      .mismatch_i        (mismatch),
      .mask_i            (mask),
      .ck_fail_i         (ck_fail),
      .ck_copy_err_i     (ck_copy_err),
      .compared_o        (gate_compared),
      .mismatch_o        (gate_mismatch),
      .ck_fail_o         (gate_ck_fail),
      .irq_valid_i       (1'b0),
      .irq_source_i      ('0),
      .irq_enable_i      (1'b0),
      .irq_hold_i        (1'b0),
      .priv_i            (core_priv),
      .mtvec_i           ('0),
      .mepc_i            ('0),
      .loop_i            ('0),
      .dbg_halt_req_i    (1'b0),
      .dbg_ebreak_en_i   (1'b0),
      .irq_valid_o       (irq_valid),
      .irq_source_o      (irq_source),
      .irq_enable_o      (irq_enable),
      .irq_hold_o        (irq_hold),
      .priv_o            (priv),
      .mtvec_o           (mtvec),
      .mepc_o            (mepc),
      .loop_o            (gate_loop),
      .dbg_halt_req_o    (dbg_halt_req),
      .dbg_ebreak_en_o   (dbg_ebreak_en),
      .wb_i              (wb_rec),
      .wb_st_data_i      (wb_st_data),
      .wb_st_strb_i      (wb_st_strb),
      .wb_fwd_i          (wb_fwd),
      .wb_acc_fwd_i      (wb_acc_fwd),
      .gpr_wr_i          (gpr_wr),
      .acc_wr_i          (acc_wr),
      .commit_st_i       (commit_st),
      .csr_we_i          (csr_we),
      .csr_waddr_i       (csr_waddr),
      .csr_wdata_i       (csr_wdata),
      .trap_i            (trap),
      .trap_cause_i      (trap_cause),
      .trap_epc_i        (trap_epc),
      .trap_tval_i       (trap_tval),
      .mret_i            (mret),
      .serialize_i       (serialize),
      .fence_i_i         (fence_i),
      .instret_inc_i     (instret_inc),
      .fatal_i           (fatal),
      .commit_i          (commit_valid),
      .withhold_i        (withhold),
      .withhold_cause_i  (withhold_cause),
      .withhold_fast_i   (withhold_fast),
      .irq_take_i        (irq_take),
      .dbg_take_i        (dbg_take),
      .dbg_ebreak_i      (dbg_ebreak),
      .bundle_done_i     (bundle_done),
      .loop_setup_i      (loop_setup),
      .loop_setup_field_i(loop_setup_field),
      .loop_setup_count_i(loop_setup_count),
      .loop_counted_i    (loop_counted),
      .btb_upd_valid_i   (btb_upd_valid),
      .btb_upd_pc_i      (btb_upd_pc),
      .btb_upd_taken_i   (btb_upd_taken),
      .btb_upd_target_i  (btb_upd_target),
      .next_pc_i         (next_pc),
      .gate_copy_err_i   (gate_copy_err),
      .commit_rec_i      (commit_rec),
      .fail_o            (fail),
      .fail_pattern_o    (fail_pattern),
      .copy_err_o        (copy_err)
  );

  // Count tests, outcomes, finished sequences, reruns and failures
  int unsigned tests;
  int unsigned withheld;
  int unsigned committed;
  int unsigned entered;
  int unsigned trapped;
  int unsigned passed_sequences;
  int unsigned reruns;
  int unsigned failures;
  int unsigned modes[4];
  logic [NUM_PAIRS-1:0] tested_pairs;
  word_t first_fail;

  always @(posedge clk) begin
    if (rst_n && test_ck) begin
      modes[ck_rec[0].grp.mode]++;
      tested_pairs[u_selftest.pair_q] <= 1'b1;
    end
    if (rst_n && test_wb) begin
      tests++;
      if (withhold) withheld++;
      if (commit_valid) committed++;
      if (irq_take) entered++;
      if (trap && !irq_take) trapped++;
    end
    if (rst_n && u_selftest.check_q && u_selftest.last_test && !u_selftest.failed
        && !u_selftest.changed) begin
      passed_sequences++;
    end
    if (rst_n && u_selftest.failed && !u_selftest.retry_q) begin
      reruns++;
    end
    if (rst_n && fail) begin
      if (failures == 0) first_fail = fail_pattern;
      failures++;
    end

    // Outside a test group the checker's verdict and the gate's inputs pass unchanged
    if (rst_n && !test_wb && (gate_compared !== compared || gate_mismatch !== mismatch
                              || gate_ck_fail !== ck_fail || dbg_ebreak_en !== 1'b0
                              || gate_loop !== '0 || priv !== PRIV_U)) begin
      $display("%m: gate inputs changed outside a test group at %0t", $time);
      errors++;
    end

    // The gate never moves its resume PC or replay state for a test group
    if (rst_n && test_wb && (dbg_take || dbg_ebreak)) begin
      $display("%m: debug entry in a test group at %0t", $time);
      errors++;
    end
  end

  // Print the folded outputs of every check of the first sequence, to set beside the model's
  bit trace_folds;

  initial trace_folds = $test$plusargs("trace_folds") && NUM_SLOTS == 4 && SCHEME == SCHEME_PAIRED;

  always @(posedge clk) begin
    if (trace_folds && rst_n && u_selftest.check_q && u_selftest.pair_q == 0) begin
      $display("fold %0d %0d %08x %h", u_selftest.pattern_q.kind, u_selftest.pattern_q.pos, fold(
               u_selftest.u_signature.relative), u_selftest.u_signature.relative);
    end
  end

  // Write the patterns of one clean round for the coverage run: the checker inputs of the test
  // cycle, the gate inputs and the signature's bundle PC of the next, and the capture and folded
  // word of the check
  int   dump_file = 0;
  logic dumping = 1'b0;

  always @(posedge clk) begin
    if (dump_file != 0 && dumping && rst_n && test_ck) begin
      $fwrite(dump_file, "ck %h\n", ck_rec);
    end
    if (dump_file != 0 && dumping && rst_n && test_wb) begin
      $fwrite(dump_file, "gate %0d %0d %h %0d %h %h %h %h %h %h %h %h %h %h %h %h\n",
              u_selftest.pattern_q.kind, u_selftest.pattern_q.pos, u_selftest.pattern_pc,
              u_selftest.pc_flip, arch_pc, gate_compared, gate_mismatch, gate_ck_fail, irq_valid,
              irq_source, irq_enable, irq_hold, priv, mtvec, mepc, gate_loop);
    end
    if (dump_file != 0 && dumping && rst_n && u_selftest.check_q) begin
      $fwrite(dump_file, "check %h %h\n", u_selftest.capture_q,
              fold(u_selftest.u_signature.relative));
    end
  end

  function automatic void check(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      $display("%m: %s expected %08x, seen %08x at %0t (first failure %08x)", what, expected, seen,
               $time, first_fail);
      errors++;
    end
  endfunction

  // One register access in a single cycle: read data in the setup phase, write committed
  task automatic access (input logic write, input logic [11:0] addr, input word_t wdata,
                         output word_t rdata, output logic err);
    @(negedge clk);
    req = '0;
    req.sel = 1'b1;
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    req.strb = 4'hf;
    #1;
    rdata = rsp.rdata;
    err = rsp.err;
    req.commit = write && !err;
    @(posedge clk);
    #1;
    req = '0;
  endtask

  task automatic clear_counts();
    tests = 0;
    withheld = 0;
    committed = 0;
    entered = 0;
    trapped = 0;
    passed_sequences = 0;
    reruns = 0;
    failures = 0;
    modes = '{default: 0};
    tested_pairs = '0;
    first_fail = '0;
  endtask

  task automatic start(input word_t boot, input logic [NUM_PAIRS-1:0] faulty_pairs);
    word_t rdata;
    logic  err;
    rst_n = 1'b0;
    boot_addr = boot;
    faulty = faulty_pairs;
    clear_counts();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    access (1'b1, BASE + 12'h004, 32'd0, rdata, err);
    access (1'b1, BASE + 12'h000, 32'h1, rdata, err);
  endtask

  task automatic stop();
    word_t rdata;
    logic  err;
    access (1'b1, BASE + 12'h000, 32'h0, rdata, err);
    repeat (8) @(posedge clk);
  endtask

  // Run until the given number of sequences passed, or a failure, or the time is up
  task automatic run_sequences(int unsigned count);
    for (int cycle = 0; cycle < (count + 1) * SEQUENCE_CYCLES; cycle++) begin
      @(posedge clk);
      if (passed_sequences >= count || failures != 0) break;
    end
  endtask

  // Hold a stuck value until the self-test reports it, which takes a rerun
  task automatic expect_caught(string name);
    run_sequences(NUM_PAIRS + 1);
    if (failures == 0) begin
      $display("%m: %s not reported after %0d tests", name, tests);
      errors++;
    end else if (reruns == 0) begin
      $display("%m: %s reported without a rerun", name);
      errors++;
    end else begin
      $display("%m: %s reported by pattern %08x after %0d tests and %0d reruns", name, first_fail,
               tests, reruns);
    end
  endtask

  // Flip one bit of the self-test's own flops while it runs
  typedef enum int {
    FLOP_CONTROL,
    FLOP_PATTERN,
    FLOP_CAPTURE,
    FLOP_EXPECTED,
    FLOP_OBSERVED,
    FLOP_SIGNATURE,
    FLOP_BASE
  } flop_e;

  task automatic upset(flop_e flop, int unsigned bit_index, int unsigned copy);
    unique case (flop)
      FLOP_CONTROL: begin
        bit_index = bit_index % $bits(u_selftest.u_control.copy_q[0]);
        u_selftest.u_control.copy_q[copy][bit_index] = !u_selftest.u_control.copy_q[copy][bit_index];
      end
      FLOP_PATTERN: begin
        bit_index = bit_index % $bits(u_selftest.u_pattern.copy_q[0]);
        u_selftest.u_pattern.copy_q[copy][bit_index] = !u_selftest.u_pattern.copy_q[copy][bit_index];
      end
      FLOP_CAPTURE: begin
        bit_index = bit_index % $bits(u_selftest.capture_q);
        u_selftest.capture_q[bit_index] = !u_selftest.capture_q[bit_index];
      end
      FLOP_EXPECTED: begin
        bit_index = bit_index % $bits(u_selftest.expected_q);
        u_selftest.expected_q[bit_index] = !u_selftest.expected_q[bit_index];
      end
      FLOP_OBSERVED: begin
        bit_index = bit_index % $bits(u_selftest.u_signature.observed_q);
        u_selftest.u_signature.observed_q[bit_index] = !u_selftest.u_signature.observed_q[bit_index];
      end
      FLOP_BASE: begin
        bit_index = bit_index % XLEN;
        u_selftest.base_q[bit_index] = !u_selftest.base_q[bit_index];
      end
      default: begin
        bit_index = bit_index % SIG_W;
        u_selftest.u_signature.signature_q[bit_index] = !u_selftest.u_signature.signature_q[bit_index];
      end
    endcase
  endtask

  word_t rdata;
  logic  err;
  string dump_name;
  word_t bundle_pcs[2] = '{32'h0000_1000, 32'h0003_ffe0 & ~word_t'(4 * NUM_SLOTS - 1)};

  initial begin
    errors = 0;
    finished = 1'b0;
    req = '0;
    faulty = '0;
    boot_addr = 32'h0000_1000;
    if ($value$plusargs("dump=%s", dump_name)) begin
      dump_file = FULL ? $fopen(dump_name, "w") : 0;
      if (FULL && dump_file == 0) begin
        $display("%m: cannot write %s", dump_name);
        errors++;
      end
    end

    // Reset values and register errors
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    $display("%m: registers");
    access (1'b0, BASE + 12'h000, '0, rdata, err);
    check("ST_CTRL after reset", rdata, 0);
    access (1'b0, BASE + 12'h008, '0, rdata, err);
    check("ST_STATUS after reset", rdata, 0);
    access (1'b1, BASE + 12'h008, '0, rdata, err);
    check("write to ST_STATUS answers an error", 32'(err), 1);
    access (1'b0, BASE + 12'h010, '0, rdata, err);
    check("ST_SIGNATURE after reset", rdata, 0);
    check("ST_SIGNATURE read error", 32'(err), 0);
    access (1'b1, BASE + 12'h010, '0, rdata, err);
    check("write to ST_SIGNATURE answers an error", 32'(err), 1);
    access (1'b0, BASE + 12'h014, '0, rdata, err);
    check("unmapped offset answers an error", 32'(err), 1);
    repeat (50) @(posedge clk);
    check("no test while off", tests, 0);

    // A clean round over every pair from two bundle PCs: every sequence passes with no rerun
    foreach (bundle_pcs[index]) begin
      $display("%m: clean round from bundle PC %08x", bundle_pcs[index]);
      start(bundle_pcs[index], '0);
      dumping = index == 0;
      run_sequences(NUM_PAIRS);
      dumping = 1'b0;
      stop();
      check("sequences passed", passed_sequences, NUM_PAIRS);
      check("reruns on the clean design", reruns, 0);
      check("failures on the clean design", failures, 0);
      check("pairs tested", 32'(tested_pairs), 32'((1 << NUM_PAIRS) - 1));
      check("resume PC held", arch_pc, bundle_pcs[index]);
      access (1'b0, BASE + 12'h008, '0, rdata, err);
      check("ST_STATUS passed bit", 32'(rdata[0]), 1);
      check("ST_STATUS count", 32'(rdata[31:16]), tests > 32'hffff ? 32'hffff : tests);
      $display("%m: %0d tests, %0d withheld, %0d committed, %0d trapped, %0d took the %s", tests,
               withheld, committed, trapped, entered, "interrupt");
      $display("%m: modes off %0d, opportunistic %0d, mandatory %0d", modes[0], modes[1], modes[2]);
      if (withheld == 0 || committed == 0 || trapped == 0 || entered == 0) begin
        $display("%m: the round did not reach every outcome");
        errors++;
      end
      if (modes[2] == 0 || (SCHEME == SCHEME_PAIRED && (modes[0] == 0 || modes[1] == 0))) begin
        $display("%m: the round did not reach every mode of the build");
        errors++;
      end
    end
    if (dump_file != 0) $fclose(dump_file);

    // No test while the resume PC lies inside a bundle, and D is let go
    $display("%m: resume PC inside a bundle");
    start(32'h0000_1004, '0);
    repeat (200) @(posedge clk);
    check("tests inside a bundle", tests, 0);
    check("gap released inside a bundle", 32'(gap), 0);
    stop();

    // The sequence of a faulty pair is skipped, and the others pass with their own constants
    if (NUM_PAIRS > 1) begin
      $display("%m: pair 1 marked faulty");
      start(32'h0000_1000, NUM_PAIRS'(2));
      run_sequences(2 * (NUM_PAIRS - 1));
      stop();
      check("sequences passed with a faulty pair", passed_sequences, 2 * (NUM_PAIRS - 1));
      check("faulty pair tested", 32'(tested_pairs >> 1) & 1, 0);
      check("reruns with a faulty pair", reruns, 0);
      check("failures with a faulty pair", failures, 0);

      // A pair marked during a sequence restarts it with no rerun counted
      $display("%m: pair marked faulty during a sequence");
      start(32'h0000_1000, '0);
      repeat (SEQUENCE_CYCLES / 3) @(posedge clk);
      faulty = NUM_PAIRS'(1);
      clear_counts();
      run_sequences(NUM_PAIRS - 1);
      stop();
      check("sequences passed after marking", passed_sequences, NUM_PAIRS - 1);
      check("reruns after marking", reruns, 0);
      check("failures after marking", failures, 0);
    end

    if (!FULL) begin
      finished = 1'b1;
      wait (0);
    end

    // A fault held for one test costs a rerun and no failure
    $display("%m: one test with a wrong trap cause");
    start(32'h0000_1000, '0);
    repeat (SEQUENCE_CYCLES / 2) @(posedge clk);
    @(posedge clk iff test_wb);
    force u_gate.trap_cause_o = 32'h7fff_0bad;
    @(negedge clk);
    release u_gate.trap_cause_o;
    run_sequences(2);
    stop();
    check("reruns after one wrong test", reruns, 1);
    check("failures after one wrong test", failures, 0);
    access (1'b0, BASE + 12'h008, '0, rdata, err);
    check("ST_STATUS reruns", 32'(rdata[15:8]), 1);

    // Single upsets of the self-test's own flops raise no failure
    $display("%m: %0d single upsets of the self-test's flops", NUM_UPSETS);
    start(32'h0000_1000, '0);
    for (int index = 0; index < NUM_UPSETS; index++) begin
      flop_e flop;
      int unsigned when;
      int unsigned target;

      // Leave the sequence and its rerun to end before the next upset
      flop = flop_e'($urandom_range(0, 6));
      when = $urandom_range(20, 4 * SEQUENCE_TESTS);
      repeat (when) @(posedge clk);
      @(negedge clk);
      upset(flop, $urandom, $urandom_range(0, 2));
      target = passed_sequences + 2;
      for (int cycle = 0; cycle < 4 * SEQUENCE_CYCLES && passed_sequences < target; cycle++) begin
        @(posedge clk);
      end
    end
    stop();
    check("failures after single upsets", failures, 0);
    check("sequences passed after the upsets", passed_sequences, 2 * NUM_UPSETS);
    $display("%m: the upsets cost %0d reruns", reruns);

    // Stuck-at faults forced into the comparators, the gate and its other outputs
    $display("%m: stuck-at faults");
    start(32'h0000_1000, '0);
    force u_checker.diff[NUM_PAIRS-1][FLD_RESULT] = 1'b0;
    expect_caught("result comparator of the last pair stuck at 0");
    release u_checker.diff[NUM_PAIRS-1][FLD_RESULT];
    stop();

    start(32'h0000_1000, '0);
    force u_gate.ecc_err_any = 1'b0;
    expect_caught("gate ECC flag collection stuck at 0");
    release u_gate.ecc_err_any;
    stop();

    start(32'h0000_1000, '0);
    force u_gate.pc_match = 1'b1;
    expect_caught("gate resume-PC match stuck at 1");
    release u_gate.pc_match;
    stop();

    start(32'h0000_1000, '0);
    force u_gate.pair_differs[0] = 1'b0;
    expect_caught("control compare of pair 0 stuck at 0");
    release u_gate.pair_differs[0];
    stop();

    start(32'h0000_1000, '0);
    force u_gate.trap_cause[2] = 1'b0;
    expect_caught("trap cause bit 2 stuck at 0");
    release u_gate.trap_cause[2];
    stop();

    start(32'h0000_1000, '0);
    force u_gate.trap_epc_o[2] = 1'b1;
    expect_caught("EPC bit 2 stuck at 1");
    release u_gate.trap_epc_o[2];
    stop();

    start(32'h0000_1000, '0);
    force u_gate.csr_wdata_o[17] = 1'b0;
    expect_caught("CSR write data bit 17 stuck at 0");
    release u_gate.csr_wdata_o[17];
    stop();

    start(32'h0000_1000, '0);
    force u_gate.btb_upd_valid_o = 1'b0;
    expect_caught("BTB update valid stuck at 0");
    release u_gate.btb_upd_valid_o;
    stop();

    start(32'h0000_1000, '0);
    force u_gate.next_pc[9] = 1'b1;
    expect_caught("next resume PC bit 9 stuck at 1");
    release u_gate.next_pc[9];
    stop();

    finished = 1'b1;
  end

endmodule

// Every build of the checker and gate, the large one with every test
module tb_selftest
  import cor_pkg::*;
;

  bit [4:0] finished;
  int errors[5];

  tb_selftest_build #(
      .NUM_SLOTS(8),
      .SCHEME   (SCHEME_PAIRED),
      .FULL     (1'b1)
  ) u_paired_8 (
      .finished(finished[0]),
      .errors  (errors[0])
  );

  tb_selftest_build #(
      .NUM_SLOTS(4),
      .SCHEME   (SCHEME_PAIRED),
      .FULL     (1'b0)
  ) u_paired_4 (
      .finished(finished[1]),
      .errors  (errors[1])
  );

  tb_selftest_build #(
      .NUM_SLOTS(2),
      .SCHEME   (SCHEME_PAIRED),
      .FULL     (1'b0)
  ) u_paired_2 (
      .finished(finished[2]),
      .errors  (errors[2])
  );

  tb_selftest_build #(
      .NUM_SLOTS(4),
      .SCHEME   (SCHEME_DEDICATED),
      .FULL     (1'b0)
  ) u_dedicated_4 (
      .finished(finished[3]),
      .errors  (errors[3])
  );

  tb_selftest_build #(
      .NUM_SLOTS(2),
      .SCHEME   (SCHEME_DEDICATED),
      .FULL     (1'b0)
  ) u_dedicated_2 (
      .finished(finished[4]),
      .errors  (errors[4])
  );

  initial begin
    int total;
    wait (finished == '1);
    total = errors.sum();
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

  // Stop at the first error. A build whose self-test never runs would otherwise wait out every
  // bounded step, which takes many times the length of a passing run.
  initial begin
    forever begin
      #1000;
      if (errors.sum() != 0) begin
        $display("TEST FAILED: %0d errors, stopped at the first", errors.sum());
        $finish;
      end
    end
  end

endmodule
