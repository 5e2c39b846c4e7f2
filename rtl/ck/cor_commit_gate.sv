// Commit gate and architectural resume PC

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_commit_gate
  import cor_pkg::*;
  import cor_sys_pkg::*;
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

    // Start of fetch
    input word_t boot_addr_i,
    input logic  fetch_enable_i,

    // WB register and verdict from the checker
    input wb_rec_t [NUM_LANES-1:0]      wb_i,
    input word_t   [  NUM_MEM-1:0]      wb_st_data_i,
    input logic    [  NUM_MEM-1:0][3:0] wb_st_strb_i,
    input logic    [NUM_PAIRS-1:0]      compared_i,
    input logic    [NUM_PAIRS-1:0]      mismatch_i,
    input logic                         ck_fail_i,

    // WB group holds a divide that commits with it at the core's privilege level
    input logic wb_div_commit_i,

    // Trap and return targets and the privilege level
    input word_t mtvec_i,
    input word_t mepc_i,
    input priv_e priv_i,

    // Interrupt request, its enable and the hold after a device load issued
    input logic    irq_valid_i,
    input irq_id_t irq_source_i,
    input logic    irq_enable_i,
    input logic    irq_hold_i,

    // Committed hardware-loop registers
    input loop_regs_t loop_i,

    // Debug halt request, EBREAK entry and PC write
    input  logic  dbg_halt_req_i,
    input  logic  dbg_ebreak_en_i,
    input  logic  dbg_pc_we_i,
    input  word_t dbg_pc_i,
    output logic  dbg_take_o,
    output logic  dbg_ebreak_o,
    output logic  bundle_done_o,

    // Self-test group in WB: its outcome leaves the resume PC and replay state alone
    input logic test_i,

    // Architectural writes
    output gpr_wr_t [ NUM_WR-1:0] gpr_wr_o,
    output acc_wr_t [NUM_MAC-1:0] acc_wr_o,
    output logic    [NUM_MEM-1:0] commit_st_o,
    output logic                  csr_we_o,
    output logic    [  CSR_W-1:0] csr_waddr_o,
    output word_t                 csr_wdata_o,

    // Trap, return and serialization
    output logic              trap_o,
    output logic  [ XLEN-1:0] trap_cause_o,
    output word_t             trap_epc_o,
    output word_t             trap_tval_o,
    output logic              mret_o,
    output logic              irq_take_o,
    output logic              serialize_o,
    output logic              fence_i_o,
    output logic  [INC_W-1:0] instret_inc_o,
    output logic              fatal_o,

    // Hardware-loop setup and count-down
    output logic                  loop_setup_o,
    output logic  [    CSR_W-1:0] loop_setup_field_o,
    output word_t                 loop_setup_count_o,
    output logic  [NUM_LOOPS-1:0] loop_counted_o,

    // Withhold report
    output logic      commit_valid_o,
    output logic      withhold_o,
    output withhold_e withhold_cause_o,
    output logic      withhold_fast_o,

    // Branch target buffer update
    output logic  btb_upd_valid_o,
    output word_t btb_upd_pc_o,
    output logic  btb_upd_taken_o,
    output word_t btb_upd_target_o,

    // Resume PC and commit record
    output word_t   arch_pc_o,
    output commit_t commit_o,

    // Self-test taps: the pending replay and the next resume PC
    output logic  replay_pending_o,
    output word_t next_pc_o,

    // A copy of the resume PC or its flags differs and is rewritten from the vote
    output logic copy_err_o
);

  // Derived sizes must match the build
  localparam int unsigned BUILD_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;

  `COR_STATIC_ASSERT(g_check_lanes, NUM_LANES == BUILD_LANES && NUM_PAIRS == NUM_LANES / 2,
                     "lane and pair counts do not match NUM_SLOTS and SCHEME")
  `COR_STATIC_ASSERT(g_check_mem, NUM_MEM == ((SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2),
                     "memory port count does not match the build")

  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  localparam int unsigned SLOT_SEL_W = OFFSET_W - 2;
  localparam int unsigned NUM_COPIES = 3;
  localparam word_t MRET_WORD = 32'h3020_0073;
  localparam int unsigned IRQ_CAUSE_BASE = 16;

  function automatic int unsigned mac_lane(int unsigned k);
    return (k < 2) ? k : NUM_PAIRS + k - 2;
  endfunction

  word_t [NUM_COPIES-1:0] pc_d, pc_q;
  logic [NUM_COPIES-1:0] started_d, started_q;
  logic [NUM_COPIES-1:0] replay_d, replay_q;
  logic [NUM_COPIES-1:0] deferred_d, deferred_q;
  word_t arch_pc;
  logic  started;
  logic  replay_pending;
  logic  deferred;

  grp_t  grp;
  logic [NUM_LANES-1:0] lane_valid, lane_main, lane_busy;
  logic group_valid;

  logic [NUM_PAIRS-1:0] pair_formed, pair_claimed, pair_differs;
  logic grp_differs, valid_differs, verdict_differs, control_differs;
  logic ecc_err_any, ecc_flag_any, pc_match;

  logic [MAX_SLOTS-1:0] slot_exc, slot_fatal, slot_stop, slot_clear, trap_slot;
  logic [MAX_SLOTS-1:0] slot_retry;
  logic device_retry;
  logic [NUM_LANES-1:0] lane_keep, lane_commit, lane_trap, lane_exc, lane_mret_user;
  logic commit, trap, fatal_trap, mret, serialize, branch;
  logic at_boundary, irq_waiting, irq_ready, divide_commits, let_through, irq_take;
  word_t irq_vector;
  word_t branch_target, next_pc;
  logic [XLEN-1:0] trap_cause;
  word_t trap_tval, trap_epc;
  logic [SLOT_SEL_W-1:0] trap_offset;

  // Vote the resume PC and the start flag
  always_comb begin
    arch_pc = (pc_q[0] & pc_q[1]) | (pc_q[0] & pc_q[2]) | (pc_q[1] & pc_q[2]);
    started = (started_q[0] & started_q[1]) | (started_q[0] & started_q[2])
        | (started_q[1] & started_q[2]);
    replay_pending = (replay_q[0] & replay_q[1]) | (replay_q[0] & replay_q[2])
        | (replay_q[1] & replay_q[2]);
    deferred = (deferred_q[0] & deferred_q[1]) | (deferred_q[0] & deferred_q[2])
        | (deferred_q[1] & deferred_q[2]);
  end

  assign copy_err_o = pc_q[0] != pc_q[1] || pc_q[0] != pc_q[2]
      || (&started_q) != (|started_q) || (&replay_q) != (|replay_q)
      || (&deferred_q) != (|deferred_q);

  // Classify lanes
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_valid[l] = wb_i[l].valid;
      lane_main[l]  = wb_i[l].valid && wb_i[l].role == ROLE_MAIN && l < NUM_WR;
      lane_busy[l]  = wb_i[l].valid && wb_i[l].role != ROLE_IDLE;
    end
  end

  assign group_valid = |lane_valid;
  assign grp = wb_i[0].grp;

  // Check that every copy of the group fields agrees
  always_comb begin
    valid_differs = group_valid && !(&lane_valid);
    grp_differs   = 1'b0;
    for (int l = 1; l < NUM_LANES; l++) begin
      if (wb_i[l].grp != grp) begin
        grp_differs = 1'b1;
      end
    end
  end

  // Check main and shadow copies of the write controls
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    localparam int unsigned S = p + NUM_PAIRS;

    assign pair_formed[p] = wb_i[p].valid && wb_i[S].valid && wb_i[p].role == ROLE_MAIN
        && wb_i[S].role == ROLE_SHADOW && wb_i[p].checked && wb_i[S].checked;
    assign pair_claimed[p] = (wb_i[p].valid && wb_i[p].checked)
        || (wb_i[S].valid && wb_i[S].checked)
        || (wb_i[p].valid && wb_i[S].valid && wb_i[p].role == ROLE_MAIN
            && wb_i[S].role == ROLE_SHADOW);

    always_comb begin
      pair_differs[p] = pair_claimed[p] != compared_i[p];
      if (compared_i[p]) begin
        pair_differs[p] = pair_differs[p] || !pair_formed[p]
            || wb_i[p].slot != wb_i[S].slot || wb_i[p].op != wb_i[S].op
            || wb_i[p].rd != wb_i[S].rd || wb_i[p].rd_we != wb_i[S].rd_we
            || wb_i[p].acc != wb_i[S].acc || wb_i[p].acc_we != wb_i[S].acc_we
            || wb_i[p].ld_en != wb_i[S].ld_en || wb_i[p].st_en != wb_i[S].st_en
            || wb_i[p].mem_addr != wb_i[S].mem_addr || wb_i[p].mem_size != wb_i[S].mem_size
            || wb_i[p].br_taken != wb_i[S].br_taken
            || wb_i[p].br_target != wb_i[S].br_target
            || wb_i[p].csr_we != wb_i[S].csr_we || wb_i[p].csr != wb_i[S].csr
            || wb_i[p].csr_wdata != wb_i[S].csr_wdata
            || wb_i[p].exc_valid != wb_i[S].exc_valid
            || wb_i[p].exc_cause != wb_i[S].exc_cause
            || wb_i[p].exc_tval != wb_i[S].exc_tval
            || wb_i[p].ecc_fatal != wb_i[S].ecc_fatal;
      end
    end
  end

  // Mark uncorrectable DTCM reads
  logic [NUM_LANES-1:0] lane_lost;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_lost[l] = wb_i[l].ecc_err && wb_i[l].exc_valid && wb_i[l].exc_cause == EXC_LOAD_UNCORR;
    end
  end

  // Collect operand ECC flags
  // An uncorrectable DTCM read withholds its group only on the first pass, because an upset in
  // the address path reads another row. The replay reads it again and traps if it is still bad.
  always_comb begin
    ecc_err_any  = 1'b0;
    ecc_flag_any = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      ecc_err_any = ecc_err_any
          || (lane_busy[l] && wb_i[l].ecc_err && !(replay_pending && lane_lost[l]));
      ecc_flag_any = ecc_flag_any || (lane_busy[l] && (wb_i[l].ecc_err || wb_i[l].ecc_fatal));
    end
  end

  // Recompute the fast verdict so that a flip in its flop withholds the group
  assign verdict_differs = ck_fail_i != (group_valid && ((|mismatch_i) || ecc_flag_any));

  // Require both steering copies to agree on the mode and required pairs, and every required
  // pair to have been compared
  logic [MAX_PAIRS-1:0] req_main;
  logic [MAX_PAIRS-1:0] req_shadow;
  logic [MAX_PAIRS-1:0] compared_all;
  logic                 steer_differs;
  logic                 pair_unchecked;

  assign req_main = wb_i[0].grp.req_pairs;
  assign req_shadow = wb_i[NUM_PAIRS].grp.req_pairs;
  assign compared_all = MAX_PAIRS'(compared_i);
  assign steer_differs = req_main != req_shadow || wb_i[0].grp.mode != wb_i[NUM_PAIRS].grp.mode;
  assign pair_unchecked = |((req_main | req_shadow) & ~compared_all);

  // Require every busy lane of a mandatory group to sit in a required pair, and every main lane
  // to hold its own slot of the group and an operation
  // An idle lane carries slot 0 and no operation, so a role flip there would otherwise commit
  // slot 0 a second time, or outside the group, or as an empty slot that counts in minstret.
  // Only an illegal operation reaches WB as OP_NONE, and it always carries its exception.
  logic                 checks_all;
  logic [NUM_LANES-1:0] lane_owner;
  logic                 lane_stray;

  assign checks_all = SCHEME == SCHEME_DEDICATED || grp.mode == MODE_MANDATORY;

  always_comb begin
    lane_stray = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_owner[l] = wb_i[l].valid && wb_i[l].role == ROLE_MAIN;
      if (lane_busy[l] && checks_all && !grp.req_pairs[(l<NUM_PAIRS)?l : l-NUM_PAIRS]) begin
        lane_stray = 1'b1;
      end
      if (lane_owner[l] && (wb_i[l].slot < grp.first_slot || wb_i[l].slot > grp.last_slot)) begin
        lane_stray = 1'b1;
      end
      if (lane_owner[l] && wb_i[l].op == OP_NONE && !wb_i[l].exc_valid) begin
        lane_stray = 1'b1;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int o = l + 1; o < NUM_LANES; o++) begin
        if (lane_owner[l] && lane_owner[o] && wb_i[l].slot == wb_i[o].slot) begin
          lane_stray = 1'b1;
        end
      end
    end
  end


  // Require the carried loop state to match the committed registers, and a bundle end to
  // count down and branch back as they say
  loop_step_t loop_expect;
  word_t      loop_next;
  logic       loop_differs;

  assign loop_expect = loop_step(grp.bundle_pc, loop_i.count, loop_i.start, loop_i.last);
  assign loop_next = loop_expect.back ? loop_expect.target : grp.bundle_pc + word_t'(4 * NUM_SLOTS);
  assign loop_differs = grp.loop.count != loop_i.count
      || (grp.bundle_end && (grp.loop.counted != loop_expect.counted || grp.next_pc != loop_next));

  // Apply this group's own loop write ahead of its count-down
  loop_regs_t                 loop_after;
  loop_step_t                 loop_after_step;
  logic                       loop_written;
  logic                       loop_count_down;
  logic       [NUM_LOOPS-1:0] count_written;
  word_t                      loop_after_next;

  always_comb begin
    loop_after = loop_i;
    loop_written = 1'b0;
    count_written = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_keep[l] && wb_i[l].op == OP_LPSETUP) begin
        loop_written = 1'b1;
        loop_after.start[wb_i[l].csr[LOOP_SEL_BIT]] = grp.bundle_pc + word_t'(4 * NUM_SLOTS);
        loop_after.last[wb_i[l].csr[LOOP_SEL_BIT]] = grp.bundle_pc + word_t'(4 * NUM_SLOTS)
            + (word_t'(wb_i[l].csr[LOOP_IMM_W-1:0]) << $clog2(4 * NUM_SLOTS));
        loop_after.count[wb_i[l].csr[LOOP_SEL_BIT]] = wb_i[l].csr_wdata;
      end else if (lane_keep[l] && wb_i[l].csr_we) begin
        unique case (wb_i[l].csr)
          CSR_LPSTART0, CSR_LPSTART0 + 1: begin
            loop_written = 1'b1;
            loop_after.start[wb_i[l].csr[0]] = {wb_i[l].csr_wdata[XLEN-1:2], 2'b00};
          end
          CSR_LPEND0, CSR_LPEND0 + 1: begin
            loop_written = 1'b1;
            loop_after.last[wb_i[l].csr[0]] = {wb_i[l].csr_wdata[XLEN-1:2], 2'b00};
          end
          CSR_LPCOUNT0, CSR_LPCOUNT0 + 1: begin
            loop_written = 1'b1;
            count_written[wb_i[l].csr[0]] = 1'b1;
            loop_after.count[wb_i[l].csr[0]] = wb_i[l].csr_wdata;
          end
          default: ;
        endcase
      end
    end
  end

  assign loop_after_step = loop_step(
      grp.bundle_pc, loop_after.count, loop_after.start, loop_after.last
  );
  assign loop_after_next = loop_after_step.back ? loop_after_step.target
                                                : grp.bundle_pc + word_t'(4 * NUM_SLOTS);

  assign control_differs = valid_differs || grp_differs || (|pair_differs) || verdict_differs
      || steer_differs || pair_unchecked || lane_stray || loop_differs;

  // Match the first slot against the resume PC
  assign pc_match = grp.bundle_pc[OFFSET_W-1:0] == '0
      && grp.bundle_pc[XLEN-1:OFFSET_W] == arch_pc[XLEN-1:OFFSET_W]
      && grp.first_slot == slot_t'(arch_pc[OFFSET_W-1:2]) && arch_pc[1:0] == 2'b00;

  // Decide between commit and withhold
  always_comb begin
    withhold_o = 1'b0;
    withhold_cause_o = WH_NONE;
    if (group_valid) begin
      if (|mismatch_i) begin
        withhold_o = 1'b1;
        withhold_cause_o = WH_MISMATCH;
      end else if (ecc_err_any) begin
        withhold_o = 1'b1;
        withhold_cause_o = WH_ECC;
      end else if (control_differs) begin
        withhold_o = 1'b1;
        withhold_cause_o = WH_CONTROL;
      end else if (!pc_match || !started) begin
        withhold_o = 1'b1;
        withhold_cause_o = WH_RESUME_PC;
      end
    end
  end

  assign withhold_fast_o = withhold_o && ck_fail_i;

  // Enter an interrupt in place of a first group that starts a bundle. A withheld group's
  // replay and a bundle whose device load has issued commit first.
  assign at_boundary = arch_pc[OFFSET_W-1:0] == '0;
  assign irq_waiting = irq_valid_i && irq_enable_i;
  assign irq_ready = group_valid && !withhold_o && at_boundary && irq_waiting && !replay_pending
      && !irq_hold_i && !dbg_halt_req_i;

  // Let a first group whose divide commits go ahead of the entry, once
  // The divide flag is registered in CK and picked by the core's own privilege level, not by the
  // self-test's, so the late entry decision gains one gate. A test group is never let through, so
  // its outcome depends on the pattern alone.
  assign divide_commits = !test_i && wb_div_commit_i;
  assign let_through = irq_ready && divide_commits && !deferred;
  assign irq_take = irq_ready && !let_through;

  // Halt for debug at the same boundaries, ahead of an interrupt and of a divide's let-through
  logic dbg_take;

  assign dbg_take = group_valid && !withhold_o && at_boundary && dbg_halt_req_i && started
      && !replay_pending && !irq_hold_i;
  assign irq_vector = {mtvec_i[XLEN-1:OFFSET_W] + (XLEN - OFFSET_W)'(irq_source_i), OFFSET_W'(0)};

  assign commit = group_valid && !withhold_o && !irq_take && !dbg_take;

  // MRET is illegal in user mode
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_mret_user[l] = lane_main[l] && wb_i[l].op == OP_MRET && priv_i == PRIV_U;
      lane_exc[l] = lane_main[l] && (wb_i[l].exc_valid || lane_mret_user[l]);
    end
  end

  // Find the lowest slot that raises an exception or a machine check
  always_comb begin
    slot_exc   = '0;
    slot_fatal = '0;
    slot_retry = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_exc[l]) begin
        slot_exc[wb_i[l].slot] = 1'b1;
      end
      if (lane_exc[l] && wb_i[l].exc_valid && wb_i[l].exc_cause == EXC_DEVICE_RETRY) begin
        slot_retry[wb_i[l].slot] = 1'b1;
      end
      if (lane_busy[l] && wb_i[l].ecc_fatal) begin
        slot_fatal[wb_i[l].slot] = 1'b1;
      end
    end
    slot_stop = slot_exc | slot_fatal;
  end

  // Mark the slots below every stop and the first stop itself
  for (genvar s = 0; s < MAX_SLOTS; s++) begin : g_slot
    assign slot_clear[s] = !(|slot_stop[s:0]);
    if (s == 0) begin : g_first
      assign trap_slot[s] = slot_stop[s];
    end else begin : g_later
      assign trap_slot[s] = slot_stop[s] && !(|slot_stop[s-1:0]);
    end
  end

  // A device load that has to wait for the slots before it stops the group like an exception,
  // but the gate resumes at its slot and fetches again instead of trapping
  assign device_retry = commit && (|(trap_slot & slot_retry & ~slot_fatal));
  assign trap = commit && (|slot_stop) && !device_retry;
  assign fatal_trap = trap && (|(trap_slot & slot_fatal));

  always_comb begin
    trap_offset = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (trap_slot[s]) begin
        trap_offset = SLOT_SEL_W'(s);
      end
    end
  end

  // Commit main lanes ahead of the trap slot
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_keep[l]   = lane_main[l] && slot_clear[wb_i[l].slot];
      lane_commit[l] = commit && lane_keep[l];
      lane_trap[l]   = lane_exc[l] && trap_slot[wb_i[l].slot];
    end
  end

  // Select trap cause and value
  always_comb begin
    trap_cause = '0;
    trap_tval  = '0;
    if (fatal_trap) begin
      trap_cause = XLEN'(EXC_MACHINE_CHECK);
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_trap[l] && !wb_i[l].exc_valid) begin
          trap_cause = trap_cause | XLEN'(EXC_ILLEGAL);
          trap_tval  = trap_tval | MRET_WORD;
        end else if (lane_trap[l] && wb_i[l].exc_cause == EXC_ECALL_M && priv_i == PRIV_U) begin
          trap_cause = trap_cause | XLEN'(EXC_ECALL_U);
        end else if (lane_trap[l] && lane_lost[l]) begin
          trap_cause = trap_cause | XLEN'(EXC_LOAD_ACCESS);
          trap_tval  = trap_tval | wb_i[l].exc_tval;
        end else if (lane_trap[l]) begin
          trap_cause = trap_cause | XLEN'(wb_i[l].exc_cause);
          trap_tval  = trap_tval | wb_i[l].exc_tval;
        end
      end
    end
    trap_epc = {grp.bundle_pc[XLEN-1:OFFSET_W], trap_offset, 2'b00};
  end

  // Halt at an EBREAK instead of trapping, with the slots before it committed
  logic ebreak_halt;

  assign ebreak_halt = trap && dbg_ebreak_en_i && !fatal_trap
      && trap_cause == XLEN'(EXC_BREAKPOINT);

  // Find return, serialization and taken branch among the committed slots
  always_comb begin
    mret = 1'b0;
    serialize = 1'b0;
    branch = 1'b0;
    branch_target = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_commit[l]) begin
        if (wb_i[l].op == OP_MRET) begin
          mret = 1'b1;
        end
        if (wb_i[l].op inside {OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_MRET, OP_WFI, OP_FENCE,
                               OP_FENCE_I, OP_LPSETUP}) begin
          serialize = 1'b1;
        end
        if (wb_i[l].br_taken) begin
          branch = 1'b1;
          branch_target = branch_target | wb_i[l].br_target;
        end
      end
    end
  end

  // Pick the next resume PC
  always_comb begin
    if (irq_take) begin
      next_pc = irq_vector;
    end else if (ebreak_halt) begin
      next_pc = trap_epc;
    end else if (trap) begin
      next_pc = mtvec_i;
    end else if (device_retry) begin
      next_pc = trap_epc;
    end else if (mret) begin
      next_pc = mepc_i;
    end else if (branch) begin
      next_pc = branch_target;
    end else if (grp.bundle_end && loop_written) begin
      next_pc = loop_after_next;
    end else begin
      next_pc = grp.next_pc;
    end
  end

  // Update every copy from the voted value
  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      if (!started) begin
        pc_d[c] = boot_addr_i;
        started_d[c] = fetch_enable_i;
      end else begin
        pc_d[c] = dbg_pc_we_i ? dbg_pc_i : ((commit || irq_take) && !test_i) ? next_pc : arch_pc;
        started_d[c] = 1'b1;
      end
      replay_d[c] = test_i ? replay_pending : (withhold_o || (replay_pending && !commit));
      deferred_d[c] = test_i ? deferred : (let_through
          || (deferred && !irq_take && !(commit && at_boundary && !irq_waiting)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
      started_q <= '0;
      replay_q <= '0;
      deferred_q <= '0;
    end else begin
      pc_q <= pc_d;
      started_q <= started_d;
      replay_q <= replay_d;
      deferred_q <= deferred_d;
    end
  end

  assign arch_pc_o = arch_pc;
  assign replay_pending_o = replay_pending;
  assign next_pc_o = next_pc;

  // Drop a write that a higher slot of the group overwrites. The register files give the
  // higher port priority, and a re-paired slot can sit on a lower lane than an earlier slot.
  logic [ NUM_WR-1:0] rd_overwritten;
  logic [NUM_MAC-1:0] acc_overwritten;

  always_comb begin
    for (int w = 0; w < NUM_WR; w++) begin
      rd_overwritten[w] = 1'b0;
      for (int v = 0; v < NUM_WR; v++) begin
        if (v != w && lane_keep[v] && wb_i[v].rd_we && wb_i[v].rd == wb_i[w].rd
            && wb_i[v].slot > wb_i[w].slot) begin
          rd_overwritten[w] = 1'b1;
        end
      end
    end
    for (int k = 0; k < NUM_MAC; k++) begin
      acc_overwritten[k] = 1'b0;
      for (int j = 0; j < NUM_MAC; j++) begin
        int unsigned own;
        int unsigned other;
        own   = mac_lane(k);
        other = mac_lane(j);
        if (j != k && lane_keep[other] && wb_i[other].acc_we && wb_i[other].acc == wb_i[own].acc
            && wb_i[other].slot > wb_i[own].slot) begin
          acc_overwritten[k] = 1'b1;
        end
      end
    end
  end

  // Register file writes
  always_comb begin
    for (int w = 0; w < NUM_WR; w++) begin
      gpr_wr_o[w].armed = lane_keep[w] && wb_i[w].rd_we && !rd_overwritten[w];
      gpr_wr_o[w].en    = commit && gpr_wr_o[w].armed;
      gpr_wr_o[w].addr  = wb_i[w].rd;
      gpr_wr_o[w].data  = wb_i[w].result_cw;
    end
  end

  // Accumulator writes
  always_comb begin
    for (int k = 0; k < NUM_MAC; k++) begin
      acc_wr_o[k].armed = lane_keep[mac_lane(k)] && wb_i[mac_lane(k)].acc_we && !acc_overwritten[k];
      acc_wr_o[k].en = commit && acc_wr_o[k].armed;
      acc_wr_o[k].addr = wb_i[mac_lane(k)].acc;
      acc_wr_o[k].data = wb_i[mac_lane(k)].acc_cw;
    end
  end

  // Store commits of the memory slots
  always_comb begin
    for (int m = 0; m < NUM_MEM; m++) begin
      commit_st_o[m] = lane_commit[m] && wb_i[m].st_en;
    end
  end

  // CSR write
  always_comb begin
    csr_we_o = 1'b0;
    csr_waddr_o = '0;
    csr_wdata_o = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_commit[l] && wb_i[l].csr_we && wb_i[l].op != OP_LPSETUP) begin
        csr_we_o = 1'b1;
        csr_waddr_o = wb_i[l].csr;
        csr_wdata_o = wb_i[l].csr_wdata;
      end
    end
    if (loop_count_down && |(count_written & loop_after_step.counted)) begin
      csr_wdata_o = csr_wdata_o - word_t'(1);
    end
  end

  // Set up a hardware loop
  always_comb begin
    loop_setup_o = 1'b0;
    loop_setup_field_o = '0;
    loop_setup_count_o = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_commit[l] && wb_i[l].op == OP_LPSETUP) begin
        loop_setup_o = 1'b1;
        loop_setup_field_o = wb_i[l].csr;
        loop_setup_count_o = wb_i[l].csr_wdata;
      end
    end
  end

  // Count down the loops of a bundle that falls through its end
  // A written count is counted down here, in the write data, because the CSR file applies a
  // write over its own count-down. A retried load ends the commit short of the bundle end, and
  // the refetched rest of the bundle counts down instead.
  assign loop_count_down = commit && grp.bundle_end && !trap && !branch && !mret && !device_retry;
  assign loop_counted_o  = loop_count_down ? loop_after_step.counted & ~count_written : '0;

  // Count committed operations
  always_comb begin
    instret_inc_o = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      instret_inc_o = instret_inc_o + INC_W'(lane_commit[l]);
    end
  end

  assign trap_o = (trap && !ebreak_halt) || irq_take;
  assign dbg_take_o = dbg_take;
  assign dbg_ebreak_o = ebreak_halt;
  assign bundle_done_o = (commit && ((grp.bundle_end && !device_retry) || trap)) || irq_take;
  assign trap_cause_o = irq_take ? {1'b1, (XLEN - 1)'(IRQ_CAUSE_BASE + irq_source_i)} : trap_cause;
  assign trap_epc_o = irq_take ? arch_pc : trap_epc;
  assign trap_tval_o = irq_take ? '0 : trap_tval;
  assign mret_o = mret;
  assign irq_take_o = irq_take;
  assign serialize_o = serialize || device_retry;

  // Invalidate the I-cache when a FENCE.I commits
  always_comb begin
    fence_i_o = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_commit[l] && wb_i[l].op == OP_FENCE_I) begin
        fence_i_o = 1'b1;
      end
    end
  end
  assign fatal_o = fatal_trap;
  assign commit_valid_o = commit;

  // Train the BTB when the last group of a bundle commits
  assign btb_upd_valid_o = commit && grp.bundle_end && !trap && !device_retry;
  assign btb_upd_pc_o = grp.bundle_pc;
  assign btb_upd_taken_o = branch;
  assign btb_upd_target_o = branch_target;

  // Fill the commit record slot by slot
  always_comb begin
    commit_o = '0;
    commit_o.valid = commit;
    if (commit) begin
      commit_o.bundle_pc = grp.bundle_pc;
      commit_o.trap = trap && !ebreak_halt;
      commit_o.cause = trap_cause;
      commit_o.epc = trap ? trap_epc : '0;
      commit_o.tval = trap_tval;
      commit_o.next_pc = next_pc;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_commit[l]) begin
          commit_o.slot[wb_i[l].slot].valid  = 1'b1;
          commit_o.slot[wb_i[l].slot].rd_we  = wb_i[l].rd_we;
          commit_o.slot[wb_i[l].slot].acc_we = wb_i[l].acc_we;
          commit_o.slot[wb_i[l].slot].ld_en  = wb_i[l].ld_en;
          commit_o.slot[wb_i[l].slot].st_en  = wb_i[l].st_en;
          if (wb_i[l].rd_we) begin
            commit_o.slot[wb_i[l].slot].rd = wb_i[l].rd;
            commit_o.slot[wb_i[l].slot].rd_data =
                cor_secded_pkg::secded39_check(wb_i[l].result_cw).data;
          end
          if (wb_i[l].acc_we) begin
            commit_o.slot[wb_i[l].slot].acc = wb_i[l].acc;
            commit_o.slot[wb_i[l].slot].acc_data =
                cor_secded_pkg::secded72_check(wb_i[l].acc_cw).data;
          end
          if (wb_i[l].ld_en || wb_i[l].st_en) begin
            commit_o.slot[wb_i[l].slot].mem_addr = wb_i[l].mem_addr;
          end
        end
      end
      for (int m = 0; m < NUM_MEM; m++) begin
        if (lane_commit[m] && wb_i[m].st_en) begin
          commit_o.slot[wb_i[m].slot].st_data = wb_st_data_i[m];
          commit_o.slot[wb_i[m].slot].st_strb = wb_st_strb_i[m];
        end
      end
    end
  end

  // Invariants
