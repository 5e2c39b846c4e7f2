// Divider engines and kept results of one lane

`include "cor_assert.svh"

module cor_div_unit
  import cor_pkg::*;
  import cor_ex_pkg::*;
(
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register-file check bits of the RR operands
    input logic                           hold_ex1_i,
    input cor_secded_pkg::chk32_t         rr_a_check_i,
    input cor_secded_pkg::chk32_t         rr_b_check_i,

    // Divide of the EX1 group
    input logic  ex1_div_i,
    input op_e   ex1_op_i,
    input word_t ex1_a_i,
    input word_t ex1_b_i,
    input logic  ex1_ecc_err_i,
    // The slot address is word aligned, so its two low bits carry the operation in the tag.
    /* verilator lint_off UNUSEDSIGNAL */
    input word_t ex1_where_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  ex1_second_i,
    input logic  ex1_checked_i,
    input logic  ex1_block_i,
    input logic  ex1_leave_i,
    input logic  kill_ex1_i,

    // Divide of the EX2 group
    input  logic  hold_ex2_i,
    input  logic  kill_ex2_i,
    input  logic  ex2_skip_i,
    input  logic  ex2_cut_i,
    output logic  ex2_div_o,
    output logic  ex2_wait_o,
    output word_t ex2_result_o,

    // Partner lane of the pair
    input  div_peer_t peer_i,
    output div_peer_t peer_o,

    // Replay, interrupt or halt entry, and repair
    input logic withhold_i,
    input logic entry_i,
    input logic discard_i
);

  // Engine ownership
  logic                                            ex1_own_q;
  logic                                            ex2_own_q;
  div_engine_t                                     ex2_engine_q;
  div_engine_t                                     ex1_engine;
  logic                                            ex1_go;
  logic                                            ex1_takes;
  logic                          [DIV_ENGINES-1:0] owned;

  // Engines
  logic                          [DIV_ENGINES-1:0] start;
  logic                          [DIV_ENGINES-1:0] preload;
  logic                          [DIV_ENGINES-1:0] abort;
  logic                          [DIV_ENGINES-1:0] release_engine;
  op_e                           [DIV_ENGINES-1:0] engine_op;
  word_t                         [DIV_ENGINES-1:0] engine_a;
  word_t                         [DIV_ENGINES-1:0] engine_b;
  div_state_e                    [DIV_ENGINES-1:0] state;
  word_t                         [DIV_ENGINES-1:0] result;

  // Corrected operands and tags
  cor_secded_pkg::chk32_t                          a_check_q;
  cor_secded_pkg::chk32_t                          b_check_q;
  // Only the corrected data is used, the flags already travel with the operands.
  /* verilator lint_off UNUSEDSIGNAL */
  cor_secded_pkg::secded32_res_t                   fixed_a;
  cor_secded_pkg::secded32_res_t                   fixed_b;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t                                           start_a;
  word_t                                           start_b;
  div_tag_t                                        ex1_tag;
  div_tag_t                                        start_tag;
  div_tag_t                      [DIV_ENGINES-1:0] pending_q;

  // Pair compare, one verdict per engine
  logic                          [DIV_ENGINES-1:0] checked_q;
  logic                          [DIV_ENGINES-1:0] settled_q;
  logic                          [DIV_ENGINES-1:0] restarted_q;
  logic                          [DIV_ENGINES-1:0] ready;
  logic                          [DIV_ENGINES-1:0] compare;
  logic                          [DIV_ENGINES-1:0] same_tag;
  logic                          [DIV_ENGINES-1:0] same_result;
  logic                          [DIV_ENGINES-1:0] retry;
  logic                          [DIV_ENGINES-1:0] lost;
  logic                          [DIV_ENGINES-1:0] restart;

  // Kept results
  div_keep_t                     [DIV_ENGINES-1:0] keep_q;
  logic                          [DIV_ENGINES-1:0] keep_valid_q;
  logic                          [DIV_ENGINES-1:0] keep_reusable_q;
  logic                          [DIV_ENGINES-1:0] keep_resumable_q;
  logic                          [DIV_ENGINES-1:0] own_usable;
  logic                          [DIV_ENGINES-1:0] write_keep;
  logic                                            hit;
  word_t                                           hit_result;
  logic                                            own_hit;
  div_engine_t                                     own_hit_engine;
  div_engine_t                                     ex1_pick;
  div_engine_t                                     ex1_engine_q;

  assign ex1_go = ex1_div_i && !ex1_own_q && !ex1_block_i && !kill_ex1_i;
  assign ex1_takes = ex1_go || ex1_own_q;

  // Carry the check bits of the file reads into EX1
  always_ff @(posedge clk_i) begin
    if (!hold_ex1_i) begin
      a_check_q <= rr_a_check_i;
      b_check_q <= rr_b_check_i;
    end
  end

  // Correct the operands of a group that read the file with an error
  // A bypassed operand has no check bits of its own, so it is corrected only when the group
  // carries an error flag. That group is withheld anyway, and a wrong correction then only
  // costs a recomputation on the replay.
  assign fixed_a = cor_secded_pkg::secded39_check({a_check_q, ex1_a_i});
  assign fixed_b = cor_secded_pkg::secded39_check({b_check_q, ex1_b_i});
  assign start_a = ex1_ecc_err_i ? fixed_a.data : ex1_a_i;
  assign start_b = ex1_ecc_err_i ? fixed_b.data : ex1_b_i;

  // Encode the tags of the EX1 divide
  assign ex1_tag.where_cw = cor_secded_pkg::secded39_encode(
      {ex1_where_i[XLEN-1:2], div_kind(ex1_op_i)}
  );
  assign ex1_tag.a_cw = cor_secded_pkg::secded39_encode(ex1_a_i);
  assign ex1_tag.b_cw = cor_secded_pkg::secded39_encode(ex1_b_i);

  assign start_tag.where_cw = ex1_tag.where_cw;
  assign start_tag.a_cw = cor_secded_pkg::secded39_encode(start_a);
  assign start_tag.b_cw = cor_secded_pkg::secded39_encode(start_b);

  // Match a kept tag on the operation and the operands alone
  // The quotient does not depend on where the divide sits, so a replay whose bundle PC or slot
  // was upset in both lanes alike still finds its result. The operation is read from the
  // corrected slot codeword, and a flip in a kept operand makes the codewords differ, so a flip
  // in a kept tag costs a recomputation or a partner's result and never reuses a wrong one.
  function automatic logic reuse_match(div_tag_t kept);
    // Only the operation bits and the fatal flag of the slot codeword are read
    /* verilator lint_off UNUSEDSIGNAL */
    cor_secded_pkg::secded32_res_t kept_where;
    /* verilator lint_on UNUSEDSIGNAL */
    kept_where = cor_secded_pkg::secded39_check(kept.where_cw);
    return !kept_where.fatal && kept_where.data[1:0] == div_kind(ex1_op_i)
        && kept.a_cw == ex1_tag.a_cw && kept.b_cw == ex1_tag.b_cw;
  endfunction

  // Look the tag up among the kept results, own engines first
  always_comb begin
    hit = 1'b0;
    hit_result = '0;
    for (int side = 0; side < 2; side++) begin
      for (int e = 0; e < DIV_ENGINES; e++) begin
        // A corrected error in a kept result needs no report, the data is used as corrected
        /* verilator lint_off UNUSEDSIGNAL */
        cor_secded_pkg::secded32_res_t kept;
        /* verilator lint_on UNUSEDSIGNAL */
        div_keep_t entry;
        logic usable;
        entry = (side == 0) ? keep_q[e] : peer_i.keep[e];
        usable = (side == 0) ? own_usable[e] : peer_i.keep_usable[e];
        kept = cor_secded_pkg::secded39_check(entry.result_cw);
        if (!hit && usable && reuse_match(entry.tag) && !kept.fatal) begin
          hit = 1'b1;
          hit_result = kept.data;
        end
      end
    end
  end

  // Find the engine of this lane's matching kept result
  // The partner's results stay out of it, because the partner's bundle also carries the
  // ownership that follows from this choice.
  always_comb begin
    own_hit = 1'b0;
    own_hit_engine = '0;
    for (int e = 0; e < DIV_ENGINES; e++) begin
      // Only the fatal flag is read here
      /* verilator lint_off UNUSEDSIGNAL */
      cor_secded_pkg::secded32_res_t kept;
      /* verilator lint_on UNUSEDSIGNAL */
      kept = cor_secded_pkg::secded39_check(keep_q[e].result_cw);
      if (!own_hit && own_usable[e] && reuse_match(keep_q[e].tag) && !kept.fatal) begin
        own_hit = 1'b1;
        own_hit_engine = div_engine_t'(e);
      end
    end
  end

  // Pick the engine of a new divide
  // A divide that finds its own lane's kept result runs on that result's engine. The replay of a
  // split bundle's second group issues as a group of its own, and it must meet a stuck second
  // engine again so that the pair's failures add up and the pair is marked. A second group takes
  // the engine that its first group left free.
  always_comb begin
    ex1_pick = own_hit ? own_hit_engine : div_engine_t'(ex1_second_i);
    if (ex1_second_i && ex2_own_q && ex2_engine_q == ex1_pick) begin
      ex1_pick = ~ex1_pick;
    end
  end

  // Keep the engine while the group owns it, since bypassed operands can change its tag
  always_ff @(posedge clk_i) begin
    if (ex1_go) begin
      ex1_engine_q <= ex1_pick;
    end
  end

  assign ex1_engine = ex1_own_q ? ex1_engine_q : ex1_pick;

  // Compare each engine with the partner's once both results are ready
  // The verdict is registered, and the group leaves EX2 in the cycle after it. Different tags
  // mean an operand or decode upset that the checker withholds, so only equal tags with
  // different results restart, and only once. A partner that runs no divide on the engine is
  // not waited for, because an upset in its decode must not hang the group.
  for (genvar e = 0; e < DIV_ENGINES; e++) begin : gen_compare
    assign owned[e] = (ex1_own_q && ex1_engine == div_engine_t'(e))
                      || (ex2_own_q && ex2_engine_q == div_engine_t'(e));
    assign ready[e] = owned[e] && state[e] == DIV_DONE;
    assign compare[e] = ready[e] && !settled_q[e]
                        && (!checked_q[e] || peer_i.done[e] || !peer_i.owned[e]);
    assign same_tag[e] = pending_q[e] == peer_i.tag[e];
    assign same_result[e] = result[e] == peer_i.result[e];
    assign retry[e] = compare[e] && checked_q[e] && same_tag[e] && !same_result[e]
                      && !restarted_q[e];
    assign lost[e] = owned[e] && !(state[e] inside {DIV_BUSY, DIV_DONE});
    assign restart[e] = retry[e] || lost[e];
    assign write_keep[e] = compare[e] && !retry[e];
  end

  // Drive the engines
  for (genvar e = 0; e < DIV_ENGINES; e++) begin : gen_engine
    // Only the corrected data of a pending tag is used, an error here just costs a recomputation
    /* verilator lint_off UNUSEDSIGNAL */
    cor_secded_pkg::secded32_res_t restart_where;
    cor_secded_pkg::secded32_res_t restart_a;
    cor_secded_pkg::secded32_res_t restart_b;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                          ex1_owns;
    logic                          ex2_owns;
    logic                          ex1_starts;
    logic                          restarts;

    assign ex1_owns = ex1_own_q && ex1_engine == div_engine_t'(e);
    assign ex2_owns = ex2_own_q && ex2_engine_q == div_engine_t'(e);
    assign ex1_starts = ex1_go && ex1_engine == div_engine_t'(e);

    // Hold off the restart of a divide that will not commit. Behind a cut the group can leave in
    // the restart's cycle, and the restart would then take the engine from the next bundle's
    // divide starting on it. A cut that falls away before the group takes its load data may drop
    // a restart, and the pair's mismatch then withholds the group.
    assign restarts = restart[e] && !(ex1_owns && kill_ex1_i) && !(ex2_owns && kill_ex2_i)
                      && !(ex2_owns && (ex2_skip_i || ex2_cut_i));

    // Read the operands of a restart back from the pending tag
    assign restart_where = cor_secded_pkg::secded39_check(pending_q[e].where_cw);
    assign restart_a = cor_secded_pkg::secded39_check(pending_q[e].a_cw);
    assign restart_b = cor_secded_pkg::secded39_check(pending_q[e].b_cw);

    assign start[e] = (ex1_starts && !hit) || restarts;
    assign preload[e] = ex1_starts && hit;
    assign abort[e] = (ex1_owns && kill_ex1_i) || (ex2_owns && kill_ex2_i);
    assign release_engine[e] = ex2_owns && !hold_ex2_i && !kill_ex2_i;

    assign engine_op[e] = restarts ? div_op(restart_where.data[1:0]) : ex1_op_i;
    assign engine_a[e] = restarts ? restart_a.data : start_a;
    assign engine_b[e] = restarts ? restart_b.data : start_b;

    cor_div u_engine (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (start[e]),
        .op_i            (engine_op[e]),
        .a_i             (engine_a[e]),
        .b_i             (engine_b[e]),
        .preload_i       (preload[e]),
        .preload_result_i(hit_result),
        .abort_i         (abort[e]),
        .release_i       (release_engine[e]),
        .state_o         (state[e]),
        .result_o        (result[e])
    );

    // Hold the tag of the running divide, from the corrected operands
    always_ff @(posedge clk_i) begin
      if (ex1_starts) begin
        pending_q[e] <= hit ? ex1_tag : start_tag;
      end
    end

    // Register the verdict
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        checked_q[e]   <= 1'b0;
        settled_q[e]   <= 1'b0;
        restarted_q[e] <= 1'b0;
      end else if (ex1_starts) begin
        checked_q[e]   <= ex1_checked_i;
        settled_q[e]   <= 1'b0;
        restarted_q[e] <= 1'b0;
      end else if (restarts) begin
        settled_q[e]   <= 1'b0;
        restarted_q[e] <= restarted_q[e] || retry[e];
      end else if (compare[e]) begin
        settled_q[e] <= 1'b1;
      end
    end
  end

  // Track which group owns an engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_own_q <= 1'b0;
    end else begin
      ex1_own_q <= ex1_takes && !ex1_leave_i && !kill_ex1_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_own_q    <= 1'b0;
      ex2_engine_q <= '0;
    end else if (kill_ex2_i) begin
      ex2_own_q <= 1'b0;
    end else if (!hold_ex2_i) begin
      ex2_own_q    <= ex1_leave_i && ex1_takes;
      ex2_engine_q <= ex1_engine;
    end
  end

  // Keep every compared result with its tag, agreed or not, until a later divide replaces it
  // A withhold makes the kept results reusable, and a pair marked faulty drops them. An
  // interrupt or halt entry makes them reusable by this lane only, so that each lane of a
  // checked pair still brings a result of its own to the compare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_valid_q     <= '0;
      keep_reusable_q  <= '0;
      keep_resumable_q <= '0;
    end else if (discard_i) begin
      keep_valid_q     <= '0;
      keep_reusable_q  <= '0;
      keep_resumable_q <= '0;
    end else begin
      for (int e = 0; e < DIV_ENGINES; e++) begin
        if (write_keep[e]) begin
          keep_valid_q[e]     <= 1'b1;
          keep_reusable_q[e]  <= withhold_i;
          keep_resumable_q[e] <= entry_i;
        end else begin
          if (withhold_i) begin
            keep_reusable_q[e] <= keep_valid_q[e];
          end
          if (entry_i) begin
            keep_resumable_q[e] <= keep_valid_q[e];
          end
        end
      end
    end
  end

  assign own_usable = keep_valid_q & (keep_reusable_q | keep_resumable_q);

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DIV_ENGINES; e++) begin
      if (write_keep[e]) begin
        keep_q[e].tag       <= pending_q[e];
        keep_q[e].result_cw <= cor_secded_pkg::secded39_encode(result[e]);
      end
    end
  end

  // Show the engines and kept results to the partner
  always_comb begin
    peer_o = '0;
    for (int e = 0; e < DIV_ENGINES; e++) begin
      peer_o.owned[e]       = owned[e];
      peer_o.done[e]        = ready[e];
      peer_o.result[e]      = result[e];
      peer_o.tag[e]         = pending_q[e];
      peer_o.keep[e]        = keep_q[e];
      peer_o.keep_usable[e] = keep_valid_q[e] && keep_reusable_q[e];
    end
  end

  // EX2 view
  // The wait leaves out the kill, which flushes the group anyway, to keep the rollback's kill
  // out of the pipeline holds. A divide behind an older slot's exception will not commit, so its
  // group does not wait. The cut of a device load found in EX2 ends the wait in the same way.
  assign ex2_div_o    = ex2_own_q;
  assign ex2_wait_o   = ex2_own_q && !ex2_skip_i && !ex2_cut_i && !settled_q[ex2_engine_q];
  assign ex2_result_o = result[ex2_engine_q];

  `COR_ASSERT(a_div_unit_leave_started, ex1_div_i && ex1_leave_i |-> ex1_takes)
  `COR_ASSERT(a_div_unit_engine_free,
              ex1_go |-> state[ex1_engine] == DIV_IDLE || release_engine[ex1_engine])
  `COR_ASSERT(a_div_unit_no_leave_busy, ex2_own_q && !hold_ex2_i && !kill_ex2_i |-> !ex2_wait_o)
  `COR_ASSERT(a_div_unit_one_owner, !(ex1_own_q && ex2_own_q && ex1_engine == ex2_engine_q))
  `COR_ASSERT(a_div_unit_settled_done,
              ex2_own_q && settled_q[ex2_engine_q] && !ex2_skip_i |-> state[ex2_engine_q] == DIV_DONE)
  `COR_ASSERT_KNOWN(a_div_unit_control_known,
                    {ex1_own_q, ex2_own_q, ex2_engine_q, settled_q, restarted_q, keep_valid_q})

endmodule
