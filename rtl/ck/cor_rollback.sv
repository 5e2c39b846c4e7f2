// Rollback controller

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_rollback
  import cor_pkg::*;
  import cor_secded_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned RETRY_W = 4,
    parameter int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    parameter int unsigned NUM_PAIRS = NUM_LANES / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Registered checker verdict of the group in WB
    input logic                        ck_fail_i,
    input logic        [NUM_PAIRS-1:0] mismatch_i,
    input field_mask_t [NUM_PAIRS-1:0] mismatch_mask_i,

    // Commit gate events
    input logic      commit_i,
    input logic      withhold_i,
    input withhold_e withhold_cause_i,
    input logic      withhold_fast_i,
    input logic      trap_i,
    input logic      mret_i,
    input logic      serialize_i,
    input word_t     arch_pc_i,

    // Replayed group left EX1
    input logic ex1_leave_i,

    // Fetch redirect and flushes
    output logic                  redirect_valid_o,
    output word_t                 redirect_pc_o,
    output logic                  kill_all_o,
    output logic                  sb_flush_o,
    output logic  [NUM_LANES-1:0] div_flush_o,
    output logic                  replay_window_o,

    // Rollback record and retry counts
    output cw32_t                                  record_pc_o,
    output withhold_e                              record_cause_o,
    output logic      [NUM_PAIRS-1:0][RETRY_W-1:0] retry_counts_o,
    output logic      [  RETRY_W-1:0]              replay_count_o
);

  // Derived sizes must match the build
  localparam int unsigned BUILD_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;

  `COR_STATIC_ASSERT(g_check_lanes, NUM_LANES == BUILD_LANES && NUM_PAIRS == NUM_LANES / 2,
                     "lane and pair counts do not match NUM_SLOTS and SCHEME")

  logic slow_d, slow_q;
  logic window_d, window_q;
  cw32_t record_pc_d, record_pc_q;
  withhold_e record_cause_d, record_cause_q;
  logic [NUM_PAIRS-1:0][RETRY_W-1:0] retry_d, retry_q;
  logic [RETRY_W-1:0] replay_d, replay_q;

  // Take the slow path one cycle after any event that the fast verdict did not cover
  assign slow_d = (withhold_i && !withhold_fast_i) || trap_i || mret_i || serialize_i;

  // Redirect to the resume PC, which already holds the target on the slow path
  assign redirect_valid_o = ck_fail_i || slow_q;
  assign redirect_pc_o = arch_pc_i;

  // Kill D to CK on every event and again with the slow redirect
  assign kill_all_o = ck_fail_i || withhold_i || trap_i || mret_i || serialize_i || slow_q;

  // Drop uncommitted stores on a withhold, and after a trap once its own stores committed
  assign sb_flush_o = withhold_i || slow_q;

  // Stop divider reuse on the pairs whose result mismatched
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      div_flush_o[l] = mismatch_mask_i[(l<NUM_PAIRS)?l : l-NUM_PAIRS][FLD_RESULT];
    end
  end

  // Hold the replay window until the replayed group leaves EX1
  always_comb begin
    if (withhold_i) begin
      window_d = 1'b1;
    end else if (ex1_leave_i && !kill_all_o) begin
      window_d = 1'b0;
    end else begin
      window_d = window_q;
    end
  end

  assign replay_window_o = window_q || withhold_i;

  // Record the resume PC and cause of the latest withhold
  assign record_pc_d = withhold_i ? secded39_encode(arch_pc_i) : record_pc_q;
  assign record_cause_d = withhold_i ? withhold_cause_i : record_cause_q;

  // Count failures since the last commit, which are replays of one bundle because the resume
  // PC moves only on a commit
  always_comb begin
    retry_d  = retry_q;
    replay_d = replay_q;
    if (withhold_i) begin
      replay_d = saturate_inc(replay_q);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        retry_d[p] = mismatch_i[p] ? saturate_inc(retry_q[p]) : '0;
      end
    end else if (commit_i) begin
      replay_d = '0;
      retry_d  = '0;
    end
  end

  function automatic logic [RETRY_W-1:0] saturate_inc(logic [RETRY_W-1:0] count);
    return (&count) ? count : count + RETRY_W'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_q <= 1'b0;
      window_q <= 1'b0;
      record_pc_q <= '0;
      record_cause_q <= WH_NONE;
      retry_q <= '0;
      replay_q <= '0;
    end else begin
      slow_q <= slow_d;
      window_q <= window_d;
      record_pc_q <= record_pc_d;
      record_cause_q <= record_cause_d;
      retry_q <= retry_d;
      replay_q <= replay_d;
    end
  end

  assign record_pc_o = record_pc_q;
  assign record_cause_o = record_cause_q;
  assign retry_counts_o = retry_q;
  assign replay_count_o = replay_q;

  // Invariants
  `COR_ASSERT(a_withhold_kills, withhold_i |-> kill_all_o && sb_flush_o && replay_window_o)
  `COR_ASSERT(a_fast_matches_verdict, withhold_i |-> withhold_fast_i == ck_fail_i)
  `COR_ASSERT(a_slow_redirects, slow_d |=> redirect_valid_o && kill_all_o)
  `COR_ASSERT(a_fast_and_slow_apart, !(ck_fail_i && slow_q))
  `COR_ASSERT(a_commit_or_withhold, !(commit_i && withhold_i))
  `COR_ASSERT(a_mismatch_withholds, |mismatch_i |-> withhold_i)
  `COR_ASSERT_KNOWN(a_redirect_known, {redirect_valid_o, kill_all_o, sb_flush_o})

endmodule