`ifndef SYNTHESIS
  logic  any_write;
  logic  replay_pending_q;
  word_t replay_pc_q;

  always_comb begin
    any_write = (|commit_st_o) || csr_we_o || trap || mret || loop_setup_o || (|loop_counted_o);
    for (int w = 0; w < NUM_WR; w++) begin
      any_write = any_write || gpr_wr_o[w].en;
    end
    for (int k = 0; k < NUM_MAC; k++) begin
      any_write = any_write || acc_wr_o[k].en;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_pending_q <= 1'b0;
      replay_pc_q <= '0;
    end else if (test_i) begin
      replay_pending_q <= replay_pending_q;
    end else if (withhold_o) begin
      replay_pending_q <= 1'b1;
      replay_pc_q <= arch_pc;
    end else if (commit) begin
      replay_pending_q <= 1'b0;
    end
  end
`endif

  `COR_ASSERT(a_no_write_when_withheld, withhold_o |-> !any_write)
  `COR_ASSERT(a_write_needs_commit, ((|lane_commit) || any_write) |-> commit && !withhold_o)
  `COR_ASSERT(a_withheld_writes_replay_only, commit && replay_pending_q |-> arch_pc == replay_pc_q)
  `COR_ASSERT(a_test_keeps_pc, $past(test_i) |-> $stable(arch_pc) && $stable(replay_pending))
  `COR_ASSERT(a_pc_moves_on_commit, $past(started) && !$past(commit || irq_take || dbg_pc_we_i)
                                    |-> $stable(arch_pc))
  `COR_ASSERT(a_halt_at_boundary, dbg_take |-> at_boundary && pc_match && !commit && !irq_take)
  `COR_ASSERT(a_debug_pc_idle, dbg_pc_we_i |-> !group_valid)
  `COR_ASSERT(a_irq_at_boundary, irq_take |-> at_boundary && pc_match && !commit && !withhold_o)
  `COR_ASSERT(a_irq_after_replay, irq_take |-> !replay_pending)
  `COR_ASSERT(a_checked_pair_compared, commit |-> (pair_formed & ~compared_i) == '0 && !$isunknown
                                       (mismatch_i) && mismatch_i == '0)
  `COR_ASSERT(a_commit_in_order, commit |-> pc_match)
  `COR_ASSERT(a_required_pairs_compared, commit |-> (grp.req_pairs & ~compared_all) == '0)
  `COR_ASSERT(a_off_requires_none, commit && grp.mode == MODE_OFF |-> grp.req_pairs == '0)
  `COR_ASSERT(a_trap_one_slot, $onehot0(trap_slot))
  `COR_ASSERT(a_pc_aligned, started |-> arch_pc[1:0] == 2'b00)
  `COR_ASSERT_KNOWN(a_decision_known, {withhold_o, commit, trap, arch_pc})

  // Slots committed once each, inside the group, and pairs a checked group needs
`ifndef SYNTHESIS
  logic [MAX_SLOTS-1:0] slot_done;
  logic [NUM_PAIRS-1:0] pair_busy;

  always_comb begin
    pair_busy = '0;
    for (int s = 0; s < MAX_SLOTS; s++) begin
      slot_done[s] = commit_o.slot[s].valid;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_busy[l]) begin
        pair_busy[l%NUM_PAIRS] = 1'b1;
      end
    end
  end
`endif

  `COR_ASSERT(a_slots_once, commit |-> instret_inc_o == INC_W'($countones(slot_done)))
  `COR_ASSERT(a_slots_in_group, commit |-> (slot_done & ~((MAX_SLOTS'(1) << (grp.last_slot + 1))
                                - (MAX_SLOTS'(1) << grp.first_slot))) == '0)
  `COR_ASSERT(a_checked_region_compared, commit && checks_all |-> (pair_busy & ~compared_i) == '0
                                         && (pair_busy & mismatch_i) == '0)
  `COR_ASSERT(a_slot_precise, commit |-> (slot_done & ~slot_clear) == '0)
  `COR_ASSERT(a_trap_on_exception, commit && (|lane_exc) && !device_retry |-> trap)
  `COR_ASSERT(a_resume_from_group, commit && !test_i && !dbg_pc_we_i |=> arch_pc == $past(next_pc))

  // Track a commit that goes ahead of a ready interrupt entry
`ifndef SYNTHESIS
  logic entry_passed;
  logic entry_passed_q;

  assign entry_passed = commit && !test_i && at_boundary && irq_waiting && !replay_pending
      && !irq_hold_i && !dbg_halt_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_passed_q <= 1'b0;
    end else if (test_i) begin
      entry_passed_q <= entry_passed_q;
    end else if (irq_take || (commit && at_boundary && !irq_waiting)) begin
      entry_passed_q <= 1'b0;
    end else if (entry_passed) begin
      entry_passed_q <= 1'b1;
    end
  end
`endif

  `COR_ASSERT(a_entry_passed_for_divide, entry_passed |-> divide_commits)
  `COR_ASSERT(a_entry_passed_once, entry_passed |-> !entry_passed_q)
  `COR_ASSERT(a_divide_replaced_after_pass, irq_take && divide_commits |-> entry_passed_q)

endmodule
