// Operand bypass select

`include "cor_assert.svh"

module cor_fwd_pick
  import cor_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_SRC   = 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  reg_t                               reg_i,
    input  logic                               shadow_side_i,
    input  fwd_t  [NUM_SRC-1:0][NUM_LANES-1:0] views_i,
    input  word_t                              fallback_i,
    output word_t                              data_o,
    output logic                               hit_o,
    output logic                               stale_o
);

  logic [NUM_SRC-1:0][NUM_LANES-1:0] match;
  logic [NUM_SRC-1:0][NUM_LANES-1:0] win;
  logic [NUM_SRC-1:0] src_hit;
  word_t [NUM_SRC-1:0] src_data;
  logic [NUM_SRC-1:0] src_ready;

  // Match writers of this side
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        match[src][lane] = views_i[src][lane].valid && views_i[src][lane].rd_we
                           && views_i[src][lane].rd == reg_i && reg_i != '0
                           && (shadow_side_i
                               ? (views_i[src][lane].role == ROLE_SHADOW
                                  || (views_i[src][lane].role == ROLE_MAIN
                                      && !views_i[src][lane].checked))
                               : views_i[src][lane].role == ROLE_MAIN);
      end
    end
  end

  // Pick the highest slot of each source
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        win[src][lane] = match[src][lane];
        for (int other = 0; other < NUM_LANES; other++) begin
          if (other != lane && match[src][other]
              && views_i[src][other].slot > views_i[src][lane].slot) begin
            win[src][lane] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      src_hit[src]   = |match[src];
      src_data[src]  = '0;
      src_ready[src] = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (win[src][lane]) begin
          src_data[src]  = src_data[src] | views_i[src][lane].data;
          src_ready[src] = src_ready[src] | views_i[src][lane].ready;
        end
      end
    end
  end

  // Take the youngest source that hits
  always_comb begin
    data_o  = fallback_i;
    hit_o   = 1'b0;
    stale_o = 1'b0;
    for (int src = NUM_SRC - 1; src >= 0; src--) begin
      if (src_hit[src]) begin
        data_o  = src_data[src];
        hit_o   = 1'b1;
        stale_o = !src_ready[src];
      end
    end
  end

  `COR_ASSERT(one_winner_per_source, $onehot0(win[0]))

endmodule
