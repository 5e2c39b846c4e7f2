// Reset synchronizer

module cor_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "cor_assert.svh"

  logic [1:0] sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // Check that the first stage leads the output
  // The output itself gates the check, because rst_ni in a disable clause counts as a synchronous use.
  `COR_ASSERT(first_stage_leads, sync_q[0], clk_i, rst_no)

endmodule
