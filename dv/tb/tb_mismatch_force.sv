// One-shot result upsets on the shadow lane of pair 0

module tb_mismatch_force
  import cor_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  // A program marks a group by computing this value in slot 0 (lui with 0x7ec01). Only a
  // shadow lane that computes it too is flipped, so a lane that runs another slot in off
  // mode is left alone.
  localparam word_t MARK = 32'h7ec0_1000;
  localparam int unsigned SHADOW_LANE = NUM_PAIRS;

  bit          enabled;
  bit          seen_q;
  bit          forcing;
  int unsigned passes;
  word_t       main_result;
  word_t       shadow_result;

  initial enabled = $test$plusargs("mismatch_force=1");

  assign main_result = u_execute.g_lane[0].u_lane.u_ex2.ck_d.result;
  assign shadow_result = u_execute.g_lane[SHADOW_LANE].u_lane.u_ex2.ck_d.result;

  // Flip bit 0 of the shadow copy on every third pass of the marked group through EX2. The
  // replay of a flipped pass is left alone, so the pair never reaches its failure limit, and
  // a loop of the marked bundle has passes that are not withheld, where a breakpoint can halt.
  always @(negedge clk_i) begin
    if (!rst_ni || !enabled) begin
      seen_q = 1'b0;
      if (forcing) release u_execute.g_lane[SHADOW_LANE].u_lane.u_ex2.ck_d.result[0];
      forcing = 1'b0;
    end else if (main_result == MARK && shadow_result == MARK && !seen_q) begin
      seen_q = 1'b1;
      passes++;
      if (passes % 3 == 1) begin
        force u_execute.g_lane[SHADOW_LANE].u_lane.u_ex2.ck_d.result[0] = 1'b1;
        forcing = 1'b1;
      end
    end else if (main_result != MARK) begin
      seen_q = 1'b0;
      if (forcing) release u_execute.g_lane[SHADOW_LANE].u_lane.u_ex2.ck_d.result[0];
      forcing = 1'b0;
    end
  end

  final begin
    if (enabled) $display("mismatch force: %0d passes of the marked group, %0d flipped", passes, (passes + 2) / 3);
  end

endmodule

bind cor_core tb_mismatch_force #(
    .NUM_PAIRS(NUM_PAIRS)
) u_mismatch_force (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
