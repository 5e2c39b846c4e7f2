// Lane-pair checker and WB register

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_checker
  import cor_pkg::*;
  import cor_secded_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    parameter int unsigned NUM_PAIRS = NUM_LANES / 2,
    parameter int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2
) (
    input logic clk_i,
    input logic rst_ni,

    // CK register of every lane
    input ck_rec_t [NUM_LANES-1:0] ck_i,
    input logic                    hold_ck_i,
    input logic                    kill_ck_i,

    // WB register and registered verdict
    output wb_rec_t     [NUM_LANES-1:0]      wb_o,
    output word_t       [  NUM_MEM-1:0]      wb_st_data_o,
    output logic        [  NUM_MEM-1:0][3:0] wb_st_strb_o,
    output logic        [NUM_PAIRS-1:0]      compared_o,
    output logic        [NUM_PAIRS-1:0]      mismatch_o,
    output field_mask_t [NUM_PAIRS-1:0]      mask_o,
    output logic                             ck_fail_o,

    // Corrected store data or a repaired strobe copy
    output logic copy_err_o,

    // WB views for the bypass network
    output fwd_t     [NUM_LANES-1:0] wb_fwd_o,
    output acc_fwd_t [NUM_LANES-1:0] wb_acc_fwd_o
);

  // Derived sizes must match the build
  localparam int unsigned BUILD_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;

  `COR_STATIC_ASSERT(g_check_lanes, NUM_LANES == BUILD_LANES && NUM_PAIRS == NUM_LANES / 2,
                     "lane and pair counts do not match NUM_SLOTS and SCHEME")
  `COR_STATIC_ASSERT(g_check_mem, NUM_MEM == ((SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2),
                     "memory port count does not match the build")

  wb_rec_t [NUM_LANES-1:0] wb_d, wb_q;
  cw32_t [NUM_MEM-1:0] st_cw_d, st_cw_q;
  logic [NUM_MEM-1:0][3:0] st_strb_d;
  logic [NUM_PAIRS-1:0] compared_d, compared_q;
  field_mask_t [NUM_PAIRS-1:0] mask_d, mask_q;
  logic ck_fail_d, ck_fail_q;

  logic advance;
  logic [NUM_PAIRS-1:0] compare;
  field_mask_t [NUM_PAIRS-1:0] diff;
  logic [NUM_LANES-1:0] lane_ecc;

  // Move the CK group on unless it is held or killed
  assign advance = !hold_ck_i && !kill_ck_i;

  // Compare the two records of every checked pair
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    localparam int unsigned S = p + NUM_PAIRS;
    logic formed;
    logic claimed;

    // A checked bit on either lane also forces the compare, so that a role flip that
    // breaks the pair shows as a mismatch instead of turning the check off.
    assign formed = ck_i[p].valid && ck_i[S].valid && ck_i[p].role == ROLE_MAIN
        && ck_i[S].role == ROLE_SHADOW;
    assign claimed = (ck_i[p].valid && ck_i[p].checked) || (ck_i[S].valid && ck_i[S].checked);
    assign compare[p] = formed || claimed;

    always_comb begin
      diff[p] = '0;
      diff[p][FLD_VALID] = !formed || !ck_i[p].checked || !ck_i[S].checked
          || ck_i[p].op != ck_i[S].op;
      diff[p][FLD_SLOT] = ck_i[p].slot != ck_i[S].slot;
      diff[p][FLD_GROUP] = ck_i[p].grp != ck_i[S].grp;
      diff[p][FLD_RESULT] = ck_i[p].result != ck_i[S].result;
      diff[p][FLD_DEST] = ck_i[p].rd != ck_i[S].rd || ck_i[p].rd_we != ck_i[S].rd_we;
      diff[p][FLD_ACC] = ck_i[p].acc_result != ck_i[S].acc_result
          || ck_i[p].acc != ck_i[S].acc || ck_i[p].acc_we != ck_i[S].acc_we;
      diff[p][FLD_MEM_EN] = ck_i[p].ld_en != ck_i[S].ld_en || ck_i[p].st_en != ck_i[S].st_en;
      diff[p][FLD_MEM_ADDR] = ck_i[p].mem_addr != ck_i[S].mem_addr
          || ck_i[p].mem_size != ck_i[S].mem_size;
      diff[p][FLD_ST_DATA] = ck_i[p].st_data != ck_i[S].st_data
          || ck_i[p].st_strb != ck_i[S].st_strb;
      diff[p][FLD_BRANCH] = ck_i[p].br_taken != ck_i[S].br_taken
          || ck_i[p].br_target != ck_i[S].br_target;
      diff[p][FLD_CSR] = ck_i[p].csr_we != ck_i[S].csr_we || ck_i[p].csr != ck_i[S].csr
          || ck_i[p].csr_wdata != ck_i[S].csr_wdata;
      diff[p][FLD_EXC] = ck_i[p].exc_valid != ck_i[S].exc_valid
          || ck_i[p].exc_cause != ck_i[S].exc_cause
          || ck_i[p].exc_tval != ck_i[S].exc_tval;
    end

    assign compared_d[p] = advance && compare[p];
    assign mask_d[p] = (advance && compare[p]) ? diff[p] : '0;
  end

  // Encode results and build the WB records
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      wb_d[l].valid = advance && ck_i[l].valid;
      wb_d[l].role = ck_i[l].role;
      wb_d[l].slot = ck_i[l].slot;
      wb_d[l].checked = ck_i[l].checked;
      wb_d[l].grp = ck_i[l].grp;
      wb_d[l].op = ck_i[l].op;
      wb_d[l].result_cw = secded39_encode(ck_i[l].result);
      wb_d[l].rd = ck_i[l].rd;
      wb_d[l].rd_we = ck_i[l].rd_we;
      wb_d[l].acc_cw = secded72_encode(ck_i[l].acc_result);
      wb_d[l].acc = ck_i[l].acc;
      wb_d[l].acc_we = ck_i[l].acc_we;
      wb_d[l].ld_en = ck_i[l].ld_en;
      wb_d[l].st_en = ck_i[l].st_en;
      wb_d[l].mem_addr = ck_i[l].mem_addr;
      wb_d[l].mem_size = ck_i[l].mem_size;
      wb_d[l].br_taken = ck_i[l].br_taken;
      wb_d[l].br_target = ck_i[l].br_target;
      wb_d[l].csr_we = ck_i[l].csr_we;
      wb_d[l].csr = ck_i[l].csr;
      wb_d[l].csr_wdata = ck_i[l].csr_wdata;
      wb_d[l].exc_valid = ck_i[l].exc_valid;
      wb_d[l].exc_cause = ck_i[l].exc_cause;
      wb_d[l].exc_tval = ck_i[l].exc_tval;
      wb_d[l].ecc_err = ck_i[l].ecc_err;
      wb_d[l].ecc_fatal = ck_i[l].ecc_fatal;
    end
  end

  // Keep the store data of the memory lanes
  // Only the main lane's copy goes on past the compare, so the data is held as a codeword and the
  // strobes in three copies. A flip in WB is then corrected before a window store uses it.
  always_comb begin
    for (int m = 0; m < NUM_MEM; m++) begin
      st_cw_d[m]   = secded39_encode(ck_i[m].st_data);
      st_strb_d[m] = ck_i[m].st_strb;
    end
  end

  // Fail fast on any mismatch or operand ECC flag
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_ecc[l] = ck_i[l].valid && ck_i[l].role != ROLE_IDLE
          && (ck_i[l].ecc_err || ck_i[l].ecc_fatal);
    end
  end

  assign ck_fail_d = advance && ((|lane_ecc) || (|(compare & diff_any(diff))));

  function automatic logic [NUM_PAIRS-1:0] diff_any(field_mask_t [NUM_PAIRS-1:0] masks);
    logic [NUM_PAIRS-1:0] any;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      any[p] = |masks[p];
    end
    return any;
  endfunction

  // Hold the WB group's valid bit in three copies
  // The lanes' own valid bits still show a lane dropped from a group, but a single flip can no
  // longer make a group out of an empty WB stage. Such a phantom group was withheld, which
  // flushed a divide waiting in EX2 and cost its whole latency again on the replay.
  logic wb_group_d;
  logic wb_group;
  logic wb_group_fix;

  always_comb begin
    wb_group_d = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      wb_group_d = wb_group_d || ck_i[l].valid;
    end
    wb_group_d = advance && wb_group_d;
  end

  cor_tmr_reg #(
      .WIDTH(1)
  ) u_wb_group (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (wb_group_d),
      .q_o   (wb_group),
      .err_o (wb_group_fix)
  );

  // WB register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q <= '0;
      st_cw_q <= '0;
      compared_q <= '0;
      mask_q <= '0;
      ck_fail_q <= 1'b0;
    end else begin
      wb_q <= wb_d;
      st_cw_q <= st_cw_d;
      compared_q <= compared_d;
      mask_q <= mask_d;
      ck_fail_q <= ck_fail_d;
    end
  end

  always_comb begin
    wb_o = wb_q;
    for (int l = 0; l < NUM_LANES; l++) begin
      wb_o[l].valid = wb_q[l].valid && wb_group;
    end
  end

  assign compared_o = compared_q;
  assign mask_o = mask_q;
  assign mismatch_o = diff_any(mask_q);
  assign ck_fail_o = ck_fail_q;

  // Correct the store data
  logic [NUM_MEM-1:0] st_data_fix;

  always_comb begin
    for (int m = 0; m < NUM_MEM; m++) begin
      wb_st_data_o[m] = secded39_check(st_cw_q[m]).data;
      st_data_fix[m]  = secded39_check(st_cw_q[m]).err;
    end
  end

  // Triplicate the strobes
  logic st_strb_fix;

  cor_tmr_reg #(
      .WIDTH(NUM_MEM * 4)
  ) u_st_strb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (st_strb_d),
      .q_o   (wb_st_strb_o),
      .err_o (st_strb_fix)
  );

  assign copy_err_o = st_strb_fix || (|st_data_fix) || wb_group_fix;

  // Bypass views of the WB results
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      wb_fwd_o[l].valid = wb_o[l].valid;
      wb_fwd_o[l].role = wb_q[l].role;
      wb_fwd_o[l].slot = wb_q[l].slot;
      wb_fwd_o[l].checked = wb_q[l].checked;
      wb_fwd_o[l].rd = wb_q[l].rd;
      wb_fwd_o[l].rd_we = wb_q[l].rd_we;
      wb_fwd_o[l].ready = 1'b1;
      wb_fwd_o[l].data = wb_q[l].result_cw[XLEN-1:0];
      wb_acc_fwd_o[l].valid = wb_o[l].valid;
      wb_acc_fwd_o[l].role = wb_q[l].role;
      wb_acc_fwd_o[l].slot = wb_q[l].slot;
      wb_acc_fwd_o[l].checked = wb_q[l].checked;
      wb_acc_fwd_o[l].acc = wb_q[l].acc;
      wb_acc_fwd_o[l].acc_we = wb_q[l].acc_we;
      wb_acc_fwd_o[l].data = wb_q[l].acc_cw[63:0];
    end
  end

  // Invariants
  logic [NUM_LANES-1:0] wb_valid;
  logic [NUM_PAIRS-1:0] wb_formed;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      wb_valid[l] = wb_o[l].valid;
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      wb_formed[p] = wb_o[p].valid && wb_o[p+NUM_PAIRS].valid && wb_o[p].role == ROLE_MAIN
          && wb_o[p+NUM_PAIRS].role == ROLE_SHADOW;
    end
  end

  `COR_ASSERT(a_bubble_after_hold_or_kill, $past(hold_ck_i || kill_ck_i) |-> wb_valid == '0)
  `COR_ASSERT(a_checked_pair_compared, (wb_formed & ~compared_q) == '0)
  `COR_ASSERT(a_mismatch_only_compared, (mismatch_o & ~compared_q) == '0)
  `COR_ASSERT(a_verdict_known, !$isunknown({compared_q, mismatch_o, ck_fail_q}))
  `COR_ASSERT(a_mismatch_fails_fast, |mismatch_o |-> ck_fail_q)
  `COR_ASSERT(a_bubble_clean, wb_valid == '0 |-> !ck_fail_q && compared_q == '0)

endmodule
