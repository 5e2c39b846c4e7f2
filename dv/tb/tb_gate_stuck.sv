// Stuck commit-gate nets for the checker self-test

module tb_gate_stuck;

  localparam int unsigned KIND_GATE = 2;
  localparam int unsigned KIND_TRAP_CAUSE = 3;
  localparam int unsigned KIND_EPC = 4;
  localparam int unsigned KIND_CSR_WRITE = 5;
  localparam int unsigned KIND_BTB_UPDATE = 6;

  int unsigned kind;

  // Hold the fault for the whole run, chosen by +selftest_stuck. Each value leaves the program's
  // own final trap, CSR writes and results as they are, so that only the self-test sees it.
  initial begin
    if (!$value$plusargs("selftest_stuck=%d", kind)) kind = 0;
    unique case (kind)
      KIND_GATE: begin
        force cor_commit_gate.pair_differs[0] = 1'b0;
        $display("selftest force: control compare of pair 0 in the gate stuck at 0");
      end
      KIND_TRAP_CAUSE: begin
        force cor_commit_gate.trap_cause[0] = 1'b1;
        $display("selftest force: trap cause bit 0 in the gate stuck at 1");
      end
      KIND_EPC: begin
        force cor_commit_gate.trap_epc[2] = 1'b1;
        $display("selftest force: EPC bit 2 in the gate stuck at 1");
      end
      KIND_CSR_WRITE: begin
        force cor_commit_gate.csr_wdata_o[30] = 1'b0;
        $display("selftest force: CSR write data bit 30 in the gate stuck at 0");
      end
      KIND_BTB_UPDATE: begin
        force cor_commit_gate.btb_upd_valid_o = 1'b0;
        $display("selftest force: BTB update valid in the gate stuck at 0");
      end
      default: ;
    endcase
  end

endmodule

bind cor_commit_gate tb_gate_stuck u_gate_stuck ();
