// Divider engines and kept result of one lane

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

    // Divide of the EX1 group
    input logic  ex1_div_i,
    input op_e   ex1_op_i,
    input word_t ex1_a_i,
    input word_t ex1_b_i,
    // The slot address is word aligned, so its two low bits carry the operation in the tag.
    /* verilator lint_off UNUSEDSIGNAL */
    input word_t ex1_where_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  ex1_second_i,
    input logic  ex1_block_i,
    input logic  ex1_leave_i,
    input logic  kill_ex1_i,

    // Divide of the EX2 group
    input  logic  hold_ex2_i,
    input  logic  kill_ex2_i,
    input  logic  ex2_checked_i,
    input  logic  ex2_skip_i,
    output logic  ex2_div_o,
    output logic  ex2_done_o,
    output logic  ex2_wait_o,
    output word_t ex2_result_o,

    // Partner lane of a checked pair
    input logic  peer_done_i,
    input word_t peer_result_i,

    // Replay
    input logic withhold_i
);

  // Engine ownership
  logic                                            ex1_own_q;
  logic                                            ex1_reused_q;
  logic                                            ex2_own_q;
  div_engine_t                                     ex2_engine_q;
  logic                                            ex2_reused_q;
  logic                                            restarted_q;
  div_engine_t                                     ex1_engine;
  logic                                            ex1_go;
  logic                                            ex1_takes;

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

  // Tags of the running divides and the kept results
  div_tag_t                                        ex1_tag;
  div_tag_t                      [DIV_ENGINES-1:0] pending_q;
  div_keep_t                     [DIV_ENGINES-1:0] keep_q;
  logic                          [DIV_ENGINES-1:0] keep_valid_q;
  logic                          [DIV_ENGINES-1:0] keep_reusable_q;
  logic                          [DIV_ENGINES-1:0] keep_hit;
  logic                                            hit;
  word_t                                           hit_result;

  // Restart from the pending tag
  // Only the corrected data is used, an error here just costs the recomputation.
  /* verilator lint_off UNUSEDSIGNAL */
  cor_secded_pkg::secded32_res_t                   restart_where;
  cor_secded_pkg::secded32_res_t                   restart_a;
  cor_secded_pkg::secded32_res_t                   restart_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            restart;
  logic                                            ex2_done;
  logic                                            lost;
  logic                                            compare_fail;
  div_state_e                                      ex2_state;
  logic                                            write_keep;

  assign ex1_engine = div_engine_t'(ex1_second_i);
  assign ex1_go = ex1_div_i && !ex1_own_q && !ex1_block_i && !kill_ex1_i;
  assign ex1_takes = ex1_go || ex1_own_q;

  // Encode the tag of the EX1 divide
  assign ex1_tag.where_cw = cor_secded_pkg::secded39_encode(
      {ex1_where_i[XLEN-1:2], div_kind(ex1_op_i)}
  );
  assign ex1_tag.a_cw = cor_secded_pkg::secded39_encode(ex1_a_i);
  assign ex1_tag.b_cw = cor_secded_pkg::secded39_encode(ex1_b_i);

  // Look the tag up among the kept results
  // A flip in a kept tag makes the codewords differ, so it costs a recomputation and never
  // reuses a wrong result.
  always_comb begin
    hit = 1'b0;
    hit_result = '0;
    for (int e = 0; e < DIV_ENGINES; e++) begin
      // A corrected error in the kept result needs no report, the data is used as corrected
      /* verilator lint_off UNUSEDSIGNAL */
      cor_secded_pkg::secded32_res_t kept;
      /* verilator lint_on UNUSEDSIGNAL */
      kept = cor_secded_pkg::secded39_check(keep_q[e].result_cw);
      keep_hit[e] = keep_valid_q[e] && keep_reusable_q[e] && keep_q[e].tag == ex1_tag
                    && !kept.fatal;
      if (keep_hit[e] && !hit) begin
        hit = 1'b1;
        hit_result = kept.data;
      end
    end
  end

  // Read the operands of a restart back from the pending tag
  assign restart_where = cor_secded_pkg::secded39_check(pending_q[ex2_engine_q].where_cw);
  assign restart_a = cor_secded_pkg::secded39_check(pending_q[ex2_engine_q].a_cw);
  assign restart_b = cor_secded_pkg::secded39_check(pending_q[ex2_engine_q].b_cw);

  // Compare with the partner when both results are ready
  assign ex2_state = state[ex2_engine_q];
  assign ex2_done = ex2_own_q && ex2_state == DIV_DONE;
  assign lost = ex2_own_q && ex2_state == DIV_IDLE;
  assign compare_fail = ex2_done && ex2_checked_i && peer_done_i
                        && result[ex2_engine_q] != peer_result_i;
  assign restart = !ex2_skip_i && (lost || (compare_fail && !restarted_q && !kill_ex2_i));

  // Drive the engines
  for (genvar e = 0; e < DIV_ENGINES; e++) begin : gen_engine
    logic ex1_owns;
    logic ex2_owns;

    assign ex1_owns = ex1_own_q && ex1_engine == div_engine_t'(e);
    assign ex2_owns = ex2_own_q && ex2_engine_q == div_engine_t'(e);

    assign start[e] = (ex1_go && !hit && ex1_engine == div_engine_t'(e))
                      || (ex2_owns && restart && !kill_ex2_i);
    assign preload[e] = ex1_go && hit && ex1_engine == div_engine_t'(e);
    assign abort[e] = (ex1_owns && kill_ex1_i) || (ex2_owns && kill_ex2_i);
    assign release_engine[e] = ex2_owns && !hold_ex2_i && !kill_ex2_i;

    assign engine_op[e] = (ex2_owns && restart) ? div_op(restart_where.data[1:0]) : ex1_op_i;
    assign engine_a[e] = (ex2_owns && restart) ? restart_a.data : ex1_a_i;
    assign engine_b[e] = (ex2_owns && restart) ? restart_b.data : ex1_b_i;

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

    // Hold the tag of the running divide
    always_ff @(posedge clk_i) begin
      if (ex1_go && ex1_engine == div_engine_t'(e)) begin
        pending_q[e] <= ex1_tag;
      end
    end
  end

  // Track which group owns an engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_own_q    <= 1'b0;
      ex1_reused_q <= 1'b0;
    end else begin
      ex1_own_q <= ex1_takes && !ex1_leave_i && !kill_ex1_i;
      if (ex1_go) begin
        ex1_reused_q <= hit;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_own_q    <= 1'b0;
      ex2_engine_q <= '0;
      ex2_reused_q <= 1'b0;
      restarted_q  <= 1'b0;
    end else if (kill_ex2_i) begin
      ex2_own_q <= 1'b0;
    end else if (!hold_ex2_i) begin
      ex2_own_q    <= ex1_leave_i && ex1_takes;
      ex2_engine_q <= ex1_engine;
      ex2_reused_q <= ex1_go ? hit : ex1_reused_q;
      restarted_q  <= 1'b0;
    end else if (restart) begin
      ex2_reused_q <= 1'b0;
      restarted_q  <= restarted_q || compare_fail;
    end
  end

  // Keep a fresh result that passed the compare until an older one is needed no more
  assign write_keep = release_engine[ex2_engine_q] && ex2_done && !ex2_reused_q && !compare_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_valid_q    <= '0;
      keep_reusable_q <= '0;
    end else begin
      for (int e = 0; e < DIV_ENGINES; e++) begin
        if (write_keep && ex2_engine_q == div_engine_t'(e)) begin
          keep_valid_q[e]    <= 1'b1;
          keep_reusable_q[e] <= 1'b0;
        end else if (withhold_i) begin
          keep_reusable_q[e] <= keep_valid_q[e];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DIV_ENGINES; e++) begin
      if (write_keep && ex2_engine_q == div_engine_t'(e)) begin
        keep_q[e].tag       <= pending_q[e];
        keep_q[e].result_cw <= cor_secded_pkg::secded39_encode(result[e]);
      end
    end
  end

  // EX2 view
  // A partner that restarts holds the group through its own wait, because the hold is shared.
  assign ex2_div_o = ex2_own_q;
  assign ex2_done_o = ex2_done;
  // A divide behind an older slot's exception will not commit, so its group does not wait.
  // The wait leaves out the kill, which flushes the group anyway, to keep the rollback's kill
  // out of the pipeline holds.
  assign ex2_wait_o   = ex2_own_q && !ex2_skip_i
                        && (!ex2_done || lost || (compare_fail && !restarted_q));
  assign ex2_result_o = result[ex2_engine_q];

  `COR_ASSERT(a_div_unit_leave_started, ex1_div_i && ex1_leave_i |-> ex1_takes)
  `COR_ASSERT(a_div_unit_engine_free,
              ex1_go |-> state[ex1_engine] == DIV_IDLE || release_engine[ex1_engine])
  `COR_ASSERT(a_div_unit_no_leave_busy, ex2_own_q && !hold_ex2_i && !kill_ex2_i |-> !ex2_wait_o)
  `COR_ASSERT(a_div_unit_one_owner, !(ex1_own_q && ex2_own_q && ex1_engine == ex2_engine_q))
  `COR_ASSERT_KNOWN(a_div_unit_control_known, {ex1_own_q, ex2_own_q, ex2_engine_q, restarted_q})

endmodule
