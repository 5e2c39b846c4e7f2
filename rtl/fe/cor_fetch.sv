// Fetch unit

module cor_fetch
  import cor_pkg::*;
  import cor_fe_pkg::*;
#(
    parameter int unsigned NUM_SLOTS     = 8,
    parameter scheme_e     SCHEME        = SCHEME_PAIRED,
    parameter int unsigned ITCM_BYTES    = 128 * 1024,
    parameter int unsigned PHASE_ENTRIES = 64
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Start
    input word_t boot_addr_i,
    input logic  fetch_enable_i,

    // Redirect from the core
    input logic  redirect_valid_i,
    input word_t redirect_pc_i,

    // Checking mode: default, phase-table registers and parity report
    input  mode_e    default_mode_i,
    input  reg_req_t phase_req_i,
    output reg_rsp_t phase_rsp_o,
    output logic     phase_parity_o,

    // Bundle to decode
    output logic       fe_valid_o,
    output fe_bundle_t fe_bundle_o,
    input  logic       de_ready_i,
    input  logic       ahead_done_i,

    // BTB update at commit
    input logic  btb_upd_valid_i,
    input word_t btb_upd_pc_i,
    input logic  btb_upd_taken_i,
    input word_t btb_upd_target_i,

    // ITCM correction from decode
    input logic  itcm_fix_valid_i,
    input word_t itcm_fix_addr_i,

    // I-cache invalidation and parity report
    input  logic icache_flush_i,
    output logic icache_parity_o,

    // I-cache refills over the AXI master
    output logic                                rf_valid_o,
    output word_t                               rf_addr_o,
    input  logic                                rf_ready_i,
    input  logic                                rf_beat_i,
    input  logic  [cor_bus_pkg::AXI_DATA_W-1:0] rf_data_i,
    input  logic                                rf_last_i,
    input  logic                                rf_err_i,

    // ITCM zeroing
    input  logic tcm_init_i,
    input  logic tcm_block_i,
    output logic itcm_init_busy_o,

    // Hardware loops: committed registers and the restore with a redirect
    input cor_sys_pkg::loop_regs_t       loop_committed_i,
    input logic                          loop_wb_restore_i,
    input logic                          loop_ex1_restore_i,
    input word_t                   [1:0] loop_ex1_count_i,
    input word_t                   [1:0] loop_ex1_through_i,
    input logic                          loop_ex1_taken_i,

    // Memory protection of the fetch address
    output word_t mpu_addr_o,
    input  logic  mpu_deny_i,

    // DMA beats into the ITCM
    input  logic                   replay_window_i,
    input  logic                   dma_valid_i,
    input  cor_bus_pkg::dma_beat_t dma_beat_i,
    output logic                   dma_ready_o,
    output logic                   dma_done_valid_o,
    output cor_bus_pkg::dma_done_t dma_done_o,
    output logic                   dma_idle_o
);

  `include "cor_assert.svh"

  localparam int unsigned BUNDLE_SHIFT = $clog2(4 * NUM_SLOTS);
  localparam int unsigned ITCM_ADDR_W = $clog2(ITCM_BYTES);
  localparam int unsigned COPIES = 3;
  localparam int unsigned SKID_DEPTH = 2;

  `COR_STATIC_ASSERT(gen_slots_check, NUM_SLOTS == 2 || NUM_SLOTS == 4 || NUM_SLOTS == 8,
                     "NUM_SLOTS must be 2, 4 or 8")

  typedef logic [1:0] count_t;

  // Fetch state, three copies each
  word_t      [                  COPIES-1:0] pc_q;
  logic       [                  COPIES-1:0] started_q;
  logic       [                  COPIES-1:0] stopped_q;
  logic       [                  COPIES-1:0] f2_valid_q;
  count_t     [                  COPIES-1:0] skid_count_q;
  word_t                                     pc_vote;
  logic                                      started_vote;
  logic                                      stopped_vote;
  logic                                      f2_valid;
  count_t                                    skid_count;
  count_t                                    skid_count_d;
  word_t                                     pc_d;
  logic                                      started_d;
  logic                                      stopped_d;

  logic                                      itcm_ready;
  cw32_t      [               NUM_SLOTS-1:0] itcm_rdata;
  logic                                      dma_req;
  logic                                      dma_we;
  logic                                      dma_lock;
  logic       [ITCM_ADDR_W-BUNDLE_SHIFT-1:0] dma_row;
  logic       [               NUM_SLOTS-1:0] dma_columns;
  cw32_t      [               NUM_SLOTS-1:0] dma_wdata;
  logic                                      dma_gnt;
  logic                                      btb_hit;
  word_t                                     btb_target;

  word_t                                     f1_pc;
  logic                                      f1_stopped;
  logic                                      f1_space;
  logic                                      f1_fire;
  logic                                      f1_fault;
  logic                                      f1_in_itcm;
  logic                                      f1_in_cache;
  logic                                      f1_port_ready;
  word_t                                     f1_next_pc;

  word_t                                     f2_pc_q;
  pred_t                                     f2_pred_q;
  logic                                      f2_fault_q;
  logic                                      f2_fault_copy_q;
  fe_bundle_t                                f2_bundle;
  logic                                      f2_in_cache;
  logic                                      f2_check;
  logic                                      f2_stop;
  logic                                      f2_offer;

  logic                                      cache_ready;
  logic                                      cache_hit;
  logic                                      cache_miss;
  logic                                      cache_fault;
  cw32_t      [               NUM_SLOTS-1:0] cache_cw;

  fe_bundle_t                                skid_q          [SKID_DEPTH];
  logic                                      transfer;
  logic                                      skid_pop;
  logic                                      skid_push;

  // Vote the fetch state
  // The valid and count copies keep one flip from losing a fault bundle, which would hang fetch.
  assign pc_vote = (pc_q[0] & pc_q[1]) | (pc_q[0] & pc_q[2]) | (pc_q[1] & pc_q[2]);
  assign started_vote = (started_q[0] & started_q[1]) | (started_q[0] & started_q[2])
                        | (started_q[1] & started_q[2]);
  assign stopped_vote = (stopped_q[0] & stopped_q[1]) | (stopped_q[0] & stopped_q[2])
                        | (stopped_q[1] & stopped_q[2]);
  assign f2_valid = (f2_valid_q[0] & f2_valid_q[1]) | (f2_valid_q[0] & f2_valid_q[2])
                    | (f2_valid_q[1] & f2_valid_q[2]);
  assign skid_count = (skid_count_q[0] & skid_count_q[1]) | (skid_count_q[0] & skid_count_q[2])
                      | (skid_count_q[1] & skid_count_q[2]);

  // Pick the F1 PC, a redirect first
  assign f1_pc = redirect_valid_i ? redirect_pc_i : pc_vote;
  assign f1_stopped = stopped_vote && !redirect_valid_i;
  assign f1_in_itcm = f1_pc[XLEN-1:ITCM_ADDR_W] == ITCM_BASE[XLEN-1:ITCM_ADDR_W];
  assign f1_in_cache = addr_region(f1_pc) == REGION_DEVICE;
  assign f1_fault = !(f1_in_itcm || f1_in_cache) || mpu_deny_i;
  assign f1_port_ready = f1_in_cache ? cache_ready : itcm_ready;
  assign mpu_addr_o = f1_pc;

  // Issue only when the skid buffer can take the bundle whatever decode does next cycle.
  // This keeps de_ready_i out of the ITCM address path.
  assign f1_space = redirect_valid_i || skid_count == count_t'(0)
                    || (skid_count == count_t'(1) && !f2_valid);
  assign f1_fire = started_vote && !f1_stopped && f1_space && f1_port_ready;

  // Go to the predicted target, a loop start or the next bundle
  word_t       f1_seq_pc;
  loop_state_t f2_loop;
  logic        f2_loop_back;
  word_t       f2_loop_target;

  assign f1_next_pc = btb_hit ? btb_target : f1_seq_pc;

  cor_hwloop #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_hwloop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .committed_i   (loop_committed_i),
      .wb_restore_i  (loop_wb_restore_i),
      .ex1_restore_i (loop_ex1_restore_i),
      .ex1_count_i   (loop_ex1_count_i),
      .ex1_through_i (loop_ex1_through_i),
      .ex1_taken_i   (loop_ex1_taken_i),
      .f1_pc_i       (f1_pc),
      .f1_fire_i     (f1_fire),
      .f1_predicted_i(btb_hit),
      .f1_seq_pc_o   (f1_seq_pc),
      .f2_state_o    (f2_loop),
      .f2_back_o     (f2_loop_back),
      .f2_target_o   (f2_loop_target)
  );

  always_comb begin
    pc_d      = f1_pc;
    started_d = started_vote;
    stopped_d = f1_stopped;
    if (!started_vote) begin
      pc_d      = boot_addr_i;
      started_d = fetch_enable_i;
      stopped_d = 1'b0;
    end else if (f2_stop) begin
      // Drop the bundle fired behind a miss and fetch the missed one again once the line is in.
      // After a refill error, stop as after a fault found in F1.
      pc_d      = f2_pc_q;
      stopped_d = cache_fault;
    end else if (f1_fire) begin
      pc_d      = f1_next_pc;
      stopped_d = f1_fault;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q         <= '0;
      started_q    <= '0;
      stopped_q    <= '0;
      f2_valid_q   <= '0;
      skid_count_q <= '0;
    end else begin
      pc_q         <= {COPIES{pc_d}};
      started_q    <= {COPIES{started_d}};
      stopped_q    <= {COPIES{stopped_d}};
      f2_valid_q   <= {COPIES{f1_fire && !f2_stop}};
      skid_count_q <= {COPIES{skid_count_d}};
    end
  end

  // Branch target buffer
  cor_btb #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_btb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lookup_pc_i (f1_pc),
      .hit_o       (btb_hit),
      .target_o    (btb_target),
      .upd_valid_i (btb_upd_valid_i),
      .upd_pc_i    (btb_upd_pc_i),
      .upd_taken_i (btb_upd_taken_i),
      .upd_target_i(btb_upd_target_i)
  );

  // Instruction TCM
  cor_itcm #(
      .NUM_SLOTS (NUM_SLOTS),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_itcm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tcm_init_i   (tcm_init_i),
      .init_busy_o  (itcm_init_busy_o),
      .block_i      (tcm_block_i),
      .fetch_ready_o(itcm_ready),
      .fetch_req_i  (f1_fire && f1_in_itcm),
      .fetch_row_i  (f1_pc[ITCM_ADDR_W-1:BUNDLE_SHIFT]),
      .rdata_o      (itcm_rdata),
      .fix_valid_i  (itcm_fix_valid_i),
      .fix_addr_i   (itcm_fix_addr_i),
      .dma_hold_i   (replay_window_i),
      .dma_req_i    (dma_req),
      .dma_we_i     (dma_we),
      .dma_lock_i   (dma_lock),
      .dma_row_i    (dma_row),
      .dma_columns_i(dma_columns),
      .dma_wdata_i  (dma_wdata),
      .dma_gnt_o    (dma_gnt)
  );

  // Instruction cache for every fetch outside the TCM apertures
  // F2 is in the cache when its PC says so, so a flip of the PC that labels the bundle also
  // moves the tag compare, and the commit gate's resume-PC check sees it.
  assign f2_in_cache = addr_region(f2_pc_q) == REGION_DEVICE;
  assign f2_check = f2_valid && f2_in_cache && !f2_fault_q && !redirect_valid_i && cache_ready;
  assign f2_stop = cache_miss || cache_fault;

  // Start a refill only once nothing ahead of the miss can send fetch elsewhere. A refill that
  // starts earlier, or on a wrong path, would hide the cycles that mandatory mode adds for the
  // bundles around it.
  logic refill_go;

  assign refill_go = skid_count == count_t'(0) && ahead_done_i;

  cor_icache #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_icache (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_i     (f1_fire && f1_in_cache && !mpu_deny_i),
      .lookup_pc_i  (f1_pc),
      .ready_o      (cache_ready),
      .check_i      (f2_check),
      .check_pc_i   (f2_pc_q),
      .hit_o        (cache_hit),
      .miss_o       (cache_miss),
      .fault_o      (cache_fault),
      .cw_o         (cache_cw),
      .refill_go_i  (refill_go),
      .refill_drop_i(redirect_valid_i),
      .flush_i      (icache_flush_i),
      .parity_err_o (icache_parity_o),
      .rf_valid_o   (rf_valid_o),
      .rf_addr_o    (rf_addr_o),
      .rf_ready_i   (rf_ready_i),
      .rf_beat_i    (rf_beat_i),
      .rf_data_i    (rf_data_i),
      .rf_last_i    (rf_last_i),
      .rf_err_i     (rf_err_i)
  );

  // DMA beats into ITCM rows
  cor_itcm_dma #(
      .NUM_SLOTS (NUM_SLOTS),
      .ITCM_BYTES(ITCM_BYTES)
  ) u_itcm_dma (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(dma_valid_i),
      .beat_i      (dma_beat_i),
      .beat_ready_o(dma_ready_o),
      .done_valid_o(dma_done_valid_o),
      .done_o      (dma_done_o),
      .idle_o      (dma_idle_o),
      .req_o       (dma_req),
      .we_o        (dma_we),
      .lock_o      (dma_lock),
      .row_o       (dma_row),
      .columns_o   (dma_columns),
      .wdata_o     (dma_wdata),
      .gnt_i       (dma_gnt),
      .rdata_i     (itcm_rdata)
  );

  // Look up the checking mode, ranges in F1 and priority in F2
  mode_e f2_mode;
  logic  f2_mode_parity;

  if (SCHEME == SCHEME_PAIRED) begin : g_phase
    cor_phase_table #(
        .NUM_SLOTS    (NUM_SLOTS),
        .PHASE_ENTRIES(PHASE_ENTRIES)
    ) u_phase (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .reg_req_i     (phase_req_i),
        .reg_rsp_o     (phase_rsp_o),
        .lookup_i      (f1_fire),
        .lookup_pc_i   (f1_pc),
        .default_mode_i(default_mode_i),
        .mode_o        (f2_mode),
        .mode_parity_o (f2_mode_parity),
        .parity_event_o(phase_parity_o)
    );
  end else begin : g_no_phase
    // The dedicated scheme checks every group, so the mode is not looked up.
    /* verilator lint_off UNUSEDSIGNAL */
    reg_req_t unused_phase_req;
    mode_e    unused_default_mode;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_phase_req = phase_req_i;
    assign unused_default_mode = default_mode_i;
    assign phase_rsp_o = '{rdata: '0, err: 1'b1};
    assign f2_mode = MODE_MANDATORY;
    assign f2_mode_parity = ^MODE_MANDATORY;
    assign phase_parity_o = 1'b0;
  end

  // Track the bundle in F2
  always_ff @(posedge clk_i) begin
    if (f1_fire) begin
      f2_pc_q          <= f1_pc;
      f2_pred_q.taken  <= btb_hit;
      f2_pred_q.target <= btb_hit ? btb_target : '0;
      f2_fault_q       <= f1_fault;
      f2_fault_copy_q  <= f1_fault;
    end
  end

  // Predecode the ITCM or cache words, padding unbuilt slots with NOPs
  always_comb begin
    f2_bundle             = '0;
    f2_bundle.pc          = f2_pc_q;
    f2_bundle.pred        = f2_pred_q;
    f2_bundle.fetch_fault = f2_fault_q || cache_fault;
    f2_bundle.mode        = f2_mode;
    f2_bundle.mode_parity = f2_mode_parity;
    f2_bundle.loop        = f2_loop;
    f2_bundle.loop_back   = f2_loop_back;
    f2_bundle.loop_target = f2_loop_target;
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      if (slot >= NUM_SLOTS) begin
        f2_bundle.cw[slot] = cor_secded_pkg::NOP_CW;
      end else if (f2_bundle.fetch_fault) begin
        f2_bundle.cw[slot] = '0;
      end else if (f2_in_cache) begin
        f2_bundle.cw[slot] = cache_cw[slot];
      end else begin
        f2_bundle.cw[slot] = itcm_rdata[slot];
      end
      f2_bundle.is_nop[slot] = predecode_nop(f2_bundle.cw[slot]);
      f2_bundle.uclass[slot] = predecode_class(f2_bundle.cw[slot]);
    end

    // Cover the flags with even parity, the fault bit from its own copy
    f2_bundle.flag_parity = ^{f2_bundle.is_nop, f2_bundle.uclass, f2_fault_copy_q || cache_fault};
  end

  // Offer the oldest bundle, skid entries before F2, a cached one only on a hit or a fault
  assign f2_offer = f2_valid && (!f2_in_cache || f2_fault_q || cache_hit || cache_fault);
  assign fe_valid_o = (skid_count != count_t'(0) || f2_offer) && !redirect_valid_i;
  assign fe_bundle_o = (skid_count != count_t'(0)) ? skid_q[0] : f2_bundle;
  assign transfer = fe_valid_o && de_ready_i;

  // Park an F2 bundle that decode does not take
  assign skid_pop = transfer && skid_count != count_t'(0);
  assign skid_push = f2_offer && !redirect_valid_i && !(transfer && skid_count == count_t'(0));
  assign skid_count_d = redirect_valid_i ? count_t'(0)
                                         : skid_count + count_t'(skid_push) - count_t'(skid_pop);

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      skid_q[0] <= skid_q[1];
    end
    if (skid_push) begin
      if (skid_count == count_t'(skid_pop)) begin
        skid_q[0] <= f2_bundle;
      end else begin
        skid_q[1] <= f2_bundle;
      end
    end
  end

  `COR_ASSERT(bundle_held_until_taken,
              fe_valid_o && !de_ready_i |=> redirect_valid_i || fe_valid_o && $stable(fe_bundle_o))
  `COR_ASSERT(bundle_known, fe_valid_o |-> !$isunknown({fe_bundle_o.pc, fe_bundle_o.pred,
                                                        fe_bundle_o.fetch_fault}))
  `COR_ASSERT(no_fetch_while_init, itcm_init_busy_o |-> !f1_fire && !fe_valid_o)
  `COR_ASSERT(redirect_drops_offer, redirect_valid_i |-> !fe_valid_o)
  `COR_ASSERT(redirect_empties_skid, redirect_valid_i |=> skid_count == count_t'(0))
  `COR_ASSERT(skid_within_depth, skid_count <= count_t'(SKID_DEPTH))
  `COR_ASSERT(skid_room_for_f2, skid_count + count_t'(f2_valid) <= count_t'(SKID_DEPTH))
  `COR_ASSERT(redirect_after_start, redirect_valid_i |-> started_vote)
  `COR_ASSERT(redirect_word_aligned, redirect_valid_i |-> redirect_pc_i[1:0] == 2'b00)
  `COR_ASSERT_KNOWN(valid_known, fe_valid_o)
  `COR_ASSERT_KNOWN(fire_known, f1_fire)
  `COR_ASSERT(cache_bundle_answered, f2_check |-> cache_hit || cache_miss || cache_fault)
  `COR_ASSERT(miss_fetched_again, cache_miss |=> redirect_valid_i || pc_vote == $past(f2_pc_q))

endmodule
