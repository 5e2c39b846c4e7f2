// Triplicated register with a voter

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_tmr_reg #(
    parameter int unsigned WIDTH = 32,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             err_o
);

  localparam int unsigned NUM_COPIES = 3;

  (* keep *) logic [NUM_COPIES-1:0][WIDTH-1:0] copy_q;

  // Load every copy each cycle, so a flipped copy is rewritten from the vote at the next edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= {NUM_COPIES{RESET_VALUE}};
    end else begin
      copy_q <= {NUM_COPIES{d_i}};
    end
  end

  // Vote bit by bit
  assign q_o   = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);
  assign err_o = (copy_q[0] != copy_q[1]) || (copy_q[0] != copy_q[2]);

  `COR_ASSERT_KNOWN(a_vote_known, q_o)

endmodule
