// Triplicated register with a voter

module cor_tmr_hold #(
    parameter int unsigned             WIDTH = 1,
    parameter logic        [WIDTH-1:0] RESET = '0
) (
    input  logic             clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  `include "cor_assert.svh"

  localparam int unsigned COPIES = 3;

  (* keep *) logic [COPIES-1:0][WIDTH-1:0] copies_q;
  logic [WIDTH-1:0] next;

  // Vote bit by bit
  assign q_o  = (copies_q[0] & copies_q[1]) | (copies_q[1] & copies_q[2])
             | (copies_q[0] & copies_q[2]);

  // Rewrite every copy from the vote when not loaded, so a flipped copy heals in one cycle
  assign next = en_i ? d_i : q_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copies_q <= {COPIES{RESET}};
    end else begin
      copies_q <= {COPIES{next}};
    end
  end

  `COR_ASSERT_KNOWN(vote_known, q_o)

endmodule
