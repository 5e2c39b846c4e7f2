// Shadow address force on a device load

// With +device_force=1 the shadow lane of the first checked device load gets a wrong address
// for as long as its group sits in EX1. The load must then stay off the bus, its group must be
// withheld, and the replay must read the device once.
module tb_device_force
  import cor_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam word_t FLIP = 32'h0000_0100;
  localparam int unsigned WITHHOLD_WINDOW = 16;

  bit          enabled;
  bit          done;
  bit          active;
  bit          forcing;
  int unsigned waited;
  word_t       forced_addr;

  initial enabled = $test$plusargs("device_force=1");

  // Find a checked device load of memory port 0 in EX1
  logic found;
  assign found = cor_core.u_execute.g_lane[NUM_PAIRS].u_lane.mem_req_o.valid
                 && cor_core.u_execute.g_lane[NUM_PAIRS].u_lane.mem_req_o.load
                 && cor_core.ex1_rec[NUM_PAIRS].valid && cor_core.ex1_rec[NUM_PAIRS].role == ROLE_SHADOW
                 && addr_region(cor_core.u_execute.g_lane[NUM_PAIRS].u_lane.mem_req_o.addr)
                    == REGION_DEVICE;

  // Hold the force while the group is in EX1, then release it
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      done = 1'b0;
      active = 1'b0;
      forcing = 1'b0;
    end else if (forcing && !cor_core.ex1_rec[NUM_PAIRS].valid) begin
      release cor_core.u_execute.g_lane[NUM_PAIRS].u_lane.mem_addr;
      forcing = 1'b0;
    end else if (enabled && !done && found) begin
      forced_addr = cor_core.u_execute.g_lane[NUM_PAIRS].u_lane.mem_addr ^ FLIP;
      force cor_core.u_execute.g_lane[NUM_PAIRS].u_lane.mem_addr = forced_addr;
      $display("device force: shadow address of bundle %08h forced to %08h",
               cor_core.ex1_rec[NUM_PAIRS].grp.bundle_pc, forced_addr);
      done = 1'b1;
      active = 1'b1;
      forcing = 1'b1;
      waited = 0;
    end
  end

  // Expect no read on the bus and a withhold of the group
  always @(posedge clk_i) begin
    if (rst_ni && active) begin
      if (cor_core.dev_req_o.ld_valid) begin
        $error("device force: the load with a disagreeing shadow address was issued");
        active = 1'b0;
      end else if (cor_core.u_check_commit.u_gate.withhold_o) begin
        $display("device force: group withheld, cause %0d",
                 cor_core.u_check_commit.u_gate.withhold_cause_o);
        active = 1'b0;
      end else if (waited >= WITHHOLD_WINDOW) begin
        $error("device force: the group was not withheld");
        active = 1'b0;
      end else begin
        waited++;
      end
    end
  end

endmodule

bind cor_core tb_device_force #(
    .NUM_PAIRS(NUM_PAIRS)
) u_device_force (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
