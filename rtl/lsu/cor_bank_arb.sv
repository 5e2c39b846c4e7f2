// DTCM bank arbiter

module cor_bank_arb #(
    parameter int unsigned NUM_MEM = 2,
    parameter int unsigned DMA_AGE_LIMIT = 16
) (
    input  logic               clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               step_i,
    input  logic               replay_window_i,
    input  logic               reserved_i,
    input  logic               cont_i,
    input  logic               await_i,
    input  logic [NUM_MEM-1:0] load_i,
    input  logic               scrub_i,
    input  logic               drain_i,
    input  logic               dma_i,
    output logic               cont_gnt_o,
    output logic               await_gnt_o,
    output logic [NUM_MEM-1:0] load_gnt_o,
    output logic               scrub_gnt_o,
    output logic               drain_gnt_o,
    output logic               dma_gnt_o
);

  `include "cor_assert.svh"

  localparam int unsigned AGE_W = $clog2(DMA_AGE_LIMIT + 1);

  logic [AGE_W-1:0] dma_age_q;
  logic [AGE_W-1:0] dma_age_d;
  logic dma_ok;
  logic dma_aged;
  logic start_ok;
  logic taken;

  // Starts of writes wait for a reserved bank, reads do not
  assign start_ok = step_i && !reserved_i;
  assign dma_ok   = start_ok && dma_i && !replay_window_i;
  assign dma_aged = dma_ok && dma_age_q == AGE_W'(DMA_AGE_LIMIT);

  // Grant in fixed order, aged DMA ahead of core loads
  always_comb begin
    cont_gnt_o  = 1'b0;
    await_gnt_o = 1'b0;
    load_gnt_o  = '0;
    scrub_gnt_o = 1'b0;
    drain_gnt_o = 1'b0;
    dma_gnt_o   = 1'b0;
    taken       = 1'b0;
    if (step_i && cont_i) begin
      cont_gnt_o = 1'b1;
      taken      = 1'b1;
    end else if (start_ok && await_i) begin
      await_gnt_o = 1'b1;
      taken       = 1'b1;
    end else if (dma_aged) begin
      dma_gnt_o = 1'b1;
      taken     = 1'b1;
    end
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (!taken && step_i && load_i[m]) begin
        load_gnt_o[m] = 1'b1;
        taken         = 1'b1;
      end
    end
    if (!taken && start_ok && scrub_i) begin
      scrub_gnt_o = 1'b1;
    end else if (!taken && start_ok && drain_i) begin
      drain_gnt_o = 1'b1;
    end else if (!taken && dma_ok) begin
      dma_gnt_o = 1'b1;
    end
  end

  // Age a waiting DMA request
  always_comb begin
    dma_age_d = dma_age_q;
    if (!dma_i || dma_gnt_o) begin
      dma_age_d = '0;
    end else if (step_i && dma_age_q != AGE_W'(DMA_AGE_LIMIT)) begin
      dma_age_d = dma_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_age_q <= '0;
    end else begin
      dma_age_q <= dma_age_d;
    end
  end

  `COR_ASSERT(one_grant, $onehot0({cont_gnt_o, await_gnt_o, load_gnt_o, scrub_gnt_o, drain_gnt_o,
                                   dma_gnt_o}))
  `COR_ASSERT(
      no_grant_off_step,
      !step_i |-> !(|{cont_gnt_o, await_gnt_o, load_gnt_o, scrub_gnt_o, drain_gnt_o, dma_gnt_o}))
  `COR_ASSERT(cont_always_served, step_i && cont_i |-> cont_gnt_o)
  `COR_ASSERT(no_start_in_reserved,
              reserved_i |-> !(await_gnt_o || scrub_gnt_o || drain_gnt_o || dma_gnt_o))

  // Count the steps a DMA request has waited
`ifndef SYNTHESIS
  logic [AGE_W:0] dma_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_wait_q <= '0;
    end else if (!dma_i || dma_gnt_o) begin
      dma_wait_q <= '0;
    end else if (step_i && dma_wait_q <= (AGE_W + 1)'(DMA_AGE_LIMIT)) begin
      dma_wait_q <= dma_wait_q + 1'b1;
    end
  end
`endif

  `COR_ASSERT(grant_asked,
              ({cont_gnt_o, await_gnt_o, load_gnt_o, scrub_gnt_o, drain_gnt_o, dma_gnt_o}
               & ~{cont_i, await_i, load_i, scrub_i, drain_i, dma_i}) == '0)
  `COR_ASSERT(dma_aged_first, dma_i && dma_wait_q >= (AGE_W + 1)'(DMA_AGE_LIMIT) && step_i
                              && !reserved_i && !cont_i && !await_i && !replay_window_i
                              |-> dma_gnt_o)
  `COR_ASSERT(dma_outside_replay, dma_gnt_o |-> !replay_window_i && !reserved_i)

endmodule
