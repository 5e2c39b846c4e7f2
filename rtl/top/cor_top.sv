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
  input  logic                 clk_i,
  input  logic                 bus_rst_ni,
  input  logic                 rst_ni,
  input  logic                 dbg_rst_ni,

  // Boot and straps
  input  logic [31:0]          boot_addr_i,
  input  logic                 fetch_enable_i,
  input  logic                 tcm_init_i,

  // AXI4 master, 128 bit
  output logic [M_ID_W-1:0]    m_axi_awid_o,
  output logic [31:0]          m_axi_awaddr_o,
  output logic [7:0]           m_axi_awlen_o,
  output logic [2:0]           m_axi_awsize_o,
  output logic [1:0]           m_axi_awburst_o,
  output logic                 m_axi_awlock_o,
  output logic [3:0]           m_axi_awcache_o,
  output logic [2:0]           m_axi_awprot_o,
  output logic                 m_axi_awvalid_o,
  input  logic                 m_axi_awready_i,
  output logic [127:0]         m_axi_wdata_o,
  output logic [15:0]          m_axi_wstrb_o,
  output logic                 m_axi_wlast_o,
  output logic                 m_axi_wvalid_o,
  input  logic                 m_axi_wready_i,
  input  logic [M_ID_W-1:0]    m_axi_bid_i,
  input  logic [1:0]           m_axi_bresp_i,
  input  logic                 m_axi_bvalid_i,
  output logic                 m_axi_bready_o,
  output logic [M_ID_W-1:0]    m_axi_arid_o,
  output logic [31:0]          m_axi_araddr_o,
  output logic [7:0]           m_axi_arlen_o,
  output logic [2:0]           m_axi_arsize_o,
  output logic [1:0]           m_axi_arburst_o,
  output logic                 m_axi_arlock_o,
  output logic [3:0]           m_axi_arcache_o,
  output logic [2:0]           m_axi_arprot_o,
  output logic                 m_axi_arvalid_o,
  input  logic                 m_axi_arready_i,
  input  logic [M_ID_W-1:0]    m_axi_rid_i,
  input  logic [127:0]         m_axi_rdata_i,
  input  logic [1:0]           m_axi_rresp_i,
  input  logic                 m_axi_rlast_i,
  input  logic                 m_axi_rvalid_i,
  output logic                 m_axi_rready_o,

  // AXI4 slave, 128 bit, DMA into the TCMs
  input  logic [S_ID_W-1:0]    s_axi_awid_i,
  input  logic [31:0]          s_axi_awaddr_i,
  input  logic [7:0]           s_axi_awlen_i,
  input  logic [2:0]           s_axi_awsize_i,
  input  logic [1:0]           s_axi_awburst_i,
  input  logic                 s_axi_awvalid_i,
  output logic                 s_axi_awready_o,
  input  logic [127:0]         s_axi_wdata_i,
  input  logic [15:0]          s_axi_wstrb_i,
  input  logic                 s_axi_wlast_i,
  input  logic                 s_axi_wvalid_i,
  output logic                 s_axi_wready_o,
  output logic [S_ID_W-1:0]    s_axi_bid_o,
  output logic [1:0]           s_axi_bresp_o,
  output logic                 s_axi_bvalid_o,
  input  logic                 s_axi_bready_i,
  input  logic [S_ID_W-1:0]    s_axi_arid_i,
  input  logic [31:0]          s_axi_araddr_i,
  input  logic [7:0]           s_axi_arlen_i,
  input  logic [2:0]           s_axi_arsize_i,
  input  logic [1:0]           s_axi_arburst_i,
  input  logic                 s_axi_arvalid_i,
  output logic                 s_axi_arready_o,
  output logic [S_ID_W-1:0]    s_axi_rid_o,
  output logic [127:0]         s_axi_rdata_o,
  output logic [1:0]           s_axi_rresp_o,
  output logic                 s_axi_rlast_o,
  output logic                 s_axi_rvalid_o,
  input  logic                 s_axi_rready_i,

  // APB configuration slave
  input  logic                 cfg_psel_i,
  input  logic                 cfg_penable_i,
  input  logic                 cfg_pwrite_i,
  input  logic [11:0]          cfg_paddr_i,
  input  logic [31:0]          cfg_pwdata_i,
  input  logic [3:0]           cfg_pstrb_i,
  output logic [31:0]          cfg_prdata_o,
  output logic                 cfg_pready_o,
  output logic                 cfg_pslverr_o,

  // APB debug slave
  input  logic                 dbg_psel_i,
  input  logic                 dbg_penable_i,
  input  logic                 dbg_pwrite_i,
  input  logic [11:0]          dbg_paddr_i,
  input  logic [31:0]          dbg_pwdata_i,
  input  logic [3:0]           dbg_pstrb_i,
  output logic [31:0]          dbg_prdata_o,
  output logic                 dbg_pready_o,
  output logic                 dbg_pslverr_o,

  // Interrupts
  input  logic [NUM_IRQS-1:0]  irq_i,

  // Fault outputs to the system controller
  output logic                 fault_corrected_o,
  output logic                 fault_fatal_o,
  output logic [MAX_PAIRS-1:0] fault_pairs_o
);

  // Parameter checks
  `COR_STATIC_ASSERT(g_check_slots, NUM_SLOTS == 2 || NUM_SLOTS == 4 || NUM_SLOTS == 8,
                     "NUM_SLOTS must be 2, 4 or 8")
  `COR_STATIC_ASSERT(g_check_scheme, SCHEME == SCHEME_PAIRED || NUM_SLOTS <= 4,
                     "the dedicated scheme takes 2 or 4 slots")
  `COR_STATIC_ASSERT(g_check_regs, NUM_REGS == 32 || NUM_REGS == 64, "NUM_REGS must be 32 or 64")
  `COR_STATIC_ASSERT(g_check_itcm, ITCM_BYTES >= 16 * 1024 && ITCM_BYTES <= 512 * 1024
                     && (ITCM_BYTES & (ITCM_BYTES - 1)) == 0,
                     "ITCM_BYTES must be a power of two from 16 KiB to 512 KiB")
  `COR_STATIC_ASSERT(g_check_dtcm, DTCM_BYTES >= 16 * 1024 && DTCM_BYTES <= 512 * 1024
                     && (DTCM_BYTES & (DTCM_BYTES - 1)) == 0,
                     "DTCM_BYTES must be a power of two from 16 KiB to 512 KiB")
  `COR_STATIC_ASSERT(g_check_phase, PHASE_ENTRIES >= 8 && PHASE_ENTRIES <= 64,
                     "PHASE_ENTRIES must be from 8 to 64")

endmodule
