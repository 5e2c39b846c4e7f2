// Test plan cover points

// Modes, mode changes and split-bundle shapes, seen where D issues
module cor_cover_decode
  import cor_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  issue,
    input logic  later,
    input grp_t  grp,
    input slot_t half
);

  logic  started;
  mode_e last_mode;
  logic [2:0] groups;
  logic [2:0] groups_q;
  logic bundle_start;

  assign bundle_start = issue && !later;
  assign groups = later ? groups_q + 3'd1 : 3'd1;

  // Track the mode of the last bundle and the groups of this one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started   <= 1'b0;
      last_mode <= MODE_OFF;
      groups_q  <= '0;
    end else if (issue) begin
      groups_q <= groups;
      if (bundle_start) begin
        started   <= 1'b1;
        last_mode <= grp.mode;
      end
    end
  end

  // Each mode
  c_mode_off: cover property (@(posedge clk_i) disable iff (!rst_ni) bundle_start && grp.mode == MODE_OFF);
  c_mode_opp: cover property (@(posedge clk_i) disable iff (!rst_ni) bundle_start && grp.mode == MODE_OPPORTUNISTIC);
  c_mode_mand: cover property (@(posedge clk_i) disable iff (!rst_ni) bundle_start && grp.mode == MODE_MANDATORY);

  // Each change of mode between two bundles
  c_mode_off_to_opp: cover property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_start && started && last_mode == MODE_OFF && grp.mode == MODE_OPPORTUNISTIC);
  c_mode_off_to_mand: cover property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_start && started && last_mode == MODE_OFF && grp.mode == MODE_MANDATORY);
  c_mode_opp_to_off: cover property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_start && started && last_mode == MODE_OPPORTUNISTIC && grp.mode == MODE_OFF);
  c_mode_opp_to_mand: cover property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_start && started && last_mode == MODE_OPPORTUNISTIC && grp.mode == MODE_MANDATORY);
  c_mode_mand_to_off: cover property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_start && started && last_mode == MODE_MANDATORY && grp.mode == MODE_OFF);
  c_mode_mand_to_opp: cover property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_start && started && last_mode == MODE_MANDATORY && grp.mode == MODE_OPPORTUNISTIC);

  // Split shapes: two groups, the three and four groups of a re-paired bundle, a split entered
  // inside its first half, and a split in off or opportunistic mode after re-pairing
  c_split_two_groups: cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue && grp.bundle_end && later && groups == 3'd2);
  c_split_three_groups: cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue && grp.bundle_end && later && groups == 3'd3);
  c_split_four_groups: cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue && grp.bundle_end && later && groups == 3'd4);
  c_split_entered_inside: cover property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_start && grp.split && grp.first_slot != '0 && grp.first_slot < half);
  c_split_unchecked_mode: cover property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_start && grp.split && grp.mode != MODE_MANDATORY);

endmodule

// Withholds, exceptions, replays, and halts or interrupts that meet a split bundle or a mismatch
module cor_cover_gate
  import cor_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            group_valid,
    input logic            withhold,
    input withhold_e       withhold_cause,
    input logic            mismatch,
    input logic            replay_pending,
    input logic            trap,
    input logic            irq_take,
    input logic [XLEN-1:0] cause,
    input logic            device_retry,
    input logic            second,
    input logic            irq_pending,
    input logic            halt_request,
    input logic            test
);

  logic core_group;
  logic core_withhold;
  logic exception;

  // Count the core's own groups only. The self-test drives the gate with its test groups,
  // whose withholds, traps and mismatches never leave the gate.
  assign core_group = group_valid && !test;
  assign core_withhold = withhold && !test;
  assign exception = trap && !test && !irq_take && !cause[XLEN-1];

  // Every withhold cause
  c_withhold_mismatch: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_withhold && withhold_cause == WH_MISMATCH);
  c_withhold_ecc: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_withhold && withhold_cause == WH_ECC);
  c_withhold_control: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_withhold && withhold_cause == WH_CONTROL);
  c_withhold_resume_pc: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_withhold && withhold_cause == WH_RESUME_PC);

  // Every exception cause
  c_exc_instr_misaligned: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_INSTR_MISALIGNED);
  c_exc_instr_access: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_INSTR_ACCESS);
  c_exc_illegal: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_ILLEGAL);
  c_exc_breakpoint: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_BREAKPOINT);
  c_exc_load_misaligned: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_LOAD_MISALIGNED);
  c_exc_load_access: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_LOAD_ACCESS);
  c_exc_store_misaligned: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_STORE_MISALIGNED);
  c_exc_store_access: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_STORE_ACCESS);
  c_exc_ecall_u: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_ECALL_U);
  c_exc_ecall_m: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_ECALL_M);
  c_exc_machine_check: cover property (@(posedge clk_i) disable iff (!rst_ni)
      exception && cause[CAUSE_W-1:0] == EXC_MACHINE_CHECK);
  c_exc_device_retry: cover property (@(posedge clk_i) disable iff (!rst_ni) device_retry && !test);

  // A replayed group withheld again
  c_replay_after_replay: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_withhold && replay_pending);

  // A halt or interrupt waiting while the second group of a split bundle commits, or in the
  // cycle of a mismatch
  c_irq_between_halves: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_group && second && irq_pending);
  c_halt_between_halves: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_group && second && halt_request);
  c_irq_at_mismatch: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_group && mismatch && irq_pending);
  c_halt_at_mismatch: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_group && mismatch && halt_request);

