// Core front end

`include "cor_assert.svh"

module cor_front
  import cor_pkg::*;
  import cor_fe_pkg::*;
  import cor_core_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_REGS = 64,
    parameter int unsigned ITCM_BYTES = 128 * 1024,
    parameter int unsigned PHASE_ENTRIES = 64,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_PAIRS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  word_t boot_addr_i,
    input  logic  fetch_enable_i,
    input  logic  tcm_init_i,
    input  logic  tcm_block_i,
    input  mode_e default_mode_i,
    output logic  itcm_init_busy_o,

    // Phase-table registers
    input  reg_req_t phase_req_i,
    output reg_rsp_t phase_rsp_o,
    output logic     phase_parity_o,

    // Redirects, predictor updates and I-cache flush from the back end
    input logic     redirect_valid_i,
    input word_t    redirect_pc_i,
    input logic     rollback_redirect_valid_i,
    input logic     dbg_restart_i,
    input btb_upd_t btb_upd_i,
    input logic     icache_flush_i,

    // Hardware loops
    input cor_sys_pkg::loop_regs_t                 loop_regs_i,
    input lane_rec_t               [NUM_LANES-1:0] ex1_rec_i,
    input logic                    [NUM_LANES-1:0] br_valid_i,
    input logic                    [NUM_LANES-1:0] br_taken_i,

    // Older groups that a refill waits for
    input logic    [NUM_LANES-1:0] ex2_valid_i,
    input ck_rec_t [NUM_LANES-1:0] ck_rec_i,
    input wb_rec_t [NUM_LANES-1:0] wb_rec_i,

    // Decode controls
    input  logic                      kill_d_i,
    input  logic                      hold_rr_i,
    input  logic                      kill_rr_i,
    input  logic                      pipe_empty_i,
    input  logic                      sb_stall_i,
    input  logic                      replay_window_i,
    input  logic      [NUM_PAIRS-1:0] faulty_pairs_i,
    input  logic                      withhold_i,
    input  logic                      halt_i,
    input  logic                      gap_i,
    output lane_rec_t [NUM_LANES-1:0] rr_rec_o,
    output src_regs_t [MAX_SLOTS-1:0] d_slot_src_o,
    output slot_t     [NUM_LANES-1:0] d_slot_o,
    output logic      [NUM_LANES-1:0] rr_valid_o,
    output logic                      split_second_o,

    // Fault events
    output logic itcm_fix_o,
    output logic itcm_lost_o,
    output logic icache_parity_o,
    output logic flag_err_o,
    output word_t flag_pc_o,

    // Fetch permission
    output word_t mpu_addr_o,
    input  logic  mpu_deny_i,

    // ITCM DMA beats
    input  logic                   dma_valid_i,
    input  cor_bus_pkg::dma_beat_t dma_beat_i,
    output logic                   dma_ready_o,
    output logic                   dma_done_valid_o,
    output cor_bus_pkg::dma_done_t dma_done_o,
    output logic                   dma_idle_o,

    // I-cache refills
    output logic                                rf_valid_o,
    output word_t                               rf_addr_o,
    input  logic                                rf_ready_i,
    input  logic                                rf_beat_i,
    input  logic  [cor_bus_pkg::AXI_DATA_W-1:0] rf_data_i,
    input  logic                                rf_last_i,
    input  logic                                rf_err_i
);

  logic                       fe_valid;
  fe_bundle_t                 fe_bundle;
  logic                       de_ready;
  logic                       de_drained;
  logic                       older_busy;
  logic                       older_redirect;
  word_t                      itcm_fix_addr;
  word_t      [NUM_LOOPS-1:0] loop_ex1_count_q;
  word_t      [NUM_LOOPS-1:0] loop_ex1_through_q;
  logic                       loop_ex1_taken_q;
  logic                       loop_ex1_taken;

  // Keep the EX1 group's loop state for its mispredict, which redirects a cycle later
  always_comb begin
    loop_ex1_taken = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec_i[lane].valid && ex1_rec_i[lane].role == ROLE_MAIN && br_valid_i[lane]
          && br_taken_i[lane]) begin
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
        loop_ex1_count_q[i] <= ex1_rec_i[0].grp.loop.count[i];
        loop_ex1_through_q[i] <= ex1_rec_i[0].grp.loop.count[i]
            - word_t'(ex1_rec_i[0].grp.loop.counted[i]);
      end
      loop_ex1_taken_q <= loop_ex1_taken;
    end
  end

  // Release a refill once every group ahead of the miss has left EX2 and none in CK or WB will
  // redirect fetch
  // Every branch and exception of a group is known once it has left EX2, and mandatory mode
  // delays that point by one cycle per split bundle, so the refill starts at the same point of
  // the bundle stream in every checking mode. The redirect of a group that traps, serializes or
  // retries a load drops the miss.
  always_comb begin
    older_busy = !de_drained;
    older_redirect = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      older_busy = older_busy || rr_rec_o[lane].valid || ex1_rec_i[lane].valid || ex2_valid_i[lane];
      older_redirect = older_redirect
                       || (ck_rec_i[lane].valid && ck_rec_i[lane].role != ROLE_IDLE
                           && (ck_rec_i[lane].exc_valid || ck_rec_i[lane].op >= OP_CSRRW))
                       || (wb_rec_i[lane].valid && wb_rec_i[lane].role != ROLE_IDLE
                           && (wb_rec_i[lane].exc_valid || wb_rec_i[lane].op >= OP_CSRRW));
    end
  end

  cor_fetch #(
      .NUM_SLOTS    (NUM_SLOTS),
      .SCHEME       (SCHEME),
      .ITCM_BYTES   (ITCM_BYTES),
      .PHASE_ENTRIES(PHASE_ENTRIES)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .boot_addr_i       (boot_addr_i),
      .fetch_enable_i    (fetch_enable_i),
      .redirect_valid_i  (redirect_valid_i),
      .redirect_pc_i     (redirect_pc_i),
      .default_mode_i    (default_mode_i),
      .phase_req_i       (phase_req_i),
      .phase_rsp_o       (phase_rsp_o),
      .phase_parity_o    (phase_parity_o),
      .fe_valid_o        (fe_valid),
      .fe_bundle_o       (fe_bundle),
      .de_ready_i        (de_ready),
      .ahead_done_i      (!older_busy && !older_redirect),
      .btb_upd_valid_i   (btb_upd_i.valid),
      .btb_upd_pc_i      (btb_upd_i.pc),
      .btb_upd_taken_i   (btb_upd_i.taken),
      .btb_upd_target_i  (btb_upd_i.target),
      .itcm_fix_valid_i  (itcm_fix_o),
      .itcm_fix_addr_i   (itcm_fix_addr),
      .icache_flush_i    (icache_flush_i),
      .icache_parity_o   (icache_parity_o),
      .rf_valid_o        (rf_valid_o),
      .rf_addr_o         (rf_addr_o),
      .rf_ready_i        (rf_ready_i),
      .rf_beat_i         (rf_beat_i),
      .rf_data_i         (rf_data_i),
      .rf_last_i         (rf_last_i),
      .rf_err_i          (rf_err_i),
      .tcm_init_i        (tcm_init_i),
      .tcm_block_i       (tcm_block_i),
      .itcm_init_busy_o  (itcm_init_busy_o),
      .loop_committed_i  (loop_regs_i),
      .loop_wb_restore_i (rollback_redirect_valid_i || dbg_restart_i),
      .loop_ex1_restore_i(redirect_valid_i && !rollback_redirect_valid_i && !dbg_restart_i),
      .loop_ex1_count_i  (loop_ex1_count_q),
      .loop_ex1_through_i(loop_ex1_through_q),
      .loop_ex1_taken_i  (loop_ex1_taken_q),
      .mpu_addr_o        (mpu_addr_o),
      .mpu_deny_i        (mpu_deny_i),
      .replay_window_i   (replay_window_i),
      .dma_valid_i       (dma_valid_i),
      .dma_beat_i        (dma_beat_i),
      .dma_ready_o       (dma_ready_o),
      .dma_done_valid_o  (dma_done_valid_o),
      .dma_done_o        (dma_done_o),
      .dma_idle_o        (dma_idle_o)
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
      .drained_o       (de_drained),
      .kill_d_i        (kill_d_i),
      .hold_rr_i       (hold_rr_i),
      .kill_rr_i       (kill_rr_i),
      .rr_o            (rr_rec_o),
      .d_slot_src_o    (d_slot_src_o),
      .d_slot_o        (d_slot_o),
      .pipe_empty_i    (pipe_empty_i),
      .sb_stall_i      (sb_stall_i),
      .faulty_i        (faulty_pairs_i),
      .refresh_i       (withhold_i),
      .halt_i          (halt_i),
      .gap_i           (gap_i),
      .itcm_fix_valid_o(itcm_fix_o),
      .itcm_fix_addr_o (itcm_fix_addr),
      .itcm_lost_o     (itcm_lost_o),
      .flag_err_o      (flag_err_o),
      .flag_pc_o       (flag_pc_o),
      .split_second_o  (split_second_o)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_rr_valid
    assign rr_valid_o[lane] = rr_rec_o[lane].valid;
  end

  `COR_ASSERT_KNOWN(loop_restore_known, {redirect_valid_i, rollback_redirect_valid_i, dbg_restart_i
                    })

endmodule
