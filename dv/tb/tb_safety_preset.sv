// Counter preset for the saturation test of the safety manager

module tb_safety_preset (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned NUM_COUNTERS = 17;
  localparam int unsigned NUM_COPIES = 3;
  localparam int unsigned PRESET_CYCLE = 16;
  localparam logic [31:0] PRESET_VALUE = 32'hffff_fffe;

  bit          enabled;
  int unsigned cycles;

  initial enabled = $test$plusargs("safety_preset=1");

  // Count the cycles since the reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles <= 0;
    else if (enabled && cycles <= PRESET_CYCLE + 1) cycles <= cycles + 1;
  end

  always @(negedge clk_i) begin
    if (enabled && rst_ni && cycles == PRESET_CYCLE) begin
      $display("safety preset: every counter set to %08h at %0t", PRESET_VALUE, $time);
    end
  end

  // Write all three copies in one cycle, so the voter sees no disagreement
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter_preset
    for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_copy
      always @(negedge clk_i) begin
        if (enabled && rst_ni && cycles == PRESET_CYCLE) begin
          force g_counter[index].u_count.copy_q[copy] = PRESET_VALUE;
        end else if (enabled && rst_ni && cycles == PRESET_CYCLE + 1) begin
          release g_counter[index].u_count.copy_q[copy];
        end
      end
    end
  end

endmodule

bind cor_safety tb_safety_preset u_safety_preset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
