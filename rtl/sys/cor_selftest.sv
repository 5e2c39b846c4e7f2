// Periodic checker self-test

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_selftest
  import cor_pkg::*;
  import cor_sys_pkg::*;
  import cor_selftest_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    parameter int unsigned NUM_PAIRS = NUM_LANES / 2,
    parameter int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2,
    localparam int unsigned NUM_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS,
    localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4
) (
    input logic clk_i,
    input logic rst_ni,

    // ST_* registers. The select is implied by the write strobe.
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t reg_rsp_o,

    // Start of fetch, and the resume PC and loop registers of the commit gate
    input logic       fetch_enable_i,
    input word_t      arch_pc_i,
    input loop_regs_t loop_i,

    // Test group request to D
    output logic gap_o,

    // Checker inputs
    input  ck_rec_t [NUM_LANES-1:0] ck_i,
    input  logic    [NUM_LANES-1:0] wb_valid_i,
    input  logic                    busy_i,
    output ck_rec_t [NUM_LANES-1:0] ck_o,
    output logic                    test_ck_o,
    output logic                    test_wb_o,

    // Verdict from the checker into the gate
    input  logic [NUM_PAIRS-1:0] compared_i,
    input  logic [NUM_PAIRS-1:0] mismatch_i,
    input  logic                 ck_fail_i,
    output logic [NUM_PAIRS-1:0] compared_o,
    output logic [NUM_PAIRS-1:0] mismatch_o,
    output logic                 ck_fail_o,

    // Other gate inputs
    input  logic    irq_valid_i,
    input  irq_id_t irq_source_i,
    input  logic    irq_enable_i,
    input  logic    irq_hold_i,
    input  priv_e   priv_i,
    input  word_t   mtvec_i,
    input  word_t   mepc_i,
    output logic    irq_valid_o,
    output irq_id_t irq_source_o,
    output logic    irq_enable_o,
    output logic    irq_hold_o,
    output priv_e   priv_o,
    output word_t   mtvec_o,
    output word_t   mepc_o,

    // WB records and store data of the checker
    input wb_rec_t [NUM_LANES-1:0]      wb_i,
    input word_t   [  NUM_MEM-1:0]      wb_st_data_i,
    input logic    [  NUM_MEM-1:0][3:0] wb_st_strb_i,

    // Gate outputs read back in the test group. Only the captured fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input gpr_wr_t   [ NUM_WR-1:0] gpr_wr_i,
    input acc_wr_t   [NUM_MAC-1:0] acc_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_MEM-1:0] commit_st_i,
    input logic                    csr_we_i,
    input logic                    trap_i,
    input logic                    fatal_i,
    input logic                    commit_i,
    input logic                    withhold_i,
    input withhold_e               withhold_cause_i,
    input logic                    irq_take_i,

    // Failure report
    output logic  fail_o,
    output word_t fail_pattern_o,
    output logic  copy_err_o
);

  localparam int unsigned NUM_VERDICT = 2 * NUM_PAIRS + 1;
  localparam int unsigned NUM_TRAP = 4;
  localparam int unsigned NUM_IRQ = 2;
  localparam int unsigned NUM_CLEAN = 4;
  localparam word_t SEED_RESET = 32'h5eed_c0de;
  localparam word_t LFSR_TAPS = 32'h8020_0003;

  // Register offsets inside the self-test window
  localparam logic [8:0] OFF_CTRL = 9'h000;
  localparam logic [8:0] OFF_PERIOD = 9'h004;
  localparam logic [8:0] OFF_STATUS = 9'h008;
  localparam logic [8:0] OFF_CAPTURE = 9'h00c;

  function automatic int unsigned class_length(class_e kind);
    unique case (kind)
      CLASS_FLIP, CLASS_FLIP_FORCED: return REC_W;
      CLASS_RESUME_PC: return PC_FLIPS;
      CLASS_VERDICT: return NUM_VERDICT;
      CLASS_TRAP: return NUM_TRAP;
      CLASS_IRQ: return NUM_IRQ;
      default: return NUM_CLEAN;
    endcase
  endfunction

  // Registers
  logic ctrl_d, ctrl_q;
  word_t period_d, period_q;
  word_t count_d, count_q;
  logic pending_d, pending_q;
  logic started_d, started_q;
  logic test_wb_d, test_wb_q;
  logic check_d, check_q;
  pattern_t pattern_d, pattern_q;
  capture_t capture_d, capture_q;
  capture_t expected_d, expected_q;
  capture_t expected_irq_d, expected_irq_q;
  logic irq_ok_d, irq_ok_q;
  logic passed_d, passed_q;
  logic [15:0] done_d, done_q;

  // Decode the register access
  logic [8:0] offset;
  logic hit_ctrl;
  logic hit_period;
  logic hit_status;
  logic hit_capture;

  assign offset = reg_req_i.addr[8:0];
  assign hit_ctrl = offset == OFF_CTRL;
  assign hit_period = offset == OFF_PERIOD;
  assign hit_status = offset == OFF_STATUS;
  assign hit_capture = offset == OFF_CAPTURE;

  always_comb begin
    reg_rsp_o.rdata = '0;
    reg_rsp_o.err = !(hit_ctrl || hit_period || hit_status || hit_capture)
        || (reg_req_i.write && (hit_status || hit_capture));
    if (!reg_req_i.write) begin
      unique case (1'b1)
        hit_ctrl: reg_rsp_o.rdata = word_t'(ctrl_q);
        hit_period: reg_rsp_o.rdata = period_q;
        hit_status: reg_rsp_o.rdata = {done_q, 15'd0, passed_q};
        hit_capture: reg_rsp_o.rdata = capture_q;
        default: reg_rsp_o.rdata = '0;
      endcase
    end
  end

  // Write the control and period registers
  always_comb begin
    ctrl_d   = ctrl_q;
    period_d = period_q;
    if (reg_req_i.commit && hit_ctrl && reg_req_i.strb[0]) begin
      ctrl_d = reg_req_i.wdata[0];
    end
    if (reg_req_i.commit && hit_period) begin
      for (int b = 0; b < XLEN / 8; b++) begin
        if (reg_req_i.strb[b]) begin
          period_d[8*b+:8] = reg_req_i.wdata[8*b+:8];
        end
      end
    end
  end

  // Fire in a cycle in which RR to WB hold no group, so the resume PC holds still and no group
  // follows the test group
  logic ck_empty;
  logic fire;

  always_comb begin
    ck_empty = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      ck_empty = ck_empty && !ck_i[l].valid;
    end
  end

  assign fire  = pending_q && started_q && ck_empty && wb_valid_i == '0 && !busy_i;
  assign gap_o = pending_q;

  // Count the period, request the test, and step to the next pattern once checked
  logic [15:0] pos_next;
  word_t lfsr_next;

  assign lfsr_next = {pattern_q.seed[XLEN-2:0], ^(pattern_q.seed & LFSR_TAPS)};

  always_comb begin
    count_d   = count_q;
    pending_d = pending_q;
    pattern_d = pattern_q;
    pos_next  = 16'(pattern_q.pos) + 16'd1;

    if (!ctrl_q) begin
      count_d   = '0;
      pending_d = 1'b0;
    end else if (!pending_q && !test_wb_q && !check_q) begin
      count_d = count_q + 1'b1;
      if (count_q >= period_q) begin
        count_d   = '0;
        pending_d = 1'b1;
      end
    end

    if (fire) begin
      pending_d = 1'b0;
    end

    if (check_q) begin
      pattern_d.seed = lfsr_next;
      if (32'(pos_next) >= class_length(pattern_q.kind)) begin
        pattern_d.pos = '0;
        pattern_d.kind = (pattern_q.kind == CLASS_CLEAN) ? CLASS_FLIP : class_e'(pattern_q.kind + 1'b1);
      end else begin
        pattern_d.pos = POS_W'(pos_next);
      end
    end
  end

  assign started_d = started_q || fetch_enable_i;
  assign test_wb_d = fire;
  assign check_d   = test_wb_q;

  // Lay out the test group and the verdict changes of the pattern
  ck_rec_t [NUM_LANES-1:0] test_rec;
  logic [NUM_PAIRS-1:0] active;
  logic stray;
  logic [NUM_PAIRS-1:0] pick;
  logic [NUM_PAIRS-1:0] trap_pairs;
  logic forced;
  logic irq_class;
  logic [NUM_PAIRS-1:0] compared_flip;
  logic [NUM_PAIRS-1:0] mismatch_set;
  logic ck_fail_flip;

  cor_selftest_pattern #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS)
  ) u_test_group (
      .pattern_i      (pattern_q),
      .arch_pc_i      (arch_pc_i),
      .loop_i         (loop_i),
      .test_rec_o     (test_rec),
      .active_o       (active),
      .stray_o        (stray),
      .pick_o         (pick),
      .trap_pairs_o   (trap_pairs),
      .forced_o       (forced),
      .irq_class_o    (irq_class),
      .compared_flip_o(compared_flip),
      .mismatch_set_o (mismatch_set),
      .ck_fail_flip_o (ck_fail_flip)
  );

  // Drive the checker in the test cycle
  assign test_ck_o = fire;
  assign ck_o = fire ? test_rec : ck_i;

  // Drive the gate while the test group is in WB
  assign test_wb_o = test_wb_q;

  always_comb begin
    compared_o = compared_i;
    mismatch_o = mismatch_i;
    ck_fail_o = ck_fail_i;
    irq_valid_o = irq_valid_i;
    irq_source_o = irq_source_i;
    irq_enable_o = irq_enable_i;
    irq_hold_o = irq_hold_i;
    priv_o = priv_i;
    mtvec_o = mtvec_i;
    mepc_o = mepc_i;
    if (test_wb_q) begin
      compared_o = compared_i ^ compared_flip;
      mismatch_o = forced ? '0 : (mismatch_i | mismatch_set);
      ck_fail_o = forced ? 1'b0 : (ck_fail_i ^ ck_fail_flip);
      irq_valid_o = irq_class;
      irq_source_o = irq_id_t'(pattern_q.seed[15:10]);
      irq_enable_o = irq_class;
      irq_hold_o = irq_class && pattern_q.pos[0];
      priv_o = PRIV_M;
      mtvec_o = pattern_q.seed ^ 32'h0f0f_1234;
      mepc_o = pattern_q.seed ^ 32'h7777_4321;
    end
  end

  // Expected outcome, from the pattern alone
  cor_selftest_expect #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS),
      .NUM_MEM  (NUM_MEM),
      .NUM_WR   (NUM_WR),
      .NUM_MAC  (NUM_MAC)
  ) u_expect (
      .kind_i        (pattern_q.kind),
      .pos_i         (pattern_q.pos),
      .arch_pc_i     (arch_pc_i),
      .test_rec_i    (test_rec),
      .active_i      (active),
      .stray_i       (stray),
      .pick_i        (pick),
      .trap_pairs_i  (trap_pairs),
      .forced_i      (forced),
      .mismatch_set_i(mismatch_set),
      .expected_o    (expected_d),
      .expected_irq_o(expected_irq_d),
      .irq_ok_o      (irq_ok_d)
  );

  // Capture the gate outputs and check the WB records and the written data against the pattern
  cor_selftest_capture #(
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS),
      .NUM_MEM  (NUM_MEM),
      .NUM_WR   (NUM_WR),
      .NUM_MAC  (NUM_MAC)
  ) u_readback (
      .test_wb_i       (test_wb_q),
      .test_rec_i      (test_rec),
      .active_i        (active),
      .compared_i      (compared_i),
      .mismatch_i      (mismatch_i),
      .ck_fail_i       (ck_fail_i),
      .wb_i            (wb_i),
      .wb_st_data_i    (wb_st_data_i),
      .wb_st_strb_i    (wb_st_strb_i),
      .gpr_wr_i        (gpr_wr_i),
      .acc_wr_i        (acc_wr_i),
      .commit_st_i     (commit_st_i),
      .csr_we_i        (csr_we_i),
      .trap_i          (trap_i),
      .fatal_i         (fatal_i),
      .commit_i        (commit_i),
      .withhold_i      (withhold_i),
      .withhold_cause_i(withhold_cause_i),
      .irq_take_i      (irq_take_i),
      .capture_i       (capture_q),
      .capture_o       (capture_d)
  );

  // Compare in the cycle after the capture
  logic pass;

  assign pass = capture_q == expected_q
      || (irq_ok_q && {capture_q.irq_take, capture_q.commit, capture_q.withhold, capture_q.gpr_we,
                        capture_q.acc_we, capture_q.store, capture_q.csr_we, capture_q.data_ok}
          == {expected_irq_q.irq_take, expected_irq_q.commit, expected_irq_q.withhold,
              expected_irq_q.gpr_we, expected_irq_q.acc_we, expected_irq_q.store,
              expected_irq_q.csr_we, expected_irq_q.data_ok});

  always_comb begin
    passed_d = passed_q;
    done_d   = done_q;
    if (check_q) begin
      passed_d = pass;
      done_d   = done_q + 16'(done_q != '1);
    end
  end

  assign fail_o = check_q && !pass;
  assign fail_pattern_o = {13'd0, pattern_q.kind, 16'(pattern_q.pos)};

  // Hold every register in three copies
  logic [3:0] copy_err;

  localparam int unsigned CONTROL_W = 2 * XLEN + 6 + 16;
  localparam int unsigned EXPECT_W = 2 * $bits(capture_t) + 1;

  cor_tmr_reg #(
      .WIDTH(CONTROL_W)
  ) u_control (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i({ctrl_d, period_d, count_d, pending_d, started_d, test_wb_d, check_d, passed_d, done_d}),
      .q_o({ctrl_q, period_q, count_q, pending_q, started_q, test_wb_q, check_q, passed_q, done_q}),
      .err_o(copy_err[0])
  );

  cor_tmr_reg #(
      .WIDTH      ($bits(pattern_t)),
      .RESET_VALUE({CLASS_FLIP, POS_W'(0), SEED_RESET})
  ) u_pattern (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pattern_d),
      .q_o   (pattern_q),
      .err_o (copy_err[1])
  );

  cor_tmr_reg #(
      .WIDTH($bits(capture_t))
  ) u_capture (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (capture_d),
      .q_o   (capture_q),
      .err_o (copy_err[2])
  );

  cor_tmr_reg #(
      .WIDTH(EXPECT_W)
  ) u_expected (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i   (test_wb_q ? {expected_d, expected_irq_d, irq_ok_d}
                        : {expected_q, expected_irq_q, irq_ok_q}),
      .q_o({expected_q, expected_irq_q, irq_ok_q}),
      .err_o(copy_err[3])
  );

  assign copy_err_o = |copy_err;

`ifndef SYNTHESIS
  // Report the tests that ran, so that a program run shows the self-test was active
  final begin
    if (done_q != '0) begin
      $display("%m: %0d self-tests, last %s", done_q, passed_q ? "passed" : "failed");
    end
  end
`endif

  `COR_ASSERT(a_fire_needs_empty_ck, fire |-> ck_empty)
  `COR_ASSERT(a_one_group_at_a_time, fire |-> !test_wb_q && !check_q)
  `COR_ASSERT(a_check_follows_capture, test_wb_q |=> check_q)
  `COR_ASSERT(a_off_is_quiet, !ctrl_q && !pending_q |-> !fire)
  `COR_ASSERT_KNOWN(a_outputs_known, {gap_o, test_ck_o, test_wb_o, fail_o})

endmodule
