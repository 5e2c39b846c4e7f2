// Core result check, commit and pipeline control

`include "cor_assert.svh"

module cor_check_commit
  import cor_pkg::*;
  import cor_sys_pkg::*;
  import cor_core_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned RETRY_W = 4,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned NUM_MEM = 2,
    parameter int unsigned NUM_GPR_WR = 8,
    parameter int unsigned NUM_MAC = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input word_t boot_addr_i,
    input logic  fetch_enable_i,

    // Self-test registers
    input  reg_req_t st_reg_req_i,
    output reg_rsp_t st_reg_rsp_o,

    // Stage records and lane results
    input logic      [NUM_LANES-1:0] rr_valid_i,
    input lane_rec_t [NUM_LANES-1:0] ex1_rec_i,
    input logic                      ex1_new_i,
    input logic      [NUM_LANES-1:0] ex2_valid_i,
    input ck_rec_t   [NUM_LANES-1:0] ck_rec_i,
    input logic      [NUM_LANES-1:0] br_valid_i,
    input logic      [NUM_LANES-1:0] br_taken_i,
    input word_t     [NUM_LANES-1:0] br_target_i,
    input logic      [NUM_LANES-1:0] br_agrees_i,
    input logic                      ex1_fall_agrees_i,
    input logic      [NUM_LANES-1:0] div_wait_i,
    input logic      [NUM_LANES-1:0] div_ex2_i,
    input logic      [NUM_LANES-1:0] div_exc_i,
    input logic                      ex2_flush_i,

    // Load-store unit
    input  logic lsu_stall_ex2_i,
    input  logic sb_empty_i,
    input  logic sb_fatal_i,
    output logic load_uncorr_o,
    output logic sb_flush_o,
    output logic replay_window_o,
    output logic older_clear_o,
    output logic entry_wait_o,

    // Stage controls
    output logic  hold_rr_o,
    output logic  hold_ex1_o,
    output logic  hold_ex2_o,
    output logic  hold_ck_o,
    output logic  kill_d_o,
    output logic  kill_rr_o,
    output logic  kill_ex1_o,
    output logic  kill_ex2_o,
    output logic  kill_ck_o,
    output logic  div_block_o,
    output logic  redirect_valid_o,
    output word_t redirect_pc_o,
    output logic  rollback_redirect_valid_o,
    output logic  step_o,
    output logic  drain_pause_o,
    output logic  pipe_empty_o,

    // Machine state and interrupts from the system block
    input logic                    irq_valid_i,
    input irq_id_t                 irq_source_i,
    input logic                    irq_enable_i,
    input logic                    irq_hold_i,
    input priv_e                   priv_i,
    input word_t                   mtvec_i,
    input word_t                   mepc_i,
    input cor_sys_pkg::loop_regs_t loop_regs_i,

    // Retry limits
    input logic [RETRY_W-1:0] pair_fail_limit_i,
    input logic [RETRY_W-1:0] replay_limit_i,

    // Debug run control
    input  logic  dbg_halt_req_i,
    input  logic  dbg_ebreak_en_i,
    input  logic  dbg_pc_we_i,
    input  word_t dbg_pc_i,
    input  logic  dbg_restart_i,
    output logic  dbg_take_o,
    output logic  dbg_ebreak_o,
    output logic  dbg_bundle_done_o,

    // Write-back records and the bypass
    output wb_rec_t  [NUM_LANES-1:0] wb_rec_o,
    output word_t    [  NUM_MEM-1:0] wb_st_data_o,
    output fwd_t     [NUM_LANES-1:0] wb_fwd_o,
    output acc_fwd_t [NUM_LANES-1:0] wb_acc_fwd_o,

    // Committed results
    output gpr_wr_t     [         NUM_GPR_WR-1:0] gpr_wr_o,
    output acc_wr_t     [            NUM_MAC-1:0] acc_wr_o,
    output logic        [            NUM_MEM-1:0] commit_st_o,
    output csr_wr_t                               csr_wr_o,
    output trap_t                                 trap_o,
    output logic                                  mret_o,
    output logic        [$clog2(MAX_SLOTS+1)-1:0] instret_inc_o,
    output loop_setup_t                           loop_setup_o,
    output logic        [          NUM_LOOPS-1:0] loop_counted_o,
    output logic                                  irq_take_o,
    output logic                                  fence_i_o,
    output btb_upd_t                              btb_upd_o,
    output commit_t                               commit_o,
    output logic                                  commit_valid_o,
    output word_t                                 arch_pc_o,

    // Verdicts and faults
    output logic                        withhold_o,
    output withhold_e                   withhold_cause_o,
    output logic        [NUM_PAIRS-1:0] mismatch_o,
    output field_mask_t [NUM_PAIRS-1:0] mismatch_mask_o,
    output logic        [NUM_PAIRS-1:0] faulty_pairs_o,
    output logic                        pair_marked_o,
    output logic                        fatal_o,
    output logic                        halt_o,
    output logic                        st_gap_o,
    output logic                        st_fail_o,
    output word_t                       st_fail_pattern_o,
    output logic                        st_copy_err_o,
    output logic                        ck_copy_err_o
);

  // Checker and gate
  logic [NUM_PAIRS-1:0] compared;
  logic [NUM_PAIRS-1:0] checker_mismatch;
  field_mask_t [NUM_PAIRS-1:0] checker_mask;
  logic checker_fail;
  logic [1:0] wb_div_commit;
  logic wb_div_go;
  logic [NUM_MEM-1:0][3:0] wb_st_strb;
  gpr_wr_t [NUM_GPR_WR-1:0] gate_gpr_wr;
  acc_wr_t [NUM_MAC-1:0] gate_acc_wr;
  logic [NUM_MEM-1:0] gate_commit_st;
  logic gate_csr_we;
  logic gate_trap;
  logic gate_mret;
  logic gate_serialize;
  logic [$clog2(MAX_SLOTS+1)-1:0] gate_instret_inc;
  logic gate_btb_upd_valid;
  logic gate_withhold;
  logic gate_withhold_fast;
  commit_t gate_commit;
  logic gate_fatal_raw;
  logic gate_commit_valid;
  logic gate_loop_setup;
  logic gate_fence_i;
  logic gate_bundle_done;
  logic [NUM_LOOPS-1:0] gate_loop_counted;
  logic gate_irq_take;
  logic ck_fail;
  logic withhold_fast;
  logic serialize;
  logic gate_fatal;
  logic csr_we;
  logic [CSR_W-1:0] csr_waddr;
  word_t csr_wdata;
  logic trap_valid;
  logic [XLEN-1:0] trap_cause;
  word_t trap_epc;
  word_t trap_tval;
  logic btb_upd_valid;
  word_t btb_upd_pc;
  logic btb_upd_taken;
  word_t btb_upd_target;
  logic loop_setup;
  logic [CSR_W-1:0] loop_setup_field;
  word_t loop_setup_count;

  // Repaired copies of the checker, gate and rollback state
  logic checker_copy_err;
  logic gate_copy_err;
  logic rollback_copy_err;

  // Rollback and pipeline control
  logic kill_all;
  word_t rollback_redirect_pc;
  logic ex1_leave;

  // Periodic checker self-test
  logic st_test_ck;
  logic st_test_wb;
  ck_rec_t [NUM_LANES-1:0] st_ck_rec;
  logic [NUM_PAIRS-1:0] st_compared;
  logic [NUM_PAIRS-1:0] st_mismatch;
  logic st_ck_fail;
  logic st_irq_valid;
  irq_id_t st_irq_source;
  logic st_irq_enable;
  logic st_irq_hold;
  priv_e st_priv;
  word_t st_mtvec;
  word_t st_mepc;
  cor_sys_pkg::loop_regs_t st_loop;
  logic st_dbg_halt_req;
  logic st_dbg_ebreak_en;
  logic gate_replay_pending;
  word_t gate_next_pc;

  // Hold the CK group's valid bit in three copies
  // A flip of one lane's CK valid bit in an empty CK stage made a phantom group, which the gate
  // withheld, flushing a divide that waited in EX2. The voted bit masks such a lane for the
  // checker and the gate. The lanes' bypass and interlocks still read their own bits, where a
  // stale result taken by one lane only makes its pair disagree.
  logic ck_group_d;
  logic ck_group;
  logic ck_group_fix;
  ck_rec_t [NUM_LANES-1:0] ck_rec;

  always_comb begin
    ck_group_d = ck_group;
    if (kill_ck_o) begin
      ck_group_d = 1'b0;
    end else if (!hold_ck_o) begin
      ck_group_d = |ex2_valid_i && !hold_ex2_o && !kill_ex2_o;
    end
  end

  cor_tmr_reg #(
      .WIDTH(1)
  ) u_ck_group (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ck_group_d),
      .q_o   (ck_group),
      .err_o (ck_group_fix)
  );

  always_comb begin
    ck_rec = ck_rec_i;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ck_rec[lane].valid = ck_rec_i[lane].valid && ck_group;
    end
  end

  logic [NUM_LANES-1:0] ck_lane_valid;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ck_lane_valid[lane] = ck_rec_i[lane].valid;
    end
  end

  `COR_ASSERT(a_ck_group_matches_lanes, ck_group == |ck_lane_valid)

  cor_checker #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_checker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ck_i        (st_ck_rec),
      .hold_ck_i   (hold_ck_o && !st_test_ck),
      .kill_ck_i   (kill_ck_o && !st_test_ck),
      .wb_o        (wb_rec_o),
      .wb_st_data_o(wb_st_data_o),
      .wb_st_strb_o(wb_st_strb),
      .compared_o  (compared),
      .mismatch_o  (checker_mismatch),
      .mask_o      (checker_mask),
      .ck_fail_o   (checker_fail),
      .copy_err_o  (checker_copy_err),
      .wb_fwd_o    (wb_fwd_o),
      .wb_acc_fwd_o(wb_acc_fwd_o)
  );

  // Find a divide that commits with the CK group
  // Take the core's own records and stage controls, so that no path runs from the self-test's
  // pattern register to the flag. The self-test sends a group only into an empty CK stage, so
  // the flag is clear while a test group is in WB, where the gate ignores it anyway.
  cor_ck_divide #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_ck_divide (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ck_i           (ck_rec),
      .hold_ck_i      (hold_ck_o),
      .kill_ck_i      (kill_ck_o),
      .wb_div_commit_o(wb_div_commit)
  );

  // Pick the divide flag by the core's privilege level
  // The self-test drives the gate's level from its pattern, a late path that the entry decision
  // must not wait for. The two levels differ only while a test group is in WB.
  assign wb_div_go = priv_i == PRIV_M ? wb_div_commit[1] : wb_div_commit[0];

  // Recompute the divide flag from the WB group
  // A divide commits when it comes before the lowest slot that stops the group.
