// DTCM scrub sequencer

module cor_lsu_scrub
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter int unsigned NUM_MEM = 2,
    parameter int unsigned DEPTH   = 4
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic step_i,
    input logic replay_window_i,

    // Words that loads saw with a correctable error
    input logic   [NUM_MEM-1:0] report_i,
    input waddr_t [NUM_MEM-1:0] report_waddr_i,

    // Word that a DMA read saw with a correctable error
    input logic   dma_report_i,
    input waddr_t dma_report_waddr_i,

    // Bank side
    output logic     [NUM_BANKS-1:0] scrub_req_o,
    output logic     [NUM_BANKS-1:0] cont_req_o,
    output logic     [NUM_BANKS-1:0] reserved_o,
    input  logic     [NUM_BANKS-1:0] start_gnt_i,
    input  logic     [NUM_BANKS-1:0] cont_gnt_i,
    input  cw32_t    [NUM_BANKS-1:0] rdata_i,
    output bank_op_t                 op_o
);

  `include "cor_assert.svh"

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_CHECK,
    SCRUB_WRITE
  } scrub_state_e;

  scrub_state_e state_q;
  scrub_state_e state_d;
  waddr_t waddr_q;
  cw32_t fixed_q;
  bank_t bank_q;

  // Newest report on top, the oldest falls off a full stack
  logic [DEPTH-1:0] stack_valid_q;
  logic [DEPTH-1:0] stack_valid_d;
  waddr_t stack_waddr_q[DEPTH];
  waddr_t stack_waddr_d[DEPTH];
  logic fresh_q;
  logic fresh_d;

  bank_t top_bank;
  logic want;
  logic started;
  cor_secded_pkg::secded32_res_t res;

  assign top_bank = stack_waddr_q[0][BANK_W-1:0];

  // Only the word just reported may start inside a replay window
  assign want    = state_q == SCRUB_IDLE && step_i && stack_valid_q[0]
                && (!replay_window_i || fresh_q);
  assign started = want && start_gnt_i[top_bank];

  always_comb begin
    scrub_req_o = '0;
    if (want) begin
      scrub_req_o[top_bank] = 1'b1;
    end
  end

  // Pop the started word, then push new reports that are not already queued
  // Reports are compared with the stack before the pop, which keeps the bank grant out of the
  // compare. A report of the word that starts now is dropped, because that scrub reads it.
  // A DMA report never sets the fresh flag, so it never starts inside a replay window, and it
  // waits for no place: it is dropped while a load's word waits on top, and the next read of
  // the word reports it again
  always_comb begin
    logic dup;
    logic dma_dup;
    stack_valid_d = stack_valid_q;
    stack_waddr_d = stack_waddr_q;
    fresh_d       = fresh_q;
    if (started) begin
      for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
        stack_valid_d[i] = stack_valid_q[i+1];
        stack_waddr_d[i] = stack_waddr_q[i+1];
      end
      stack_valid_d[DEPTH-1] = 1'b0;
      fresh_d                = 1'b0;
    end
    dma_dup = state_q != SCRUB_IDLE && waddr_q == dma_report_waddr_i;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      dma_dup |= stack_valid_q[i] && stack_waddr_q[i] == dma_report_waddr_i;
    end
    if (dma_report_i && !dma_dup && !fresh_q && report_i == '0) begin
      for (int unsigned i = DEPTH - 1; i > 0; i--) begin
        stack_valid_d[i] = stack_valid_d[i-1];
        stack_waddr_d[i] = stack_waddr_d[i-1];
      end
      stack_valid_d[0] = 1'b1;
      stack_waddr_d[0] = dma_report_waddr_i;
    end
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      dup = state_q != SCRUB_IDLE && waddr_q == report_waddr_i[m];
      for (int unsigned i = 0; i < DEPTH; i++) begin
        dup |= stack_valid_q[i] && stack_waddr_q[i] == report_waddr_i[m];
      end
      for (int unsigned older = 0; older < m; older++) begin
        dup |= report_i[older] && report_waddr_i[older] == report_waddr_i[m];
      end
      if (report_i[m] && !dup) begin
        for (int unsigned i = DEPTH - 1; i > 0; i--) begin
          stack_valid_d[i] = stack_valid_d[i-1];
          stack_waddr_d[i] = stack_waddr_d[i-1];
        end
        stack_valid_d[0] = 1'b1;
        stack_waddr_d[0] = report_waddr_i[m];
        fresh_d          = 1'b1;
      end
    end
  end

  // Write back only if the fresh word still shows a correctable error
  assign res = cor_secded_pkg::dtcm_check(rdata_i[bank_q], waddr_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SCRUB_IDLE: begin
        if (started) begin
          state_d = SCRUB_CHECK;
        end
      end
      SCRUB_CHECK: begin
        if (step_i) begin
          state_d = (res.err && !res.fatal) ? SCRUB_WRITE : SCRUB_IDLE;
        end
      end
      SCRUB_WRITE: begin
        if (cont_gnt_i[bank_q]) begin
          state_d = SCRUB_IDLE;
        end
      end
      default: state_d = SCRUB_IDLE;
    endcase
  end

  // Hold state, bank and word address three times, because a flip there would write a bank
  logic [$bits(scrub_state_e)-1:0] state_vote;

  cor_tmr_hold #(
      .WIDTH($bits(scrub_state_e)),
      .RESET(SCRUB_IDLE)
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (state_d),
      .q_o   (state_vote)
  );

  assign state_q = scrub_state_e'(state_vote);

  cor_tmr_hold #(
      .WIDTH(BANK_W + MAX_WADDR_W)
  ) u_target (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (started),
      .d_i   ({top_bank, stack_waddr_q[0]}),
      .q_o   ({bank_q, waddr_q})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stack_valid_q <= '0;
      fresh_q       <= 1'b0;
    end else begin
      stack_valid_q <= stack_valid_d;
      fresh_q       <= fresh_d;
    end
  end

  always_ff @(posedge clk_i) begin
    stack_waddr_q <= stack_waddr_d;
    if (state_q == SCRUB_CHECK && step_i) begin
      fixed_q <= cor_secded_pkg::dtcm_encode(res.data, waddr_q);
    end
  end

  // Bank operation
  always_comb begin
    cont_req_o = '0;
    reserved_o = '0;
    op_o       = '0;
    if (state_q != SCRUB_IDLE) begin
      reserved_o[bank_q] = 1'b1;
    end
    if (state_q == SCRUB_WRITE && step_i) begin
      cont_req_o[bank_q] = 1'b1;
      op_o.we            = 1'b1;
      op_o.waddr         = waddr_q;
      op_o.wdata         = fixed_q;
    end else if (started) begin
      op_o.waddr = stack_waddr_q[0];
    end
  end

  `COR_ASSERT(write_granted, state_q == SCRUB_WRITE && step_i |-> cont_gnt_i[bank_q])

endmodule