endmodule

// Retry and replay limits, and the re-pairing of each pair
module cor_cover_rollback
  import cor_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 paired,
    input logic [MAX_PAIRS-1:0] limit_hit,
    input logic [MAX_PAIRS-1:0] faulty,
    input logic                 replay_hit
);

  c_retry_limit: cover property (@(posedge clk_i) disable iff (!rst_ni) |limit_hit);
  c_replay_limit: cover property (@(posedge clk_i) disable iff (!rst_ni) replay_hit);

  c_repair_pair0: cover property (@(posedge clk_i) disable iff (!rst_ni) paired && limit_hit[0] && !faulty[0]);
  c_repair_pair1: cover property (@(posedge clk_i) disable iff (!rst_ni) paired && limit_hit[1] && !faulty[1]);
  c_repair_pair2: cover property (@(posedge clk_i) disable iff (!rst_ni) paired && limit_hit[2] && !faulty[2]);
  c_repair_pair3: cover property (@(posedge clk_i) disable iff (!rst_ni) paired && limit_hit[3] && !faulty[3]);

endmodule

// Loads that meet a drain, a scrub or DMA at their bank
module cor_cover_bank (
    input logic clk_i,
    input logic rst_ni,
    input logic load,
    input logic load_gnt,
    input logic await,
    input logic await_gnt,
    input logic drain,
    input logic scrub,
    input logic dma,
    input logic dma_gnt
);

  c_bank_load_drain: cover property (@(posedge clk_i) disable iff (!rst_ni) load && drain);
  c_bank_load_scrub: cover property (@(posedge clk_i) disable iff (!rst_ni) load && scrub);
  c_bank_load_dma: cover property (@(posedge clk_i) disable iff (!rst_ni) load && dma);
  c_bank_awaited_drain: cover property (@(posedge clk_i) disable iff (!rst_ni) await && await_gnt);
  c_bank_dma_before_load: cover property (@(posedge clk_i) disable iff (!rst_ni) load && !load_gnt && dma_gnt);

endmodule

// Store buffer, partial overlaps and device loads
module cor_cover_lsu (
    input logic clk_i,
    input logic rst_ni,
    input logic sb_full,
    input logic partial_wait,
    input logic device_load,
    input logic sb_empty
);

  c_sb_full: cover property (@(posedge clk_i) disable iff (!rst_ni) sb_full);
  c_partial_overlap_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) partial_wait);
  c_device_load_behind_store: cover property (@(posedge clk_i) disable iff (!rst_ni) device_load && !sb_empty);

endmodule

// An interrupt taken inside a handler of a lower level
module cor_cover_irq
  import cor_sys_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  take,
    input prio_t level
);

  c_irq_nested: cover property (@(posedge clk_i) disable iff (!rst_ni) take && level != '0);

endmodule

bind cor_decode cor_cover_decode u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .issue (issue),
    .later (second),
    .grp   (grp_main),
    .half  (slot_t'(NUM_PAIRS))
);

bind cor_commit_gate cor_cover_gate u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .group_valid   (group_valid),
    .withhold      (withhold_o),
    .withhold_cause(withhold_cause_o),
    .mismatch      (|mismatch_i),
    .replay_pending(replay_pending),
    .trap          (trap_o),
    .irq_take      (irq_take),
    .cause         (trap_cause_o),
    .device_retry  (device_retry),
    .second        (grp.second),
    .irq_pending   (irq_valid_i && irq_enable_i),
    .halt_request  (dbg_halt_req_i),
    .test          (test_i)
);

bind cor_rollback cor_cover_rollback u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .paired    (SCHEME == SCHEME_PAIRED),
    .limit_hit (MAX_PAIRS'(limit_hit)),
    .faulty    (MAX_PAIRS'(state.faulty)),
    .replay_hit(replay_hit)
);

bind cor_bank_arb cor_cover_bank u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .load     (|load_i),
    .load_gnt (|load_gnt_o),
    .await    (await_i),
    .await_gnt(await_gnt_o),
    .drain    (drain_i),
    .scrub    (scrub_i),
    .dma      (dma_i),
    .dma_gnt  (dma_gnt_o)
);

bind cor_lsu cor_cover_lsu u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sb_full     (sb_stall_o),
    .partial_wait(await),
    .device_load (|u_device.want),
    .sb_empty    (sb_empty_o)
);

bind cor_irq cor_cover_irq u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .take  (take_i),
    .level (level_i)
);
