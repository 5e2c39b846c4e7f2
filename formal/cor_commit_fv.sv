// Commit gate and rollback proof harness

module cor_commit_fv
  import cor_pkg::*;
  import cor_sys_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 4,
    parameter  scheme_e     SCHEME    = SCHEME_PAIRED,
    parameter  int unsigned RETRY_W   = 4,
    localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    localparam int unsigned NUM_PAIRS = NUM_LANES / 2,
    localparam int unsigned NUM_MEM   = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2,
    localparam int unsigned NUM_WR    = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS,
    localparam int unsigned NUM_MAC   = (NUM_PAIRS == 1) ? 2 : 4,
    localparam int unsigned INC_W     = $clog2(MAX_SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input word_t                            boot_addr_i,
    input logic                             fetch_enable_i,
    input wb_rec_t     [NUM_LANES-1:0]      wb_i,
    input word_t       [  NUM_MEM-1:0]      wb_st_data_i,
    input logic        [  NUM_MEM-1:0][3:0] wb_st_strb_i,
    input logic        [NUM_PAIRS-1:0]      compared_i,
    input logic        [NUM_PAIRS-1:0]      mismatch_i,
    input field_mask_t [NUM_PAIRS-1:0]      mismatch_mask_i,
    input logic                             ck_fail_i,
    input logic                             wb_div_commit_i,
    input word_t                            mtvec_i,
    input word_t                            mepc_i,
    input priv_e                            priv_i,
    input irq_id_t                          irq_source_i,
    input logic                             irq_enable_i,
    input logic                             irq_hold_i,
    input loop_regs_t                       loop_i,
    input logic                             dbg_ebreak_en_i,
    input word_t                            dbg_pc_i,
    input logic                             ex1_leave_i,
    input logic        [  RETRY_W-1:0]      pair_fail_limit_i,
    input logic        [  RETRY_W-1:0]      replay_limit_i,
    input logic                             fatal_event_i
);

  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);

  // Gate outputs
  gpr_wr_t   [   NUM_WR-1:0] gpr_wr;
  acc_wr_t   [  NUM_MAC-1:0] acc_wr;
  logic      [  NUM_MEM-1:0] commit_st;
  logic                      csr_we;
  logic      [    CSR_W-1:0] csr_waddr;
  word_t                     csr_wdata;
  logic                      trap;
  logic      [     XLEN-1:0] trap_cause;
  word_t                     trap_epc;
  word_t                     trap_tval;
  logic                      mret;
  logic                      irq_take;
  logic                      serialize;
  logic                      fence_i;
  logic      [    INC_W-1:0] instret_inc;
  logic                      gate_fatal;
  logic                      loop_setup;
  logic      [    CSR_W-1:0] loop_setup_field;
  word_t                     loop_setup_count;
  logic      [NUM_LOOPS-1:0] loop_counted;
  logic                      commit;
  logic                      withhold;
  withhold_e                 withhold_cause;
  logic                      withhold_fast;
  logic                      btb_upd_valid;
  word_t                     btb_upd_pc;
  logic                      btb_upd_taken;
  word_t                     btb_upd_target;
  word_t                     arch_pc;
  commit_t                   commit_rec;
  logic                      gate_copy_err;
  logic                      dbg_take;
  logic                      dbg_ebreak;
  logic                      bundle_done;

  cor_commit_gate #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .boot_addr_i       (boot_addr_i),
      .fetch_enable_i    (fetch_enable_i),
      .wb_i              (wb_i),
      .wb_st_data_i      (wb_st_data_i),
      .wb_st_strb_i      (wb_st_strb_i),
      .compared_i        (compared_i),
      .mismatch_i        (mismatch_i),
      .ck_fail_i         (ck_fail_i),
      .wb_div_commit_i   (wb_div_commit_i),
      .mtvec_i           (mtvec_i),
      .mepc_i            (mepc_i),
      .priv_i            (priv_i),
      .irq_valid_i       (1'b0),
      .irq_source_i      (irq_source_i),
      .irq_enable_i      (irq_enable_i),
      .irq_hold_i        (irq_hold_i),
      .loop_i            (loop_i),
      .dbg_halt_req_i    (1'b0),
      .dbg_ebreak_en_i   (dbg_ebreak_en_i),
      .dbg_pc_we_i       (1'b0),
      .dbg_pc_i          (dbg_pc_i),
      .dbg_take_o        (dbg_take),
      .dbg_ebreak_o      (dbg_ebreak),
      .bundle_done_o     (bundle_done),
      .test_i            (1'b0),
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
      .fatal_o           (gate_fatal),
      .loop_setup_o      (loop_setup),
      .loop_setup_field_o(loop_setup_field),
      .loop_setup_count_o(loop_setup_count),
      .loop_counted_o    (loop_counted),
      .commit_valid_o    (commit),
      .withhold_o        (withhold),
      .withhold_cause_o  (withhold_cause),
      .withhold_fast_o   (withhold_fast),
      .btb_upd_valid_o   (btb_upd_valid),
      .btb_upd_pc_o      (btb_upd_pc),
      .btb_upd_taken_o   (btb_upd_taken),
      .btb_upd_target_o  (btb_upd_target),
      .arch_pc_o         (arch_pc),
      .commit_o          (commit_rec),
      .copy_err_o        (gate_copy_err)
  );

  // Rollback outputs
  logic                                   redirect_valid;
  word_t                                  redirect_pc;
  logic                                   kill_all;
  logic                                   sb_flush;
  logic      [NUM_LANES-1:0]              div_flush;
  logic                                   replay_window;
  cw32_t                                  record_pc;
  withhold_e                              record_cause;
  logic      [NUM_PAIRS-1:0][RETRY_W-1:0] retry_counts;
  logic      [  RETRY_W-1:0]              replay_count;
  logic      [NUM_PAIRS-1:0]              faulty_pairs;
  logic                                   pair_marked;
  logic                                   rollback_fatal;
  logic                                   halt;
  logic                                   rollback_copy_err;

  cor_rollback #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .RETRY_W  (RETRY_W)
  ) rollback (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ck_fail_i        (ck_fail_i),
      .mismatch_i       (mismatch_i),
      .mismatch_mask_i  (mismatch_mask_i),
      .commit_i         (commit),
      .withhold_i       (withhold),
      .withhold_cause_i (withhold_cause),
      .withhold_fast_i  (withhold_fast),
      .trap_i           (trap),
      .mret_i           (mret),
      .serialize_i      (serialize || dbg_take || dbg_ebreak),
      .arch_pc_i        (arch_pc),
      .ex1_leave_i      (ex1_leave_i),
      .pair_fail_limit_i(pair_fail_limit_i),
      .replay_limit_i   (replay_limit_i),
      .fatal_event_i    (fatal_event_i || gate_fatal),
      .redirect_valid_o (redirect_valid),
      .redirect_pc_o    (redirect_pc),
      .kill_all_o       (kill_all),
      .sb_flush_o       (sb_flush),
      .div_flush_o      (div_flush),
      .replay_window_o  (replay_window),
      .record_pc_o      (record_pc),
      .record_cause_o   (record_cause),
      .retry_counts_o   (retry_counts),
      .replay_count_o   (replay_count),
      .faulty_pairs_o   (faulty_pairs),
      .pair_marked_o    (pair_marked),
      .fatal_o          (rollback_fatal),
      .halt_o           (halt),
      .copy_err_o       (rollback_copy_err)
  );

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // Keep the limits fixed between resets, as the safety manager holds them
  logic [RETRY_W-1:0] replay_limit_q;
  logic [RETRY_W-1:0] pair_fail_limit_q;

  always_ff @(posedge clk_i) begin
    replay_limit_q    <= replay_limit_i;
    pair_fail_limit_q <= pair_fail_limit_i;
  end

  // Leave out machine checks, returns, interrupts, debug and self-test, whose targets come from
  // other units. Decode lets only the last slot branch, so at most one lane has a taken branch.
  // Steering numbers slots inside the bundle, and the trap vector is bundle aligned.
  logic [NUM_LANES-1:0] lane_branch;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_branch[l] = wb_i[l].valid && wb_i[l].role == ROLE_MAIN && wb_i[l].br_taken;
    end
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (init_q && rst_ni) begin
      assume (replay_limit_i == replay_limit_q && pair_fail_limit_i == pair_fail_limit_q);
    end
    assume ((lane_branch & (lane_branch - 1'b1)) == '0);
    assume (!dbg_ebreak_en_i && mtvec_i[OFFSET_W-1:0] == '0);
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      assume (!wb_i[l].ecc_fatal && wb_i[l].op != OP_MRET);
      assume (wb_i[l].slot < slot_t'(NUM_SLOTS) && wb_i[l].grp.last_slot < slot_t'(NUM_SLOTS));
      assume (wb_i[l].grp.mode != mode_e'(2'd3));

      // Loop writes at a bundle end move the resume PC by the loop state after the write,
      // which this harness does not model, so the hwloop programs cover them
      assume (wb_i[l].op != OP_LPSETUP);
      assume (!wb_i[l].csr_we || !(wb_i[l].csr == CSR_LPSTART0 || wb_i[l].csr == CSR_LPSTART0 + 1
                                   || wb_i[l].csr == CSR_LPEND0 || wb_i[l].csr == CSR_LPEND0 + 1
                                   || wb_i[l].csr == CSR_LPCOUNT0
                                   || wb_i[l].csr == CSR_LPCOUNT0 + 1));
    end
  end

  // Find the lowest slot of the group that raises an exception, and the slots that main lanes
  // hold
  logic  [MAX_SLOTS-1:0] slot_owned;
  logic                  has_exc;
  slot_t                 exc_slot;
  logic                  exc_retry;

  always_comb begin
    slot_owned = '0;
    has_exc    = 1'b0;
    exc_slot   = '0;
    exc_retry  = 1'b0;
    for (int unsigned l = 0; l < NUM_WR; l++) begin
      if (wb_i[l].valid && wb_i[l].role == ROLE_MAIN) begin
        slot_owned[wb_i[l].slot] = 1'b1;
        if (wb_i[l].exc_valid && (!has_exc || wb_i[l].slot < exc_slot)) begin
          has_exc   = 1'b1;
          exc_slot  = wb_i[l].slot;
          exc_retry = wb_i[l].exc_cause == EXC_DEVICE_RETRY;
        end
      end
    end
  end

  // Shadow resume PC: the boot address once fetch starts, then for each committed group the
  // trap vector, the slot of a device load that must wait, the taken branch or the agreed next
  // resume PC
  logic  started_q;
  word_t resume_q;
  word_t next_resume;

  always_comb begin
    next_resume = wb_i[0].grp.next_pc;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (lane_branch[l]) begin
        next_resume = wb_i[l].br_target;
      end
    end
    if (has_exc) begin
      next_resume = exc_retry
          ? {wb_i[0].grp.bundle_pc[XLEN-1:OFFSET_W], (OFFSET_W - 2)'(exc_slot), 2'b00} : mtvec_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      resume_q  <= '0;
    end else if (!started_q) begin
      started_q <= fetch_enable_i;
      resume_q  <= boot_addr_i;
    end else if (commit) begin
      resume_q <= next_resume;
    end
  end

  // Count withholds since the last commit
  localparam int unsigned WH_W = RETRY_W + 1;
  logic [WH_W-1:0] withholds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withholds_q <= '0;
    end else if (withhold && !(&withholds_q)) begin
      withholds_q <= withholds_q + 1'b1;
    end else if (commit) begin
      withholds_q <= '0;
    end
  end

  // Any architectural write or control transfer of the group in WB
  logic any_write;

  always_comb begin
    any_write = (|commit_st) || csr_we || trap || mret || irq_take || loop_setup
        || (|loop_counted) || fence_i || btb_upd_valid || commit_rec.valid || instret_inc != '0
        || bundle_done;
    for (int unsigned w = 0; w < NUM_WR; w++) begin
      any_write = any_write || gpr_wr[w].en;
    end
    for (int unsigned k = 0; k < NUM_MAC; k++) begin
      any_write = any_write || acc_wr[k].en;
    end
  end

  // Slots the commit record shows, and the pairs a checked group must have compared
  logic [MAX_SLOTS-1:0] slot_done;
  logic [    INC_W-1:0] slot_count;
  logic                 slots_in_group;
  logic                 checked_region;
  logic [NUM_PAIRS-1:0] pairs_needed;
  logic [NUM_PAIRS-1:0] pairs_claimed;

  always_comb begin
    slot_count     = '0;
    slots_in_group = 1'b1;
    for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
      slot_done[s] = commit_rec.slot[s].valid;
      slot_count   = slot_count + INC_W'(slot_done[s]);
      if (slot_done[s] && (slot_t'(s) < wb_i[0].grp.first_slot
                           || slot_t'(s) > wb_i[0].grp.last_slot)) begin
        slots_in_group = 1'b0;
      end
    end
  end

  assign checked_region = SCHEME == SCHEME_DEDICATED || wb_i[0].grp.mode == MODE_MANDATORY;

  always_comb begin
    pairs_needed  = '0;
    pairs_claimed = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (wb_i[l].valid && wb_i[l].role != ROLE_IDLE && checked_region) begin
        pairs_needed[l%NUM_PAIRS] = 1'b1;
      end
      if (wb_i[l].valid && wb_i[l].checked) begin
        pairs_claimed[l%NUM_PAIRS] = 1'b1;
      end
    end
    pairs_needed = pairs_needed | NUM_PAIRS'(wb_i[0].grp.req_pairs)
        | NUM_PAIRS'(wb_i[NUM_PAIRS].grp.req_pairs) | pairs_claimed;
  end

  // A withheld group writes nothing
  always_comb begin
    if (rst_ni) begin
      withheld_no_write : assert (!withhold || !any_write);
      withheld_flushes : assert (!withhold || (sb_flush && kill_all && replay_window));
      commit_or_withhold : assert (!(commit && withhold));
    end
  end

  // Groups commit in program order, each slot once
  always_comb begin
    if (rst_ni) begin
      resume_follows : assert (!started_q || arch_pc == resume_q);
      commit_in_order :
      assert (!commit || (started_q
                                && wb_i[0].grp.bundle_pc[OFFSET_W-1:0] == '0
                                && wb_i[0].grp.bundle_pc[XLEN-1:OFFSET_W]
                                   == resume_q[XLEN-1:OFFSET_W]
                                && wb_i[0].grp.first_slot == slot_t'(resume_q[OFFSET_W-1:2])));
      slots_once : assert (!commit || slot_count == instret_inc);
      slot_precise :
      assert (!commit || slot_done == (slot_owned
                             & (has_exc ? (MAX_SLOTS'(1) << exc_slot) - 1'b1 : '1)));
      trap_on_exception : assert (!commit || trap == (has_exc && !exc_retry));
      slots_of_group : assert (!commit || slots_in_group);
      redirect_to_resume : assert (redirect_pc == arch_pc);
    end
  end

  // A checked group commits only with every pair it needs compared and clean
  always_comb begin
    if (rst_ni) begin
      checked_pairs_compared :
      assert (!commit || ((pairs_needed & ~compared_i) == '0 && (pairs_needed & mismatch_i) == '0));
    end
  end

  // Replays of one resume PC end in a commit or in the fatal fault at the replay limit
  always_comb begin
    if (rst_ni) begin
      replay_bounded :
      assert (replay_limit_i == '0 || withholds_q < WH_W'(replay_limit_i) || rollback_fatal);
      replay_counted :
      assert (WH_W'(replay_count) == ((withholds_q > WH_W'({RETRY_W{1'b1}}))
                                                       ? WH_W'({RETRY_W{1'b1}}) : withholds_q));
    end
  end

  // Hold the copies together, so that induction closes
  always_comb begin
    if (rst_ni) begin
      gate_copies_agree : assert (!gate_copy_err && gate.started == started_q);
      rollback_copies_agree : assert (!rollback_copy_err);
    end
  end

  // Reach a commit, a withhold, a replay that commits and the replay limit from reset
  always_comb begin
    if (rst_ni) begin
      reach_commit : cover (commit);
      reach_checked_commit : cover (commit && checked_region && pairs_needed != '0);
      reach_withhold : cover (withhold);
      reach_trap : cover (commit && trap && slot_done != '0);
      reach_device_retry : cover (commit && has_exc && exc_retry);
      reach_replay_commit : cover (commit && replay_count != '0);
      reach_replay_limit :
      cover (replay_limit_i != '0 && withholds_q >= WH_W'(replay_limit_i)
                                  && rollback_fatal && !fatal_event_i && !gate_fatal);
    end
  end

endmodule
