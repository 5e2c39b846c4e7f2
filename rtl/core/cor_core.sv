// Coriander-DSP core pipeline

`include "cor_assert.svh"

module cor_core
  import cor_pkg::*;
  import cor_fe_pkg::*;
  import cor_sys_pkg::*;
  import cor_core_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_REGS = 64,
    parameter int unsigned ITCM_BYTES = 128 * 1024,
    parameter int unsigned DTCM_BYTES = 256 * 1024,
    parameter int unsigned PHASE_ENTRIES = 64,
    parameter int unsigned RETRY_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input word_t boot_addr_i,
    input logic  fetch_enable_i,
    input logic  tcm_init_i,
    input logic  tcm_block_i,
    input mode_e default_mode_i,

    // Interrupt sources and the IRQ_* registers
    input  logic     [NUM_IRQS-1:0] irq_i,
    input  reg_req_t                irq_reg_req_i,
    output reg_rsp_t                irq_reg_rsp_o,
    // Phase-table registers
    input  reg_req_t                phase_req_i,
    output reg_rsp_t                phase_rsp_o,
    output logic                    phase_parity_o,

    // Retry limits from the safety manager
    input logic [RETRY_W-1:0] pair_fail_limit_i,
    input logic [RETRY_W-1:0] replay_limit_i,

    // Debug run control and register commands
    input  logic                  dbg_halt_req_i,
    input  logic                  dbg_halted_i,
    input  logic                  dbg_ebreak_en_i,
    input  logic                  dbg_pc_we_i,
    input  word_t                 dbg_pc_i,
    input  logic                  dbg_cmd_valid_i,
    input  cor_sys_pkg::dbg_cmd_t dbg_cmd_i,
    output logic                  dbg_take_o,
    output logic                  dbg_ebreak_o,
    output logic                  dbg_bundle_done_o,
    output logic                  dbg_commit_o,
    output word_t                 dbg_arch_pc_o,
    output logic                  dbg_cmd_done_o,
    output logic                  dbg_cmd_error_o,
    output dword_t                dbg_cmd_rdata_o,

    output logic                       fault_corrected_o,
    output logic                       fault_fatal_o,
    output logic       [MAX_PAIRS-1:0] fault_pairs_o,
    output safety_ev_t                 safety_ev_o,
    output trace_t                     trace_o,

    // Self-test registers and copy disagreements
    input  reg_req_t st_reg_req_i,
    output reg_rsp_t st_reg_rsp_o,
    output logic     copy_err_o,

    // DMA beats from the AXI slave, ITCM and DTCM
    input  logic                   [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_valid_i,
    input  cor_bus_pkg::dma_beat_t [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_beat_i,
    output logic                   [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_ready_o,
    output logic                   [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_done_valid_o,
    output cor_bus_pkg::dma_done_t [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_done_o,
    output logic                   [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_idle_o,
    output logic                                                   tcm_busy_o,

    // I-cache refills over the AXI master
    output logic                                rf_valid_o,
    output word_t                               rf_addr_o,
    input  logic                                rf_ready_i,
    input  logic                                rf_beat_i,
    input  logic  [cor_bus_pkg::AXI_DATA_W-1:0] rf_data_i,
    input  logic                                rf_last_i,
    input  logic                                rf_err_i,

    // Local register window
    output logic                                      lrw_rd_o,
    output logic                                      lrw_rd_write_o,
    output logic  [   REG_ADDR_W-1:0]                 lrw_rd_addr_o,
    input  logic                                      lrw_rd_gnt_i,
    input  word_t                                     lrw_rd_data_i,
    input  logic                                      lrw_rd_err_i,
    output logic  [NUM_MEM_PORTS-1:0]                 lrw_wr_o,
    output logic  [NUM_MEM_PORTS-1:0][REG_ADDR_W-1:0] lrw_wr_addr_o,
    output word_t [NUM_MEM_PORTS-1:0]                 lrw_wr_data_o,
    input  logic                                      lrw_wr_busy_i,

    // Device accesses through the AXI master
    output cor_bus_pkg::dev_req_t dev_req_o,
    input  cor_bus_pkg::dev_rsp_t dev_rsp_i
);

  localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;
  localparam int unsigned NUM_PAIRS = NUM_LANES / 2;
  localparam int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2;
  localparam int unsigned NUM_GPR_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS;
  localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4;
  localparam int unsigned NUM_MPU_PORTS = 2 * NUM_MEM;

  // Pipeline control
  logic fetch_go;
  logic dtcm_init_busy;
  logic itcm_init_busy;
  logic hold_rr;
  logic hold_ex1;
  logic hold_ex2;
  logic hold_ck;
  logic kill_d;
  logic kill_rr;
  logic kill_ex1;
  logic kill_ex2;
  logic kill_ck;
  logic div_block;
  logic redirect_valid;
  word_t redirect_pc;
  logic rollback_redirect_valid;
  logic step;
  logic drain_pause;
  logic pipe_empty;
  logic [NUM_PAIRS-1:0] faulty_pairs;
  logic pair_marked;
  logic fatal;
  logic halt;

  // Stage records
  lane_rec_t [NUM_LANES-1:0] rr_rec;
  src_regs_t [MAX_SLOTS-1:0] d_slot_src;
  slot_t [NUM_LANES-1:0] d_slot;
  logic [NUM_LANES-1:0] rr_valid;
  lane_rec_t [NUM_LANES-1:0] ex1_rec;
  logic ex1_new;
  logic [NUM_LANES-1:0] ex2_valid;
  ck_rec_t [NUM_LANES-1:0] ck_rec;
  wb_rec_t [NUM_LANES-1:0] wb_rec;
  fwd_t [NUM_LANES-1:0] wb_fwd;
  acc_fwd_t [NUM_LANES-1:0] wb_acc_fwd;

  // Lane results
  logic [NUM_LANES-1:0] br_valid;
  logic [NUM_LANES-1:0] br_taken;
  word_t [NUM_LANES-1:0] br_target;
  logic [NUM_LANES-1:0] br_agrees;
  logic ex1_fall_agrees;
  logic [NUM_LANES-1:0] div_ex2;
  logic [NUM_LANES-1:0] div_wait;
  logic [NUM_LANES-1:0] div_exc;
  logic ex2_flush;

  // Memory
  mem_req_t [NUM_MEM-1:0] mem_req;
  mem_rsp_t [NUM_MEM-1:0] mem_rsp;
  mem_req_t [NUM_MEM-1:0] mem_shadow_req;
  mem_rsp_t [NUM_MEM-1:0] mem_shadow_rsp;
  word_t [NUM_MEM-1:0] mem_pc;
  logic ex1_group_ecc;
  logic [MAX_SLOTS-1:0] ex2_exc_slots;
  logic lsu_stall_ex2;
  logic [NUM_MEM-1:0] dev_cut;
  logic sb_stall;
  logic sb_empty;
  logic sb_fatal;
  logic sb_flush;
  logic load_corr;
  logic load_uncorr;
  logic [NUM_MEM-1:0] commit_st;
  logic [NUM_MEM-1:0] commit_dtcm_st;
  logic [NUM_MEM-1:0] commit_dev_st;
  word_t [NUM_MEM-1:0] wb_st_data;
  logic older_clear;
  logic entry_wait;
  logic dev_write_err;
  word_t dev_err_addr;
  logic lrw_clear;
  logic replay_window;

  // Commit
  gpr_wr_t [NUM_GPR_WR-1:0] gpr_wr;
  acc_wr_t [NUM_MAC-1:0] acc_wr;
  csr_wr_t csr_wr;
  trap_t trap;
  logic mret;
  logic [$clog2(MAX_SLOTS+1)-1:0] instret_inc;
  loop_setup_t loop_setup;
  logic [NUM_LOOPS-1:0] loop_counted;
  logic irq_take;
  logic fence_i;
  btb_upd_t btb_upd;
  commit_t commit;
  logic commit_valid;
  word_t arch_pc;
  logic withhold;
  withhold_e withhold_cause;
  logic [NUM_PAIRS-1:0] mismatch;
  field_mask_t [NUM_PAIRS-1:0] mismatch_mask;

  // CSR port and machine state
  csr_rd_t csr_rd_port;
  csr_wr_t csr_wr_port;
  word_t csr_rdata_raw;
  logic csr_illegal;
  word_t minstret_low;
  cor_sys_pkg::loop_regs_t loop_regs;
  cor_sys_pkg::loop_regs_t loop_fetch;
  priv_e priv;
  word_t mtvec;
  word_t mepc;
  logic irq_valid;
  irq_id_t irq_source;
  logic irq_enable;
  logic irq_hold;

  // Memory protection
  word_t mpu_fetch_addr;
  logic mpu_fetch_deny;
  word_t [NUM_MPU_PORTS-1:0] mpu_data_base;
  word_t [NUM_MPU_PORTS-1:0] mpu_data_offset;
  logic [NUM_MPU_PORTS-1:0] mpu_data_store;
  logic [NUM_MPU_PORTS-1:0] mpu_data_deny;

  // Fault events and self-test
  logic gpr_fix;
  logic acc_fix;
  logic itcm_fix;
  logic itcm_lost;
  logic flag_err;
  word_t flag_pc;
  logic icache_parity;
  logic split_second;
  logic st_gap;
  logic st_fail;
  word_t st_fail_pattern;
  logic st_copy_err;
  logic ck_copy_err;

  // Debug
  logic dbg_restart;

  assign fetch_go = fetch_enable_i && !dtcm_init_busy;

  // Front end
  cor_front #(
      .NUM_SLOTS    (NUM_SLOTS),
      .SCHEME       (SCHEME),
      .NUM_REGS     (NUM_REGS),
      .ITCM_BYTES   (ITCM_BYTES),
      .PHASE_ENTRIES(PHASE_ENTRIES),
      .NUM_LANES    (NUM_LANES),
      .NUM_PAIRS    (NUM_PAIRS)
  ) u_front (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .boot_addr_i              (boot_addr_i),
      .fetch_enable_i           (fetch_go),
      .tcm_init_i               (tcm_init_i),
      .tcm_block_i              (tcm_block_i),
      .default_mode_i           (default_mode_i),
      .itcm_init_busy_o         (itcm_init_busy),
      .phase_req_i              (phase_req_i),
      .phase_rsp_o              (phase_rsp_o),
      .phase_parity_o           (phase_parity_o),
      .redirect_valid_i         (redirect_valid),
      .redirect_pc_i            (redirect_pc),
      .rollback_redirect_valid_i(rollback_redirect_valid),
      .dbg_restart_i            (dbg_restart),
      .btb_upd_i                (btb_upd),
      .icache_flush_i           (fence_i),
      .loop_regs_i              (loop_fetch),
      .ex1_rec_i                (ex1_rec),
      .br_valid_i               (br_valid),
      .br_taken_i               (br_taken),
      .ex2_valid_i              (ex2_valid),
      .ck_rec_i                 (ck_rec),
      .wb_rec_i                 (wb_rec),
      .kill_d_i                 (kill_d),
      .hold_rr_i                (hold_rr),
      .kill_rr_i                (kill_rr),
      .pipe_empty_i             (pipe_empty),
      .sb_stall_i               (sb_stall),
      .replay_window_i          (replay_window),
      .faulty_pairs_i           (faulty_pairs),
      .withhold_i               (withhold),
      .halt_i                   (halt || dbg_halted_i),
      .gap_i                    (st_gap),
      .rr_rec_o                 (rr_rec),
      .d_slot_src_o             (d_slot_src),
      .d_slot_o                 (d_slot),
      .rr_valid_o               (rr_valid),
      .split_second_o           (split_second),
      .itcm_fix_o               (itcm_fix),
      .itcm_lost_o              (itcm_lost),
      .icache_parity_o          (icache_parity),
      .flag_err_o               (flag_err),
      .flag_pc_o                (flag_pc),
      .mpu_addr_o               (mpu_fetch_addr),
      .mpu_deny_i               (mpu_fetch_deny),
      .dma_valid_i              (dma_valid_i[cor_bus_pkg::DMA_ITCM]),
      .dma_beat_i               (dma_beat_i[cor_bus_pkg::DMA_ITCM]),
      .dma_ready_o              (dma_ready_o[cor_bus_pkg::DMA_ITCM]),
      .dma_done_valid_o         (dma_done_valid_o[cor_bus_pkg::DMA_ITCM]),
      .dma_done_o               (dma_done_o[cor_bus_pkg::DMA_ITCM]),
      .dma_idle_o               (dma_idle_o[cor_bus_pkg::DMA_ITCM]),
      .rf_valid_o               (rf_valid_o),
      .rf_addr_o                (rf_addr_o),
      .rf_ready_i               (rf_ready_i),
      .rf_beat_i                (rf_beat_i),
      .rf_data_i                (rf_data_i),
      .rf_last_i                (rf_last_i),
      .rf_err_i                 (rf_err_i)
  );

  // Register read and lanes
  cor_execute #(
      .NUM_SLOTS    (NUM_SLOTS),
      .SCHEME       (SCHEME),
      .PHASE_ENTRIES(PHASE_ENTRIES),
      .NUM_REGS     (NUM_REGS),
      .ITCM_BYTES   (ITCM_BYTES),
      .DTCM_BYTES   (DTCM_BYTES),
      .NUM_LANES    (NUM_LANES),
      .NUM_PAIRS    (NUM_PAIRS),
      .NUM_MEM      (NUM_MEM),
      .NUM_GPR_WR   (NUM_GPR_WR),
      .NUM_MAC      (NUM_MAC)
  ) u_execute (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_rr_i       (hold_rr),
      .kill_rr_i       (kill_rr),
      .hold_ex1_i      (hold_ex1),
      .kill_ex1_i      (kill_ex1),
      .hold_ex2_i      (hold_ex2),
      .kill_ex2_i      (kill_ex2),
      .hold_ck_i       (hold_ck),
      .kill_ck_i       (kill_ck),
      .div_block_i     (div_block),
      .withhold_i      (withhold),
      .entry_i         (irq_take || dbg_take_o),
      .faulty_pairs_i  (faulty_pairs),
      .rr_rec_i        (rr_rec),
      .d_slot_src_i    (d_slot_src),
      .d_slot_i        (d_slot),
      .ex1_rec_o       (ex1_rec),
      .ex1_new_o       (ex1_new),
      .ex2_valid_o     (ex2_valid),
      .ck_rec_o        (ck_rec),
      .br_valid_o      (br_valid),
      .br_taken_o      (br_taken),
      .br_target_o     (br_target),
      .br_agrees_o     (br_agrees),
      .ex1_fall_agrees_o(ex1_fall_agrees),
      .div_ex2_o       (div_ex2),
      .div_wait_o      (div_wait),
      .div_exc_o       (div_exc),
      .ex2_flush_o     (ex2_flush),
      .gpr_wr_i        (gpr_wr),
      .acc_wr_i        (acc_wr),
      .wb_fwd_i        (wb_fwd),
      .wb_acc_fwd_i    (wb_acc_fwd),
      .gpr_fix_o       (gpr_fix),
      .acc_fix_o       (acc_fix),
      .csr_wr_i        (csr_wr),
      .csr_rd_o        (csr_rd_port),
      .csr_wr_o        (csr_wr_port),
      .csr_rdata_i     (csr_rdata_raw),
      .csr_illegal_i   (csr_illegal),
      .minstret_low_i  (minstret_low),
      .dbg_cmd_valid_i (dbg_cmd_valid_i),
      .dbg_cmd_i       (dbg_cmd_i),
      .dbg_halted_i    (dbg_halted_i),
      .dbg_cmd_done_o  (dbg_cmd_done_o),
      .dbg_cmd_error_o (dbg_cmd_error_o),
      .dbg_cmd_rdata_o (dbg_cmd_rdata_o),
      .dbg_restart_o   (dbg_restart),
      .mpu_base_o      (mpu_data_base),
      .mpu_offset_o    (mpu_data_offset),
      .mpu_store_o     (mpu_data_store),
      .mpu_deny_i      (mpu_data_deny),
      .mem_req_o       (mem_req),
      .mem_shadow_req_o(mem_shadow_req),
      .mem_rsp_i       (mem_rsp),
      .mem_shadow_rsp_i(mem_shadow_rsp),
      .mem_wait_i      (lsu_stall_ex2),
      .mem_cut_i       (dev_cut),
      .mem_pc_o        (mem_pc),
      .ex1_group_ecc_o (ex1_group_ecc),
      .ex2_exc_slots_o (ex2_exc_slots)
  );

  // Load-store unit
  cor_lsu #(
      .NUM_MEM   (NUM_MEM),
      .NUM_SLOTS (NUM_SLOTS),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_lsu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ex1_req_i       (mem_req),
      .ex1_shadow_req_i(mem_shadow_req),
      .hold_ex1_i      (hold_ex1),
      .kill_ex1_i      (kill_ex1),
      .hold_ex2_i      (hold_ex2),
      .kill_ex2_i      (kill_ex2),
      .stall_ex2_o     (lsu_stall_ex2),
      .ex2_rsp_o       (mem_rsp),
      .ex2_shadow_rsp_o(mem_shadow_rsp),
      .commit_st_i     (commit_dtcm_st),
      .flush_i         (sb_flush),
      .step_i          (step),
      .drain_pause_i   (drain_pause),
      .replay_window_i (replay_window),
      .sb_stall_o      (sb_stall),
      .sb_empty_o      (sb_empty),
      .sb_uncommitted_o(),
      .sb_fatal_o      (sb_fatal),
      .load_corr_o     (load_corr),
      .tcm_init_i      (tcm_init_i),
      .tcm_block_i     (tcm_block_i),
      .dtcm_init_busy_o(dtcm_init_busy),
      .dma_valid_i     (dma_valid_i[cor_bus_pkg::DMA_DTCM]),
      .dma_beat_i      (dma_beat_i[cor_bus_pkg::DMA_DTCM]),
      .dma_ready_o     (dma_ready_o[cor_bus_pkg::DMA_DTCM]),
      .dma_done_valid_o(dma_done_valid_o[cor_bus_pkg::DMA_DTCM]),
      .dma_done_o      (dma_done_o[cor_bus_pkg::DMA_DTCM]),
      .dma_idle_o      (dma_idle_o[cor_bus_pkg::DMA_DTCM]),
      .lrw_clear_i     (lrw_clear),
      .lrw_rd_o        (lrw_rd_o),
      .lrw_rd_write_o  (lrw_rd_write_o),
      .lrw_rd_addr_o   (lrw_rd_addr_o),
      .lrw_rd_gnt_i    (lrw_rd_gnt_i),
      .lrw_rd_data_i   (lrw_rd_data_i),
      .lrw_rd_err_i    (lrw_rd_err_i),
      .ex1_pc_i        (mem_pc),
      .ex1_ecc_i       (ex1_group_ecc),
      .machine_i       (priv == PRIV_M),
      .ex2_exc_slots_i (ex2_exc_slots),
      .older_clear_i   (older_clear),
      .entry_wait_i    (entry_wait),
      .commit_dev_st_i (commit_dev_st),
      .commit_i        (commit),
      .trap_i          (trap.valid),
      .dev_cut_o       (dev_cut),
      .dev_hold_irq_o  (irq_hold),
      .dev_write_err_o (dev_write_err),
      .dev_err_addr_o  (dev_err_addr),
      .dev_req_o       (dev_req_o),
      .dev_rsp_i       (dev_rsp_i)
  );

  // Window stores write the configuration registers at commit and never enter the store buffer
  always_comb begin
    lrw_wr_o      = '0;
    lrw_wr_addr_o = '0;
    lrw_wr_data_o = '0;
    for (int m = 0; m < NUM_MEM; m++) begin
      commit_dtcm_st[m] = commit_st[m] && addr_region(wb_rec[m].mem_addr) == REGION_DTCM;
      commit_dev_st[m]  = commit_st[m] && addr_region(wb_rec[m].mem_addr) == REGION_DEVICE;
      lrw_wr_o[m]       = commit_st[m] && addr_region(wb_rec[m].mem_addr) == REGION_LRW;
      lrw_wr_addr_o[m]  = wb_rec[m].mem_addr[REG_ADDR_W-1:0];
      lrw_wr_data_o[m]  = wb_st_data[m];
    end
  end

  // Name the files behind a machine check from the lowest slot with an uncorrectable operand.
  // The lanes put them in the exception value, bit 0 the GPRs and bit 1 the accumulators.
  logic [1:0] uncorr_files;

  always_comb begin
    uncorr_files = '0;
    for (int slot = MAX_SLOTS - 1; slot >= 0; slot--) begin
      logic [1:0] files;
      files = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (wb_rec[lane].valid && wb_rec[lane].role != ROLE_IDLE && wb_rec[lane].ecc_fatal
            && wb_rec[lane].slot == slot_t'(slot)) begin
          files = files | wb_rec[lane].exc_tval[1:0];
        end
      end
      if (files != '0) begin
        uncorr_files = files;
      end
    end
  end

  // Extend the window queue's busy by the split cycles that off mode does not spend on it
  // A window store of a split bundle's first group commits a cycle ahead of its bundle's last
  // group, while off mode commits it with the whole bundle. A younger split bundle, whose step
  // is skipped from the cycle before the store commits on, delays the code behind it but not
  // the queue. Without the owed cycles a window access or a serializing bundle behind would
  // absorb those split cycles. The first group is the one in WB two cycles after the skipped
  // memory step, and a group that stops at an exception or a retry keeps no split cycle.
  localparam int unsigned OWED_W = 3;

  logic [1:0] skip_q;
  logic lrw_first_stop;
  logic lrw_commit;
  logic lrw_active_q;
  logic [OWED_W-1:0] lrw_owed_d;
  logic [OWED_W-1:0] lrw_owed_q;
  logic lrw_busy;

  always_comb begin
    lrw_first_stop = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lrw_first_stop = lrw_first_stop || (wb_rec[lane].valid && wb_rec[lane].role == ROLE_MAIN
                                          && wb_rec[lane].exc_valid);
    end
  end

  assign lrw_commit = |lrw_wr_o;

  // Add the first group's own cycle and each step skipped while the queue writes or in the
  // cycle before, and pay the owed cycles back on steps once it is idle
  logic [OWED_W:0] lrw_owed_sum;

  assign lrw_owed_sum = {1'b0, lrw_owed_q}
                        + (OWED_W + 1)'(skip_q[1] && lrw_commit && !lrw_first_stop)
                        + (OWED_W + 1)'(skip_q[0] && lrw_commit && !lrw_active_q)
                        + (OWED_W + 1)'(!step);

  always_comb begin
    lrw_owed_d = lrw_owed_q;
    if (lrw_wr_busy_i || lrw_commit) begin
      lrw_owed_d = lrw_owed_sum[OWED_W] ? '1 : lrw_owed_sum[OWED_W-1:0];
    end else if (step && lrw_owed_q != '0) begin
      lrw_owed_d = lrw_owed_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q       <= '0;
      lrw_owed_q   <= '0;
      lrw_active_q <= 1'b0;
    end else begin
      skip_q       <= {skip_q[0], !step};
      lrw_owed_q   <= lrw_owed_d;
      lrw_active_q <= lrw_wr_busy_i || lrw_commit;
    end
  end

  assign lrw_busy  = lrw_wr_busy_i || lrw_owed_q != '0;

  // A window access waits in EX2 until every older group has committed
  assign lrw_clear = !lrw_busy && older_clear;

  // Hold a serializing bundle until window stores have landed as well as buffered ones
  logic stores_empty;
  assign stores_empty = sb_empty && !lrw_busy;

  assign tcm_busy_o   = itcm_init_busy || dtcm_init_busy;

  // Checker, commit gate and pipeline control
  cor_check_commit #(
      .NUM_SLOTS (NUM_SLOTS),
      .SCHEME    (SCHEME),
      .RETRY_W   (RETRY_W),
      .NUM_LANES (NUM_LANES),
      .NUM_PAIRS (NUM_PAIRS),
      .NUM_MEM   (NUM_MEM),
      .NUM_GPR_WR(NUM_GPR_WR),
      .NUM_MAC   (NUM_MAC)
  ) u_check_commit (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .boot_addr_i              (boot_addr_i),
      .fetch_enable_i           (fetch_go),
      .st_reg_req_i             (st_reg_req_i),
      .st_reg_rsp_o             (st_reg_rsp_o),
      .rr_valid_i               (rr_valid),
      .ex1_rec_i                (ex1_rec),
      .ex1_new_i                (ex1_new),
      .ex2_valid_i              (ex2_valid),
      .ck_rec_i                 (ck_rec),
      .br_valid_i               (br_valid),
      .br_taken_i               (br_taken),
      .br_target_i              (br_target),
      .br_agrees_i              (br_agrees),
      .ex1_fall_agrees_i        (ex1_fall_agrees),
      .div_wait_i               (div_wait),
      .div_ex2_i                (div_ex2),
      .div_exc_i                (div_exc),
      .ex2_flush_i              (ex2_flush),
      .lsu_stall_ex2_i          (lsu_stall_ex2),
      .sb_empty_i               (stores_empty),
      .sb_fatal_i               (sb_fatal),
      .load_uncorr_o            (load_uncorr),
      .sb_flush_o               (sb_flush),
      .replay_window_o          (replay_window),
      .older_clear_o            (older_clear),
      .entry_wait_o             (entry_wait),
      .hold_rr_o                (hold_rr),
      .hold_ex1_o               (hold_ex1),
      .hold_ex2_o               (hold_ex2),
      .hold_ck_o                (hold_ck),
      .kill_d_o                 (kill_d),
      .kill_rr_o                (kill_rr),
      .kill_ex1_o               (kill_ex1),
      .kill_ex2_o               (kill_ex2),
      .kill_ck_o                (kill_ck),
      .div_block_o              (div_block),
      .redirect_valid_o         (redirect_valid),
      .redirect_pc_o            (redirect_pc),
      .rollback_redirect_valid_o(rollback_redirect_valid),
      .step_o                   (step),
      .drain_pause_o            (drain_pause),
      .pipe_empty_o             (pipe_empty),
      .irq_valid_i              (irq_valid),
      .irq_source_i             (irq_source),
      .irq_enable_i             (irq_enable),
      .irq_hold_i               (irq_hold),
      .priv_i                   (priv),
      .mtvec_i                  (mtvec),
      .mepc_i                   (mepc),
      .loop_regs_i              (loop_regs),
      .pair_fail_limit_i        (pair_fail_limit_i),
      .replay_limit_i           (replay_limit_i),
      .dbg_halt_req_i           (dbg_halt_req_i),
      .dbg_ebreak_en_i          (dbg_ebreak_en_i),
      .dbg_pc_we_i              (dbg_pc_we_i),
      .dbg_pc_i                 (dbg_pc_i),
      .dbg_restart_i            (dbg_restart),
      .dbg_take_o               (dbg_take_o),
      .dbg_ebreak_o             (dbg_ebreak_o),
      .dbg_bundle_done_o        (dbg_bundle_done_o),
      .wb_rec_o                 (wb_rec),
      .wb_st_data_o             (wb_st_data),
      .wb_fwd_o                 (wb_fwd),
      .wb_acc_fwd_o             (wb_acc_fwd),
      .gpr_wr_o                 (gpr_wr),
      .acc_wr_o                 (acc_wr),
      .commit_st_o              (commit_st),
      .csr_wr_o                 (csr_wr),
      .trap_o                   (trap),
      .mret_o                   (mret),
      .instret_inc_o            (instret_inc),
      .loop_setup_o             (loop_setup),
      .loop_counted_o           (loop_counted),
      .irq_take_o               (irq_take),
      .fence_i_o                (fence_i),
      .btb_upd_o                (btb_upd),
      .commit_o                 (commit),
      .commit_valid_o           (commit_valid),
      .arch_pc_o                (arch_pc),
      .withhold_o               (withhold),
      .withhold_cause_o         (withhold_cause),
      .mismatch_o               (mismatch),
      .mismatch_mask_o          (mismatch_mask),
      .faulty_pairs_o           (faulty_pairs),
      .pair_marked_o            (pair_marked),
      .fatal_o                  (fatal),
      .halt_o                   (halt),
      .st_gap_o                 (st_gap),
      .st_fail_o                (st_fail),
      .st_fail_pattern_o        (st_fail_pattern),
      .st_copy_err_o            (st_copy_err),
      .ck_copy_err_o            (ck_copy_err)
  );

  assign dbg_commit_o  = commit_valid;
  assign dbg_arch_pc_o = arch_pc;

  `COR_ASSERT(debug_ports_idle,
              dbg_cmd_valid_i && !dbg_cmd_done_o |-> !rr_rec[0].valid && !wb_rec[0].valid)

  // CSRs, interrupts, memory protection and fault reports
  cor_system #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_PAIRS(NUM_PAIRS),
      .NUM_MEM  (NUM_MEM)
  ) u_system (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .irq_i            (irq_i),
      .irq_reg_req_i    (irq_reg_req_i),
      .irq_reg_rsp_o    (irq_reg_rsp_o),
      .csr_rd_i         (csr_rd_port),
      .csr_wr_i         (csr_wr_port),
      .csr_rdata_o      (csr_rdata_raw),
      .csr_illegal_o    (csr_illegal),
      .minstret_low_o   (minstret_low),
      .commit_i         (commit),
      .trap_i           (trap),
      .mret_i           (mret),
      .instret_inc_i    (instret_inc),
      .loop_setup_i     (loop_setup),
      .loop_counted_i   (loop_counted),
      .irq_take_i       (irq_take),
      .bundle_done_i    (dbg_bundle_done_o),
      .loop_regs_o      (loop_regs),
      .loop_fetch_o     (loop_fetch),
      .priv_o           (priv),
      .mtvec_o          (mtvec),
      .mepc_o           (mepc),
      .irq_valid_o      (irq_valid),
      .irq_source_o     (irq_source),
      .irq_enable_o     (irq_enable),
      .mpu_fetch_addr_i (mpu_fetch_addr),
      .mpu_fetch_deny_o (mpu_fetch_deny),
      .mpu_data_base_i  (mpu_data_base),
      .mpu_data_offset_i(mpu_data_offset),
      .mpu_data_store_i (mpu_data_store),
      .mpu_data_deny_o  (mpu_data_deny),
      .withhold_i       (withhold),
      .withhold_cause_i (withhold_cause),
      .mismatch_i       (mismatch),
      .mismatch_mask_i  (mismatch_mask),
      .wb_valid_i       (wb_rec[0].valid),
      .wb_pc_i          (wb_rec[0].grp.bundle_pc),
      .faulty_pairs_i   (faulty_pairs),
      .pair_marked_i    (pair_marked),
      .fatal_i          (fatal),
      .st_fail_i        (st_fail),
      .st_fail_pattern_i(st_fail_pattern),
      .st_copy_err_i    (st_copy_err),
      .ck_copy_err_i    (ck_copy_err),
      .phase_parity_i   (phase_parity_o),
      .icache_parity_i  (icache_parity),
      .itcm_fix_i       (itcm_fix),
      .itcm_lost_i      (itcm_lost),
      .flag_err_i       (flag_err),
      .flag_pc_i        (flag_pc),
      .gpr_fix_i        (gpr_fix),
      .acc_fix_i        (acc_fix),
      .load_corr_i      (load_corr),
      .load_uncorr_i    (load_uncorr),
      .uncorr_files_i   (uncorr_files),
      .dev_write_err_i  (dev_write_err),
      .dev_err_addr_i   (dev_err_addr),
      .split_second_i   (split_second),
      .dbg_halted_i     (dbg_halted_i),
      .copy_err_o       (copy_err_o),
      .fault_corrected_o(fault_corrected_o),
      .fault_fatal_o    (fault_fatal_o),
      .fault_pairs_o    (fault_pairs_o),
      .safety_ev_o      (safety_ev_o),
      .trace_o          (trace_o)
  );

endmodule
