// Reset synchronizer

module cor_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic block_o
);

  `include "cor_assert.svh"

  localparam int unsigned COPIES = 3;

  // Two synchronizer stages, then the reset flop, each held three times
  // None of these flops is reset, because the assertion must be timed by clk_i like data. The
  // pin must therefore stay low for at least four edges with the clock running. The copies are
  // voted so that one upset never resets the domain.
  (* keep *) logic [COPIES-1:0][1:0] sync_q;
  (* keep *) logic [COPIES-1:0] rst_q;
  logic [COPIES-1:0] stage;
  logic stage_vote;

  always_ff @(posedge clk_i) begin
    for (int unsigned copy = 0; copy < COPIES; copy++) begin
      sync_q[copy] <= {sync_q[copy][0], rst_ni};
      rst_q[copy]  <= sync_q[copy][1];
    end
  end

  // Vote the second stage and the reset flops
  always_comb begin
    for (int unsigned copy = 0; copy < COPIES; copy++) begin
      stage[copy] = sync_q[copy][1];
    end
  end

  assign stage_vote = (stage[0] & stage[1]) | (stage[1] & stage[2]) | (stage[0] & stage[2]);
  assign rst_no     = (rst_q[0] & rst_q[1]) | (rst_q[1] & rst_q[2]) | (rst_q[0] & rst_q[2]);

  // Block one cycle ahead of the reset, and release with it
  assign block_o    = !stage_vote || !rst_no;

  // Check that the block leads and covers the reset
  `COR_ASSERT_NORESET(block_leads_reset, !block_o |=> rst_no)
  `COR_ASSERT_NORESET(block_covers_reset, !rst_no |-> block_o)

endmodule
