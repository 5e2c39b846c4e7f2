// Checker self-test testbench

`timescale 1ns / 1ps

module tb_selftest
  import cor_pkg::*;
  import cor_sys_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED
);

  localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;
  localparam int unsigned NUM_PAIRS = NUM_LANES / 2;
  localparam int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2;
  localparam int unsigned NUM_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS;
  localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4;
  localparam logic [11:0] BASE = 12'he00;
  localparam int unsigned PERIOD = 3;
  localparam int unsigned SWEEP_CYCLES = 12000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  word_t boot_addr;
  reg_req_t req;
  reg_rsp_t rsp;
  int errors = 0;

  always #5 clk = ~clk;

  // Checker, gate and self-test, wired as in the core. CK holds no real group.
  ck_rec_t [NUM_LANES-1:0] ck_idle;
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
  gpr_wr_t [NUM_WR-1:0] gpr_wr;
  acc_wr_t [NUM_MAC-1:0] acc_wr;
  logic [NUM_MEM-1:0] commit_st;
  logic csr_we;
  logic trap;
  logic fatal;
  logic commit_valid;
  logic withhold;
  withhold_e withhold_cause;
  logic irq_take;
  word_t arch_pc;
  logic fail;
  word_t fail_pattern;
  logic copy_err;

  assign ck_idle = '0;

  // Give loop 0 its end on the first resume PC's bundle and loop 1 on the last one's
  loop_regs_t loop_regs;

  always_comb begin
    loop_regs = '0;
    loop_regs.start[0] = 32'h0000_0f00;
    loop_regs.last[0] = 32'h0000_1000;
    loop_regs.count[0] = 32'd3;
    loop_regs.start[1] = 32'h0003_fe00;
    loop_regs.last[1] = 32'h0003_ffe0 & ~word_t'(4 * NUM_SLOTS - 1);
    loop_regs.count[1] = 32'd1;
  end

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
      .wb_fwd_o    (),
      .wb_acc_fwd_o()
  );

  cor_commit_gate #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_gate (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .boot_addr_i     (boot_addr),
      .fetch_enable_i  (1'b1),
      .wb_i            (wb_rec),
      .wb_st_data_i    (wb_st_data),
      .wb_st_strb_i    (wb_st_strb),
      .compared_i      (gate_compared),
      .mismatch_i      (gate_mismatch),
      .ck_fail_i       (gate_ck_fail),
      .mtvec_i         (mtvec),
      .mepc_i          (mepc),
      .priv_i          (priv),
      .irq_valid_i     (irq_valid),
      .irq_source_i    (irq_source),
      .irq_enable_i    (irq_enable),
      .irq_hold_i      (irq_hold),
      .test_i          (test_wb),
      .loop_i            (loop_regs),
      .loop_setup_o      (),
      .loop_setup_field_o(),
      .loop_setup_count_o(),
      .loop_counted_o    (),
      .dbg_halt_req_i    (1'b0),
      .dbg_ebreak_en_i   (1'b0),
      .dbg_pc_we_i       (1'b0),
      .dbg_pc_i          ('0),
      .dbg_take_o        (),
      .dbg_ebreak_o      (),
      .bundle_done_o     (),
      .fence_i_o         (),
      .gpr_wr_o        (gpr_wr),
      .acc_wr_o        (acc_wr),
      .commit_st_o     (commit_st),
      .csr_we_o        (csr_we),
      .csr_waddr_o     (),
      .csr_wdata_o     (),
      .trap_o          (trap),
      .trap_cause_o    (),
      .trap_epc_o      (),
      .trap_tval_o     (),
      .mret_o          (),
      .irq_take_o      (irq_take),
      .serialize_o     (),
      .instret_inc_o   (),
      .fatal_o         (fatal),
      .commit_valid_o  (commit_valid),
      .withhold_o      (withhold),
      .withhold_cause_o(withhold_cause),
      .withhold_fast_o (),
      .btb_upd_valid_o (),
      .btb_upd_pc_o    (),
      .btb_upd_taken_o (),
      .btb_upd_target_o(),
      .arch_pc_o       (arch_pc),
      .commit_o        ()
  );

  cor_selftest #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_selftest (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .reg_req_i       (req),
      .reg_rsp_o       (rsp),
      .fetch_enable_i  (1'b1),
      .arch_pc_i       (arch_pc),
      .loop_i          (loop_regs),
      .gap_o           (gap),
      .ck_i            (ck_idle),
      .wb_valid_i      (wb_valid),
      .busy_i          (1'b0),
      .ck_o            (ck_rec),
      .test_ck_o       (test_ck),
      .test_wb_o       (test_wb),
      .compared_i      (compared),
      .mismatch_i      (mismatch),
      .ck_fail_i       (ck_fail),
      .compared_o      (gate_compared),
      .mismatch_o      (gate_mismatch),
      .ck_fail_o       (gate_ck_fail),
      .irq_valid_i     (1'b0),
      .irq_source_i    ('0),
      .irq_enable_i    (1'b0),
      .irq_hold_i      (1'b0),
      .priv_i          (PRIV_U),
      .mtvec_i         ('0),
      .mepc_i          ('0),
      .irq_valid_o     (irq_valid),
      .irq_source_o    (irq_source),
      .irq_enable_o    (irq_enable),
      .irq_hold_o      (irq_hold),
      .priv_o          (priv),
      .mtvec_o         (mtvec),
      .mepc_o          (mepc),
      .wb_i            (wb_rec),
      .wb_st_data_i    (wb_st_data),
      .wb_st_strb_i    (wb_st_strb),
      .gpr_wr_i        (gpr_wr),
      .acc_wr_i        (acc_wr),
      .commit_st_i     (commit_st),
      .csr_we_i        (csr_we),
      .trap_i          (trap),
      .fatal_i         (fatal),
      .commit_i        (commit_valid),
      .withhold_i      (withhold),
      .withhold_cause_i(withhold_cause),
      .irq_take_i      (irq_take),
      .fail_o          (fail),
      .fail_pattern_o  (fail_pattern),
      .copy_err_o      (copy_err)
  );

  // Count what the test group reaches
  int unsigned tests;
  int unsigned failures;
  int unsigned withheld;
  int unsigned committed;
  int unsigned entered;
  word_t first_fail;

  always @(posedge clk) begin
    if (rst_n && test_wb) begin
      tests++;
      if (withhold) withheld++;
      if (commit_valid) committed++;
      if (irq_take) entered++;
    end
    if (rst_n && fail) begin
      if (failures == 0) first_fail = fail_pattern;
      failures++;
    end
    if (rst_n && copy_err) begin
      $display("tb_selftest: copy disagreement at %0t", $time);
      errors++;
    end

    // Outside a test group the checker's verdict reaches the gate unchanged
    if (rst_n && !test_wb && (gate_compared !== compared || gate_mismatch !== mismatch
                              || gate_ck_fail !== ck_fail)) begin
      $display("tb_selftest: checker verdict changed outside a test group at %0t", $time);
      errors++;
    end
  end

  // Write the patterns of the clean sweeps for the coverage run: the checker inputs of the test
  // cycle, then the gate inputs of the next
  int   dump_file = 0;
  logic dumping = 1'b0;

  always @(posedge clk) begin
    if (dump_file != 0 && dumping && rst_n && test_ck) begin
      $fwrite(dump_file, "ck %h\n", ck_rec);
    end
    if (dump_file != 0 && dumping && rst_n && test_wb) begin
      $fwrite(dump_file, "gate %0d %h %h %h %h %h %h %h %h %h %h %h\n", u_selftest.pattern_q.kind,
              arch_pc, gate_compared, gate_mismatch, gate_ck_fail, irq_valid, irq_source,
              irq_enable, irq_hold, priv, mtvec, mepc);
    end
  end

  function automatic void check(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      $display("tb_selftest: %s expected %08x, seen %08x at %0t", what, expected, seen, $time);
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

  task automatic start(input word_t boot);
    word_t rdata;
    logic  err;
    rst_n = 1'b0;
    boot_addr = boot;
    tests = 0;
    failures = 0;
    withheld = 0;
    committed = 0;
    entered = 0;
    first_fail = '0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    access (1'b0, BASE + 12'h000, '0, rdata, err);
    check("ST_CTRL after reset", rdata, 0);
    access (1'b1, BASE + 12'h004, PERIOD, rdata, err);
    check("ST_PERIOD write error", 32'(err), 0);
    access (1'b1, BASE + 12'h000, 32'h1, rdata, err);
  endtask

  task automatic stop();
    word_t rdata;
    logic  err;
    access (1'b1, BASE + 12'h000, 32'h0, rdata, err);
    repeat (8) @(posedge clk);
  endtask

  // Run a stuck-at fault until the self-test reports it
  task automatic expect_caught(string name);
    for (int cycle = 0; cycle < SWEEP_CYCLES && failures == 0; cycle++) begin
      @(posedge clk);
    end
    if (failures == 0) begin
      $display("tb_selftest: %s not reported within %0d cycles (%0d tests)", name, SWEEP_CYCLES,
               tests);
      errors++;
    end else begin
      $display("tb_selftest: %s reported by pattern %08x after %0d tests", name, first_fail, tests);
    end
  endtask

  word_t rdata;
  logic  err;
  string dump_name;
  word_t resume_pcs[3] = '{32'h0000_1000, 32'h0000_2014, 32'h0003_ffe0};

  initial begin
    req = '0;
    boot_addr = 32'h0000_1000;
    if ($value$plusargs("dump=%s", dump_name)) begin
      dump_file = $fopen(dump_name, "w");
      if (dump_file == 0) begin
        $display("tb_selftest: cannot write %s", dump_name);
        $finish;
      end
    end

    // Reset values and register errors
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    access (1'b0, BASE + 12'h008, '0, rdata, err);
    check("ST_STATUS after reset", rdata, 0);
    access (1'b1, BASE + 12'h008, '0, rdata, err);
    check("write to ST_STATUS answers an error", 32'(err), 1);
    access (1'b0, BASE + 12'h010, '0, rdata, err);
    check("unmapped offset answers an error", 32'(err), 1);
    repeat (50) @(posedge clk);
    check("no test while off", tests, 0);

    // Clean sweeps from a bundle start and from inside a bundle
    foreach (resume_pcs[index]) begin
      word_t pc;
      pc = resume_pcs[index];
      $display("tb_selftest: clean sweep from resume PC %08x", pc);
      start(pc);
      dumping = 1'b1;
      repeat (SWEEP_CYCLES) @(posedge clk);
      dumping = 1'b0;
      stop();
      check("self-test failures on the clean design", failures, 0);
      check("resume PC held", arch_pc, pc);
      access (1'b0, BASE + 12'h008, '0, rdata, err);
      check("ST_STATUS passed bit", 32'(rdata[0]), 1);
      check("ST_STATUS count", 32'(rdata[31:16]), tests);
      $display("tb_selftest: %0d tests, %0d withheld, %0d committed, %0d took the interrupt",
               tests, withheld, committed, entered);
      if (withheld == 0 || committed == 0) begin
        $display("tb_selftest: the sweep did not reach both outcomes");
        errors++;
      end
      if (pc[4:0] == '0 && entered == 0) begin
        $display("tb_selftest: no test took the interrupt at a bundle start");
        errors++;
      end
    end

    if (dump_file != 0) $fclose(dump_file);

    // Stuck-at faults forced into the comparators and the gate
    $display("tb_selftest: stuck-at faults");
    start(32'h0000_1000);
    force u_checker.diff[1][FLD_RESULT] = 1'b0;
    expect_caught("result comparator of pair 1 stuck at 0");
    release u_checker.diff[1][FLD_RESULT];
    stop();

    start(32'h0000_1000);
    force u_checker.diff[3][FLD_DEST] = 1'b1;
    expect_caught("destination comparator of pair 3 stuck at 1");
    release u_checker.diff[3][FLD_DEST];
    stop();

    start(32'h0000_1000);
    force u_gate.ecc_err_any = 1'b0;
    expect_caught("gate ECC flag collection stuck at 0");
    release u_gate.ecc_err_any;
    stop();

    start(32'h0000_1000);
    force u_gate.pc_match = 1'b1;
    expect_caught("gate resume-PC match stuck at 1");
    release u_gate.pc_match;
    stop();

    start(32'h0000_1000);
    force u_gate.lane_commit[2] = 1'b0;
    expect_caught("commit of lane 2 stuck at 0");
    release u_gate.lane_commit[2];
    stop();

    start(32'h0000_1000);
    force u_gate.pair_differs[0] = 1'b0;
    expect_caught("control compare of pair 0 stuck at 0");
    release u_gate.pair_differs[0];
    stop();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
