// Checker and commit gate for the stuck-at coverage run

module tb_selftest_cov_top
  import cor_pkg::*;
  import cor_sys_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    localparam int unsigned NUM_PAIRS = NUM_LANES / 2,
    localparam int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2,
    localparam int unsigned NUM_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS,
    localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4,
    localparam int unsigned INC_W = $clog2(MAX_SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Checker side
    input  ck_rec_t     [NUM_LANES-1:0]      ck_i,
    input  logic                             hold_ck_i,
    input  logic                             kill_ck_i,
    output wb_rec_t     [NUM_LANES-1:0]      wb_o,
    output word_t       [  NUM_MEM-1:0]      wb_st_data_o,
    output logic        [  NUM_MEM-1:0][3:0] wb_st_strb_o,
    output logic        [NUM_PAIRS-1:0]      compared_o,
    output logic        [NUM_PAIRS-1:0]      mismatch_o,
    output field_mask_t [NUM_PAIRS-1:0]      mask_o,
    output logic                             ck_fail_o,
    output logic                             ck_copy_err_o,
    output fwd_t        [NUM_LANES-1:0]      wb_fwd_o,
    output acc_fwd_t    [NUM_LANES-1:0]      wb_acc_fwd_o,

    // Gate side
    input  word_t                      boot_addr_i,
    input  logic                       fetch_enable_i,
    input  logic       [NUM_PAIRS-1:0] compared_i,
    input  logic       [NUM_PAIRS-1:0] mismatch_i,
    input  logic                       ck_fail_i,
    input  logic                       wb_div_commit_i,
    input  word_t                      mtvec_i,
    input  word_t                      mepc_i,
    input  priv_e                      priv_i,
    input  logic                       irq_valid_i,
    input  irq_id_t                    irq_source_i,
    input  logic                       irq_enable_i,
    input  logic                       irq_hold_i,
    input  loop_regs_t                 loop_i,
    input  logic                       dbg_halt_req_i,
    input  logic                       dbg_ebreak_en_i,
    input  logic                       dbg_pc_we_i,
    input  word_t                      dbg_pc_i,
    input  logic                       test_i,
    output gpr_wr_t    [   NUM_WR-1:0] gpr_wr_o,
    output acc_wr_t    [  NUM_MAC-1:0] acc_wr_o,
    output logic       [  NUM_MEM-1:0] commit_st_o,
    output logic                       csr_we_o,
    output logic       [    CSR_W-1:0] csr_waddr_o,
    output word_t                      csr_wdata_o,
    output logic                       trap_o,
    output logic       [     XLEN-1:0] trap_cause_o,
    output word_t                      trap_epc_o,
    output word_t                      trap_tval_o,
    output logic                       mret_o,
    output logic                       irq_take_o,
    output logic                       serialize_o,
    output logic                       fence_i_o,
    output logic       [    INC_W-1:0] instret_inc_o,
    output logic                       fatal_o,
    output logic                       loop_setup_o,
    output logic       [    CSR_W-1:0] loop_setup_field_o,
    output word_t                      loop_setup_count_o,
    output logic       [NUM_LOOPS-1:0] loop_counted_o,
    output logic                       dbg_take_o,
    output logic                       dbg_ebreak_o,
    output logic                       bundle_done_o,
    output logic                       commit_valid_o,
    output logic                       withhold_o,
    output withhold_e                  withhold_cause_o,
    output logic                       withhold_fast_o,
    output logic                       btb_upd_valid_o,
    output word_t                      btb_upd_pc_o,
    output logic                       btb_upd_taken_o,
    output word_t                      btb_upd_target_o,
    output word_t                      arch_pc_o,
    output logic                       replay_pending_o,
    output word_t                      next_pc_o,
    output logic                       gate_copy_err_o,

    // The fields of the commit record that the rest of the core reads
    output word_t                 commit_pc_o,
    output logic  [MAX_SLOTS-1:0] commit_slot_valid_o,
    output logic  [MAX_SLOTS-1:0] commit_slot_load_o
);

  wb_rec_t [NUM_LANES-1:0] wb;
  word_t [NUM_MEM-1:0] wb_st_data;
  logic [NUM_MEM-1:0][3:0] wb_st_strb;
  commit_t commit;

  assign wb_o = wb;
  assign wb_st_data_o = wb_st_data;
  assign wb_st_strb_o = wb_st_strb;

  cor_checker #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_checker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ck_i        (ck_i),
      .hold_ck_i   (hold_ck_i),
      .kill_ck_i   (kill_ck_i),
      .wb_o        (wb),
      .wb_st_data_o(wb_st_data),
      .wb_st_strb_o(wb_st_strb),
      .compared_o  (compared_o),
      .mismatch_o  (mismatch_o),
      .mask_o      (mask_o),
      .ck_fail_o   (ck_fail_o),
      .copy_err_o  (ck_copy_err_o),
      .wb_fwd_o    (wb_fwd_o),
      .wb_acc_fwd_o(wb_acc_fwd_o)
  );

  cor_commit_gate #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .boot_addr_i       (boot_addr_i),
      .fetch_enable_i    (fetch_enable_i),
      .wb_i              (wb),
      .wb_st_data_i      (wb_st_data),
      .wb_st_strb_i      (wb_st_strb),
      .compared_i        (compared_i),
      .mismatch_i        (mismatch_i),
      .ck_fail_i         (ck_fail_i),
      .wb_div_commit_i   (wb_div_commit_i),
      .mtvec_i           (mtvec_i),
      .mepc_i            (mepc_i),
      .priv_i            (priv_i),
      .irq_valid_i       (irq_valid_i),
      .irq_source_i      (irq_source_i),
      .irq_enable_i      (irq_enable_i),
      .irq_hold_i        (irq_hold_i),
      .loop_i            (loop_i),
      .dbg_halt_req_i    (dbg_halt_req_i),
      .dbg_ebreak_en_i   (dbg_ebreak_en_i),
      .dbg_pc_we_i       (dbg_pc_we_i),
      .dbg_pc_i          (dbg_pc_i),
      .dbg_take_o        (dbg_take_o),
      .dbg_ebreak_o      (dbg_ebreak_o),
      .bundle_done_o     (bundle_done_o),
      .test_i            (test_i),
      .gpr_wr_o          (gpr_wr_o),
      .acc_wr_o          (acc_wr_o),
      .commit_st_o       (commit_st_o),
      .csr_we_o          (csr_we_o),
      .csr_waddr_o       (csr_waddr_o),
      .csr_wdata_o       (csr_wdata_o),
      .trap_o            (trap_o),
      .trap_cause_o      (trap_cause_o),
      .trap_epc_o        (trap_epc_o),
      .trap_tval_o       (trap_tval_o),
      .mret_o            (mret_o),
      .irq_take_o        (irq_take_o),
      .serialize_o       (serialize_o),
      .fence_i_o         (fence_i_o),
      .instret_inc_o     (instret_inc_o),
      .fatal_o           (fatal_o),
      .loop_setup_o      (loop_setup_o),
      .loop_setup_field_o(loop_setup_field_o),
      .loop_setup_count_o(loop_setup_count_o),
      .loop_counted_o    (loop_counted_o),
      .commit_valid_o    (commit_valid_o),
      .withhold_o        (withhold_o),
      .withhold_cause_o  (withhold_cause_o),
      .withhold_fast_o   (withhold_fast_o),
      .btb_upd_valid_o   (btb_upd_valid_o),
      .btb_upd_pc_o      (btb_upd_pc_o),
      .btb_upd_taken_o   (btb_upd_taken_o),
      .btb_upd_target_o  (btb_upd_target_o),
      .arch_pc_o         (arch_pc_o),
      .commit_o          (commit),
      .replay_pending_o  (replay_pending_o),
      .next_pc_o         (next_pc_o),
      .copy_err_o        (gate_copy_err_o)
  );

  // Keep only the commit record fields that the core reads
  assign commit_pc_o = commit.bundle_pc;

  always_comb begin
    for (int s = 0; s < MAX_SLOTS; s++) begin
      commit_slot_valid_o[s] = commit.slot[s].valid;
      commit_slot_load_o[s]  = commit.slot[s].ld_en;
    end
  end

endmodule
