// Checker self-test expected outcome

`include "cor_assert.svh"

module cor_selftest_expect
  import cor_pkg::*;
  import cor_selftest_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned NUM_MEM = 2,
    parameter int unsigned NUM_WR = 8,
    parameter int unsigned NUM_MAC = 4
) (
    input class_e             kind_i,
    input logic   [POS_W-1:0] pos_i,

    // Test group from the pattern. Only the fields that decide a commit are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input ck_rec_t [NUM_LANES-1:0] test_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    stray_i,
    input logic    [NUM_PAIRS-1:0] pick_i,
    input logic                    forced_i,
    input logic                    loop_flip_i,
    input logic    [NUM_PAIRS-1:0] mismatch_set_i,
    input priv_e                   priv_i,

    output capture_t expected_o
);

  // Field classes of the lane record, one mask each
  function automatic ck_rec_t ecc_err_field();
    ck_rec_t mask;
    mask = '0;
    mask.ecc_err = 1'b1;
    return mask;
  endfunction

  function automatic ck_rec_t ecc_fatal_field();
    ck_rec_t mask;
    mask = '0;
    mask.ecc_fatal = 1'b1;
    return mask;
  endfunction

  // Fields that the checker compares but the gate does not
  function automatic ck_rec_t data_fields();
    ck_rec_t mask;
    mask = '0;
    mask.result = '1;
    mask.acc_result = '1;
    mask.st_data = '1;
    mask.st_strb = '1;
    return mask;
  endfunction

  localparam logic [REC_W-1:0] ECC_ERR_BITS = ecc_err_field();
  localparam logic [REC_W-1:0] ECC_FATAL_BITS = ecc_fatal_field();
  localparam logic [REC_W-1:0] DATA_BITS = data_fields();

  logic flip_class;
  logic ecc_err_bit;
  logic ecc_fatal_bit;
  logic data_bit;
  logic [NUM_LANES-1:0] lane_main;
  logic [NUM_LANES-1:0] lane_exc;
  logic [NUM_LANES-1:0] lane_fatal;
  logic [NUM_LANES-1:0] lane_ecc;
  logic [NUM_LANES-1:0] lane_commit;
  logic [SLOT_W:0] stop;
  logic stop_fatal;
  logic stop_retry;

  assign flip_class = kind_i == CLASS_FLIP || forced_i;
  assign ecc_err_bit = ECC_ERR_BITS[pos_i];
  assign ecc_fatal_bit = ECC_FATAL_BITS[pos_i];
  assign data_bit = DATA_BITS[pos_i];

  // Classify the lanes: a main lane commits, a main lane with an exception or MRET in user mode
  // stops the group, and so does any busy lane with an uncorrectable operand
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_main[l] = test_rec_i[l].valid && test_rec_i[l].role == ROLE_MAIN && l < NUM_WR;
      lane_exc[l] = lane_main[l]
          && (test_rec_i[l].exc_valid || (priv_i == PRIV_U && test_rec_i[l].op == OP_MRET));
      lane_fatal[l] = test_rec_i[l].valid && test_rec_i[l].role != ROLE_IDLE
          && test_rec_i[l].ecc_fatal;
      lane_ecc[l] = test_rec_i[l].valid && test_rec_i[l].role != ROLE_IDLE
          && (test_rec_i[l].ecc_err || test_rec_i[l].ecc_fatal);
    end
  end

  // Find the first slot that stops the group, and whether it traps, checks or retries there
  always_comb begin
    stop = (SLOT_W + 1)'(MAX_SLOTS);
    for (int l = 0; l < NUM_LANES; l++) begin
      if ((lane_exc[l] || lane_fatal[l]) && {1'b0, test_rec_i[l].slot} < stop) begin
        stop = {1'b0, test_rec_i[l].slot};
      end
    end
    stop_fatal = 1'b0;
    stop_retry = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if ({1'b0, test_rec_i[l].slot} == stop) begin
        stop_fatal = stop_fatal || lane_fatal[l];
        stop_retry = stop_retry || (lane_exc[l] && test_rec_i[l].exc_valid
            && test_rec_i[l].exc_cause == EXC_DEVICE_RETRY);
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_commit[l] = lane_main[l] && {1'b0, test_rec_i[l].slot} < stop;
    end
  end

  always_comb begin
    capture_t commit_view;
    commit_view = '0;
    commit_view.commit = 1'b1;
    commit_view.trap = stop < (SLOT_W + 1)'(MAX_SLOTS) && (stop_fatal || !stop_retry);
    commit_view.fatal = stop < (SLOT_W + 1)'(MAX_SLOTS) && stop_fatal;
    for (int w = 0; w < NUM_WR; w++) begin
      commit_view.gpr_we[w] = lane_commit[w] && test_rec_i[w].rd_we;
      // A higher slot that writes the same register takes the write
      for (int v = 0; v < NUM_WR; v++) begin
        if (v != w && lane_commit[v] && test_rec_i[v].rd_we && test_rec_i[v].rd == test_rec_i[w].rd
            && test_rec_i[v].slot > test_rec_i[w].slot) begin
          commit_view.gpr_we[w] = 1'b0;
        end
      end
    end
    for (int k = 0; k < NUM_MAC; k++) begin
      int unsigned own;
      own = mac_lane(k, NUM_PAIRS);
      commit_view.acc_we[k] = lane_commit[own] && test_rec_i[own].acc_we;
      for (int j = 0; j < NUM_MAC; j++) begin
        int unsigned other;
        other = mac_lane(j, NUM_PAIRS);
        if (j != k && lane_commit[other] && test_rec_i[other].acc_we
            && test_rec_i[other].acc == test_rec_i[own].acc
            && test_rec_i[other].slot > test_rec_i[own].slot) begin
          commit_view.acc_we[k] = 1'b0;
        end
      end
    end
    for (int m = 0; m < NUM_MEM; m++) begin
      commit_view.store[m] = lane_commit[m] && test_rec_i[m].st_en;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      commit_view.csr_we = commit_view.csr_we
          || (lane_commit[l] && test_rec_i[l].csr_we && test_rec_i[l].op != OP_LPSETUP);
    end

    expected_o = commit_view;
    unique case (kind_i)
      CLASS_FLIP, CLASS_FLIP_FORCED, CLASS_FLIP_SET: begin
        if (ecc_err_bit) begin
          expected_o = '0;
          expected_o.withhold = 1'b1;
          expected_o.cause = WH_ECC;
        end else if (ecc_fatal_bit) begin
          // The two lanes of the pair disagree on the uncorrectable flag, which the gate
          // withholds as a control difference
          expected_o = '0;
          expected_o.withhold = 1'b1;
          expected_o.cause = WH_CONTROL;
        end else if (!forced_i) begin
          expected_o = '0;
          expected_o.withhold = 1'b1;
          expected_o.cause = WH_MISMATCH;
        end else if (!data_bit) begin
          expected_o = '0;
          expected_o.withhold = 1'b1;
          expected_o.cause = WH_CONTROL;
        end
      end
      CLASS_RESUME_PC: begin
        expected_o = '0;
        expected_o.withhold = 1'b1;
        expected_o.cause = WH_RESUME_PC;
      end
      CLASS_VERDICT: begin
        // A flipped loop register bit differs from the loop state that the group carries
        expected_o = '0;
        expected_o.withhold = 1'b1;
        expected_o.cause = (mismatch_set_i != '0 && !loop_flip_i) ? WH_MISMATCH : WH_CONTROL;
      end
      CLASS_IRQ: begin
        // Entering an interrupt commits nothing and reports a trap
        if (!pos_i[0]) begin
          expected_o = '0;
          expected_o.irq_take = 1'b1;
          expected_o.trap = 1'b1;
        end
      end
      default: ;
    endcase

    // The gate ranks the lane layout below a mismatch and an ECC flag only
    if (stray_i && !(expected_o.withhold && expected_o.cause inside {WH_MISMATCH, WH_ECC})) begin
      expected_o = '0;
      expected_o.withhold = 1'b1;
      expected_o.cause = WH_CONTROL;
    end

    // The checker's own verdict, read before the gate inputs are forced
    expected_o.data_ok  = 1'b1;
    expected_o.ck_fail  = flip_class || lane_ecc != '0;
    expected_o.mismatch = (flip_class && !ecc_err_bit && !ecc_fatal_bit) ? 4'(pick_i) : '0;
  end

  `COR_STATIC_ASSERT(g_capture_fits, NUM_WR <= 8 && NUM_MAC <= 4 && NUM_MEM <= 2,
                     "self-test: the capture holds 8 GPR, 4 accumulator and 2 store ports")

endmodule
