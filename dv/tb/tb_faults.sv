// Permanent lane faults forced by the testbench

module tb_faults
  import cor_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic                 clk_i,
    input logic                 running_i,
    input logic [MAX_PAIRS-1:0] fault_pairs_i
);

  // Read the fault from the plusargs before any process starts, no fault by default
  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  int   stuck_lane = plusarg_int("stuck_lane", -1);
  int   stuck_bit = plusarg_int("stuck_bit", 0);
  logic stuck_value = plusarg_int("stuck_value", 0) != 0;
  bit   detect_mandatory = plusarg_int("stuck_detect_mand", 0) != 0;

  initial begin
    if (stuck_lane >= int'(NUM_LANES) || stuck_bit < 0 || stuck_bit >= int'(XLEN)) begin
      $display("tb_faults: no lane %0d bit %0d in this build", stuck_lane, stuck_bit);
      $finish;
    end
    if (stuck_lane >= 0) begin
      $display("tb_faults: lane %0d result bit %0d stuck at %0d%s", stuck_lane, stuck_bit,
               stuck_value, detect_mandatory ? ", mandatory mode until a pair is marked" : "");
    end
  end

  // Hold the result bit that the lane hands to CK
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar b = 0; b < XLEN; b++) begin : g_bit
      initial begin
        if (stuck_lane == lane && stuck_bit == b) begin
          force tb_top.dut.u_core.u_execute.g_lane[lane].u_lane.u_ex2.ck_d.result[b] = stuck_value;
        end
      end
    end
  end

  bit show_withholds = plusarg_int("show_withholds", 0) != 0;

  // Report each withheld group on request
  always @(posedge clk_i) begin
    if (running_i && show_withholds && tb_top.dut.u_core.withhold) begin
      $display(
          "tb_faults: withhold at %0t, bundle %h slots %0d to %0d, cause %0d, pairs %b, fields %b",
          $time, tb_top.dut.u_core.wb_rec[0].grp.bundle_pc,
          tb_top.dut.u_core.wb_rec[0].grp.first_slot, tb_top.dut.u_core.wb_rec[0].grp.last_slot,
          tb_top.dut.u_core.withhold_cause, tb_top.dut.u_core.mismatch,
          tb_top.dut.u_core.mismatch_mask);
    end
  end

  logic [MAX_PAIRS-1:0] pairs_seen = '0;

  // Watch the vector only once fetch runs, because it holds random values until reset
  always @(posedge clk_i) begin
    if (running_i && fault_pairs_i != pairs_seen) begin
      pairs_seen <= fault_pairs_i;
      $display("tb_faults: faulty pairs %b", fault_pairs_i);
    end
  end

endmodule
