// Coriander-DSP core pipeline

`include "cor_assert.svh"

module cor_core
  import cor_pkg::*;
  import cor_fe_pkg::*;
  import cor_sys_pkg::*;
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

  // Lanes of pairs 0 and 1 carry the multiply-accumulate unit and the divider
  function automatic logic [NUM_LANES-1:0] mac_lane_mask();
    logic [NUM_LANES-1:0] mask;
    mask = '0;
    mask[0] = 1'b1;
    mask[1] = 1'b1;
    mask[NUM_PAIRS] = 1'b1;
    if (NUM_PAIRS + 1 < NUM_LANES) begin
      mask[NUM_PAIRS+1] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [NUM_LANES-1:0] MAC_LANES = mac_lane_mask();

  // Memory paths sit on the lanes of the memory ports and their shadows
  function automatic logic [NUM_LANES-1:0] mem_lane_mask();
    logic [NUM_LANES-1:0] mask;
    mask = '0;
    for (int port = 0; port < NUM_MEM; port++) begin
      mask[port] = 1'b1;
      mask[port+NUM_PAIRS] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [NUM_LANES-1:0] MEM_LANES = mem_lane_mask();

  // Pipeline control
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
  logic kill_all;
  logic redirect_valid;
  word_t redirect_pc;
  logic step;
  logic pipe_empty;
  logic ex1_leave;
  logic rollback_redirect_valid;
  word_t rollback_redirect_pc;
  logic [NUM_PAIRS-1:0] faulty_pairs;
  logic fatal;
  logic halt;

  // Fetch to decode
  logic fe_valid;
  fe_bundle_t fe_bundle;
  logic de_ready;
  logic itcm_fix_valid;
  word_t itcm_fix_addr;
  logic itcm_lost;
  logic split_second;

  // Stage records
  lane_rec_t [NUM_LANES-1:0] rr_rec;
  lane_rec_t [NUM_LANES-1:0] ex1_rec;
  word_t [NUM_LANES-1:0] ex1_a;
  word_t [NUM_LANES-1:0] ex1_b;
  dword_t [NUM_LANES-1:0] ex1_acc;
  logic [NUM_LANES-1:0] ex1_ecc_err;
  logic [NUM_LANES-1:0] ex1_ecc_fatal;
  logic ex1_new;
  ck_rec_t [NUM_LANES-1:0] ck_rec;
  wb_rec_t [NUM_LANES-1:0] wb_rec;

  // Bypass views
  fwd_t [NUM_LANES-1:0] ex2_fwd;
  fwd_t [NUM_LANES-1:0] ck_fwd;
  fwd_t [NUM_LANES-1:0] wb_fwd;
  acc_fwd_t [NUM_LANES-1:0] ck_acc_fwd;
  acc_fwd_t [NUM_LANES-1:0] wb_acc_fwd;
  /* verilator lint_off UNUSEDSIGNAL */
  dword_t [NUM_LANES-1:0] ex2_acc_base;
  acc_t [NUM_LANES-1:0] ex2_acc_index;
  /* verilator lint_on UNUSEDSIGNAL */
  dword_t [NUM_LANES-1:0] ex2_acc;

  // Register files
  reg_t [2*NUM_LANES-1:0] gpr_raddr;
  word_t [2*NUM_LANES-1:0] gpr_rdata;
  logic [2*NUM_LANES-1:0] gpr_rerr;
  logic [2*NUM_LANES-1:0] gpr_rfatal;
  gpr_wr_t [NUM_GPR_WR-1:0] gpr_wr;
  acc_t [NUM_LANES-1:0] acc_raddr;
  dword_t [NUM_LANES-1:0] acc_rdata;
  logic [NUM_LANES-1:0] acc_rerr;
  logic [NUM_LANES-1:0] acc_rfatal;
  acc_wr_t [NUM_MAC-1:0] acc_wr;
  logic gpr_fix;
  logic acc_fix;

  // Lane outputs. Only the memory lanes' requests and the multiply lanes' accumulator
  // operands are used, so the other lanes' bits are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LANES-1:0] br_valid;
  logic [NUM_LANES-1:0] br_taken;
  word_t [NUM_LANES-1:0] br_target;
  mem_req_t [NUM_LANES-1:0] lane_mem_req;
  logic [NUM_LANES-1:0][CSR_W-1:0] lane_csr_raddr;
  logic [NUM_LANES-1:0] lane_csr_rd;
  logic [NUM_LANES-1:0] lane_csr_will_write;
  logic [NUM_LANES-1:0] div_flush;
  /* verilator lint_on UNUSEDSIGNAL */

  // Divider engines of the lanes
  logic div_block;
  logic [NUM_LANES-1:0] div_ex2;
  logic [NUM_LANES-1:0] div_done;
  logic [NUM_LANES-1:0] div_wait;
  logic [NUM_LANES-1:0] div_exc;
  logic [NUM_LANES-1:0] div_skip;
  word_t [NUM_LANES-1:0] div_result;

  // Memory
  mem_req_t [NUM_MEM-1:0] mem_req;
  mem_rsp_t [NUM_MEM-1:0] mem_rsp;
  mem_req_t [NUM_MEM-1:0] mem_shadow_req;
  mem_rsp_t [NUM_MEM-1:0] mem_shadow_rsp;
  logic lsu_stall_ex1;
  logic lsu_stall_ex2;
  logic sb_stall;
  logic sb_empty;
  logic sb_fatal;
  logic load_corr;
  logic load_uncorr;
  logic sb_flush;
  logic [NUM_MEM-1:0] commit_st;
  logic [NUM_MEM-1:0] commit_dtcm_st;
  logic [NUM_MEM-1:0] commit_dev_st;
  word_t [NUM_MEM-1:0] mem_pc;
  logic ex1_group_ecc;
  logic [MAX_SLOTS-1:0] ex2_exc_slots;
  logic older_clear;
  logic dev_write_err;
  logic lrw_clear;
  logic replay_window;

  // Checker and gate
  logic [NUM_PAIRS-1:0] checker_mismatch;
  field_mask_t [NUM_PAIRS-1:0] checker_mask;
  logic checker_fail;
  gpr_wr_t [NUM_GPR_WR-1:0] gate_gpr_wr;
  acc_wr_t [NUM_MAC-1:0] gate_acc_wr;
  logic [NUM_MEM-1:0] gate_commit_st;
  logic gate_csr_we;
  logic gate_trap;
  logic gate_mret;
  logic gate_serialize;
  logic [$clog2(MAX_SLOTS+1)-1:0] gate_instret_inc;
  logic gate_btb_upd_valid;
  logic gate_withhold;
  logic gate_withhold_fast;
  commit_t gate_commit;
  logic gate_fatal_raw;
  logic gate_commit_valid;
  logic gate_loop_setup;
  logic gate_fence_i;
  logic gate_bundle_done;
  logic [NUM_LOOPS-1:0] gate_loop_counted;
  logic gate_irq_take;
  logic [NUM_PAIRS-1:0] mismatch;
  field_mask_t [NUM_PAIRS-1:0] mismatch_mask;
  logic ck_fail;
  logic withhold;
  withhold_e withhold_cause;
  logic withhold_fast;
  logic trap_valid;
  logic [XLEN-1:0] trap_cause;
  word_t trap_epc;
  word_t trap_tval;
  logic mret;
  logic serialize;
  logic fence_i;
  logic icache_parity;
  logic commit_valid;
  logic [NUM_PAIRS-1:0] compared;
  word_t [NUM_MEM-1:0] wb_st_data;
  logic [NUM_MEM-1:0][3:0] wb_st_strb;
  logic csr_we;
  logic [CSR_W-1:0] csr_waddr;
  word_t csr_wdata;
  logic [$clog2(MAX_SLOTS+1)-1:0] instret_inc;
  logic btb_upd_valid;
  word_t btb_upd_pc;
  logic btb_upd_taken;
  word_t btb_upd_target;
  word_t arch_pc;
  commit_t commit;
  logic gate_fatal;

  // CSR port
  logic [CSR_W-1:0] csr_raddr;
  logic csr_rd;
  logic csr_will_write;
  word_t csr_rdata;
  logic csr_illegal;
  word_t mtvec;
  word_t mepc;
  priv_e priv;
  logic mstatus_mie;
  logic meie;
  prio_t irq_level;

  // Memory protection
  localparam int unsigned NUM_MPU_PORTS = 2 * NUM_MEM;

  logic                                        mpu_hit;
  word_t                                       mpu_rdata;
  word_t                                       mpu_fetch_addr;
  logic                                        mpu_fetch_deny;
  word_t                   [NUM_MPU_PORTS-1:0] mpu_data_addr;
  logic                    [NUM_MPU_PORTS-1:0] mpu_data_store;
  logic                    [NUM_MPU_PORTS-1:0] mpu_data_deny;

  // Periodic checker self-test
  logic                                        st_gap;
  logic                                        st_test_ck;
  logic                                        st_test_wb;
  ck_rec_t                 [    NUM_LANES-1:0] st_ck_rec;
  logic                    [    NUM_PAIRS-1:0] st_compared;
  logic                    [    NUM_PAIRS-1:0] st_mismatch;
  logic                                        st_ck_fail;
  logic                                        st_irq_valid;
  irq_id_t                                     st_irq_source;
  logic                                        st_irq_enable;
  logic                                        st_irq_hold;
  priv_e                                       st_priv;
  word_t                                       st_mtvec;
  word_t                                       st_mepc;
  logic                                        st_fail;
  word_t                                       st_fail_pattern;
  logic                                        st_copy_err;

  // Copy disagreements of the triplicated registers
  logic                                        csr_copy_err;
  logic                                        mpu_copy_err;
  logic                                        irq_copy_err;

  // Interrupts
  logic                                        irq_valid;
  irq_id_t                                     irq_source;
  prio_t                                       irq_prio;
  logic                                        irq_take;
  logic                                        irq_hold;

  // Hardware loops
  cor_sys_pkg::loop_regs_t                     loop_regs;
  logic                                        loop_setup;
  logic                    [        CSR_W-1:0] loop_setup_field;
  word_t                                       loop_setup_count;
  logic                    [    NUM_LOOPS-1:0] loop_counted;
  word_t                   [    NUM_LOOPS-1:0] loop_ex1_count_q;
  word_t                   [    NUM_LOOPS-1:0] loop_ex1_through_q;
  logic                                        loop_ex1_taken_q;
  logic                                        loop_ex1_taken;

  // Keep the EX1 group's loop state for its mispredict, which redirects a cycle later
  always_comb begin
    loop_ex1_taken = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec[lane].valid && ex1_rec[lane].role == ROLE_MAIN && br_valid[lane]
          && br_taken[lane]) begin
        loop_ex1_taken = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_ex1_count_q   <= '0;
      loop_ex1_through_q <= '0;
      loop_ex1_taken_q   <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_LOOPS; i++) begin
        loop_ex1_count_q[i] <= ex1_rec[0].grp.loop.count[i];
        loop_ex1_through_q[i] <= ex1_rec[0].grp.loop.count[i]
            - word_t'(ex1_rec[0].grp.loop.counted[i]);
      end
      loop_ex1_taken_q <= loop_ex1_taken;
    end
  end

  // Debug halts and register commands
  logic                      dbg_take;
  logic                      dbg_ebreak;
  logic                      dbg_restart;
  reg_t    [2*NUM_LANES-1:0] gpr_raddr_port;
  gpr_wr_t [ NUM_GPR_WR-1:0] gpr_wr_port;
  acc_t    [  NUM_LANES-1:0] acc_raddr_port;
  acc_wr_t [    NUM_MAC-1:0] acc_wr_port;
  logic    [      CSR_W-1:0] csr_raddr_port;
  logic                      csr_rd_port;
  logic                      csr_will_write_port;
  logic                      csr_we_port;
  logic    [      CSR_W-1:0] csr_waddr_port;
  word_t                     csr_wdata_port;

  cor_dbg_access #(
      .NUM_LANES (NUM_LANES),
      .NUM_GPR_WR(NUM_GPR_WR),
      .NUM_MAC   (NUM_MAC)
  ) u_dbg_access (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (dbg_cmd_valid_i),
      .cmd_i           (dbg_cmd_i),
      .halted_i        (dbg_halted_i),
      .cmd_done_o      (dbg_cmd_done_o),
      .cmd_error_o     (dbg_cmd_error_o),
      .cmd_rdata_o     (dbg_cmd_rdata_o),
      .restart_o       (dbg_restart),
      .gpr_raddr_i     (gpr_raddr),
      .gpr_wr_i        (gpr_wr),
      .acc_raddr_i     (acc_raddr),
      .acc_wr_i        (acc_wr),
      .csr_raddr_i     (csr_raddr),
      .csr_rd_i        (csr_rd),
      .csr_will_write_i(csr_will_write),
      .csr_we_i        (csr_we),
      .csr_waddr_i     (csr_waddr),
      .csr_wdata_i     (csr_wdata),
      .gpr_raddr_o     (gpr_raddr_port),
      .gpr_wr_o        (gpr_wr_port),
      .acc_raddr_o     (acc_raddr_port),
      .acc_wr_o        (acc_wr_port),
      .csr_raddr_o     (csr_raddr_port),
      .csr_rd_o        (csr_rd_port),
      .csr_will_write_o(csr_will_write_port),
      .csr_we_o        (csr_we_port),
      .csr_waddr_o     (csr_waddr_port),
      .csr_wdata_o     (csr_wdata_port),
      .gpr_rdata_i     (gpr_rdata[0]),
      .acc_rdata_i     (acc_rdata[0]),
      .csr_rdata_i     (csr_rdata),
      .csr_illegal_i   (csr_illegal)
  );

  assign dbg_take_o = dbg_take;
  assign dbg_ebreak_o = dbg_ebreak;
  assign dbg_commit_o = commit_valid;
  assign dbg_arch_pc_o = arch_pc;

  `COR_ASSERT(debug_ports_idle,
              dbg_cmd_valid_i && !dbg_cmd_done_o |-> !rr_rec[0].valid && !wb_rec[0].valid)

  // Front end
  cor_fetch #(
      .NUM_SLOTS    (NUM_SLOTS),
      .SCHEME       (SCHEME),
      .ITCM_BYTES   (ITCM_BYTES),
      .PHASE_ENTRIES(PHASE_ENTRIES)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .boot_addr_i       (boot_addr_i),
      .fetch_enable_i    (fetch_enable_i && !dtcm_init_busy),
      .redirect_valid_i  (redirect_valid),
      .redirect_pc_i     (redirect_pc),
      .default_mode_i    (default_mode_i),
      .phase_req_i       (phase_req_i),
      .phase_rsp_o       (phase_rsp_o),
      .phase_parity_o    (phase_parity_o),
      .fe_valid_o        (fe_valid),
      .fe_bundle_o       (fe_bundle),
      .de_ready_i        (de_ready),
      .btb_upd_valid_i   (btb_upd_valid),
      .btb_upd_pc_i      (btb_upd_pc),
      .btb_upd_taken_i   (btb_upd_taken),
      .btb_upd_target_i  (btb_upd_target),
      .itcm_fix_valid_i  (itcm_fix_valid),
      .itcm_fix_addr_i   (itcm_fix_addr),
      .icache_flush_i    (fence_i),
      .icache_parity_o   (icache_parity),
      .rf_valid_o        (rf_valid_o),
      .rf_addr_o         (rf_addr_o),
      .rf_ready_i        (rf_ready_i),
      .rf_beat_i         (rf_beat_i),
      .rf_data_i         (rf_data_i),
      .rf_last_i         (rf_last_i),
      .rf_err_i          (rf_err_i),
      .tcm_init_i        (tcm_init_i),
      .tcm_block_i       (tcm_block_i),
      .itcm_init_busy_o  (itcm_init_busy),
      .loop_committed_i  (loop_regs),
      .loop_wb_restore_i (rollback_redirect_valid || dbg_restart),
      .loop_ex1_restore_i(redirect_valid && !rollback_redirect_valid && !dbg_restart),
      .loop_ex1_count_i  (loop_ex1_count_q),
      .loop_ex1_through_i(loop_ex1_through_q),
      .loop_ex1_taken_i  (loop_ex1_taken_q),
      .mpu_addr_o        (mpu_fetch_addr),
      .mpu_deny_i        (mpu_fetch_deny),
      .replay_window_i   (replay_window),
      .dma_valid_i       (dma_valid_i[cor_bus_pkg::DMA_ITCM]),
      .dma_beat_i        (dma_beat_i[cor_bus_pkg::DMA_ITCM]),
      .dma_ready_o       (dma_ready_o[cor_bus_pkg::DMA_ITCM]),
      .dma_done_valid_o  (dma_done_valid_o[cor_bus_pkg::DMA_ITCM]),
      .dma_done_o        (dma_done_o[cor_bus_pkg::DMA_ITCM]),
      .dma_idle_o        (dma_idle_o[cor_bus_pkg::DMA_ITCM])
  );

  cor_decode #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .NUM_REGS (NUM_REGS)
  ) u_decode (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fe_valid_i      (fe_valid),
      .fe_bundle_i     (fe_bundle),
      .de_ready_o      (de_ready),
      .kill_d_i        (kill_d),
      .hold_rr_i       (hold_rr),
      .kill_rr_i       (kill_rr),
      .rr_o            (rr_rec),
      .pipe_empty_i    (pipe_empty),
      .sb_stall_i      (sb_stall),
      .faulty_i        (faulty_pairs),
      .refresh_i       (withhold),
      .halt_i          (halt || dbg_halted_i),
      .gap_i           (st_gap),
      .itcm_fix_valid_o(itcm_fix_valid),
      .itcm_fix_addr_o (itcm_fix_addr),
      .itcm_lost_o     (itcm_lost),
      .split_second_o  (split_second)
  );

  // Register read
  cor_regfile #(
      .NUM_REGS(NUM_REGS),
      .NUM_RD  (2 * NUM_LANES),
      .NUM_WR  (NUM_GPR_WR)
  ) u_regfile (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raddr_i     (gpr_raddr_port),
      .rdata_o     (gpr_rdata),
      .rerr_o      (gpr_rerr),
      .rfatal_o    (gpr_rfatal),
      .wr_i        (gpr_wr_port),
      .scrub_busy_o(),
      .fix_o       (gpr_fix)
  );

  cor_accfile #(
      .NUM_RD(NUM_LANES),
      .NUM_WR(NUM_MAC)
  ) u_accfile (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raddr_i     (acc_raddr_port),
      .rdata_o     (acc_rdata),
      .rerr_o      (acc_rerr),
      .rfatal_o    (acc_rfatal),
      .wr_i        (acc_wr_port),
      .scrub_busy_o(),
      .fix_o       (acc_fix)
  );

  cor_rr_stage #(
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS),
      .MAC_LANES(MAC_LANES)
  ) u_rr_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rr_i           (rr_rec),
      .kill_rr_i      (kill_rr),
      .gpr_raddr_o    (gpr_raddr),
      .gpr_rdata_i    (gpr_rdata),
      .gpr_rerr_i     (gpr_rerr),
      .gpr_rfatal_i   (gpr_rfatal),
      .acc_raddr_o    (acc_raddr),
      .acc_rdata_i    (acc_rdata),
      .acc_rerr_i     (acc_rerr),
      .acc_rfatal_i   (acc_rfatal),
      .ex2_fwd_i      (ex2_fwd),
      .ck_fwd_i       (ck_fwd),
      .wb_fwd_i       (wb_fwd),
      .ck_acc_fwd_i   (ck_acc_fwd),
      .wb_acc_fwd_i   (wb_acc_fwd),
      .hold_ex1_i     (hold_ex1),
      .kill_ex1_i     (kill_ex1),
      .ex1_rec_o      (ex1_rec),
      .ex1_a_o        (ex1_a),
      .ex1_b_o        (ex1_b),
      .ex1_acc_o      (ex1_acc),
      .ex1_ecc_err_o  (ex1_ecc_err),
      .ex1_ecc_fatal_o(ex1_ecc_fatal),
      .ex1_new_o      (ex1_new)
  );

  // Lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam logic ShadowSide = lane >= NUM_PAIRS;
    localparam int unsigned Port = ShadowSide ? lane - NUM_PAIRS : lane;
    localparam int unsigned Peer = ShadowSide ? lane - NUM_PAIRS : lane + NUM_PAIRS;

    mem_rsp_t lane_rsp;
    logic lane_mpu_deny;

    if (MEM_LANES[lane] && ShadowSide) begin : g_shadow_rsp
      assign lane_rsp = mem_shadow_rsp[Port];
    end else if (MEM_LANES[lane]) begin : g_rsp
      assign lane_rsp = mem_rsp[Port];
    end else begin : g_no_rsp
      assign lane_rsp = '0;
    end

    // Each memory lane has its own MPU port, so the pair compares the two verdicts
    if (MEM_LANES[lane]) begin : g_mpu
      localparam int unsigned MpuPort = ShadowSide ? NUM_MEM + Port : Port;

      assign mpu_data_addr[MpuPort] = lane_mem_req[lane].addr;
      assign mpu_data_store[MpuPort] = lane_mem_req[lane].store;
      assign lane_mpu_deny = mpu_data_deny[MpuPort];
    end else begin : g_no_mpu
      assign lane_mpu_deny = 1'b0;
    end

    cor_lane #(
        .LANE        (lane),
        .HAS_MAC     (MAC_LANES[lane]),
        .HAS_MEM_PATH(MEM_LANES[lane]),
        .NUM_SLOTS   (NUM_SLOTS),
        .NUM_PAIRS   (NUM_PAIRS),
        .ITCM_BYTES  (ITCM_BYTES),
        .DTCM_BYTES  (DTCM_BYTES)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .ex1_rec_i        (ex1_rec[lane]),
        .ex1_a_i          (ex1_a[lane]),
        .ex1_b_i          (ex1_b[lane]),
        .ex1_acc_i        (ex1_acc[lane]),
        .ex1_ecc_err_i    (ex1_ecc_err[lane] || ex1_rec[lane].ifetch_ecc),
        .ex1_ecc_fatal_i  (ex1_ecc_fatal[lane]),
        .hold_ex1_i       (hold_ex1),
        .kill_ex1_i       (kill_ex1),
        .hold_ex2_i       (hold_ex2),
        .kill_ex2_i       (kill_ex2),
        .hold_ck_i        (hold_ck),
        .kill_ck_i        (kill_ck),
        .br_valid_o       (br_valid[lane]),
        .br_taken_o       (br_taken[lane]),
        .br_target_o      (br_target[lane]),
        .mem_req_o        (lane_mem_req[lane]),
        .csr_raddr_o      (lane_csr_raddr[lane]),
        .csr_rd_o         (lane_csr_rd[lane]),
        .csr_will_write_o (lane_csr_will_write[lane]),
        .ex2_acc_re_o     (),
        .ex2_acc_o        (ex2_acc_index[lane]),
        .csr_rdata_i      (csr_rdata),
        .csr_illegal_i    (csr_illegal),
        .mpu_deny_i       (lane_mpu_deny),
        .div_block_i      (div_block),
        .withhold_i       (withhold),
        .div_peer_done_i  (div_done[Peer]),
        .div_peer_result_i(div_result[Peer]),
        .div_ex2_o        (div_ex2[lane]),
        .div_done_o       (div_done[lane]),
        .div_result_o     (div_result[lane]),
        .div_wait_o       (div_wait[lane]),
        .div_exc_o        (div_exc[lane]),
        .div_skip_i       (div_skip[lane]),
        .mem_rsp_i        (lane_rsp),
        .mem_wait_i       (lsu_stall_ex2),
        .ex2_acc_base_o   (ex2_acc_base[lane]),
        .ex2_acc_i        (ex2_acc[lane]),
        .ex2_fwd_o        (ex2_fwd[lane]),
        .ck_fwd_o         (ck_fwd[lane]),
        .ck_acc_fwd_o     (ck_acc_fwd[lane]),
        .ck_rec_o         (ck_rec[lane])
    );

    // Bypass the accumulate operand in EX2
    if (MAC_LANES[lane]) begin : g_ex2_acc
      cor_acc_pick #(
          .NUM_LANES(NUM_LANES),
          .NUM_SRC  (2)
      ) u_ex2_acc (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .acc_i        (ex2_acc_index[lane]),
          .shadow_side_i(ShadowSide),
          .views_i      ({wb_acc_fwd, ck_acc_fwd}),
          .fallback_i   (ex2_acc_base[lane]),
          .data_o       (ex2_acc[lane]),
          .hit_o        ()
      );
    end else begin : g_no_ex2_acc
      assign ex2_acc[lane] = '0;
    end
  end

  // Memory requests come from the main lanes of the memory slots
  for (genvar port = 0; port < NUM_MEM; port++) begin : g_mem
    always_comb begin
      mem_req[port] = lane_mem_req[port];
      mem_req[port].valid = lane_mem_req[port].valid && ex1_rec[port].valid
                            && ex1_rec[port].role == ROLE_MAIN;
    end

    // Shadow lanes take their own load path
    always_comb begin
      mem_shadow_req[port] = lane_mem_req[port+NUM_PAIRS];
      mem_shadow_req[port].valid = lane_mem_req[port+NUM_PAIRS].valid
          && ex1_rec[port+NUM_PAIRS].valid && ex1_rec[port+NUM_PAIRS].role == ROLE_SHADOW;
    end
  end

  // Describe the EX1 and EX2 groups to the device port
  always_comb begin
    ex1_group_ecc = 1'b0;
    ex2_exc_slots = '0;
    older_clear   = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec[lane].valid && ex1_rec[lane].role != ROLE_IDLE
          && (ex1_ecc_err[lane] || ex1_ecc_fatal[lane] || ex1_rec[lane].ifetch_ecc)) begin
        ex1_group_ecc = 1'b1;
      end
      if (div_exc[lane] && ex2_fwd[lane].role == ROLE_MAIN) begin
        ex2_exc_slots[ex2_fwd[lane].slot] = 1'b1;
      end
      older_clear = older_clear && !ck_rec[lane].valid && !wb_rec[lane].valid;
    end
    for (int port = 0; port < NUM_MEM; port++) begin
      mem_pc[port] = ex1_rec[port].grp.bundle_pc | word_t'({lane_mem_req[port].slot, 2'b00});
    end
  end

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
      .stall_ex1_o     (lsu_stall_ex1),
      .stall_ex2_o     (lsu_stall_ex2),
      .ex2_rsp_o       (mem_rsp),
      .ex2_shadow_rsp_o(mem_shadow_rsp),
      .commit_st_i     (commit_dtcm_st),
      .flush_i         (sb_flush),
      .step_i          (step),
      .replay_window_i (replay_window),
      .sb_stall_o      (sb_stall),
      .sb_empty_o      (sb_empty),
      .sb_uncommitted_o(),
      .sb_fatal_o      (sb_fatal),
      .load_corr_o     (load_corr),
      .load_uncorr_o   (load_uncorr),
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
      .lrw_rd_addr_o   (lrw_rd_addr_o),
      .lrw_rd_gnt_i    (lrw_rd_gnt_i),
      .lrw_rd_data_i   (lrw_rd_data_i),
      .lrw_rd_err_i    (lrw_rd_err_i),
      .ex1_pc_i        (mem_pc),
      .ex1_ecc_i       (ex1_group_ecc),
      .machine_i       (priv == PRIV_M),
      .ex2_exc_slots_i (ex2_exc_slots),
      .older_clear_i   (older_clear),
      .commit_dev_st_i (commit_dev_st),
      .commit_i        (commit),
      .trap_i          (trap_valid),
      .dev_hold_irq_o  (irq_hold),
      .dev_write_err_o (dev_write_err),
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

  // A window access waits in EX2 until every older group has committed
  always_comb begin
    lrw_clear = !lrw_wr_busy_i;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lrw_clear = lrw_clear && !ck_rec[lane].valid && !wb_rec[lane].valid;
    end
  end

  assign tcm_busy_o = itcm_init_busy || dtcm_init_busy;

  // CSR read port serves the system operation of the EX1 group
  always_comb begin
    csr_raddr = '0;
    csr_rd = 1'b0;
    csr_will_write = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec[lane].valid && ex1_rec[lane].role == ROLE_MAIN && lane_csr_rd[lane]) begin
        csr_raddr = lane_csr_raddr[lane];
        csr_rd = 1'b1;
        csr_will_write = lane_csr_will_write[lane];
      end
    end
  end

  // Count the earlier operations of the reading bundle into a read of minstret. A serialized
  // bundle runs alone, so only its own first group can be in EX2.
  logic [$clog2(MAX_SLOTS+1)-1:0] csr_earlier_ops;
  slot_t csr_slot;
  word_t csr_rdata_raw;

  always_comb begin
    csr_slot = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec[lane].valid && ex1_rec[lane].role == ROLE_MAIN && lane_csr_rd[lane]) begin
        csr_slot = ex1_rec[lane].slot;
      end
    end
    csr_earlier_ops = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec[lane].valid && ex1_rec[lane].role == ROLE_MAIN
          && ex1_rec[lane].slot < csr_slot) begin
        csr_earlier_ops = csr_earlier_ops + 1'b1;
      end
      if (ex2_fwd[lane].valid && ex2_fwd[lane].role == ROLE_MAIN) begin
        csr_earlier_ops = csr_earlier_ops + 1'b1;
      end
    end
  end

  // Carry the same sum into a read of minstreth
  word_t minstret_low;
  logic [XLEN:0] minstret_sum;

  assign minstret_sum = {1'b0, minstret_low} + (XLEN + 1)'(csr_earlier_ops);

  always_comb begin
    unique case (csr_raddr)
      CSR_MINSTRET: csr_rdata = csr_rdata_raw + word_t'(csr_earlier_ops);
      CSR_MINSTRETH: csr_rdata = csr_rdata_raw + word_t'(minstret_sum[XLEN]);
      default: csr_rdata = csr_rdata_raw;
    endcase
  end

  cor_csr #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .raddr_i           (csr_raddr_port),
      .rd_i              (csr_rd_port),
      .will_write_i      (csr_will_write_port),
      .rdata_o           (csr_rdata_raw),
      .illegal_o         (csr_illegal),
      .mpu_hit_i         (mpu_hit),
      .mpu_rdata_i       (mpu_rdata),
      .we_i              (csr_we_port),
      .waddr_i           (csr_waddr_port),
      .wdata_i           (csr_wdata_port),
      .trap_i            (trap_valid),
      .cause_i           (trap_cause),
      .epc_i             (trap_epc),
      .tval_i            (trap_tval),
      .mret_i            (mret),
      .instret_inc_i     (instret_inc),
      .loop_setup_i      (loop_setup),
      .loop_setup_field_i(loop_setup_field),
      .loop_setup_count_i(loop_setup_count),
      .loop_setup_pc_i   (commit.bundle_pc),
      .loop_counted_i    (loop_counted),
      .loop_o            (loop_regs),
      .mtvec_o           (mtvec),
      .mepc_o            (mepc),
      .irq_take_i        (irq_take),
      .irq_prio_i        (irq_prio),
      .meip_i            (irq_valid),
      .mie_o             (mstatus_mie),
      .instret_low_o     (minstret_low),
      .priv_o            (priv),
      .meie_o            (meie),
      .level_o           (irq_level),
      .tmr_err_o         (csr_copy_err)
  );

  // Memory protection unit
  cor_mpu #(
      .NUM_PORTS(NUM_MPU_PORTS)
  ) u_mpu (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raddr_i     (csr_raddr_port),
      .hit_o       (mpu_hit),
      .rdata_o     (mpu_rdata),
      .we_i        (csr_we_port),
      .waddr_i     (csr_waddr_port),
      .wdata_i     (csr_wdata_port),
      .priv_i      (priv),
      .fetch_addr_i(mpu_fetch_addr),
      .fetch_deny_o(mpu_fetch_deny),
      .data_addr_i (mpu_data_addr),
      .data_store_i(mpu_data_store),
      .data_deny_o (mpu_data_deny),
      .err_o       (mpu_copy_err)
  );

  // Interrupt controller
  cor_irq u_irq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .irq_i        (irq_i),
      .reg_req_i    (irq_reg_req_i),
      .reg_rsp_o    (irq_reg_rsp_o),
      .level_i      (irq_level),
      .take_i       (irq_take),
      .take_source_i(irq_source),
      .req_valid_o  (irq_valid),
      .req_source_o (irq_source),
      .req_prio_o   (irq_prio),
      .err_o        (irq_copy_err)
  );

  // Checker and commit gate
  cor_checker #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_checker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ck_i        (st_ck_rec),
      .hold_ck_i   (hold_ck && !st_test_ck),
      .kill_ck_i   (kill_ck && !st_test_ck),
      .wb_o        (wb_rec),
      .wb_st_data_o(wb_st_data),
      .wb_st_strb_o(wb_st_strb),
      .compared_o  (compared),
      .mismatch_o  (checker_mismatch),
      .mask_o      (checker_mask),
      .ck_fail_o   (checker_fail),
      .wb_fwd_o    (wb_fwd),
      .wb_acc_fwd_o(wb_acc_fwd)
  );

  cor_commit_gate #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .boot_addr_i       (boot_addr_i),
      .fetch_enable_i    (fetch_enable_i && !dtcm_init_busy),
      .wb_i              (wb_rec),
      .wb_st_data_i      (wb_st_data),
      .wb_st_strb_i      (wb_st_strb),
      .compared_i        (st_compared),
      .mismatch_i        (st_mismatch),
      .ck_fail_i         (st_ck_fail),
      .mtvec_i           (st_mtvec),
      .mepc_i            (st_mepc),
      .priv_i            (st_priv),
      .irq_valid_i       (st_irq_valid),
      .irq_source_i      (st_irq_source),
      .irq_enable_i      (st_irq_enable),
      .irq_hold_i        (st_irq_hold),
      .test_i            (st_test_wb),
      .loop_i            (loop_regs),
      .loop_setup_o      (gate_loop_setup),
      .loop_setup_field_o(loop_setup_field),
      .loop_setup_count_o(loop_setup_count),
      .loop_counted_o    (gate_loop_counted),
      .dbg_halt_req_i    (dbg_halt_req_i),
      .dbg_ebreak_en_i   (dbg_ebreak_en_i),
      .dbg_pc_we_i       (dbg_pc_we_i),
      .dbg_pc_i          (dbg_pc_i),
      .dbg_take_o        (dbg_take),
      .dbg_ebreak_o      (dbg_ebreak),
      .bundle_done_o     (gate_bundle_done),
      .irq_take_o        (gate_irq_take),
      .gpr_wr_o          (gate_gpr_wr),
      .acc_wr_o          (gate_acc_wr),
      .commit_st_o       (gate_commit_st),
      .csr_we_o          (gate_csr_we),
      .csr_waddr_o       (csr_waddr),
      .csr_wdata_o       (csr_wdata),
      .trap_o            (gate_trap),
      .trap_cause_o      (trap_cause),
      .trap_epc_o        (trap_epc),
      .trap_tval_o       (trap_tval),
      .mret_o            (gate_mret),
      .serialize_o       (gate_serialize),
      .fence_i_o         (gate_fence_i),
      .instret_inc_o     (gate_instret_inc),
      .btb_upd_valid_o   (gate_btb_upd_valid),
      .btb_upd_pc_o      (btb_upd_pc),
      .btb_upd_taken_o   (btb_upd_taken),
      .btb_upd_target_o  (btb_upd_target),
      .withhold_o        (gate_withhold),
      .withhold_cause_o  (withhold_cause),
      .withhold_fast_o   (gate_withhold_fast),
      .arch_pc_o         (arch_pc),
      .commit_o          (gate_commit),
      .fatal_o           (gate_fatal_raw),
      .commit_valid_o    (gate_commit_valid)
  );

  // Periodic checker self-test
  logic [NUM_LANES-1:0] wb_valid;
  logic front_busy;

  always_comb begin
    front_busy = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wb_valid[lane] = wb_rec[lane].valid;
      front_busy = front_busy || rr_rec[lane].valid || ex1_rec[lane].valid || ex2_fwd[lane].valid;
    end
  end

  cor_selftest #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_selftest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_req_i       (st_reg_req_i),
      .reg_rsp_o       (st_reg_rsp_o),
      .fetch_enable_i  (fetch_enable_i && !dtcm_init_busy),
      .arch_pc_i       (arch_pc),
      .loop_i          (loop_regs),
      .gap_o           (st_gap),
      .ck_i            (ck_rec),
      .wb_valid_i      (wb_valid),
      .busy_i          (front_busy),
      .ck_o            (st_ck_rec),
      .test_ck_o       (st_test_ck),
      .test_wb_o       (st_test_wb),
      .compared_i      (compared),
      .mismatch_i      (checker_mismatch),
      .ck_fail_i       (checker_fail),
      .compared_o      (st_compared),
      .mismatch_o      (st_mismatch),
      .ck_fail_o       (st_ck_fail),
      .irq_valid_i     (irq_valid),
      .irq_source_i    (irq_source),
      .irq_enable_i    (mstatus_mie && meie),
      .irq_hold_i      (irq_hold),
      .priv_i          (priv),
      .mtvec_i         (mtvec),
      .mepc_i          (mepc),
      .irq_valid_o     (st_irq_valid),
      .irq_source_o    (st_irq_source),
      .irq_enable_o    (st_irq_enable),
      .irq_hold_o      (st_irq_hold),
      .priv_o          (st_priv),
      .mtvec_o         (st_mtvec),
      .mepc_o          (st_mepc),
      .wb_i            (wb_rec),
      .wb_st_data_i    (wb_st_data),
      .wb_st_strb_i    (wb_st_strb),
      .gpr_wr_i        (gate_gpr_wr),
      .acc_wr_i        (gate_acc_wr),
      .commit_st_i     (gate_commit_st),
      .csr_we_i        (gate_csr_we),
      .trap_i          (gate_trap),
      .fatal_i         (gate_fatal_raw),
      .commit_i        (gate_commit_valid),
      .withhold_i      (gate_withhold),
      .withhold_cause_i(withhold_cause),
      .irq_take_i      (gate_irq_take),
      .fail_o          (st_fail),
      .fail_pattern_o  (st_fail_pattern),
      .copy_err_o      (st_copy_err)
  );

  // Keep the test group's writes, reports and verdict from the rest of the core. Nothing follows
  // the test group down the pipeline, so the bypass and stall logic may see it.
  always_comb begin
    gpr_wr = gate_gpr_wr;
    acc_wr = gate_acc_wr;
    commit_st = gate_commit_st;
    csr_we = gate_csr_we;
    trap_valid = gate_trap;
    mret = gate_mret;
    serialize = gate_serialize;
    instret_inc = gate_instret_inc;
    btb_upd_valid = gate_btb_upd_valid;
    withhold = gate_withhold;
    withhold_fast = gate_withhold_fast;
    commit = gate_commit;
    gate_fatal = gate_fatal_raw;
    commit_valid = gate_commit_valid;
    loop_setup = gate_loop_setup;
    loop_counted = gate_loop_counted;
    fence_i = gate_fence_i;
    dbg_bundle_done_o = gate_bundle_done;
    irq_take = gate_irq_take;
    mismatch = checker_mismatch;
    mismatch_mask = checker_mask;
    ck_fail = checker_fail;
    if (st_test_wb) begin
      for (int port = 0; port < NUM_GPR_WR; port++) begin
        gpr_wr[port].en = 1'b0;
      end
      for (int port = 0; port < NUM_MAC; port++) begin
        acc_wr[port].en = 1'b0;
      end
      commit_st = '0;
      csr_we = 1'b0;
      trap_valid = 1'b0;
      mret = 1'b0;
      serialize = 1'b0;
      instret_inc = '0;
      btb_upd_valid = 1'b0;
      withhold = 1'b0;
      withhold_fast = 1'b0;
      commit.valid = 1'b0;
      gate_fatal = 1'b0;
      commit_valid = 1'b0;
      loop_setup = 1'b0;
      loop_counted = '0;
      fence_i = 1'b0;
      dbg_bundle_done_o = 1'b0;
      irq_take = 1'b0;
      mismatch = '0;
      mismatch_mask = '0;
      ck_fail = 1'b0;
    end
  end

  `COR_ASSERT(selftest_group_leaves_no_write,
              st_test_wb |-> !commit_valid && !withhold && commit_st == '0 && !csr_we)

  cor_rollback #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .RETRY_W  (RETRY_W)
  ) u_rollback (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ck_fail_i        (ck_fail),
      .commit_i         (commit_valid),
      .withhold_i       (withhold),
      .withhold_cause_i (withhold_cause),
      .withhold_fast_i  (withhold_fast),
      .mismatch_i       (mismatch),
      .mismatch_mask_i  (mismatch_mask),
      .trap_i           (trap_valid),
      .mret_i           (mret),
      .serialize_i      (serialize || dbg_take || dbg_ebreak),
      .arch_pc_i        (arch_pc),
      .ex1_leave_i      (ex1_leave),
      .pair_fail_limit_i(pair_fail_limit_i),
      .replay_limit_i   (replay_limit_i),
      .fatal_event_i    (gate_fatal || sb_fatal),
      .redirect_valid_o (rollback_redirect_valid),
      .redirect_pc_o    (rollback_redirect_pc),
      .kill_all_o       (kill_all),
      .sb_flush_o       (sb_flush),
      .div_flush_o      (div_flush),
      .replay_window_o  (replay_window),
      .record_pc_o      (),
      .record_cause_o   (),
      .retry_counts_o   (),
      .replay_count_o   (),
      .faulty_pairs_o   (faulty_pairs),
      .pair_marked_o    (),
      .fatal_o          (fatal),
      .halt_o           (halt)
  );

  // Skip the divides of an EX2 group behind an older slot's exception
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      div_skip[lane] = 1'b0;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (div_exc[other] && ex2_fwd[other].slot < ex2_fwd[lane].slot) begin
          div_skip[lane] = 1'b1;
        end
      end
    end
  end

  // Find an older group that will flush the groups behind it
  logic flush_ahead;

  always_comb begin
    flush_ahead = |div_exc;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      flush_ahead = flush_ahead
                    || (ck_rec[lane].valid && ck_rec[lane].role != ROLE_IDLE
                        && (ck_rec[lane].exc_valid || ck_rec[lane].op >= OP_CSRRW))
                    || (wb_rec[lane].valid && wb_rec[lane].role != ROLE_IDLE
                        && (wb_rec[lane].exc_valid || wb_rec[lane].op >= OP_CSRRW));
    end
  end

  // Pipeline control
  logic stage_busy;

  always_comb begin
    stage_busy = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      stage_busy = stage_busy || rr_rec[lane].valid || ex1_rec[lane].valid || ck_rec[lane].valid
                   || wb_rec[lane].valid;
    end
  end

  cor_pipe_ctrl #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS)
  ) u_pipe_ctrl (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .lsu_stall_ex1_i          (lsu_stall_ex1),
      .lsu_stall_ex2_i          (lsu_stall_ex2),
      .div_wait_i               (div_wait),
      .div_ex2_i                (div_ex2),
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
      .ex1_rec_i                (ex1_rec),
      .ex1_new_i                (ex1_new),
      .rr_valid_i               (rr_rec[0].valid),
      .flush_ahead_i            (flush_ahead),
      .br_valid_i               (br_valid),
      .br_taken_i               (br_taken),
      .br_target_i              (br_target),
      .kill_all_i               (kill_all || dbg_restart),
      .rollback_redirect_valid_i(rollback_redirect_valid || dbg_restart),
      .rollback_redirect_pc_i   (rollback_redirect_pc),
      .redirect_valid_o         (redirect_valid),
      .redirect_pc_o            (redirect_pc),
      .ex1_leave_o              (ex1_leave),
      .ex2_busy_i               (ex2_fwd[0].valid),
      .stage_busy_i             (stage_busy),
      .sb_empty_i               (sb_empty),
      .step_o                   (step),
      .pipe_empty_o             (pipe_empty)
  );

  // Faults and trace
  assign copy_err_o = csr_copy_err || mpu_copy_err || irq_copy_err || st_copy_err;
  assign fault_corrected_o = withhold && withhold_cause == WH_ECC;
  assign fault_fatal_o = fatal || st_fail;
  assign fault_pairs_o = MAX_PAIRS'(faulty_pairs);

  // Report safety events
  logic machine_check;
  logic [PAIR_W-1:0] first_pair;
  logic any_mismatch;

  assign machine_check = trap_valid && trap_cause == XLEN'(EXC_MACHINE_CHECK);

  always_comb begin
    first_pair   = '0;
    any_mismatch = 1'b0;
    for (int pair = NUM_PAIRS - 1; pair >= 0; pair--) begin
      if (mismatch[pair]) begin
        first_pair   = PAIR_W'(pair);
        any_mismatch = 1'b1;
      end
    end
  end

  always_comb begin
    safety_ev_o = '0;

    // Record a syndrome, a withhold ahead of a machine check ahead of a phase-table parity error
    if (withhold) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.pair = first_pair;
      safety_ev_o.syndrome.mask = any_mismatch ? mismatch_mask[first_pair] : '0;
      safety_ev_o.syndrome.pc = wb_rec[0].grp.bundle_pc;
      unique case (withhold_cause)
        WH_MISMATCH: safety_ev_o.syndrome.cause = SYN_MISMATCH;
        WH_ECC: safety_ev_o.syndrome.cause = SYN_ECC_CORR;
        WH_CONTROL: safety_ev_o.syndrome.cause = SYN_CONTROL;
        WH_RESUME_PC: safety_ev_o.syndrome.cause = SYN_RESUME_PC;
        default: safety_ev_o.syndrome.cause = SYN_NONE;
      endcase
    end else if (machine_check) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.cause = SYN_ECC_UNCORR;
      safety_ev_o.syndrome.pc = wb_rec[0].grp.bundle_pc;
    end else if (st_fail) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.cause = SYN_SELFTEST;
      safety_ev_o.syndrome.pc = st_fail_pattern;
    end else if (phase_parity_o) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.cause = SYN_PHASE_PARITY;
    end else if (dev_write_err) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.cause = SYN_BUS_WRITE;
      safety_ev_o.syndrome.pc = arch_pc;
    end

    // Count the events
    safety_ev_o.mismatch[NUM_PAIRS-1:0] = wb_rec[0].valid ? mismatch : '0;
    safety_ev_o.replay = withhold;
    safety_ev_o.gpr_corr = gpr_fix;
    safety_ev_o.gpr_uncorr = machine_check;
    safety_ev_o.acc_corr = acc_fix;
    safety_ev_o.itcm_corr = itcm_fix_valid;
    safety_ev_o.itcm_uncorr = itcm_lost;
    safety_ev_o.dtcm_corr = load_corr;
    safety_ev_o.dtcm_uncorr = load_uncorr;
    safety_ev_o.phase_parity = phase_parity_o;
    safety_ev_o.bus_write_err = dev_write_err;
    safety_ev_o.icache_parity = icache_parity;
    safety_ev_o.selftest_fail = st_fail;
  end

  always_comb begin
    trace_o = '0;
    trace_o.commit = commit;
    trace_o.withhold = withhold;
    trace_o.withhold_cause = withhold_cause;
    trace_o.mismatch = |mismatch && wb_rec[0].valid;
    trace_o.mismatch_pairs[NUM_PAIRS-1:0] = mismatch;
    trace_o.split_issue = split_second;
    trace_o.priv = priv;
    trace_o.irq_taken = irq_take;
    trace_o.irq_source = irq_source;
    trace_o.halted = dbg_halted_i;
    trace_o.faulty_pairs = MAX_PAIRS'(faulty_pairs);
    trace_o.fatal = fatal;
  end

  `COR_ASSERT_KNOWN(core_control_known, {redirect_valid, step, hold_ex2, kill_all})
  `COR_ASSERT(divide_wait_has_engine, div_wait != '0 |-> div_ex2 != '0)

endmodule
