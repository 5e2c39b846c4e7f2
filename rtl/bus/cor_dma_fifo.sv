// DMA queue with voted pointers

module cor_dma_fifo #(
    parameter  int unsigned DEPTH  = 2,
    parameter  type         T      = logic,
    // Upper bits of each entry that are held three times and voted on the way out
    parameter  int unsigned VOTE_W = 0,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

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
  localparam int unsigned ENTRY_W = $bits(T);
  localparam int unsigned COPY_W = (VOTE_W > 0) ? VOTE_W : 1;

  T entries_q[DEPTH];
  T head_entry;
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [CNT_W-1:0] count;
  logic [PTR_W-1:0] head_d;
  logic [PTR_W-1:0] tail_d;
  logic [CNT_W-1:0] count_d;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_d  = pop_i ? next_ptr(head) : head;
  assign tail_d  = push_i ? next_ptr(tail) : tail;
  assign count_d = count + CNT_W'(push_i) - CNT_W'(pop_i);

  // Hold the pointers three times, because a flipped pointer would hand an old beat to the TCM
  // a second time, with its parity intact
  cor_tmr_hold #(
      .WIDTH(2 * PTR_W + CNT_W)
  ) u_pointers (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({head_d, tail_d, count_d}),
      .q_o   ({head, tail, count})
  );

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[tail] <= data_i;
    end
  end

  assign head_entry = entries_q[head];

  // Keep two more copies of the voted fields and take the majority of the three
  if (VOTE_W > 0) begin : gen_vote
    logic [COPY_W-1:0] data_voted;
    logic [COPY_W-1:0] spare_q[2][DEPTH];
    logic [COPY_W-1:0] first;
    logic [COPY_W-1:0] second;
    logic [COPY_W-1:0] third;

    assign data_voted = COPY_W'(data_i >> (ENTRY_W - COPY_W));

    always_ff @(posedge clk_i) begin
      if (push_i) begin
        spare_q[0][tail] <= data_voted;
        spare_q[1][tail] <= data_voted;
      end
    end

    always_comb begin
      logic [ENTRY_W-1:0] head_bits;
      head_bits = head_entry;
      first = head_bits[ENTRY_W-1-:COPY_W];
      second = spare_q[0][head];
      third = spare_q[1][head];
      head_bits[ENTRY_W-1-:COPY_W] = (first & second) | (second & third) | (first & third);
      data_o = T'(head_bits);
    end
  end else begin : gen_plain
    assign data_o = head_entry;
  end

  assign valid_o = count != '0;
  assign full_o  = count == CNT_W'(DEPTH);
  assign count_o = count;

  `COR_ASSERT(no_push_when_full, push_i |-> !full_o)
  `COR_ASSERT(no_pop_when_empty, pop_i |-> valid_o)
  `COR_ASSERT(count_in_range, count <= CNT_W'(DEPTH))
  `COR_STATIC_ASSERT(gen_vote_width, VOTE_W <= ENTRY_W, "cor_dma_fifo: VOTE_W wider than an entry")

endmodule
