// Coriander-DSP top level

`include "cor_assert.svh"

module cor_top
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = cor_cfg_pkg::NUM_SLOTS,
    parameter scheme_e SCHEME = cor_cfg_pkg::SCHEME,
    parameter int unsigned NUM_REGS = cor_cfg_pkg::NUM_REGS,
    parameter int unsigned ITCM_BYTES = cor_cfg_pkg::ITCM_BYTES,
    parameter int unsigned DTCM_BYTES = cor_cfg_pkg::DTCM_BYTES,
    parameter int unsigned PHASE_ENTRIES = cor_cfg_pkg::PHASE_ENTRIES,
    parameter int unsigned M_ID_W = 4,
    parameter int unsigned S_ID_W = 4
) (
    input logic clk_i,
    input logic bus_rst_ni,
    input logic rst_ni,
    input logic dbg_rst_ni,

    // Boot and straps
    input logic [31:0] boot_addr_i,
    input logic        fetch_enable_i,
    input logic        tcm_init_i,

    // AXI4 master, 128 bit
    output logic [M_ID_W-1:0] m_axi_awid_o,
    output logic [      31:0] m_axi_awaddr_o,
    output logic [       7:0] m_axi_awlen_o,
    output logic [       2:0] m_axi_awsize_o,
    output logic [       1:0] m_axi_awburst_o,
    output logic              m_axi_awlock_o,
    output logic [       3:0] m_axi_awcache_o,
    output logic [       2:0] m_axi_awprot_o,
    output logic              m_axi_awvalid_o,
    input  logic              m_axi_awready_i,
    output logic [     127:0] m_axi_wdata_o,
    output logic [      15:0] m_axi_wstrb_o,
    output logic              m_axi_wlast_o,
    output logic              m_axi_wvalid_o,
    input  logic              m_axi_wready_i,
    input  logic [M_ID_W-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,
    output logic [M_ID_W-1:0] m_axi_arid_o,
    output logic [      31:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,
    output logic              m_axi_arlock_o,
    output logic [       3:0] m_axi_arcache_o,
    output logic [       2:0] m_axi_arprot_o,
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,
    input  logic [M_ID_W-1:0] m_axi_rid_i,
    input  logic [     127:0] m_axi_rdata_i,
    input  logic [       1:0] m_axi_rresp_i,
    input  logic              m_axi_rlast_i,
    input  logic              m_axi_rvalid_i,
    output logic              m_axi_rready_o,

    // AXI4 slave, 128 bit, DMA into the TCMs
    input  logic [S_ID_W-1:0] s_axi_awid_i,
    input  logic [      31:0] s_axi_awaddr_i,
    input  logic [       7:0] s_axi_awlen_i,
    input  logic [       2:0] s_axi_awsize_i,
    input  logic [       1:0] s_axi_awburst_i,
    input  logic              s_axi_awvalid_i,
    output logic              s_axi_awready_o,
    input  logic [     127:0] s_axi_wdata_i,
    input  logic [      15:0] s_axi_wstrb_i,
    input  logic              s_axi_wlast_i,
    input  logic              s_axi_wvalid_i,
    output logic              s_axi_wready_o,
    output logic [S_ID_W-1:0] s_axi_bid_o,
    output logic [       1:0] s_axi_bresp_o,
    output logic              s_axi_bvalid_o,
    input  logic              s_axi_bready_i,
    input  logic [S_ID_W-1:0] s_axi_arid_i,
    input  logic [      31:0] s_axi_araddr_i,
    input  logic [       7:0] s_axi_arlen_i,
    input  logic [       2:0] s_axi_arsize_i,
    input  logic [       1:0] s_axi_arburst_i,
    input  logic              s_axi_arvalid_i,
    output logic              s_axi_arready_o,
    output logic [S_ID_W-1:0] s_axi_rid_o,
    output logic [     127:0] s_axi_rdata_o,
    output logic [       1:0] s_axi_rresp_o,
    output logic              s_axi_rlast_o,
    output logic              s_axi_rvalid_o,
    input  logic              s_axi_rready_i,

    // APB configuration slave
    input  logic        cfg_psel_i,
    input  logic        cfg_penable_i,
    input  logic        cfg_pwrite_i,
    input  logic [11:0] cfg_paddr_i,
    input  logic [31:0] cfg_pwdata_i,
    input  logic [ 3:0] cfg_pstrb_i,
    output logic [31:0] cfg_prdata_o,
    output logic        cfg_pready_o,
    output logic        cfg_pslverr_o,

    // APB debug slave
    input  logic        dbg_psel_i,
    input  logic        dbg_penable_i,
    input  logic        dbg_pwrite_i,
    input  logic [11:0] dbg_paddr_i,
    input  logic [31:0] dbg_pwdata_i,
    input  logic [ 3:0] dbg_pstrb_i,
    output logic [31:0] dbg_prdata_o,
    output logic        dbg_pready_o,
    output logic        dbg_pslverr_o,

    // Interrupts
    input logic [NUM_IRQS-1:0] irq_i,

    // Fault outputs to the system controller
    output logic                 fault_corrected_o,
    output logic                 fault_fatal_o,
    output logic [MAX_PAIRS-1:0] fault_pairs_o
);


  // Commit record and events, read by the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  trace_t trace;
  /* verilator lint_on UNUSEDSIGNAL */
  logic core_rst_n;
  logic bus_rst_n;
  logic dbg_rst_n;
  logic core_block;
  logic bus_block;
  logic dbg_halt_req;
  logic dbg_halted;
  logic dbg_ebreak_en;
  logic dbg_pc_we;
  word_t dbg_pc;
  logic dbg_cmd_valid;
  cor_sys_pkg::dbg_cmd_t dbg_cmd;
  logic dbg_take;
  logic dbg_ebreak;
  logic dbg_bundle_done;
  logic dbg_commit;
  word_t dbg_arch_pc;
  logic dbg_cmd_done;
  logic dbg_cmd_error;
  dword_t dbg_cmd_rdata;
  logic dbg_block;
  logic master_awvalid;
  logic master_wvalid;
  logic master_arvalid;
  logic slave_bvalid;
  logic slave_rvalid;
  mode_e default_mode;
  logic core_fatal;
  logic [MAX_PAIRS-1:0] core_pairs;
  logic [3:0] pair_fail_limit;
  logic [3:0] replay_limit;
  safety_ev_t safety_events;
  reg_req_t [NUM_REG_TARGETS-1:0] reg_req;
  reg_rsp_t [NUM_REG_TARGETS-1:0] reg_rsp;
  logic tcm_busy;
  logic [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_valid;
  cor_bus_pkg::dma_beat_t [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_beat;
  logic [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_ready;
  logic [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_done_valid;
  cor_bus_pkg::dma_done_t [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_done;
  logic [cor_bus_pkg::NUM_DMA_TCMS-1:0] dma_idle;
  logic lrw_rd;
  logic lrw_rd_write;
  logic [REG_ADDR_W-1:0] lrw_rd_addr;
  logic cfg_copy_err;
  logic lrw_rd_gnt;
  word_t lrw_rd_data;
  logic lrw_rd_err;
  logic [NUM_MEM_PORTS-1:0] lrw_wr;
  logic [NUM_MEM_PORTS-1:0][REG_ADDR_W-1:0] lrw_wr_addr;
  word_t [NUM_MEM_PORTS-1:0] lrw_wr_data;
  logic lrw_wr_busy;
  cor_bus_pkg::dev_req_t dev_req;
  cor_bus_pkg::dev_rsp_t dev_rsp;

  // Reset synchronizers
  cor_rst_sync u_core_rst_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (core_rst_n),
      .block_o(core_block)
  );

  cor_rst_sync u_bus_rst_sync (
      .clk_i  (clk_i),
      .rst_ni (bus_rst_ni),
      .rst_no (bus_rst_n),
      .block_o(bus_block)
  );

  cor_rst_sync u_dbg_rst_sync (
      .clk_i  (clk_i),
      .rst_ni (dbg_rst_ni),
      .rst_no (dbg_rst_n),
      .block_o(dbg_block)
  );

  // Configuration registers
  cor_cfg #(
      .NUM_SLOTS (NUM_SLOTS),
      .SCHEME    (SCHEME),
      .NUM_REGS  (NUM_REGS),
      .ITCM_BYTES(ITCM_BYTES),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_cfg (
      .clk_i         (clk_i),
      .bus_rst_ni    (bus_rst_n),
      .raw_bus_rst_ni(bus_rst_ni),
      .rst_ni        (core_rst_n),
      .bus_block_i   (bus_block),
      .core_block_i  (core_block),
      .psel_i        (cfg_psel_i),
      .penable_i     (cfg_penable_i),
      .pwrite_i      (cfg_pwrite_i),
      .paddr_i       (cfg_paddr_i),
      .pwdata_i      (cfg_pwdata_i),
      .pstrb_i       (cfg_pstrb_i),
      .prdata_o      (cfg_prdata_o),
      .pready_o      (cfg_pready_o),
      .pslverr_o     (cfg_pslverr_o),
      .default_mode_o(default_mode),
      .reg_req_o     (reg_req),
      .reg_rsp_i     (reg_rsp),
      .core_rd_i     (lrw_rd),
      .core_rd_write_i(lrw_rd_write),
      .core_rd_addr_i(lrw_rd_addr),
      .core_rd_gnt_o (lrw_rd_gnt),
      .core_rd_data_o(lrw_rd_data),
      .core_rd_err_o (lrw_rd_err),
      .core_wr_i     (lrw_wr),
      .core_wr_addr_i(lrw_wr_addr),
      .core_wr_data_i(lrw_wr_data),
      .core_wr_busy_o(lrw_wr_busy),
      .copy_err_o    (cfg_copy_err)
  );

  // Register targets not built yet answer with an error
  /* verilator lint_off UNUSEDSIGNAL */
  reg_req_t [NUM_REG_TARGETS-1:0] reg_req_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign reg_req_unused = reg_req;

  for (genvar target = 0; target < NUM_REG_TARGETS; target++) begin : g_reg_unbuilt
    if (target != RT_IRQ && target != RT_PHASE && target != RT_SAFETY && target != RT_SELFTEST)
    begin : g_unbuilt
      assign reg_rsp[target] = '{rdata: '0, err: 1'b1};
    end
  end

  // Phase-table parity report, which reaches the safety manager inside the core's events
  /* verilator lint_off UNUSEDSIGNAL */
  logic phase_parity;
  /* verilator lint_on UNUSEDSIGNAL */

  // I-cache refills between the core and the AXI master
  logic                                refill_valid;
  word_t                               refill_addr;
  logic                                refill_ready;
  logic                                refill_beat;
  logic  [cor_bus_pkg::AXI_DATA_W-1:0] refill_data;
  logic                                refill_last;
  logic                                refill_err;

  // Copy disagreements of the core's triplicated registers
  logic core_copy_err;

  // Core
  cor_core #(
      .NUM_SLOTS    (NUM_SLOTS),
      .SCHEME       (SCHEME),
      .NUM_REGS     (NUM_REGS),
      .ITCM_BYTES   (ITCM_BYTES),
      .DTCM_BYTES   (DTCM_BYTES),
      .PHASE_ENTRIES(PHASE_ENTRIES)
  ) u_core (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .boot_addr_i      (boot_addr_i),
      .fetch_enable_i   (fetch_enable_i),
      .tcm_init_i       (tcm_init_i),
      .tcm_block_i      (core_block),
      .default_mode_i   (default_mode),
      .irq_i            (irq_i),
      .irq_reg_req_i    (reg_req[RT_IRQ]),
      .irq_reg_rsp_o    (reg_rsp[RT_IRQ]),
      .phase_req_i      (reg_req[RT_PHASE]),
      .phase_rsp_o      (reg_rsp[RT_PHASE]),
      .phase_parity_o   (phase_parity),
      .pair_fail_limit_i(pair_fail_limit),
      .replay_limit_i   (replay_limit),
      .dbg_halt_req_i   (dbg_halt_req),
      .dbg_halted_i     (dbg_halted),
      .dbg_ebreak_en_i  (dbg_ebreak_en),
      .dbg_pc_we_i      (dbg_pc_we),
      .dbg_pc_i         (dbg_pc),
      .dbg_cmd_valid_i  (dbg_cmd_valid),
      .dbg_cmd_i        (dbg_cmd),
      .dbg_take_o       (dbg_take),
      .dbg_ebreak_o     (dbg_ebreak),
      .dbg_bundle_done_o(dbg_bundle_done),
      .dbg_commit_o     (dbg_commit),
      .dbg_arch_pc_o    (dbg_arch_pc),
      .dbg_cmd_done_o   (dbg_cmd_done),
      .dbg_cmd_error_o  (dbg_cmd_error),
      .dbg_cmd_rdata_o  (dbg_cmd_rdata),
      .fault_corrected_o(),
      .fault_fatal_o    (core_fatal),
      .fault_pairs_o    (core_pairs),
      .safety_ev_o      (safety_events),
      .copy_err_o       (core_copy_err),
      .st_reg_req_i     (reg_req[RT_SELFTEST]),
      .st_reg_rsp_o     (reg_rsp[RT_SELFTEST]),
      .trace_o          (trace),
      .dma_valid_i      (dma_valid),
      .dma_beat_i       (dma_beat),
      .dma_ready_o      (dma_ready),
      .dma_done_valid_o (dma_done_valid),
      .dma_done_o       (dma_done),
      .dma_idle_o       (dma_idle),
      .tcm_busy_o       (tcm_busy),
      .rf_valid_o       (refill_valid),
      .rf_addr_o        (refill_addr),
      .rf_ready_i       (refill_ready),
      .rf_beat_i        (refill_beat),
      .rf_data_i        (refill_data),
      .rf_last_i        (refill_last),
      .rf_err_i         (refill_err),
      .lrw_rd_o         (lrw_rd),
      .lrw_rd_write_o   (lrw_rd_write),
      .lrw_rd_addr_o    (lrw_rd_addr),
      .lrw_rd_gnt_i     (lrw_rd_gnt),
      .lrw_rd_data_i    (lrw_rd_data),
      .lrw_rd_err_i     (lrw_rd_err),
      .lrw_wr_o         (lrw_wr),
      .lrw_wr_addr_o    (lrw_wr_addr),
      .lrw_wr_data_o    (lrw_wr_data),
      .lrw_wr_busy_i    (lrw_wr_busy),
      .dev_req_o        (dev_req),
      .dev_rsp_i        (dev_rsp)
  );

  // Safety manager, which holds the retry limits and drives the fault outputs
  cor_safety #(
      .NUM_PAIRS(SCHEME == SCHEME_PAIRED ? NUM_SLOTS / 2 : NUM_SLOTS)
  ) u_safety (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .reg_req_i        (reg_req[RT_SAFETY]),
      .reg_rsp_o        (reg_rsp[RT_SAFETY]),
      .events_i         (safety_events),
      .copy_err_i       (core_copy_err || cfg_copy_err),
      .fatal_i          (core_fatal),
      .faulty_pairs_i   (core_pairs),
      .pair_fail_limit_o(pair_fail_limit),
      .replay_limit_o   (replay_limit),
      .fault_corrected_o(fault_corrected_o),
      .fault_fatal_o    (fault_fatal_o),
      .fault_pairs_o    (fault_pairs_o)
  );

  // AXI master for device accesses, refills not connected yet
  cor_axi_master #(
      .ID_W(M_ID_W)
  ) u_axi_master (
      .clk_i         (clk_i),
      .bus_rst_ni    (bus_rst_n),
      .raw_bus_rst_ni(bus_rst_ni),
      .core_rst_ni   (core_rst_n),
      .bus_block_i   (bus_block),
      .core_block_i  (core_block),
      .ld_valid_i    (dev_req.ld_valid),
      .ld_addr_i     (dev_req.ld_addr),
      .ld_size_i     (dev_req.ld_size),
      .ld_machine_i  (dev_req.ld_machine),
      .ld_ready_o    (dev_rsp.ld_ready),
      .ld_done_o     (dev_rsp.ld_done),
      .ld_data_o     (dev_rsp.ld_data),
      .ld_err_o      (dev_rsp.ld_err),
      .st_valid_i    (dev_req.st_valid),
      .st_addr_i     (dev_req.st_addr),
      .st_data_i     (dev_req.st_data),
      .st_size_i     (dev_req.st_size),
      .st_machine_i  (dev_req.st_machine),
      .st_ready_o    (dev_rsp.st_ready),
      .st_done_o     (dev_rsp.st_done),
      .st_err_o      (dev_rsp.st_err),
      .rf_valid_i    (refill_valid),
      .rf_addr_i     (refill_addr),
      .rf_ready_o    (refill_ready),
      .rf_beat_o     (refill_beat),
      .rf_data_o     (refill_data),
      .rf_last_o     (refill_last),
      .rf_err_o      (refill_err),
      .awid_o        (m_axi_awid_o),
      .awaddr_o      (m_axi_awaddr_o),
      .awlen_o       (m_axi_awlen_o),
      .awsize_o      (m_axi_awsize_o),
      .awburst_o     (m_axi_awburst_o),
      .awcache_o     (m_axi_awcache_o),
      .awprot_o      (m_axi_awprot_o),
      .awvalid_o     (master_awvalid),
      .awready_i     (m_axi_awready_i),
      .wdata_o       (m_axi_wdata_o),
      .wstrb_o       (m_axi_wstrb_o),
      .wlast_o       (m_axi_wlast_o),
      .wvalid_o      (master_wvalid),
      .wready_i      (m_axi_wready_i),
      .bid_i         (m_axi_bid_i),
      .bresp_i       (m_axi_bresp_i),
      .bvalid_i      (m_axi_bvalid_i),
      .bready_o      (m_axi_bready_o),
      .arid_o        (m_axi_arid_o),
      .araddr_o      (m_axi_araddr_o),
      .arlen_o       (m_axi_arlen_o),
      .arsize_o      (m_axi_arsize_o),
      .arburst_o     (m_axi_arburst_o),
      .arcache_o     (m_axi_arcache_o),
      .arprot_o      (m_axi_arprot_o),
      .arvalid_o     (master_arvalid),
      .arready_i     (m_axi_arready_i),
      .rid_i         (m_axi_rid_i),
      .rdata_i       (m_axi_rdata_i),
      .rresp_i       (m_axi_rresp_i),
      .rlast_i       (m_axi_rlast_i),
      .rvalid_i      (m_axi_rvalid_i),
      .rready_o      (m_axi_rready_o)
  );

  assign m_axi_awlock_o = 1'b0;
  assign m_axi_arlock_o = 1'b0;

  // AXI slave, DMA into the TCMs
  // The slave treats the core as gone from the blocked cycle on, because the TCM enables are
  // already off then and a beat written in that cycle would be lost without an error.
  cor_axi_slave #(
      .ID_W      (S_ID_W),
      .ITCM_BYTES(ITCM_BYTES),
      .DTCM_BYTES(DTCM_BYTES)
  ) u_axi_slave (
      .clk_i       (clk_i),
      .rst_ni      (bus_rst_n),
      .raw_rst_ni  (bus_rst_ni),
      .bus_block_i (bus_block),
      .core_live_i (!core_block && !tcm_busy),
      .awid_i      (s_axi_awid_i),
      .awaddr_i    (s_axi_awaddr_i),
      .awlen_i     (s_axi_awlen_i),
      .awsize_i    (s_axi_awsize_i),
      .awburst_i   (s_axi_awburst_i),
      .awvalid_i   (s_axi_awvalid_i),
      .awready_o   (s_axi_awready_o),
      .wdata_i     (s_axi_wdata_i),
      .wstrb_i     (s_axi_wstrb_i),
      .wlast_i     (s_axi_wlast_i),
      .wvalid_i    (s_axi_wvalid_i),
      .wready_o    (s_axi_wready_o),
      .bid_o       (s_axi_bid_o),
      .bresp_o     (s_axi_bresp_o),
      .bvalid_o    (slave_bvalid),
      .bready_i    (s_axi_bready_i),
      .arid_i      (s_axi_arid_i),
      .araddr_i    (s_axi_araddr_i),
      .arlen_i     (s_axi_arlen_i),
      .arsize_i    (s_axi_arsize_i),
      .arburst_i   (s_axi_arburst_i),
      .arvalid_i   (s_axi_arvalid_i),
      .arready_o   (s_axi_arready_o),
      .rid_o       (s_axi_rid_o),
      .rdata_o     (s_axi_rdata_o),
      .rresp_o     (s_axi_rresp_o),
      .rlast_o     (s_axi_rlast_o),
      .rvalid_o    (slave_rvalid),
      .rready_i    (s_axi_rready_i),
      .beat_valid_o(dma_valid),
      .beat_o      (dma_beat),
      .beat_ready_i(dma_ready),
      .done_valid_i(dma_done_valid),
      .done_i      (dma_done),
      .idle_i      (dma_idle)
  );

  // Force every AXI VALID low straight from the reset pin
  // The synchronized reset reaches the boundary flops two or three edges late, and AXI wants
  // VALID low for the whole reset, power-on included.
  assign m_axi_awvalid_o = master_awvalid && bus_rst_ni;
  assign m_axi_wvalid_o = master_wvalid && bus_rst_ni;
  assign m_axi_arvalid_o = master_arvalid && bus_rst_ni;
  assign s_axi_bvalid_o = slave_bvalid && bus_rst_ni;
  assign s_axi_rvalid_o = slave_rvalid && bus_rst_ni;

  // Debug run control in its own reset domain
  // Core events reach it only while the core is out of reset, so a core reset alone cannot
  // start a halt or finish a command.
  cor_debug #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REGS (NUM_REGS)
  ) u_debug (
      .clk_i        (clk_i),
      .rst_ni       (dbg_rst_n),
      .block_i      (dbg_block),
      .core_block_i (core_block),
      .psel_i       (dbg_psel_i),
      .penable_i    (dbg_penable_i),
      .pwrite_i     (dbg_pwrite_i),
      .paddr_i      (dbg_paddr_i),
      .pwdata_i     (dbg_pwdata_i),
      .pstrb_i      (dbg_pstrb_i),
      .prdata_o     (dbg_prdata_o),
      .pready_o     (dbg_pready_o),
      .pslverr_o    (dbg_pslverr_o),
      .arch_pc_i    (dbg_arch_pc),
      .halt_take_i  (dbg_take && !core_block),
      .ebreak_take_i(dbg_ebreak && !core_block),
      .bundle_done_i(dbg_bundle_done && !core_block),
      .commit_i     (dbg_commit && !core_block),
      .halt_req_o   (dbg_halt_req),
      .halted_o     (dbg_halted),
      .ebreak_en_o  (dbg_ebreak_en),
      .pc_we_o      (dbg_pc_we),
      .pc_wdata_o   (dbg_pc),
      .cmd_valid_o  (dbg_cmd_valid),
      .cmd_o        (dbg_cmd),
      .cmd_done_i   (dbg_cmd_done && !core_block),
      .cmd_error_i  (dbg_cmd_error),
      .cmd_rdata_i  (dbg_cmd_rdata)
  );

  // Parameter checks
  `COR_STATIC_ASSERT(g_check_slots, NUM_SLOTS == 2 || NUM_SLOTS == 4 || NUM_SLOTS == 8,
                     "NUM_SLOTS must be 2, 4 or 8")
  `COR_STATIC_ASSERT(g_check_scheme, SCHEME == SCHEME_PAIRED || NUM_SLOTS <= 4,
                     "the dedicated scheme takes 2 or 4 slots")
  `COR_STATIC_ASSERT(g_check_regs, NUM_REGS == 32 || NUM_REGS == 64, "NUM_REGS must be 32 or 64")
  `COR_STATIC_ASSERT(
      g_check_itcm,
      ITCM_BYTES >= 16 * 1024 && ITCM_BYTES <= 512 * 1024 && (ITCM_BYTES & (ITCM_BYTES - 1)) == 0,
      "ITCM_BYTES must be a power of two from 16 KiB to 512 KiB")
  `COR_STATIC_ASSERT(
      g_check_dtcm,
      DTCM_BYTES >= 16 * 1024 && DTCM_BYTES <= 512 * 1024 && (DTCM_BYTES & (DTCM_BYTES - 1)) == 0,
      "DTCM_BYTES must be a power of two from 16 KiB to 512 KiB")
  `COR_STATIC_ASSERT(g_check_phase, PHASE_ENTRIES >= 8 && PHASE_ENTRIES <= 64,
                     "PHASE_ENTRIES must be from 8 to 64")

  // Check the VALID outputs against the pin on the falling edge, since the pin may change with
  // the rising edge
  `COR_ASSERT_NORESET(
      axi_valid_low_in_reset,
      !bus_rst_ni |-> !(m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o || s_axi_bvalid_o || s_axi_rvalid_o),
      !clk_i)
  // Fault outputs are known out of reset
  `COR_ASSERT_KNOWN(fault_outputs_known, {fault_corrected_o, fault_fatal_o}, clk_i, core_rst_n)

endmodule