`ifndef SYNTHESIS
  logic [1:0] wb_div_expect;
  int wb_stop_machine;
  int wb_stop_user;
  int wb_slot;
  logic wb_lane_main;

  always_comb begin
    wb_stop_machine = int'(MAX_SLOTS);
    wb_stop_user = int'(MAX_SLOTS);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wb_slot = int'(wb_rec_o[lane].slot);
      wb_lane_main = wb_rec_o[lane].valid && wb_rec_o[lane].role == ROLE_MAIN
          && (SCHEME == SCHEME_PAIRED || lane < NUM_PAIRS);
      if (((wb_lane_main && wb_rec_o[lane].exc_valid) || (wb_rec_o[lane].valid
          && wb_rec_o[lane].role != ROLE_IDLE && wb_rec_o[lane].ecc_fatal))
          && wb_slot < wb_stop_machine) begin
        wb_stop_machine = wb_slot;
      end
      if (wb_lane_main && wb_rec_o[lane].op == OP_MRET && wb_slot < wb_stop_user) begin
        wb_stop_user = wb_slot;
      end
    end
    if (wb_stop_machine < wb_stop_user) begin
      wb_stop_user = wb_stop_machine;
    end
    wb_div_expect = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wb_slot = int'(wb_rec_o[lane].slot);
      wb_lane_main = wb_rec_o[lane].valid && wb_rec_o[lane].role == ROLE_MAIN
          && (SCHEME == SCHEME_PAIRED || lane < NUM_PAIRS);
      if (wb_lane_main && wb_rec_o[lane].op inside {[OP_DIV : OP_REMU]}) begin
        wb_div_expect[0] = wb_div_expect[0] || wb_slot < wb_stop_user;
        wb_div_expect[1] = wb_div_expect[1] || wb_slot < wb_stop_machine;
      end
    end
  end
`endif

  `COR_ASSERT(a_divide_flag_matches_wb, wb_div_commit == (st_test_wb ? 2'b00 : wb_div_expect))

  cor_commit_gate #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .boot_addr_i       (boot_addr_i),
      .fetch_enable_i    (fetch_enable_i),
      .wb_i              (wb_rec_o),
      .wb_st_data_i      (wb_st_data_o),
      .wb_st_strb_i      (wb_st_strb),
      .compared_i        (st_compared),
      .mismatch_i        (st_mismatch),
      .ck_fail_i         (st_ck_fail),
      .wb_div_commit_i   (wb_div_go),
      .mtvec_i           (st_mtvec),
      .mepc_i            (st_mepc),
      .priv_i            (st_priv),
      .irq_valid_i       (st_irq_valid),
      .irq_source_i      (st_irq_source),
      .irq_enable_i      (st_irq_enable),
      .irq_hold_i        (st_irq_hold),
      .test_i            (st_test_wb),
      .loop_i            (st_loop),
      .loop_setup_o      (gate_loop_setup),
      .loop_setup_field_o(loop_setup_field),
      .loop_setup_count_o(loop_setup_count),
      .loop_counted_o    (gate_loop_counted),
      .dbg_halt_req_i    (st_dbg_halt_req),
      .dbg_ebreak_en_i   (st_dbg_ebreak_en),
      .dbg_pc_we_i       (dbg_pc_we_i),
      .dbg_pc_i          (dbg_pc_i),
      .dbg_take_o        (dbg_take_o),
      .dbg_ebreak_o      (dbg_ebreak_o),
      .bundle_done_o     (gate_bundle_done),
      .irq_take_o        (gate_irq_take),
      .gpr_wr_o          (gate_gpr_wr),
      .acc_wr_o          (gate_acc_wr),
      .commit_st_o       (gate_commit_st),
      .csr_we_o          (gate_csr_we),
      .csr_waddr_o       (csr_waddr),
      .csr_wdata_o       (csr_wdata),
      .trap_o            (gate_trap),
      .trap_cause_o      (trap_cause),
      .trap_epc_o        (trap_epc),
      .trap_tval_o       (trap_tval),
      .mret_o            (gate_mret),
      .serialize_o       (gate_serialize),
      .fence_i_o         (gate_fence_i),
      .instret_inc_o     (gate_instret_inc),
      .btb_upd_valid_o   (gate_btb_upd_valid),
      .btb_upd_pc_o      (btb_upd_pc),
      .btb_upd_taken_o   (btb_upd_taken),
      .btb_upd_target_o  (btb_upd_target),
      .withhold_o        (gate_withhold),
      .withhold_cause_o  (withhold_cause_o),
      .withhold_fast_o   (gate_withhold_fast),
      .arch_pc_o         (arch_pc_o),
      .commit_o          (gate_commit),
      .fatal_o           (gate_fatal_raw),
      .commit_valid_o    (gate_commit_valid),
      .replay_pending_o  (gate_replay_pending),
      .next_pc_o         (gate_next_pc),
      .copy_err_o        (gate_copy_err)
  );

  // Periodic checker self-test
  logic [NUM_LANES-1:0] wb_valid;
  logic front_busy;

  always_comb begin
    front_busy = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wb_valid[lane] = wb_rec_o[lane].valid;
      front_busy = front_busy || rr_valid_i[lane] || ex1_rec_i[lane].valid || ex2_valid_i[lane];
    end
  end

  cor_selftest #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_selftest (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (st_reg_req_i),
      .reg_rsp_o         (st_reg_rsp_o),
      .fetch_enable_i    (fetch_enable_i),
      .arch_pc_i         (arch_pc_o),
      .replay_pending_i  (gate_replay_pending),
      .faulty_pairs_i    (faulty_pairs_o),
      .gap_o             (st_gap_o),
      .ck_i              (ck_rec),
      .wb_valid_i        (wb_valid),
      .busy_i            (front_busy),
      .ck_o              (st_ck_rec),
      .test_ck_o         (st_test_ck),
      .test_wb_o         (st_test_wb),
      .compared_i        (compared),
      .mismatch_i        (checker_mismatch),
      .mask_i            (checker_mask),
      .ck_fail_i         (checker_fail),
      .ck_copy_err_i     (checker_copy_err),
      .compared_o        (st_compared),
      .mismatch_o        (st_mismatch),
      .ck_fail_o         (st_ck_fail),
      .irq_valid_i       (irq_valid_i),
      .irq_source_i      (irq_source_i),
      .irq_enable_i      (irq_enable_i),
      .irq_hold_i        (irq_hold_i),
      .priv_i            (priv_i),
      .mtvec_i           (mtvec_i),
      .mepc_i            (mepc_i),
      .loop_i            (loop_regs_i),
      .dbg_halt_req_i    (dbg_halt_req_i),
      .dbg_ebreak_en_i   (dbg_ebreak_en_i),
      .irq_valid_o       (st_irq_valid),
      .irq_source_o      (st_irq_source),
      .irq_enable_o      (st_irq_enable),
      .irq_hold_o        (st_irq_hold),
      .priv_o            (st_priv),
      .mtvec_o           (st_mtvec),
      .mepc_o            (st_mepc),
      .loop_o            (st_loop),
      .dbg_halt_req_o    (st_dbg_halt_req),
      .dbg_ebreak_en_o   (st_dbg_ebreak_en),
      .wb_i              (wb_rec_o),
      .wb_st_data_i      (wb_st_data_o),
      .wb_st_strb_i      (wb_st_strb),
      .wb_fwd_i          (wb_fwd_o),
      .wb_acc_fwd_i      (wb_acc_fwd_o),
      .gpr_wr_i          (gate_gpr_wr),
      .acc_wr_i          (gate_acc_wr),
      .commit_st_i       (gate_commit_st),
      .csr_we_i          (gate_csr_we),
      .csr_waddr_i       (csr_waddr),
      .csr_wdata_i       (csr_wdata),
      .trap_i            (gate_trap),
      .trap_cause_i      (trap_cause),
      .trap_epc_i        (trap_epc),
      .trap_tval_i       (trap_tval),
      .mret_i            (gate_mret),
      .serialize_i       (gate_serialize),
      .fence_i_i         (gate_fence_i),
      .instret_inc_i     (gate_instret_inc),
      .fatal_i           (gate_fatal_raw),
      .commit_i          (gate_commit_valid),
      .withhold_i        (gate_withhold),
      .withhold_cause_i  (withhold_cause_o),
      .withhold_fast_i   (gate_withhold_fast),
      .irq_take_i        (gate_irq_take),
      .dbg_take_i        (dbg_take_o),
      .dbg_ebreak_i      (dbg_ebreak_o),
      .bundle_done_i     (gate_bundle_done),
      .loop_setup_i      (gate_loop_setup),
      .loop_setup_field_i(loop_setup_field),
      .loop_setup_count_i(loop_setup_count),
      .loop_counted_i    (gate_loop_counted),
      .btb_upd_valid_i   (gate_btb_upd_valid),
      .btb_upd_pc_i      (btb_upd_pc),
      .btb_upd_taken_i   (btb_upd_taken),
      .btb_upd_target_i  (btb_upd_target),
      .next_pc_i         (gate_next_pc),
      .gate_copy_err_i   (gate_copy_err),
      .commit_rec_i      (gate_commit),
      .fail_o            (st_fail_o),
      .fail_pattern_o    (st_fail_pattern_o),
      .copy_err_o        (st_copy_err_o)
  );

  // Keep the test group's writes, reports and verdict from the rest of the core. Nothing follows
  // the test group down the pipeline, so the bypass and stall logic may see it.
  always_comb begin
    gpr_wr_o = gate_gpr_wr;
    acc_wr_o = gate_acc_wr;
    commit_st_o = gate_commit_st;
    csr_we = gate_csr_we;
    trap_valid = gate_trap;
    mret_o = gate_mret;
    serialize = gate_serialize;
    instret_inc_o = gate_instret_inc;
    btb_upd_valid = gate_btb_upd_valid;
    withhold_o = gate_withhold;
    withhold_fast = gate_withhold_fast;
    commit_o = gate_commit;
    gate_fatal = gate_fatal_raw;
    commit_valid_o = gate_commit_valid;
    loop_setup = gate_loop_setup;
    loop_counted_o = gate_loop_counted;
    fence_i_o = gate_fence_i;
    dbg_bundle_done_o = gate_bundle_done;
    irq_take_o = gate_irq_take;
    mismatch_o = checker_mismatch;
    mismatch_mask_o = checker_mask;
    ck_fail = checker_fail;
    if (st_test_wb) begin
      for (int port = 0; port < NUM_GPR_WR; port++) begin
        gpr_wr_o[port].en = 1'b0;
      end
      for (int port = 0; port < NUM_MAC; port++) begin
        acc_wr_o[port].en = 1'b0;
      end
      commit_st_o = '0;
      csr_we = 1'b0;
      trap_valid = 1'b0;
      mret_o = 1'b0;
      serialize = 1'b0;
      instret_inc_o = '0;
      btb_upd_valid = 1'b0;
      withhold_o = 1'b0;
      withhold_fast = 1'b0;
      commit_o.valid = 1'b0;
      gate_fatal = 1'b0;
      commit_valid_o = 1'b0;
      loop_setup = 1'b0;
      loop_counted_o = '0;
      fence_i_o = 1'b0;
      dbg_bundle_done_o = 1'b0;
      irq_take_o = 1'b0;
      mismatch_o = '0;
      mismatch_mask_o = '0;
      ck_fail = 1'b0;
    end
  end

  assign csr_wr_o = '{we: csr_we, addr: csr_waddr, data: csr_wdata};
  assign trap_o = '{valid: trap_valid, cause: trap_cause, epc: trap_epc, tval: trap_tval};
  assign btb_upd_o = '{
          valid: btb_upd_valid,
          pc: btb_upd_pc,
          taken: btb_upd_taken,
          target: btb_upd_target
      };
  assign loop_setup_o = '{valid: loop_setup, field: loop_setup_field, count: loop_setup_count};

  // Count a load access fault taken on an uncorrectable DTCM word
  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  logic trap_lost;

  always_comb begin
    trap_lost = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (wb_rec_o[lane].valid && wb_rec_o[lane].role == ROLE_MAIN && wb_rec_o[lane].ecc_err
          && wb_rec_o[lane].exc_valid && wb_rec_o[lane].exc_cause == EXC_LOAD_UNCORR
          && wb_rec_o[lane].slot == slot_t'(trap_epc[OFFSET_W-1:2])) begin
        trap_lost = 1'b1;
      end
    end
  end

  assign load_uncorr_o = trap_valid && trap_cause == XLEN'(EXC_LOAD_ACCESS) && trap_lost;

  `COR_ASSERT(selftest_group_leaves_no_write,
              st_test_wb |-> !commit_valid_o && !withhold_o && commit_st_o == '0 && !csr_we)

  cor_rollback #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .RETRY_W  (RETRY_W)
  ) u_rollback (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ck_fail_i        (ck_fail),
      .commit_i         (commit_valid_o),
      .withhold_i       (withhold_o),
      .withhold_cause_i (withhold_cause_o),
      .withhold_fast_i  (withhold_fast),
      .mismatch_i       (mismatch_o),
      .mismatch_mask_i  (mismatch_mask_o),
      .trap_i           (trap_valid),
      .mret_i           (mret_o),
      .serialize_i      (serialize || dbg_take_o || dbg_ebreak_o),
      .arch_pc_i        (arch_pc_o),
      .ex1_leave_i      (ex1_leave),
      .pair_fail_limit_i(pair_fail_limit_i),
      .replay_limit_i   (replay_limit_i),
      .fatal_event_i    (gate_fatal || sb_fatal_i),
      .redirect_valid_o (rollback_redirect_valid_o),
      .redirect_pc_o    (rollback_redirect_pc),
      .kill_all_o       (kill_all),
      .sb_flush_o       (sb_flush_o),
      .div_flush_o      (),
      .replay_window_o  (replay_window_o),
      .record_pc_o      (),
      .record_cause_o   (),
      .retry_counts_o   (),
      .replay_count_o   (),
      .faulty_pairs_o   (faulty_pairs_o),
      .pair_marked_o    (pair_marked_o),
      .fatal_o          (fatal_o),
      .halt_o           (halt_o),
      .copy_err_o       (rollback_copy_err)
  );

  assign ck_copy_err_o = checker_copy_err || gate_copy_err || rollback_copy_err || ck_group_fix;

  // Find an older group that will flush the groups behind it
  // A device or window load that the EX2 group retries, and a window access fault, flush the
  // rest of the bundle as an exception does. Both follow from the EX1 requests, so they come
  // from a register.
  logic flush_ahead;

  always_comb begin
    flush_ahead = |div_exc_i || ex2_flush_i;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      flush_ahead = flush_ahead
                    || (ck_rec[lane].valid && ck_rec[lane].role != ROLE_IDLE
                        && (ck_rec[lane].exc_valid || ck_rec[lane].op >= OP_CSRRW))
                    || (wb_rec_o[lane].valid && wb_rec_o[lane].role != ROLE_IDLE
                        && (wb_rec_o[lane].exc_valid || wb_rec_o[lane].op >= OP_CSRRW));
    end
  end

  // Pipeline control
  logic stage_busy;

  always_comb begin
    stage_busy = 1'b0;
    older_clear_o = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      stage_busy = stage_busy || rr_valid_i[lane] || ex1_rec_i[lane].valid
                   || ck_rec[lane].valid || wb_rec_o[lane].valid;
      older_clear_o = older_clear_o && !ck_rec[lane].valid && !wb_rec_o[lane].valid;
    end
  end

  // Flag an interrupt or halt that waits for the next bundle boundary
  // The gate takes it in place of a boundary group that has no device load on the bus, so the
  // load-store unit keeps the oldest group's device load off the bus while it is set. It takes
  // the real requests, because the self-test drives the gate's copies only while the pipeline is
  // empty.
  assign entry_wait_o = arch_pc_o[OFFSET_W-1:0] == '0 && !gate_replay_pending
                        && (dbg_halt_req_i || (irq_valid_i && irq_enable_i));

  cor_pipe_ctrl #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS)
  ) u_pipe_ctrl (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .lsu_stall_ex2_i          (lsu_stall_ex2_i),
      .div_wait_i               (div_wait_i),
      .div_ex2_i                (div_ex2_i),
      .hold_rr_o                (hold_rr_o),
      .hold_ex1_o               (hold_ex1_o),
      .hold_ex2_o               (hold_ex2_o),
      .hold_ck_o                (hold_ck_o),
      .kill_d_o                 (kill_d_o),
      .kill_rr_o                (kill_rr_o),
      .kill_ex1_o               (kill_ex1_o),
      .kill_ex2_o               (kill_ex2_o),
      .kill_ck_o                (kill_ck_o),
      .div_block_o              (div_block_o),
      .ex1_rec_i                (ex1_rec_i),
      .ex1_new_i                (ex1_new_i),
      .rr_valid_i               (rr_valid_i[0]),
      .flush_ahead_i            (flush_ahead),
      .br_valid_i               (br_valid_i),
      .br_taken_i               (br_taken_i),
      .br_target_i              (br_target_i),
      .br_agrees_i              (br_agrees_i),
      .ex1_fall_agrees_i        (ex1_fall_agrees_i),
      .kill_all_i               (kill_all || dbg_restart_i),
      .rollback_redirect_valid_i(rollback_redirect_valid_o || dbg_restart_i),
      .rollback_redirect_pc_i   (rollback_redirect_pc),
      .redirect_valid_o         (redirect_valid_o),
      .redirect_pc_o            (redirect_pc_o),
      .ex1_leave_o              (ex1_leave),
      .ex2_busy_i               (ex2_valid_i[0]),
      .stage_busy_i             (stage_busy),
      .sb_empty_i               (sb_empty_i),
      .step_o                   (step_o),
      .drain_pause_o            (drain_pause_o),
      .pipe_empty_o             (pipe_empty_o)
  );

  `COR_ASSERT_KNOWN(core_control_known, {redirect_valid_o, step_o, hold_ex2_o, kill_all})

endmodule
