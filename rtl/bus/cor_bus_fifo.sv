// Small flop FIFO for bus channels

module cor_bus_fifo #(
    parameter  int unsigned DEPTH = 2,
    parameter  type         T     = logic,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic push_i,
    input  T     data_i,
    output logic full_o,

    input  logic pop_i,
    output T     data_o,
    output logic valid_o,

    output logic [CNT_W-1:0] count_o
);

  `include "cor_assert.svh"

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T entries_q[DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [CNT_W-1:0] count_q;

  // Advance a pointer around the ring
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= next_ptr(tail_q);
      end
      if (pop_i) begin
        head_q <= next_ptr(head_q);
      end
      count_q <= count_q + CNT_W'(push_i) - CNT_W'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[tail_q] <= data_i;
    end
  end

  assign data_o  = entries_q[head_q];
  assign valid_o = count_q != '0;
  assign full_o  = count_q == CNT_W'(DEPTH);
  assign count_o = count_q;

  `COR_ASSERT(no_push_when_full, push_i |-> !full_o)
  `COR_ASSERT(no_pop_when_empty, pop_i |-> valid_o)
  `COR_ASSERT(count_in_range, count_q <= CNT_W'(DEPTH))

endmodule
