// Periodic checker self-test

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_selftest
  import cor_pkg::*;
  import cor_sys_pkg::*;
  import cor_selftest_pkg::*;
  import cor_selftest_table_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    parameter int unsigned NUM_PAIRS = NUM_LANES / 2,
    parameter int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2,
    localparam int unsigned NUM_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS,
    localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4,
    localparam int unsigned INC_W = $clog2(MAX_SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // ST_* registers. The select is implied by the write strobe.
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t reg_rsp_o,

    // Start of fetch, the gate's resume PC and replay state, and the faulty pairs
    input logic                  fetch_enable_i,
    input word_t                 arch_pc_i,
    input logic                  replay_pending_i,
    input logic  [NUM_PAIRS-1:0] faulty_pairs_i,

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
    input  logic        [NUM_PAIRS-1:0] compared_i,
    input  logic        [NUM_PAIRS-1:0] mismatch_i,
    input  field_mask_t [NUM_PAIRS-1:0] mask_i,
    input  logic                        ck_fail_i,
    input  logic                        ck_copy_err_i,
    output logic        [NUM_PAIRS-1:0] compared_o,
    output logic        [NUM_PAIRS-1:0] mismatch_o,
    output logic                        ck_fail_o,

    // Other gate inputs
    input  logic       irq_valid_i,
    input  irq_id_t    irq_source_i,
    input  logic       irq_enable_i,
    input  logic       irq_hold_i,
    input  priv_e      priv_i,
    input  word_t      mtvec_i,
    input  word_t      mepc_i,
    input  loop_regs_t loop_i,
    input  logic       dbg_halt_req_i,
    input  logic       dbg_ebreak_en_i,
    output logic       irq_valid_o,
    output irq_id_t    irq_source_o,
    output logic       irq_enable_o,
    output logic       irq_hold_o,
    output priv_e      priv_o,
    output word_t      mtvec_o,
    output word_t      mepc_o,
    output loop_regs_t loop_o,
    output logic       dbg_halt_req_o,
    output logic       dbg_ebreak_en_o,

    // WB records and store data of the checker
    input wb_rec_t  [NUM_LANES-1:0]      wb_i,
    input word_t    [  NUM_MEM-1:0]      wb_st_data_i,
    input logic     [  NUM_MEM-1:0][3:0] wb_st_strb_i,
    input fwd_t     [NUM_LANES-1:0]      wb_fwd_i,
    input acc_fwd_t [NUM_LANES-1:0]      wb_acc_fwd_i,

    // Gate outputs read back in the test group
    input gpr_wr_t   [   NUM_WR-1:0] gpr_wr_i,
    input acc_wr_t   [  NUM_MAC-1:0] acc_wr_i,
    input logic      [  NUM_MEM-1:0] commit_st_i,
    input logic                      csr_we_i,
    input logic      [    CSR_W-1:0] csr_waddr_i,
    input word_t                     csr_wdata_i,
    input logic                      trap_i,
    input logic      [     XLEN-1:0] trap_cause_i,
    input word_t                     trap_epc_i,
    input word_t                     trap_tval_i,
    input logic                      mret_i,
    input logic                      serialize_i,
    input logic                      fence_i_i,
    input logic      [    INC_W-1:0] instret_inc_i,
    input logic                      fatal_i,
    input logic                      commit_i,
    input logic                      withhold_i,
    input withhold_e                 withhold_cause_i,
    input logic                      withhold_fast_i,
    input logic                      irq_take_i,
    input logic                      dbg_take_i,
    input logic                      dbg_ebreak_i,
    input logic                      bundle_done_i,
    input logic                      loop_setup_i,
    input logic      [    CSR_W-1:0] loop_setup_field_i,
    input word_t                     loop_setup_count_i,
    input logic      [NUM_LOOPS-1:0] loop_counted_i,
    input logic                      btb_upd_valid_i,
    input word_t                     btb_upd_pc_i,
    input logic                      btb_upd_taken_i,
    input word_t                     btb_upd_target_i,
    input word_t                     next_pc_i,
    input logic                      gate_copy_err_i,

    // Commit record. Only the fields that the rest of the core reads are observed.
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t commit_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Failure report
    output logic  fail_o,
    output word_t fail_pattern_o,
    output logic  copy_err_o
);

  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  localparam int unsigned TABLE_ROW = build_row(NUM_SLOTS, SCHEME);
  localparam logic [NUM_PAIRS-1:0] ALL_PAIRS = '1;

  // Register offsets inside the self-test window
  localparam logic [8:0] OFF_CTRL = 9'h000;
  localparam logic [8:0] OFF_PERIOD = 9'h004;
  localparam logic [8:0] OFF_STATUS = 9'h008;
  localparam logic [8:0] OFF_CAPTURE = 9'h00c;
  localparam logic [8:0] OFF_SIGNATURE = 9'h010;

  // Registers
  logic ctrl_d, ctrl_q;
  word_t period_d, period_q;
  word_t count_d, count_q;
  logic pending_d, pending_q;
  logic settled_d, settled_q;
  logic release_d, release_q;
  logic started_d, started_q;
  logic test_wb_d, test_wb_q;
  logic check_d, check_q;
  logic passed_d, passed_q;
  logic [15:0] done_d, done_q;
  logic [7:0] reruns_d, reruns_q;
  logic [PAIR_W-1:0] pair_d, pair_q;
  logic [NUM_PAIRS-1:0] healthy_d, healthy_q;
  logic retry_d, retry_q;
  pattern_t pattern_d, pattern_q;
  capture_t capture_d, capture_q;
  capture_t expected_d, expected_q;
  logic [SIG_W-1:0] signature;
  word_t base_q;

  // Decode the register access
  logic [8:0] offset;
  logic hit_ctrl;
  logic hit_period;
  logic hit_status;
  logic hit_capture;
  logic hit_signature;

  assign offset = reg_req_i.addr[8:0];
  assign hit_ctrl = offset == OFF_CTRL;
  assign hit_period = offset == OFF_PERIOD;
  assign hit_status = offset == OFF_STATUS;
  assign hit_capture = offset == OFF_CAPTURE;
  assign hit_signature = offset == OFF_SIGNATURE;

  always_comb begin
    reg_rsp_o.rdata = '0;
    reg_rsp_o.err = !(hit_ctrl || hit_period || hit_status || hit_capture || hit_signature)
        || (reg_req_i.write && (hit_status || hit_capture || hit_signature));
    if (!reg_req_i.write) begin
      unique case (1'b1)
        hit_ctrl: reg_rsp_o.rdata = word_t'(ctrl_q);
        hit_period: reg_rsp_o.rdata = period_q;
        hit_status: reg_rsp_o.rdata = {done_q, reruns_q, 2'd0, 2'(pair_q), 2'd0, retry_q, passed_q};
        hit_capture: reg_rsp_o.rdata = capture_q;
        hit_signature: reg_rsp_o.rdata = signature;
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

  // Place the test group when RR to WB hold no group, so that the resume PC holds still and no
  // group follows it. The resume PC must start a bundle with no replay pending, so that the
  // outcome depends on the pattern alone. Otherwise D is let go until the pipeline drains again.
  // Send the group in the second such cycle, and only at an unchanged bundle PC, because the
  // checker takes part of its records from the stage register. A debug PC write can move the
  // resume PC of an empty pipeline.
  logic  ck_empty;
  logic  drained;
  logic  ready;
  logic  fire;
  word_t base_pc;

  always_comb begin
    ck_empty = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      ck_empty = ck_empty && !ck_i[l].valid;
    end
  end

  assign base_pc = {arch_pc_i[XLEN-1:OFFSET_W], OFFSET_W'(0)};
  assign drained = pending_q && started_q && ck_empty && wb_valid_i == '0 && !busy_i;
  assign ready = arch_pc_i[OFFSET_W-1:0] == '0 && !replay_pending_i;
  assign settled_d = drained && ready;
  assign fire = settled_d && settled_q && base_pc == base_q;
  assign release_d = drained && !ready;
  assign gap_o = pending_q && !release_q;

  // Count the period and request the test
  always_comb begin
    count_d   = count_q;
    pending_d = pending_q;
    if (!ctrl_q || healthy_q == '0) begin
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
  end

  assign started_d = started_q || fetch_enable_i;
  assign test_wb_d = fire;
  assign check_d   = test_wb_q;

  // Lay out the test group
  ck_rec_t [NUM_LANES-1:0] test_rec;
  logic [NUM_PAIRS-1:0] pick;
  logic forced;
  logic stray;
  logic pc_flip;
  logic loop_flip;
  logic [NUM_PAIRS-1:0] compared_flip;
  logic [NUM_PAIRS-1:0] mismatch_set;
  logic ck_fail_flip;
  logic pattern_irq_valid;
  irq_id_t pattern_irq_source;
  logic pattern_irq_hold;
  priv_e pattern_priv;
  word_t pattern_mtvec;
  word_t pattern_mepc;
  loop_regs_t pattern_loop;
  word_t pattern_pc;

  cor_selftest_pattern #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS)
  ) u_test_group (
      .pattern_i      (pattern_q),
      .pair_i         (pair_q),
      .active_i       (healthy_q),
      .base_pc_i      (base_pc),
      .pattern_pc_o   (pattern_pc),
      .test_rec_o     (test_rec),
      .pick_o         (pick),
      .forced_o       (forced),
      .stray_o        (stray),
      .pc_flip_o      (pc_flip),
      .loop_flip_o    (loop_flip),
      .compared_flip_o(compared_flip),
      .mismatch_set_o (mismatch_set),
      .ck_fail_flip_o (ck_fail_flip),
      .irq_valid_o    (pattern_irq_valid),
      .irq_source_o   (pattern_irq_source),
      .irq_hold_o     (pattern_irq_hold),
      .priv_o         (pattern_priv),
      .mtvec_o        (pattern_mtvec),
      .mepc_o         (pattern_mepc),
      .loop_o         (pattern_loop)
  );

  // Stage the record fields that come through the pattern's adders, so that the checker's
  // compare starts from flops
  typedef struct packed {
    word_t next_pc;
    logic [NUM_LOOPS-1:0] counted;
    word_t br_target;
  } staged_t;

  staged_t [NUM_LANES-1:0] staged_d, staged_q;
  ck_rec_t [NUM_LANES-1:0] placed_rec;

  always_comb begin
    placed_rec = test_rec;
    for (int l = 0; l < NUM_LANES; l++) begin
      staged_d[l].next_pc = test_rec[l].grp.next_pc;
      staged_d[l].counted = test_rec[l].grp.loop.counted;
      staged_d[l].br_target = test_rec[l].br_target;
      placed_rec[l].grp.next_pc = staged_q[l].next_pc;
      placed_rec[l].grp.loop.counted = staged_q[l].counted;
      placed_rec[l].br_target = staged_q[l].br_target;
    end
  end

  // Drive the checker in the test cycle
  assign test_ck_o = fire;
  assign ck_o = fire ? placed_rec : ck_i;

  // Drive the gate while the test group is in WB. A debug halt waits for the next group.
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
    loop_o = loop_i;
    dbg_halt_req_o = dbg_halt_req_i;
    dbg_ebreak_en_o = dbg_ebreak_en_i;
    if (test_wb_q) begin
      compared_o = compared_i ^ compared_flip;
      mismatch_o = forced ? '0 : (mismatch_i | mismatch_set);
      ck_fail_o = forced ? 1'b0 : (ck_fail_i ^ ck_fail_flip);
      irq_valid_o = pattern_irq_valid;
      irq_source_o = pattern_irq_source;
      irq_enable_o = pattern_irq_valid;
      irq_hold_o = pattern_irq_hold;
      priv_o = pattern_priv;
      mtvec_o = pattern_mtvec;
      mepc_o = pattern_mepc;
      loop_o = pattern_loop;
      dbg_halt_req_o = 1'b0;
      dbg_ebreak_en_o = 1'b0;
    end
  end

  // Expected outcome of the directly compared outputs, from the pattern alone
  cor_selftest_expect #(
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS),
      .NUM_MEM  (NUM_MEM),
      .NUM_WR   (NUM_WR),
      .NUM_MAC  (NUM_MAC)
  ) u_expect (
      .kind_i        (pattern_q.kind),
      .pos_i         (pattern_q.pos),
      .test_rec_i    (test_rec),
      .stray_i       (stray),
      .pick_i        (pick),
      .forced_i      (forced),
      .loop_flip_i   (loop_flip),
      .mismatch_set_i(mismatch_set),
      .priv_i        (pattern_priv),
      .expected_o    (expected_d)
  );

  // Capture the directly compared outputs and check the WB records and written data
  cor_selftest_capture #(
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS),
      .NUM_MEM  (NUM_MEM),
      .NUM_WR   (NUM_WR),
      .NUM_MAC  (NUM_MAC)
  ) u_readback (
      .test_wb_i       (test_wb_q),
      .test_rec_i      (test_rec),
      .compared_i      (compared_i),
      .mismatch_i      (mismatch_i),
      .ck_fail_i       (ck_fail_i),
      .wb_i            (wb_i),
      .wb_st_data_i    (wb_st_data_i),
      .wb_st_strb_i    (wb_st_strb_i),
      .wb_fwd_i        (wb_fwd_i),
      .wb_acc_fwd_i    (wb_acc_fwd_i),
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

  // Gather the other outputs for the signature
  observe_t observed;

  always_comb begin
    observed = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      observed.mask[NUM_FIELDS*p+:NUM_FIELDS] = mask_i[p];
    end
    observed.flags[0]  = btb_upd_taken_i;
    observed.flags[1]  = btb_upd_valid_i;
    observed.flags[2]  = mret_i;
    observed.flags[3]  = serialize_i;
    observed.flags[4]  = fence_i_i;
    observed.flags[5]  = bundle_done_i;
    observed.flags[6]  = withhold_fast_i;
    observed.flags[7]  = dbg_ebreak_i;
    observed.flags[8]  = dbg_take_i;
    observed.flags[9]  = loop_setup_i;
    observed.flags[10] = ck_copy_err_i;
    observed.flags[11] = gate_copy_err_i;
    observed.flags[12] = commit_rec_i.valid;
    observed.commit_pc = commit_rec_i.bundle_pc;
    for (int s = 0; s < MAX_SLOTS; s++) begin
      observed.slot_valid[s] = commit_rec_i.slot[s].valid;
      observed.slot_load[s]  = commit_rec_i.slot[s].ld_en;
    end
    for (int w = 0; w < NUM_WR; w++) begin
      observed.gpr_armed[w] = gpr_wr_i[w].armed;
    end
    for (int k = 0; k < NUM_MAC; k++) begin
      observed.acc_armed[k] = acc_wr_i[k].armed;
    end
    observed.csr_waddr = csr_waddr_i;
    observed.loop_field = loop_setup_field_i;
    observed.instret = 4'(instret_inc_i);
    observed.loop_flags = 4'(loop_counted_i);
    observed.loop_count = loop_setup_count_i;
    observed.next_pc = next_pc_i;
    observed.btb_target = btb_upd_target_i;
    observed.btb_pc = btb_upd_pc_i;
    observed.csr_wdata = csr_wdata_i;
    observed.trap_tval = trap_tval_i;
    observed.trap_epc = trap_epc_i;
    observed.trap_cause = trap_cause_i;
  end

  // Decide the check in the cycle after the capture
  logic last_test;
  logic direct_ok;
  logic signature_ok;
  logic changed;
  logic failed;
  logic restart;
  logic advance;
  logic [SIG_W-1:0] signature_expected;

  assign signature_expected = SIGNATURES[TABLE_ROW][pair_q][MAX_PAIRS'(healthy_q)];
  assign last_test = pattern_q.kind == CLASS_FLIP_SET && 32'(pattern_q.pos) == REC_W - 1;
  assign direct_ok = capture_q == expected_q && arch_pc_i == base_q;
  assign changed = (~faulty_pairs_i & ALL_PAIRS) != healthy_q;
  assign failed = check_q && !changed && (!direct_ok || (last_test && !signature_ok));
  assign restart = check_q && (changed || failed || last_test);
  assign advance = check_q && !restart;

  // Pick the next healthy pair after the current one
  function automatic logic [PAIR_W-1:0] next_pair(logic [PAIR_W-1:0] pair,
                                                  logic [NUM_PAIRS-1:0] healthy);
    logic [PAIR_W-1:0] pick_pair;
    pick_pair = pair;
    for (int step = NUM_PAIRS; step >= 1; step--) begin
      if (healthy[(32'(pair)+step)%NUM_PAIRS]) begin
        pick_pair = PAIR_W'((32'(pair) + step) % NUM_PAIRS);
      end
    end
    return pick_pair;
  endfunction

  // Step through the sequence, rerun it once after a failed check, and move to the next pair
  // after a pass or a second failure
  logic [NUM_PAIRS-1:0] healthy_now;
  logic [15:0] pos_next;

  logic [NUM_PAIRS-1:0] pair_bit;

  assign healthy_now = ~faulty_pairs_i & ALL_PAIRS;
  assign pair_bit = NUM_PAIRS'(1) << pair_q;
  assign pos_next = 16'(pattern_q.pos) + 16'd1;

  always_comb begin
    pattern_d = pattern_q;
    pair_d = pair_q;
    healthy_d = healthy_q;
    retry_d = retry_q;
    reruns_d = reruns_q;

    if (advance) begin
      pattern_d.seed = lfsr_step(pattern_q.seed);
      if (32'(pos_next) >= class_length(pattern_q.kind)) begin
        pattern_d.pos  = '0;
        pattern_d.kind = class_e'(pattern_q.kind + 1'b1);
      end else begin
        pattern_d.pos = POS_W'(pos_next);
      end
    end

    if (restart) begin
      if (changed) begin
        healthy_d = healthy_now;
        pair_d = (healthy_now & pair_bit) != '0 ? pair_q : next_pair(pair_q, healthy_now);
        retry_d = 1'b0;
      end else if (failed && !retry_q) begin
        retry_d  = 1'b1;
        reruns_d = reruns_q + 8'(reruns_q != '1);
      end else begin
        pair_d  = next_pair(pair_q, healthy_q);
        retry_d = 1'b0;
      end
    end

    // Hold the sequence at its start while the self-test is off
    if (restart || (!ctrl_q && !test_wb_q && !check_q)) begin
      pattern_d = '{kind: CLASS_FLIP, pos: '0, seed: sequence_seed(2'(pair_d))};
    end
    if (!ctrl_q && !test_wb_q && !check_q) begin
      retry_d = 1'b0;
    end
  end

  always_comb begin
    passed_d = passed_q;
    done_d   = done_q;
    if (check_q) begin
      passed_d = !failed;
      done_d   = done_q + 16'(done_q != '1);
    end
  end

  assign fail_o = failed && retry_q;
  assign fail_pattern_o = {
    13'd0, pattern_q.kind, !direct_ok ? 1'b0 : 1'b1, 1'b0, 2'(pair_q), 3'd0, 9'(pattern_q.pos)
  };

  // Compact the other outputs
  cor_selftest_signature u_signature (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .capture_i  (test_wb_q),
      .observed_i (observed),
      .step_i     (advance),
      .clear_i    (restart || !ctrl_q),
      .base_pc_i  (pattern_pc),
      .pc_flip_i  (pc_flip),
      .expected_i (signature_expected),
      .signature_o(signature),
      .match_o    (signature_ok)
  );

  // Hold the control and pattern registers in three copies. The staged records, capture,
  // expected value and signature are single, because an upset there only costs a rerun.
  logic [1:0] copy_err;

  localparam int unsigned CONTROL_W = 1 + 2 * XLEN + 7 + 16 + 8 + PAIR_W + NUM_PAIRS + 1;

  cor_tmr_reg #(
      .WIDTH      (CONTROL_W),
      .RESET_VALUE({1'b0, 32'd0, 32'd0, 7'd0, 16'd0, 8'd0, PAIR_W'(0), ALL_PAIRS, 1'b0})
  ) u_control (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i({
        ctrl_d,
        period_d,
        count_d,
        pending_d,
        settled_d,
        release_d,
        started_d,
        test_wb_d,
        check_d,
        passed_d,
        done_d,
        reruns_d,
        pair_d,
        healthy_d,
        retry_d
      }),
      .q_o({
        ctrl_q,
        period_q,
        count_q,
        pending_q,
        settled_q,
        release_q,
        started_q,
        test_wb_q,
        check_q,
        passed_q,
        done_q,
        reruns_q,
        pair_q,
        healthy_q,
        retry_q
      }),
      .err_o(copy_err[0])
  );

  cor_tmr_reg #(
      .WIDTH      ($bits(pattern_t)),
      .RESET_VALUE({CLASS_FLIP, POS_W'(0), SEED_BASE})
  ) u_pattern (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pattern_d),
      .q_o   (pattern_q),
      .err_o (copy_err[1])
  );

  // Stage the record fields in every cycle, and the bundle PC while a test waits. The bundle PC
  // then holds from the test cycle to the check, where the resume PC must still equal it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q  <= '0;
      expected_q <= '0;
      base_q     <= '0;
      staged_q   <= '0;
    end else begin
      capture_q <= capture_d;
      staged_q  <= staged_d;
      if (test_wb_q) begin
        expected_q <= expected_d;
      end
      if (pending_q) begin
        base_q <= base_pc;
      end
    end
  end

  assign copy_err_o = |copy_err;

`ifndef SYNTHESIS
  // Report the tests that ran, so that a program run shows the self-test was active
  final begin
    if (done_q != '0) begin
      $display("%m: %0d self-tests, last %s, %0d reruns", done_q, passed_q ? "passed" : "failed",
               reruns_q);
    end
  end
`endif

  `COR_ASSERT(a_fire_needs_empty_ck, fire |-> ck_empty)
  `COR_ASSERT(a_fire_staged, fire |-> placed_rec == test_rec)
  `COR_ASSERT(a_fire_at_bundle_start, fire |-> arch_pc_i[OFFSET_W-1:0] == '0)
  `COR_ASSERT(a_one_group_at_a_time, fire |-> !test_wb_q && !check_q)
  `COR_ASSERT(a_check_follows_capture, test_wb_q |=> check_q)
  `COR_ASSERT(a_off_is_quiet, !ctrl_q && !pending_q |-> !fire)
  `COR_ASSERT(a_pair_healthy, fire |-> (healthy_q & pair_bit) != '0)
  `COR_ASSERT_KNOWN(a_outputs_known, {gap_o, test_ck_o, test_wb_o, fail_o})

endmodule
