// Store-buffer drain sequencer

module cor_lsu_drain
  import cor_pkg::*;
  import cor_lsu_pkg::*;
(
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic step_i,
    input logic await_i,

    // Head of the store buffer
    input  logic   head_ready_i,
    input  logic   head_lost_i,
    input  waddr_t head_waddr_i,
    input  strb_t  head_strb_i,
    input  cw32_t  head_data_i,
    output logic   pop_o,

    // Bank side
    output logic     [NUM_BANKS-1:0] await_req_o,
    output logic     [NUM_BANKS-1:0] drain_req_o,
    output logic     [NUM_BANKS-1:0] cont_req_o,
    output logic     [NUM_BANKS-1:0] reserved_o,
    input  logic     [NUM_BANKS-1:0] start_gnt_i,
    input  logic     [NUM_BANKS-1:0] cont_gnt_i,
    input  cw32_t    [NUM_BANKS-1:0] rdata_i,
    output bank_op_t                 op_o
);

  `include "cor_assert.svh"

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_MERGE,
    DRAIN_WRITE
  } drain_state_e;

  drain_state_e state_q;
  drain_state_e state_d;
  waddr_t waddr_q;
  cw32_t merged_q;
  cw32_t merged_d;
  bank_t head_bank;
  bank_t bank_q;
  logic full_word;
  logic want;
  logic started;
  // The correctable flag is not needed, a corrected word is simply rewritten.
  /* verilator lint_off UNUSEDSIGNAL */
  cor_secded_pkg::secded32_res_t new_res;
  cor_secded_pkg::secded32_res_t old_res;
  /* verilator lint_on UNUSEDSIGNAL */
  cw32_t full_cw;

  assign head_bank = head_waddr_i[BANK_W-1:0];
  assign full_word = head_strb_i == '1;
  assign new_res = cor_secded_pkg::secded39_check(head_data_i);

  // Drain in order, read-modify-writes included
  // A replay window does not hold the drain back. Loads are granted over a reserved bank, so
  // a read-modify-write delays a replayed load by its one write cycle at most, while a replayed
  // bundle that serializes or finds the buffer full waits for the drain.
  assign want = state_q == DRAIN_IDLE && step_i && head_ready_i && !head_lost_i;

  always_comb begin
    await_req_o = '0;
    drain_req_o = '0;
    if (want) begin
      await_req_o[head_bank] = await_i;
      drain_req_o[head_bank] = !await_i;
    end
  end

  assign started = want && start_gnt_i[head_bank];

  // Full words are written at once, an uncorrectable entry stays uncorrectable
  assign full_cw = cor_secded_pkg::dtcm_encode(
      new_res.data, head_waddr_i
  ) ^ (new_res.fatal ? POISON : '0);

  // Merge the new bytes over the corrected old word
  assign old_res = cor_secded_pkg::dtcm_check(rdata_i[bank_q], waddr_q);
  assign merged_d = cor_secded_pkg::dtcm_encode(
      merge_bytes(old_res.data, new_res.data, head_strb_i), waddr_q
  ) ^ ((old_res.fatal || new_res.fatal) ? POISON : '0);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DRAIN_IDLE: begin
        if (started && !full_word) begin
          state_d = DRAIN_MERGE;
        end
      end
      DRAIN_MERGE: begin
        if (step_i) begin
          state_d = DRAIN_WRITE;
        end
      end
      DRAIN_WRITE: begin
        if (cont_gnt_i[bank_q]) begin
          state_d = DRAIN_IDLE;
        end
      end
      default: state_d = DRAIN_IDLE;
    endcase
  end

  // Hold state, bank and word address three times, because a flip there would write a bank
  logic [$bits(drain_state_e)-1:0] state_vote;

  cor_tmr_hold #(
      .WIDTH($bits(drain_state_e)),
      .RESET(DRAIN_IDLE)
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (state_d),
      .q_o   (state_vote)
  );

  assign state_q = drain_state_e'(state_vote);

  cor_tmr_hold #(
      .WIDTH(BANK_W + MAX_WADDR_W)
  ) u_target (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (started),
      .d_i   ({head_bank, head_waddr_i}),
      .q_o   ({bank_q, waddr_q})
  );

  always_ff @(posedge clk_i) begin
    if (state_q == DRAIN_MERGE && step_i) begin
      merged_q <= merged_d;
    end
  end

  // Bank operation
  always_comb begin
    cont_req_o = '0;
    reserved_o = '0;
    op_o       = '0;
    if (state_q != DRAIN_IDLE) begin
      reserved_o[bank_q] = 1'b1;
    end
    if (state_q == DRAIN_WRITE && step_i) begin
      cont_req_o[bank_q] = 1'b1;
      op_o.we            = 1'b1;
      op_o.waddr         = waddr_q;
      op_o.wdata         = merged_q;
    end else if (started) begin
      op_o.we    = full_word;
      op_o.waddr = head_waddr_i;
      op_o.wdata = full_cw;
    end
  end

  // Entries whose address was lost leave without a write
  assign pop_o = (started && full_word) || (state_q == DRAIN_WRITE && cont_gnt_i[bank_q])
              || (state_q == DRAIN_IDLE && step_i && head_ready_i && head_lost_i);

  `COR_ASSERT(write_is_head, state_q != DRAIN_IDLE |-> head_waddr_i == waddr_q)
  `COR_ASSERT(head_stays_ready, state_q != DRAIN_IDLE |-> head_ready_i)
  `COR_ASSERT(write_granted, state_q == DRAIN_WRITE && step_i |-> cont_gnt_i[bank_q])
  `COR_ASSERT(pop_on_step, pop_o |-> step_i)

endmodule
