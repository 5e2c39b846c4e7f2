// Pipeline control

`include "cor_assert.svh"

module cor_pipe_ctrl
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_PAIRS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Stall requests
    input logic                 lsu_stall_ex2_i,
    input logic [NUM_LANES-1:0] div_wait_i,
    input logic [NUM_LANES-1:0] div_ex2_i,

    // Holds, kills and the divide start block
    output logic hold_rr_o,
    output logic hold_ex1_o,
    output logic hold_ex2_o,
    output logic hold_ck_o,
    output logic kill_d_o,
    output logic kill_rr_o,
    output logic kill_ex1_o,
    output logic kill_ex2_o,
    output logic kill_ck_o,
    output logic div_block_o,

    // EX1 group and its branch outcome
    // Only the group record, prediction and exception flag of each lane are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_rec_t [NUM_LANES-1:0] ex1_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      ex1_new_i,
    input logic                      rr_valid_i,
    input logic                      flush_ahead_i,
    input logic      [NUM_LANES-1:0] br_valid_i,
    input logic      [NUM_LANES-1:0] br_taken_i,
    input word_t     [NUM_LANES-1:0] br_target_i,
    input logic      [NUM_LANES-1:0] br_agrees_i,
    input logic                      ex1_fall_agrees_i,

    // Rollback and fetch redirect
    input  logic  kill_all_i,
    input  logic  rollback_redirect_valid_i,
    input  word_t rollback_redirect_pc_i,
    output logic  redirect_valid_o,
    output word_t redirect_pc_o,
    output logic  ex1_leave_o,

    // Memory steps and serialization
    input  logic ex2_busy_i,
    input  logic stage_busy_i,
    input  logic sb_empty_i,
    output logic step_o,
    output logic drain_pause_o,
    output logic pipe_empty_o
);

  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;

  logic  stall_ex2;
  logic  stall_ck;
  logic  resolve;
  logic  second_leave;
  logic  ex2_second_q;
  logic  redirect_held_q;
  logic  refetch_freeze;
  logic  mispredict_q;
  logic  resolved_q;
  logic  mispredict;
  logic  mispredict_left_q;
  word_t mispredict_pc_q;

  // Stall requests and holds
  // A divide waits in EX2, so the group behind it sits in EX1 and can resolve its branch. Nothing
  // stalls EX1 alone: a load that misses its bank waits in EX2.
  assign stall_ex2 = lsu_stall_ex2_i || |div_wait_i;
  assign stall_ck = 1'b0;
  assign hold_ex1_o = stall_ex2 || stall_ck;
  assign hold_rr_o = hold_ex1_o || refetch_freeze;
  assign hold_ex2_o = stall_ex2 || stall_ck;
  assign hold_ck_o = stall_ck;

  // Block a younger bundle's divides while an older divide holds its engine in EX2
  assign div_block_o = |div_ex2_i && hold_ex2_o;

  // Kills: a withheld or trapping group kills everything younger, a mispredict the stages
  // behind the branch group
  assign kill_ck_o = kill_all_i;
  assign kill_ex2_o = kill_all_i;
  assign kill_ex1_o = kill_all_i || (mispredict && mispredict_left_q);
  assign kill_rr_o = kill_all_i || mispredict || refetch_freeze;
  assign kill_d_o = kill_all_i || mispredict;

  assign ex1_leave_o = ex1_rec_i[0].valid && !hold_ex1_o && !kill_ex1_o;

  // Resolve the next fetch PC of a bundle-end group in EX1
  logic  ex1_bundle_end;
  logic  ex1_exception;
  logic  ex1_taken;
  word_t ex1_target;
  word_t ex1_actual_next;
  word_t ex1_bundle_base;
  logic  ex1_branch;
  logic  ex1_disagrees;

  always_comb begin
    ex1_taken = 1'b0;
    ex1_target = '0;
    ex1_exception = 1'b0;
    ex1_branch = 1'b0;
    ex1_disagrees = 1'b0;
    for (int lane = 0; lane < NUM_PAIRS; lane++) begin
      if (ex1_rec_i[lane].valid && ex1_rec_i[lane].role == ROLE_MAIN) begin
        ex1_exception = ex1_exception || ex1_rec_i[lane].exc_valid;
      end
    end
    // A taken branch to a misaligned target traps in WB, so fetch is not sent there
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec_i[lane].valid && ex1_rec_i[lane].role == ROLE_MAIN && br_valid_i[lane]) begin
        ex1_branch = 1'b1;
        ex1_disagrees = ex1_disagrees || !br_agrees_i[lane];
        if (br_taken_i[lane]) begin
          ex1_taken = 1'b1;
          ex1_target = br_target_i[lane];
          ex1_exception = ex1_exception || br_target_i[lane][1:0] != 2'b00;
        end
      end
    end

    // Without a branch the group falls through to its next PC
    if (!ex1_branch) begin
      ex1_disagrees = !ex1_fall_agrees_i;
    end
  end

  assign ex1_bundle_end = ex1_rec_i[0].valid && ex1_rec_i[0].grp.bundle_end;
  // A bundle-end group's next PC is the next bundle or the start of a hardware loop
  assign ex1_bundle_base = ex1_rec_i[0].grp.next_pc;
  assign ex1_actual_next = ex1_taken ? ex1_target : ex1_bundle_base;

  // Register the mispredict as the branch group leaves EX1
  // A second group is held in EX1 only behind its own first group, where off mode would already
  // have moved the whole bundle on. It therefore redirects in its first EX1 cycle and stays in
  // EX1, and the mispredict then kills only the stages behind it.
  assign resolve = ex1_bundle_end && !ex1_exception && !kill_ex1_o
                   && (ex1_rec_i[0].grp.second ? ex1_new_i : ex1_leave_o);

  // The disagreement and the leave are registered apart and joined after the registers, so
  // that the pipeline hold, which decides the leave, does not meet the branch compare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mispredict_q <= 1'b0;
      resolved_q <= 1'b0;
      mispredict_left_q <= 1'b0;
      mispredict_pc_q <= '0;
    end else begin
      mispredict_q <= ex1_bundle_end && !ex1_exception && ex1_disagrees;
      resolved_q <= !kill_ex1_o && (ex1_rec_i[0].grp.second ? ex1_new_i : ex1_leave_o);
      mispredict_left_q <= ex1_leave_o;
      mispredict_pc_q <= ex1_actual_next;
    end
  end

  assign mispredict = mispredict_q && resolved_q;

  // Redirect fetch, the rollback first
  assign redirect_valid_o = rollback_redirect_valid_i || mispredict;
  assign redirect_pc_o = rollback_redirect_valid_i ? rollback_redirect_pc_i : mispredict_pc_q;

  // Skip one memory step per split bundle, in the cycle its second group leaves EX1
  // That is the second group's first EX1 cycle unless the first group waits in EX2. A first
  // group that waits for a drain or a bank then sees it at the off-mode time, and its second
  // group trails it by the one cycle. An older trap or serializing bundle in EX2, CK or WB will
  // flush the second group, and the split then costs nothing.
  assign second_leave = ex1_rec_i[0].valid && ex1_rec_i[0].grp.second && !hold_ex2_o
                        && !kill_ex1_o && !flush_ahead_i;
  assign step_o = !second_leave;

  // Pause the drain count of a first group's stores while its second group waits for a quotient
  // Off mode allocates those stores only when the whole bundle leaves EX2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_second_q <= 1'b0;
    end else if (kill_ex2_o) begin
      ex2_second_q <= 1'b0;
    end else if (!hold_ex2_o) begin
      ex2_second_q <= ex1_leave_o && ex1_rec_i[0].grp.second;
    end
  end

  assign drain_pause_o = ex2_second_q && |div_wait_i;

  // Freeze D and RR for one cycle when a second group that redirected fetch while held leaves
  // EX1. The refetched bundle has waited in D meanwhile, and would otherwise make up the split
  // cycle that off mode spends with the whole bundle in EX2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_held_q <= 1'b0;
    end else if (kill_ex1_o || ex1_leave_o) begin
      redirect_held_q <= 1'b0;
    end else if (mispredict && !mispredict_left_q) begin
      redirect_held_q <= 1'b1;
    end
  end

  assign refetch_freeze = redirect_held_q && ex1_leave_o;

  // Serializing bundles wait for an empty pipe and store buffer
  assign pipe_empty_o   = sb_empty_i && !stage_busy_i && !ex2_busy_i;

`ifndef SYNTHESIS
  // Bound a divide wait by two runs of the divider, one of them a restart
  localparam int unsigned WAIT_BOUND = 2 * (XLEN + 2);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 1);

  logic [WAIT_W-1:0] div_wait_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_wait_cycles_q <= '0;
    end else if (!(|div_wait_i) || kill_ex2_o) begin
      div_wait_cycles_q <= '0;
    end else if (div_wait_cycles_q != WAIT_W'(WAIT_BOUND)) begin
      div_wait_cycles_q <= div_wait_cycles_q + 1'b1;
    end
  end

  `COR_ASSERT(
      next_bundle_without_loop,
      ex1_bundle_end && !(|ex1_rec_i[0].grp.loop.counted) |-> ex1_bundle_base == ex1_rec_i[0].grp.bundle_pc + BUNDLE_BYTES)
  `COR_ASSERT(kill_covers_younger, kill_ex2_o |-> kill_ex1_o && kill_rr_o && kill_d_o)
  `COR_ASSERT(hold_covers_younger, hold_ex2_o |-> hold_ex1_o && hold_rr_o)
  `COR_ASSERT(second_group_leaves_on_skip, second_leave |-> ex1_leave_o)
  `COR_ASSERT(ex1_group_valid_uniform, ex1_rec_i[0].valid == ex1_rec_i[NUM_LANES-1].valid)
  `COR_ASSERT(
      disagree_is_mispredict,
      resolve |-> ex1_disagrees == (ex1_actual_next != (ex1_rec_i[0].pred.taken ? ex1_rec_i[0].pred.target : ex1_bundle_base)))
  `COR_ASSERT(mispredict_after_resolve, resolve && ex1_disagrees |=> mispredict)
  `COR_ASSERT(mispredict_only_after_resolve, !(resolve && ex1_disagrees) |=> !mispredict)
  `COR_ASSERT(held_branch_group_kept, mispredict && !mispredict_left_q |-> ex1_rec_i[0].valid)
  `COR_ASSERT(one_step_skipped_per_split, !step_o |=> step_o)
  `COR_ASSERT(freeze_over_empty_rr, refetch_freeze |-> !rr_valid_i)
  `COR_ASSERT(second_group_in_ex2, ex2_second_q |-> ex2_busy_i)
  `COR_ASSERT(divide_waits_in_ex2, |div_wait_i |-> hold_ex2_o && |div_ex2_i)
  `COR_ASSERT(divide_wait_bounded, div_wait_cycles_q != WAIT_W'(WAIT_BOUND))
`endif

endmodule
