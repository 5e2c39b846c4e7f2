// Load-store unit

module cor_lsu
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter int unsigned NUM_MEM = 2,
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned DTCM_BYTES = 256 * 1024,
    parameter int unsigned SB_ENTRIES = 16
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // EX1 requests of the main and shadow lanes, and pipeline control
    input  mem_req_t [NUM_MEM-1:0] ex1_req_i,
    input  mem_req_t [NUM_MEM-1:0] ex1_shadow_req_i,
    input  logic                   hold_ex1_i,
    input  logic                   kill_ex1_i,
    input  logic                   hold_ex2_i,
    input  logic                   kill_ex2_i,
    output logic                   stall_ex2_o,

    // EX2 load data of each side
    output mem_rsp_t [NUM_MEM-1:0] ex2_rsp_o,
    output mem_rsp_t [NUM_MEM-1:0] ex2_shadow_rsp_o,

    // Commit, flush and cycle steps
    input logic [NUM_MEM-1:0] commit_st_i,
    input logic               flush_i,
    input logic               step_i,
    input logic               drain_pause_i,
    input logic               replay_window_i,

    // Store-buffer state
    output logic sb_stall_o,
    output logic sb_empty_o,
    output logic sb_uncommitted_o,
    output logic sb_fatal_o,

    // Loads that read a DTCM word with an error
    output logic load_corr_o,

    // TCM zeroing
    input  logic tcm_init_i,
    input  logic tcm_block_i,
    output logic dtcm_init_busy_o,

    // DMA beats from the AXI slave
    input  logic                   dma_valid_i,
    input  cor_bus_pkg::dma_beat_t dma_beat_i,
    output logic                   dma_ready_o,
    output logic                   dma_done_valid_o,
    output cor_bus_pkg::dma_done_t dma_done_o,
    output logic                   dma_idle_o,

    // Local register window
    input  logic                   lrw_clear_i,
    output logic                   lrw_rd_o,
    output logic                   lrw_rd_write_o,
    output logic  [REG_ADDR_W-1:0] lrw_rd_addr_o,
    input  logic                   lrw_rd_gnt_i,
    input  word_t                  lrw_rd_data_i,
    input  logic                   lrw_rd_err_i,

    // Device accesses through the AXI master
    input  word_t                  [NUM_MEM-1:0] ex1_pc_i,
    input  logic                                 ex1_ecc_i,
    input  logic                                 machine_i,
    input  logic                   [MAX_SLOTS-1:0] ex2_exc_slots_i,
    input  logic                                 older_clear_i,
    input  logic                                 entry_wait_i,
    input  logic                   [NUM_MEM-1:0] commit_dev_st_i,
    input  commit_t                              commit_i,
    input  logic                                 trap_i,
    output logic                   [NUM_MEM-1:0] dev_cut_o,
    output logic                                 dev_hold_irq_o,
    output logic                                 dev_write_err_o,
    output word_t                                dev_err_addr_o,
    output cor_bus_pkg::dev_req_t                dev_req_o,
    input  cor_bus_pkg::dev_rsp_t                dev_rsp_i
);

  `include "cor_assert.svh"

  localparam int unsigned WADDR_W = $clog2(DTCM_BYTES / BYTES);
  localparam int unsigned IDX_W = $clog2(SB_ENTRIES);
  localparam int unsigned CNT_W = IDX_W + 1;

  // Bank ports
  logic [NUM_BANKS-1:0] bank_req;
  logic [NUM_BANKS-1:0] bank_we;
  waddr_t [NUM_BANKS-1:0] bank_waddr;
  cw32_t [NUM_BANKS-1:0] bank_wdata;
  cw32_t [NUM_BANKS-1:0] bank_rdata;
  logic init_busy;
  logic back_step;

  // Arbiter requests and grants per bank
  logic [NUM_BANKS-1:0] cont_req;
  logic [NUM_BANKS-1:0] await_req;
  logic [NUM_BANKS-1:0][NUM_MEM-1:0] load_req;
  logic [NUM_BANKS-1:0] scrub_req;
  logic [NUM_BANKS-1:0] drain_req;
  logic [NUM_BANKS-1:0] reserved;
  logic [NUM_BANKS-1:0] cont_gnt;
  logic [NUM_BANKS-1:0] await_gnt;
  logic [NUM_BANKS-1:0][NUM_MEM-1:0] load_gnt;
  logic [NUM_BANKS-1:0] scrub_gnt;
  logic [NUM_BANKS-1:0] drain_gnt;
  logic [NUM_BANKS-1:0] dma_req;
  logic [NUM_BANKS-1:0] dma_gnt;

  // Sequencers
  logic [NUM_BANKS-1:0] drain_cont;
  logic [NUM_BANKS-1:0] drain_reserved;
  logic [NUM_BANKS-1:0] scrub_cont;
  logic [NUM_BANKS-1:0] scrub_reserved;
  bank_op_t drain_op;
  bank_op_t scrub_op;
  logic [NUM_BANKS-1:0] dma_cont;
  logic [NUM_BANKS-1:0] dma_reserved;
  bank_op_t [NUM_BANKS-1:0] dma_op;
  logic dma_report;
  waddr_t dma_report_waddr;
  logic drain_pop;

  // EX1 ports
  logic [NUM_MEM-1:0] ex1_load;
  mem_req_t shadow_slot0;
  logic [NUM_MEM-1:0] ex1_store;
  logic [NUM_MEM-1:0] ex1_window;
  logic [NUM_MEM-1:0] ex1_device;
  mem_req_t [NUM_MEM-1:0] path_req;
  mem_req_t [NUM_MEM-1:0] shadow_path_req;
  bank_t [NUM_MEM-1:0] ex1_bank;
  logic [NUM_MEM-1:0] ex1_ld_req;
  bank_t [NUM_MEM-1:0] ex2_bank;
  logic [NUM_MEM-1:0] ex2_ld_req;
  bank_t [NUM_MEM-1:0] ld_bank;
  waddr_t [NUM_MEM-1:0] ld_waddr;
  logic [NUM_MEM-1:0] ld_gnt;
  logic ex1_leave;

  // EX2 store register
  logic [NUM_MEM-1:0] ex2_valid_q;
  logic [NUM_MEM-1:0] ex2_store_q;
  logic [NUM_MEM-1:0] ex2_load_q;
  logic [NUM_MEM-1:0] ex2_window_q;
  logic [NUM_MEM-1:0] ex2_device;
  mem_size_e [NUM_MEM-1:0] ex2_size;
  logic [NUM_MEM-1:0][REG_ADDR_W-1:0] ex2_reg_addr_q;
  cw32_t [NUM_MEM-1:0] ex2_data_q;
  cw32_t [NUM_MEM-1:0] ex2_meta_q;
  logic ex2_leave;

  // Load paths of both sides
  mem_rsp_t [NUM_MEM-1:0] path_rsp;
  mem_rsp_t [NUM_MEM-1:0] shadow_path_rsp;
  logic [NUM_MEM-1:0] main_wait;
  logic [NUM_MEM-1:0] shadow_wait;
  logic [NUM_MEM-1:0] main_pend;
  logic [NUM_MEM-1:0] shadow_pend;
  logic [NUM_MEM-1:0] main_await;
  logic [NUM_MEM-1:0] shadow_await;
  logic [NUM_MEM-1:0] fwd_bad;
  logic [NUM_MEM-1:0][IDX_W-1:0] fwd_idx;
  logic [NUM_MEM-1:0] ex2_load;
  waddr_t [NUM_MEM-1:0] ex2_waddr;
  cw32_t [NUM_MEM-1:0] ex2_image;

  // Local register window
  logic window_stall;
  cw32_t [NUM_MEM-1:0] window_rdata;
  logic [NUM_MEM-1:0] window_exc;
  exc_e [NUM_MEM-1:0] window_cause;

  // Store buffer
  sb_view_t [SB_ENTRIES-1:0] sb_view;
  logic [IDX_W-1:0] sb_tail;
  logic buffer_empty;
  logic sb_meta_err;
  logic head_ready;
  logic head_device;
  logic head_lost;
  waddr_t head_waddr;
  strb_t head_strb;
  cw32_t head_meta;
  cw32_t head_data;
  mem_size_e head_size;
  logic head_machine;
  logic [NUM_MEM-1:0] alloc;
  sb_kind_t [NUM_MEM-1:0] alloc_kind;
  logic [NUM_MEM-1:0] sb_commit;
  logic sb_pop;
  logic [CNT_W-1:0] inflight;
  logic fix_q;
  logic [IDX_W-1:0] fix_idx_q;

  // Scrub reports
  logic [NUM_MEM-1:0] report_q;
  waddr_t [NUM_MEM-1:0] report_waddr_q;
  cw32_t [NUM_MEM-1:0] report_cw_q;
  logic [NUM_MEM-1:0] report;

  logic await;

  // Device port
  logic dev_stall;
  logic dev_bus_wait;
  logic dev_lost;
  logic dev_pop;

  assign back_step = step_i && !init_busy;

  // Bank requests

  // Ask for the bank as the group leaves EX1, or from EX2 while the load waits for it
  // A grant never holds EX1. A load that misses its bank moves on and waits in EX2, where the
  // hold comes from a register, so the bank order stays off the path into the pipeline holds.
  for (genvar m = 0; m < NUM_MEM; m++) begin : gen_ex1
    assign ex1_bank[m] = ex1_req_i[m].addr[2+:BANK_W];
    assign ex1_load[m] = ex1_req_i[m].valid && ex1_req_i[m].load;
    assign ex1_store[m] = ex1_req_i[m].valid && ex1_req_i[m].store;
    assign ex1_window[m] = addr_region(ex1_req_i[m].addr) == REGION_LRW;
    assign ex1_device[m] = addr_region(ex1_req_i[m].addr) == REGION_DEVICE;
    assign ex1_ld_req[m] = ex1_load[m] && !ex1_window[m] && !ex1_device[m] && !hold_ex1_i
                        && !kill_ex1_i;

    assign ex2_bank[m] = ex2_waddr[m][BANK_W-1:0];
    assign ex2_ld_req[m] = (main_pend[m] || shadow_pend[m]) && !kill_ex2_i;

    assign ld_bank[m] = ex2_ld_req[m] ? ex2_bank[m] : ex1_bank[m];
    assign ld_waddr[m] = ex2_ld_req[m] ? ex2_waddr[m] : waddr_t'(ex1_req_i[m].addr[2+:WADDR_W]);

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank_req
      assign load_req[bank][m] = (ex1_ld_req[m] || ex2_ld_req[m]) && ld_bank[m] == BANK_W'(bank);
    end

    assign ld_gnt[m] = (ex1_ld_req[m] || ex2_ld_req[m]) && load_gnt[ld_bank[m]][m];
  end

  // Keep device accesses out of the bank load paths, which would forward or merge by word address
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      path_req[m] = ex1_req_i[m];
      shadow_path_req[m] = ex1_shadow_req_i[m];
      if (ex1_device[m]) begin
        path_req[m].load  = 1'b0;
        path_req[m].store = 1'b0;
      end
      if (addr_region(ex1_shadow_req_i[m].addr) == REGION_DEVICE) begin
        shadow_path_req[m].load  = 1'b0;
        shadow_path_req[m].store = 1'b0;
      end
    end
  end
  assign ex1_leave   = !hold_ex1_i && !kill_ex1_i;

  // Load paths, one per side, so that a flip in one shows as a mismatch
  cor_lsu_load #(
      .NUM_MEM   (NUM_MEM),
      .DTCM_BYTES(DTCM_BYTES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_main_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ex1_req_i     (path_req),
      .ex1_slot0_i   (path_req[0]),
      .ld_gnt_i      (ld_gnt),
      .hold_ex1_i    (hold_ex1_i),
      .kill_ex1_i    (kill_ex1_i),
      .hold_ex2_i    (hold_ex2_i),
      .kill_ex2_i    (kill_ex2_i),
      .bank_req_i    (bank_req),
      .bank_we_i     (bank_we),
      .bank_waddr_i  (bank_waddr),
      .bank_wdata_i  (bank_wdata),
      .bank_rdata_i  (bank_rdata),
      .sb_view_i     (sb_view),
      .sb_tail_i     (sb_tail),
      .sb_meta_err_i (sb_meta_err),
      .window_rdata_i(window_rdata),
      .ex2_rsp_o     (path_rsp),
      .ld_wait_o     (main_wait),
      .ld_pend_o     (main_pend),
      .await_o       (main_await),
      .fwd_bad_o     (fwd_bad),
      .fwd_idx_o     (fwd_idx),
      .ex2_load_o    (ex2_load),
      .ex2_waddr_o   (ex2_waddr),
      .ex2_image_o   (ex2_image)
  );

  // Merge slot 0's store into the shadow side's slot-1 load from slot 0's own shadow lane when
  // slot 0 is checked, and from its main lane when it runs alone.
  assign shadow_slot0 = ex1_shadow_req_i[0].valid ? shadow_path_req[0] : path_req[0];

  // The shadow side's corrections and reports repeat the main side's, so they are dropped.
  /* verilator lint_off PINCONNECTEMPTY */
  cor_lsu_load #(
      .NUM_MEM   (NUM_MEM),
      .DTCM_BYTES(DTCM_BYTES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_shadow_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ex1_req_i     (shadow_path_req),
      .ex1_slot0_i   (shadow_slot0),
      .ld_gnt_i      (ld_gnt),
      .hold_ex1_i    (hold_ex1_i),
      .kill_ex1_i    (kill_ex1_i),
      .hold_ex2_i    (hold_ex2_i),
      .kill_ex2_i    (kill_ex2_i),
      .bank_req_i    (bank_req),
      .bank_we_i     (bank_we),
      .bank_waddr_i  (bank_waddr),
      .bank_wdata_i  (bank_wdata),
      .bank_rdata_i  (bank_rdata),
      .sb_view_i     (sb_view),
      .sb_tail_i     (sb_tail),
      .sb_meta_err_i (sb_meta_err),
      .window_rdata_i(window_rdata),
      .ex2_rsp_o     (shadow_path_rsp),
      .ld_wait_o     (shadow_wait),
      .ld_pend_o     (shadow_pend),
      .await_o       (shadow_await),
      .fwd_bad_o     (),
      .fwd_idx_o     (),
      .ex2_load_o    (),
      .ex2_waddr_o   (),
      .ex2_image_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EX2 store register
  // The valid bit and the kind of each access are held in three copies, because a flip of
  // either would allocate a store that never commits, or drop one that does, and the store
  // path has no second copy to disagree with.
  for (genvar m = 0; m < NUM_MEM; m++) begin : gen_ex2_flags
    cor_tmr_hold #(
        .WIDTH(1)
    ) u_valid (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (kill_ex2_i || !hold_ex2_i),
        .d_i   (!kill_ex2_i && ex1_leave && ex1_req_i[m].valid),
        .q_o   (ex2_valid_q[m])
    );

    cor_tmr_hold #(
        .WIDTH(3)
    ) u_access (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (!kill_ex2_i && !hold_ex2_i),
        .d_i   ({ex1_req_i[m].store, ex1_req_i[m].load, ex1_window[m]}),
        .q_o   ({ex2_store_q[m], ex2_load_q[m], ex2_window_q[m]})
    );
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (!hold_ex2_i) begin
        ex2_reg_addr_q[m] <= ex1_req_i[m].addr[REG_ADDR_W-1:0];
        ex2_data_q[m] <= cor_secded_pkg::secded39_encode(ex1_req_i[m].st_data);
        ex2_meta_q[m] <= cor_secded_pkg::secded39_encode(
            ex1_device[m] ? ex1_req_i[m].addr : meta_word(
                size_strb(
                    ex1_req_i[m].size, ex1_req_i[m].addr[1:0]
                ),
                waddr_t'(ex1_req_i[m].addr[2+:WADDR_W]))
        );
      end
    end
  end

  // Hold the device flag and size in three copies, since they send a store to the bus
  for (genvar m = 0; m < NUM_MEM; m++) begin : gen_ex2_kind
    cor_tmr_hold #(
        .WIDTH($bits(sb_kind_t) - 1)
    ) u_kind (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (!hold_ex2_i),
        .d_i   ({ex1_device[m], ex1_req_i[m].size}),
        .q_o   ({ex2_device[m], ex2_size[m]})
    );
  end

  assign ex2_leave   = !hold_ex2_i && !kill_ex2_i;

  // Hold EX2 for a load without its bank or partly covered by the store buffer
  assign stall_ex2_o = |(main_pend | shadow_pend | main_wait | shadow_wait) || window_stall
                    || dev_stall;
  assign await       = |(main_await | shadow_await);

  // Read the local register window for both sides, its stores write at commit
  cor_lsu_window #(
      .NUM_MEM(NUM_MEM)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .access_i   (ex2_valid_q & ex2_window_q & (ex2_load_q | ex2_store_q)),
      .load_i     (ex2_load_q),
      .offset_i   (ex2_reg_addr_q),
      .hold_ex2_i (hold_ex2_i),
      .kill_ex2_i (kill_ex2_i),
      .clear_i    (lrw_clear_i),
      .stall_o    (window_stall),
      .rdata_o    (window_rdata),
      .exc_o      (window_exc),
      .exc_cause_o(window_cause),
      .rd_o       (lrw_rd_o),
      .rd_write_o (lrw_rd_write_o),
      .rd_addr_o  (lrw_rd_addr_o),
      .rd_gnt_i   (lrw_rd_gnt_i),
      .rd_data_i  (lrw_rd_data_i),
      .rd_err_i   (lrw_rd_err_i)
  );

  // Store buffer

  always_comb begin
    inflight = '0;
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      inflight = inflight + CNT_W'(ex1_store[m]) + CNT_W'(ex2_valid_q[m] && ex2_store_q[m]);
    end
  end

  assign alloc       = (ex2_leave && !flush_i) ? (ex2_valid_q & ex2_store_q & ~ex2_window_q) : '0;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      alloc_kind[m].device  = ex2_device[m];
      alloc_kind[m].machine = machine_i;
      alloc_kind[m].size    = ex2_size[m];
    end
  end

  assign sb_commit   = commit_st_i | commit_dev_st_i;

  // Correct a forwarded entry in place in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_q     <= 1'b0;
      fix_idx_q <= '0;
    end else begin
      fix_q     <= |fwd_bad;
      fix_idx_q <= fwd_bad[0] ? fwd_idx[0] : fwd_idx[NUM_MEM-1];
    end
  end

  cor_store_buffer #(
      .NUM_MEM(NUM_MEM),
      .ENTRIES(SB_ENTRIES)
  ) u_store_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (back_step),
      .pause_i       (drain_pause_i),
      .alloc_i       (alloc),
      .alloc_kind_i  (alloc_kind),
      .alloc_meta_i  (ex2_meta_q),
      .alloc_data_i  (ex2_data_q),
      .alloc_step_i  (step_i),
      .commit_i      (sb_commit),
      .flush_i       (flush_i),
      .inflight_i    (inflight),
      .sb_stall_o    (sb_stall_o),
      .empty_o       (buffer_empty),
      .uncommitted_o (sb_uncommitted_o),
      .view_o        (sb_view),
      .tail_o        (sb_tail),
      .meta_err_o    (sb_meta_err),
      .head_ready_o  (head_ready),
      .head_device_o (head_device),
      .head_waddr_o  (head_waddr),
      .head_strb_o   (head_strb),
      .head_meta_o   (head_meta),
      .head_data_o   (head_data),
      .head_size_o   (head_size),
      .head_machine_o(head_machine),
      .head_lost_o   (head_lost),
      .pop_i         (sb_pop),
      .fix_i         (fix_q),
      .fix_idx_i     (fix_idx_q)
  );

  assign sb_pop     = drain_pop || dev_pop;
  assign sb_fatal_o = (drain_pop && head_lost) || dev_lost;
  assign sb_empty_o = buffer_empty;

  // Device accesses

  logic [NUM_MEM-1:0] dev_ex2;
  logic [NUM_MEM-1:0] dev_shadow_ex2;
  mem_rsp_t [NUM_MEM-1:0] dev_rsp;
  mem_rsp_t [NUM_MEM-1:0] dev_shadow_rsp;

  cor_lsu_device #(
      .NUM_MEM  (NUM_MEM),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_device (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ex1_req_i          (ex1_req_i),
      .ex1_shadow_req_i   (ex1_shadow_req_i),
      .ex1_pc_i           (ex1_pc_i),
      .ex1_ecc_i          (ex1_ecc_i),
      .ex1_leave_i        (ex1_leave),
      .hold_ex2_i         (hold_ex2_i),
      .kill_ex2_i         (kill_ex2_i),
      .machine_i          (machine_i),
      .step_i             (back_step),
      .ex2_exc_slots_i    (ex2_exc_slots_i),
      .older_clear_i      (older_clear_i),
      .entry_wait_i       (entry_wait_i),
      .sb_empty_i         (buffer_empty),
      .head_valid_i       (head_ready && head_device),
      .head_addr_i        (head_meta),
      .head_data_i        (head_data),
      .head_size_i        (head_size),
      .head_machine_i     (head_machine),
      .head_pop_o         (dev_pop),
      .commit_i           (commit_i),
      .trap_i             (trap_i),
      .ex2_device_o       (dev_ex2),
      .ex2_shadow_device_o(dev_shadow_ex2),
      .ex2_rsp_o          (dev_rsp),
      .ex2_shadow_rsp_o   (dev_shadow_rsp),
      .stall_o            (dev_stall),
      .ex2_cut_o          (dev_cut_o),
      .bus_wait_o         (dev_bus_wait),
      .hold_irq_o         (dev_hold_irq_o),
      .write_err_o        (dev_write_err_o),
      .write_err_addr_o   (dev_err_addr_o),
      .lost_o             (dev_lost),
      .ld_valid_o         (dev_req_o.ld_valid),
      .ld_addr_o          (dev_req_o.ld_addr),
      .ld_size_o          (dev_req_o.ld_size),
      .ld_machine_o       (dev_req_o.ld_machine),
      .ld_ready_i         (dev_rsp_i.ld_ready),
      .ld_done_i          (dev_rsp_i.ld_done),
      .ld_data_i          (dev_rsp_i.ld_data),
      .ld_err_i           (dev_rsp_i.ld_err),
      .st_valid_o         (dev_req_o.st_valid),
      .st_addr_o          (dev_req_o.st_addr),
      .st_data_o          (dev_req_o.st_data),
      .st_size_o          (dev_req_o.st_size),
      .st_machine_o       (dev_req_o.st_machine),
      .st_ready_i         (dev_rsp_i.st_ready),
      .st_done_i          (dev_rsp_i.st_done),
      .st_err_i           (dev_rsp_i.st_err)
  );

  // Answer device loads from the device port, each side by its own address
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      ex2_rsp_o[m] = dev_ex2[m] ? dev_rsp[m] : path_rsp[m];
      ex2_shadow_rsp_o[m] = dev_shadow_ex2[m] ? dev_shadow_rsp[m] : shadow_path_rsp[m];

      // Raise the faults and retries of window accesses, stores included, on both sides
      if (ex2_valid_q[m] && ex2_window_q[m]) begin
        ex2_rsp_o[m].valid = 1'b1;
        ex2_rsp_o[m].exc_valid = window_exc[m];
        ex2_rsp_o[m].exc_cause = window_cause[m];
        ex2_shadow_rsp_o[m].valid = 1'b1;
        ex2_shadow_rsp_o[m].exc_valid = window_exc[m];
        ex2_shadow_rsp_o[m].exc_cause = window_cause[m];
      end
    end
  end

  // Sequencers

  cor_lsu_drain u_drain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_i      (back_step),
      .await_i     (await),
      .head_ready_i(head_ready && !head_device),
      .head_lost_i (head_lost),
      .head_waddr_i(head_waddr),
      .head_strb_i (head_strb),
      .head_data_i (head_data),
      .pop_o       (drain_pop),
      .await_req_o (await_req),
      .drain_req_o (drain_req),
      .cont_req_o  (drain_cont),
      .reserved_o  (drain_reserved),
      .start_gnt_i (await_gnt | drain_gnt),
      .cont_gnt_i  (cont_gnt),
      .rdata_i     (bank_rdata),
      .op_o        (drain_op)
  );

  // Report a correctable bank error once the load leaves EX2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q <= ex2_leave ? ex2_load : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    report_waddr_q <= ex2_waddr;
    report_cw_q    <= ex2_image;
  end

  for (genvar m = 0; m < NUM_MEM; m++) begin : gen_report
    // Only the flags of the check are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    cor_secded_pkg::secded32_res_t res;
    /* verilator lint_on UNUSEDSIGNAL */
    assign res       = cor_secded_pkg::dtcm_check(report_cw_q[m], report_waddr_q[m]);
    assign report[m] = report_q[m] && res.err;
  end

  assign load_corr_o = |report;

  cor_lsu_scrub #(
      .NUM_MEM(NUM_MEM)
  ) u_scrub (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_i         (back_step),
      .replay_window_i(replay_window_i),
      .report_i       (report),
      .report_waddr_i (report_waddr_q),
      .dma_report_i      (dma_report),
      .dma_report_waddr_i(dma_report_waddr),
      .scrub_req_o    (scrub_req),
      .cont_req_o     (scrub_cont),
      .reserved_o     (scrub_reserved),
      .start_gnt_i    (scrub_gnt),
      .cont_gnt_i     (cont_gnt),
      .rdata_i        (bank_rdata),
      .op_o           (scrub_op)
  );

  // DMA beats

  cor_lsu_dma #(
      .DTCM_BYTES(DTCM_BYTES)
  ) u_dma (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_i      (back_step),
      .beat_valid_i(dma_valid_i),
      .beat_i      (dma_beat_i),
      .beat_ready_o(dma_ready_o),
      .done_valid_o(dma_done_valid_o),
      .done_o      (dma_done_o),
      .idle_o      (dma_idle_o),
      .dma_req_o   (dma_req),
      .cont_req_o  (dma_cont),
      .reserved_o  (dma_reserved),
      .start_gnt_i (dma_gnt),
      .cont_gnt_i  (cont_gnt),
      .rdata_i     (bank_rdata),
      .op_o        (dma_op),
      .report_o      (dma_report),
      .report_waddr_o(dma_report_waddr)
  );

  // Banks

  assign cont_req = drain_cont | scrub_cont | dma_cont;
  assign reserved = drain_reserved | scrub_reserved | dma_reserved;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    cor_bank_arb #(
        .NUM_MEM(NUM_MEM)
    ) u_arb (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .step_i         (back_step),
        .replay_window_i(replay_window_i),
        .reserved_i     (reserved[bank]),
        .cont_i         (cont_req[bank]),
        .await_i        (await_req[bank]),
        .load_i         (load_req[bank]),
        .scrub_i        (scrub_req[bank]),
        .drain_i        (drain_req[bank]),
        .dma_i          (dma_req[bank]),
        .cont_gnt_o     (cont_gnt[bank]),
        .await_gnt_o    (await_gnt[bank]),
        .load_gnt_o     (load_gnt[bank]),
        .scrub_gnt_o    (scrub_gnt[bank]),
        .drain_gnt_o    (drain_gnt[bank]),
        .dma_gnt_o      (dma_gnt[bank])
    );

    // Drive the bank from its one winner
    always_comb begin
      bank_req[bank]   = 1'b0;
      bank_we[bank]    = 1'b0;
      bank_waddr[bank] = '0;
      bank_wdata[bank] = '0;
      if ((drain_cont[bank] && cont_gnt[bank]) || await_gnt[bank] || drain_gnt[bank]) begin
        bank_req[bank]   = 1'b1;
        bank_we[bank]    = drain_op.we;
        bank_waddr[bank] = drain_op.waddr;
        bank_wdata[bank] = drain_op.wdata;
      end else if ((scrub_cont[bank] && cont_gnt[bank]) || scrub_gnt[bank]) begin
        bank_req[bank]   = 1'b1;
        bank_we[bank]    = scrub_op.we;
        bank_waddr[bank] = scrub_op.waddr;
        bank_wdata[bank] = scrub_op.wdata;
      end else if ((dma_cont[bank] && cont_gnt[bank]) || dma_gnt[bank]) begin
        bank_req[bank]   = 1'b1;
        bank_we[bank]    = dma_op[bank].we;
        bank_waddr[bank] = dma_op[bank].waddr;
        bank_wdata[bank] = dma_op[bank].wdata;
      end else begin
        for (int unsigned m = 0; m < NUM_MEM; m++) begin
          if (load_gnt[bank][m]) begin
            bank_req[bank]   = 1'b1;
            bank_waddr[bank] = ld_waddr[m];
          end
        end
      end
    end
  end

  cor_dtcm #(
      .DTCM_BYTES(DTCM_BYTES)
  ) u_dtcm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tcm_init_i (tcm_init_i),
      .init_busy_o(init_busy),
      .block_i    (tcm_block_i),
      .req_i      (bank_req),
      .we_i       (bank_we),
      .waddr_i    (bank_waddr),
      .wdata_i    (bank_wdata),
      .rdata_o    (bank_rdata)
  );

  assign dtcm_init_busy_o = init_busy;

  // Checks

  // Bound an EX2 stall, counting only the cycles without a device access on the bus
  // AXI sets no bound on a response or a ready, so the count restarts while the device port
  // waits on the bus.
`ifndef SYNTHESIS
  localparam int unsigned STALL_BOUND = 64;
  localparam int unsigned STALL_W = $clog2(STALL_BOUND + 1);

  logic [STALL_W-1:0] stall_ex2_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_ex2_cycles_q <= '0;
    end else if (!stall_ex2_o || kill_ex2_i || dev_bus_wait) begin
      stall_ex2_cycles_q <= '0;
    end else if (stall_ex2_cycles_q != STALL_W'(STALL_BOUND)) begin
      stall_ex2_cycles_q <= stall_ex2_cycles_q + 1'b1;
    end
  end

  `COR_ASSERT(stall_ex2_bounded, stall_ex2_cycles_q != STALL_W'(STALL_BOUND))
`endif
  `COR_ASSERT(one_load_request_per_port, (ex1_ld_req & ex2_ld_req) == '0)
  `COR_ASSERT(waiting_load_holds_ex1, |ex2_ld_req |-> hold_ex1_i)
  `COR_ASSERT(no_load_off_step, !back_step |-> ld_gnt == '0)
  `COR_ASSERT(no_alloc_when_killed, kill_ex2_i |-> alloc == '0)
  `COR_ASSERT(one_pop_per_cycle, !(drain_pop && dev_pop))
  `COR_ASSERT_KNOWN(stall_ex2_known, stall_ex2_o)

endmodule
