// Reset synchronizer

module cor_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic block_o
);

  `include "cor_assert.svh"

  // Two synchronizer stages, then the reset flop
  // None of these flops is reset, because the assertion must be timed by clk_i like data. The
  // pin must therefore stay low for at least four edges with the clock running.
  logic [1:0] sync_q;
  logic       rst_q;

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[0], rst_ni};
    rst_q  <= sync_q[1];
  end

  assign rst_no  = rst_q;

  // Block one cycle ahead of the reset, and release with it
  assign block_o = !sync_q[1] || !rst_q;

  // Check that the block leads the reset by one cycle
  `COR_ASSERT(block_leads_reset, $fell(rst_no) |-> $past(block_o), clk_i, 1'b1)
  `COR_ASSERT(block_covers_reset, !rst_no |-> block_o, clk_i, 1'b1)

endmodule
