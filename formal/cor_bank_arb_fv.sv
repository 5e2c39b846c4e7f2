// Bank arbiter proof harness

module cor_bank_arb_fv #(
    parameter int unsigned NUM_MEM = 2,
    parameter int unsigned DMA_AGE_LIMIT = 16
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               step_i,
    input logic               replay_window_i,
    input logic               reserved_i,
    input logic               cont_i,
    input logic               await_i,
    input logic [NUM_MEM-1:0] load_i,
    input logic               scrub_i,
    input logic               drain_i,
    input logic               dma_i
);

  localparam int unsigned NUM_REQ = NUM_MEM + 5;
  localparam int unsigned WAIT_W = $clog2(DMA_AGE_LIMIT + 2);

  logic               cont_gnt;
  logic               await_gnt;
  logic [NUM_MEM-1:0] load_gnt;
  logic               scrub_gnt;
  logic               drain_gnt;
  logic               dma_gnt;

  cor_bank_arb #(
      .NUM_MEM      (NUM_MEM),
      .DMA_AGE_LIMIT(DMA_AGE_LIMIT)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_i         (step_i),
      .replay_window_i(replay_window_i),
      .reserved_i     (reserved_i),
      .cont_i         (cont_i),
      .await_i        (await_i),
      .load_i         (load_i),
      .scrub_i        (scrub_i),
      .drain_i        (drain_i),
      .dma_i          (dma_i),
      .cont_gnt_o     (cont_gnt),
      .await_gnt_o    (await_gnt),
      .load_gnt_o     (load_gnt),
      .scrub_gnt_o    (scrub_gnt),
      .drain_gnt_o    (drain_gnt),
      .dma_gnt_o      (dma_gnt)
  );

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
  end

  // Count the steps a DMA request has waited
  logic [WAIT_W-1:0] dma_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_wait_q <= '0;
    end else if (!dma_i || dma_gnt) begin
      dma_wait_q <= '0;
    end else if (step_i && dma_wait_q != WAIT_W'(DMA_AGE_LIMIT + 1)) begin
      dma_wait_q <= dma_wait_q + 1'b1;
    end
  end

  logic [NUM_REQ-1:0] grants;
  logic [NUM_REQ-1:0] requests;
  logic               bank_free;

  assign grants = {cont_gnt, await_gnt, load_gnt, scrub_gnt, drain_gnt, dma_gnt};
  assign requests = {cont_i, await_i, load_i, scrub_i, drain_i, dma_i};
  assign bank_free = step_i && !reserved_i && !cont_i && !await_i && !replay_window_i;

  // Grant the bank to one requester, and only to one that asks
  always_comb begin
    if (rst_ni) begin
      one_owner : assert ((grants & (grants - 1'b1)) == '0);
      grant_asked : assert ((grants & ~requests) == '0);
      grant_on_step : assert (step_i || grants == '0);
    end
  end

  // Grant a DMA request that has waited its age limit at the next free step
  always_comb begin
    if (rst_ni) begin
      dma_aged_first :
      assert (!(dma_i && dma_wait_q >= WAIT_W'(DMA_AGE_LIMIT) && bank_free) || dma_gnt);
    end
  end

  // Keep DMA out of a replay window and a reserved bank
  always_comb begin
    if (rst_ni) begin
      dma_outside_replay : assert (!(dma_gnt && (replay_window_i || reserved_i)));
    end
  end

  // Reach an aged DMA grant
  always_comb begin
    if (rst_ni) begin
      reach_aged_dma : cover (dma_gnt && dma_wait_q >= WAIT_W'(DMA_AGE_LIMIT) && load_i != '0);
    end
  end

endmodule
