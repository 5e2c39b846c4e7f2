// Checker self-test capture of the gate outputs

`include "cor_assert.svh"

module cor_selftest_capture
  import cor_pkg::*;
  import cor_secded_pkg::*;
  import cor_selftest_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned NUM_MEM = 2,
    parameter int unsigned NUM_WR = 8,
    parameter int unsigned NUM_MAC = 4
) (
    input logic test_wb_i,

    // Test group from the pattern
    input ck_rec_t [NUM_LANES-1:0] test_rec_i,

    // Checker outputs
    input logic    [NUM_PAIRS-1:0]      compared_i,
    input logic    [NUM_PAIRS-1:0]      mismatch_i,
    input logic                         ck_fail_i,
    input wb_rec_t [NUM_LANES-1:0]      wb_i,
    input word_t   [  NUM_MEM-1:0]      wb_st_data_i,
    input logic    [  NUM_MEM-1:0][3:0] wb_st_strb_i,
    input fwd_t     [NUM_LANES-1:0]      wb_fwd_i,
    input acc_fwd_t [NUM_LANES-1:0]      wb_acc_fwd_i,

    // Gate outputs. Only the captured fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input gpr_wr_t   [ NUM_WR-1:0] gpr_wr_i,
    input acc_wr_t   [NUM_MAC-1:0] acc_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_MEM-1:0] commit_st_i,
    input logic                    csr_we_i,
    input logic                    trap_i,
    input logic                    fatal_i,
    input logic                    commit_i,
    input logic                    withhold_i,
    input withhold_e               withhold_cause_i,
    input logic                    irq_take_i,

    input  capture_t capture_i,
    output capture_t capture_o
);

  // Build the WB records that the checker must have registered
  wb_rec_t [NUM_LANES-1:0] want;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      want[l].valid = test_rec_i[l].valid;
      want[l].role = test_rec_i[l].role;
      want[l].slot = test_rec_i[l].slot;
      want[l].checked = test_rec_i[l].checked;
      want[l].grp = test_rec_i[l].grp;
      want[l].op = test_rec_i[l].op;
      want[l].result_cw = secded39_encode(test_rec_i[l].result);
      want[l].rd = test_rec_i[l].rd;
      want[l].rd_we = test_rec_i[l].rd_we;
      want[l].acc_cw = secded72_encode(test_rec_i[l].acc_result);
      want[l].acc = test_rec_i[l].acc;
      want[l].acc_we = test_rec_i[l].acc_we;
      want[l].ld_en = test_rec_i[l].ld_en;
      want[l].st_en = test_rec_i[l].st_en;
      want[l].mem_addr = test_rec_i[l].mem_addr;
      want[l].mem_size = test_rec_i[l].mem_size;
      want[l].br_taken = test_rec_i[l].br_taken;
      want[l].br_target = test_rec_i[l].br_target;
      want[l].csr_we = test_rec_i[l].csr_we;
      want[l].csr = test_rec_i[l].csr;
      want[l].csr_wdata = test_rec_i[l].csr_wdata;
      want[l].exc_valid = test_rec_i[l].exc_valid;
      want[l].exc_cause = test_rec_i[l].exc_cause;
      want[l].exc_tval = test_rec_i[l].exc_tval;
      want[l].ecc_err = test_rec_i[l].ecc_err;
      want[l].ecc_fatal = test_rec_i[l].ecc_fatal;
    end
  end

  // Build the bypass views that the WB records give
  fwd_t     [NUM_LANES-1:0] want_fwd;
  acc_fwd_t [NUM_LANES-1:0] want_acc_fwd;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      want_fwd[l].valid = want[l].valid;
      want_fwd[l].role = want[l].role;
      want_fwd[l].slot = want[l].slot;
      want_fwd[l].checked = want[l].checked;
      want_fwd[l].rd = want[l].rd;
      want_fwd[l].rd_we = want[l].rd_we;
      want_fwd[l].ready = 1'b1;
      want_fwd[l].data = test_rec_i[l].result;
      want_acc_fwd[l].valid = want[l].valid;
      want_acc_fwd[l].role = want[l].role;
      want_acc_fwd[l].slot = want[l].slot;
      want_acc_fwd[l].checked = want[l].checked;
      want_acc_fwd[l].acc = want[l].acc;
      want_acc_fwd[l].acc_we = want[l].acc_we;
      want_acc_fwd[l].data = test_rec_i[l].acc_result;
    end
  end

  // Compare a pair that forms main and shadow or that has a checked lane
  logic [NUM_PAIRS-1:0] want_compared;

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      want_compared[p] = (test_rec_i[p].valid && test_rec_i[p+NUM_PAIRS].valid
          && test_rec_i[p].role == ROLE_MAIN && test_rec_i[p+NUM_PAIRS].role == ROLE_SHADOW)
          || (test_rec_i[p].valid && test_rec_i[p].checked)
          || (test_rec_i[p+NUM_PAIRS].valid && test_rec_i[p+NUM_PAIRS].checked);
    end
  end

  // Check the WB records, their bypass views and the written data against the pattern
  logic data_ok;

  always_comb begin
    data_ok = compared_i == want_compared && wb_i == want && wb_fwd_i == want_fwd
        && wb_acc_fwd_i == want_acc_fwd;
    for (int m = 0; m < NUM_MEM; m++) begin
      data_ok = data_ok && wb_st_data_i[m] == test_rec_i[m].st_data
          && wb_st_strb_i[m] == test_rec_i[m].st_strb;
    end
    for (int w = 0; w < NUM_WR; w++) begin
      data_ok = data_ok && gpr_wr_i[w].data == want[w].result_cw && gpr_wr_i[w].addr == want[w].rd;
    end
    for (int k = 0; k < NUM_MAC; k++) begin
      data_ok = data_ok && acc_wr_i[k].data == want[mac_lane(k, NUM_PAIRS)].acc_cw &&
          acc_wr_i[k].addr == want[mac_lane(k, NUM_PAIRS)].acc;
    end
  end

  // Capture the gate outputs while the test group is in WB
  always_comb begin
    capture_o = capture_i;
    if (test_wb_i) begin
      capture_o = '0;
      for (int w = 0; w < NUM_WR; w++) begin
        capture_o.gpr_we[w] = gpr_wr_i[w].en;
      end
      for (int k = 0; k < NUM_MAC; k++) begin
        capture_o.acc_we[k] = acc_wr_i[k].en;
      end
      capture_o.store[NUM_MEM-1:0] = commit_st_i;
      capture_o.csr_we = csr_we_i;
      capture_o.cause = withhold_cause_i;
      capture_o.withhold = withhold_i;
      capture_o.commit = commit_i;
      capture_o.trap = trap_i;
      capture_o.fatal = fatal_i;
      capture_o.irq_take = irq_take_i;
      capture_o.data_ok = data_ok;
      capture_o.mismatch[NUM_PAIRS-1:0] = mismatch_i;
      capture_o.ck_fail = ck_fail_i;
    end
  end

  `COR_STATIC_ASSERT(g_lanes_paired, NUM_LANES == 2 * NUM_PAIRS, "self-test: lanes must be paired")

endmodule
