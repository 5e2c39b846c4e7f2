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

    // Retry limits, zero turns a limit off
    input logic [RETRY_W-1:0] pair_fail_limit_i,
    input logic [RETRY_W-1:0] replay_limit_i,

    // Other fatal events: machine check, store-buffer double error
    input logic fatal_event_i,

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
    output logic      [  RETRY_W-1:0]              replay_count_o,

    // Permanent faults
    output logic [NUM_PAIRS-1:0] faulty_pairs_o,
    output logic                 pair_marked_o,
    output logic                 fatal_o,
    output logic                 halt_o,

    // A copy of the triplicated state differs and is rewritten from the vote
    output logic copy_err_o
);

  // Derived sizes must match the build
  localparam int unsigned BUILD_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;
  localparam int unsigned NUM_COPIES = 3;
  localparam int unsigned MAC_PAIRS = (NUM_PAIRS < 2) ? NUM_PAIRS : 2;

  `COR_STATIC_ASSERT(g_check_lanes, NUM_LANES == BUILD_LANES && NUM_PAIRS == NUM_LANES / 2,
                     "lane and pair counts do not match NUM_SLOTS and SCHEME")

  // Voted state, one value of each triplicated register
  typedef struct packed {
    withhold_e                         cause;
    logic [NUM_PAIRS-1:0][RETRY_W-1:0] retry;
    logic [RETRY_W-1:0]                replay;
    logic [NUM_PAIRS-1:0]              faulty;
    logic                              fatal;
  } vote_t;

  logic slow_d, slow_q;
  logic window_d, window_q;
  cw32_t record_pc_d, record_pc_q;
  vote_t [NUM_COPIES-1:0] state_q;
  vote_t state;
  vote_t state_d;

  // Vote the triplicated record, counters and fault flags
  assign state = vote_t'((state_q[0] & state_q[1]) | (state_q[0] & state_q[2])
                         | (state_q[1] & state_q[2]));
  assign copy_err_o = state_q[0] != state_q[1] || state_q[0] != state_q[2];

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

  // Record the resume PC of the latest withhold
  assign record_pc_d = withhold_i ? secded39_encode(arch_pc_i) : record_pc_q;

  // Count failures since the last commit, which are replays of one bundle because the resume
  // PC moves only on a commit
  logic [NUM_PAIRS-1:0][RETRY_W-1:0] retry_next;
  logic [RETRY_W-1:0] replay_next;
  logic [NUM_PAIRS-1:0] limit_hit;
  logic replay_hit;
  logic [NUM_PAIRS-1:0] faulty_next;
  logic unrunnable;

  always_comb begin
    replay_next = saturate_inc(state.replay);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      retry_next[p] = saturate_inc(state.retry[p]);
      limit_hit[p] = withhold_i && mismatch_i[p] && pair_fail_limit_i != '0
          && retry_next[p] >= pair_fail_limit_i;
    end
    replay_hit = withhold_i && replay_limit_i != '0 && replay_next >= replay_limit_i;
  end

  function automatic logic [RETRY_W-1:0] saturate_inc(logic [RETRY_W-1:0] count);
    return (&count) ? count : count + RETRY_W'(1);
  endfunction

  // Mark pairs faulty. An operation class is left without a healthy pair when every multiply
  // and memory pair is faulty, or in the dedicated scheme, which does not re-pair, on any pair.
  function automatic logic no_pair_left(logic [NUM_PAIRS-1:0] faulty);
    if (SCHEME == SCHEME_DEDICATED) begin
      return |faulty;
    end
    return &faulty[MAC_PAIRS-1:0];
  endfunction

  assign faulty_next = state.faulty | limit_hit;
  assign unrunnable  = no_pair_left(faulty_next);

  always_comb begin
    state_d = state;
    state_d.faulty = faulty_next;
    state_d.fatal = state.fatal || unrunnable || replay_hit || fatal_event_i;
    if (withhold_i) begin
      state_d.cause  = withhold_cause_i;
      state_d.replay = replay_next;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        state_d.retry[p] = mismatch_i[p] ? retry_next[p] : '0;
      end
    end else if (commit_i) begin
      state_d.replay = '0;
      state_d.retry  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_q <= 1'b0;
      window_q <= 1'b0;
      record_pc_q <= '0;
      for (int c = 0; c < NUM_COPIES; c++) begin
        state_q[c] <= '{cause: WH_NONE, default: '0};
      end
    end else begin
      slow_q <= slow_d;
      window_q <= window_d;
      record_pc_q <= record_pc_d;
      for (int c = 0; c < NUM_COPIES; c++) begin
        state_q[c] <= state_d;
      end
    end
  end

  assign record_pc_o = record_pc_q;
  assign record_cause_o = state.cause;
  assign retry_counts_o = state.retry;
  assign replay_count_o = state.replay;
  assign faulty_pairs_o = state.faulty;
  assign pair_marked_o = |(limit_hit & ~state.faulty);
  assign fatal_o = state.fatal;

  // Halt issue once an operation class has no healthy pair left
  assign halt_o = no_pair_left(state.faulty);

  // Invariants
  `COR_ASSERT(a_withhold_kills, withhold_i |-> kill_all_o && sb_flush_o && replay_window_o)
  `COR_ASSERT(a_fast_matches_verdict, withhold_i |-> withhold_fast_i == ck_fail_i)
  `COR_ASSERT(a_slow_redirects, slow_d |=> redirect_valid_o && kill_all_o)
  `COR_ASSERT(a_fast_and_slow_apart, !(ck_fail_i && slow_q))
  `COR_ASSERT(a_commit_or_withhold, !(commit_i && withhold_i))
  `COR_ASSERT(a_mismatch_withholds, |mismatch_i |-> withhold_i)
  `COR_ASSERT(a_faulty_sticky, (faulty_pairs_o & ~$past(faulty_pairs_o)) == '0 || $past(withhold_i))
  `COR_ASSERT(a_faulty_kept, ($past(faulty_pairs_o) & ~faulty_pairs_o) == '0)
  `COR_ASSERT(a_fatal_kept, $past(fatal_o) |-> fatal_o)
  `COR_ASSERT(a_halt_is_fatal, halt_o |-> fatal_o)
  `COR_ASSERT_KNOWN(a_redirect_known, {redirect_valid_o, kill_all_o, sb_flush_o})
  `COR_ASSERT_KNOWN(a_fault_known, {faulty_pairs_o, fatal_o, halt_o})

  // Count withholds since the last commit
`ifndef SYNTHESIS
  logic [RETRY_W:0] withholds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withholds_q <= '0;
    end else if (withhold_i && !(&withholds_q)) begin
      withholds_q <= withholds_q + 1'b1;
    end else if (commit_i) begin
      withholds_q <= '0;
    end
  end
`endif

  `COR_ASSERT(a_replay_bounded, withhold_i && replay_limit_i != '0
                                && withholds_q + 1'b1 >= (RETRY_W + 1)'(replay_limit_i) |=> fatal_o)
  `COR_ASSERT(a_replay_counted, replay_count_o == (withholds_q[RETRY_W] ? {RETRY_W{1'b1}}
                                                  : RETRY_W'(withholds_q)))
  `COR_ASSERT(a_redirect_to_resume, redirect_pc_o == arch_pc_i)

endmodule
