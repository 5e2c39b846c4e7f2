// Top-level testbench wrapper

module tb_top
  import cor_pkg::*;
(
    input  logic        clk_i,
    input  logic        bus_rst_ni,
    input  logic        rst_ni,
    input  logic        dbg_rst_ni,
    input  logic        fetch_enable_i,
    input  logic        cfg_req_i,
    input  logic        cfg_keep_i,
    input  logic [63:0] irq_i,
    input  logic        dbg_req_i,
    input  logic        dbg_write_i,
    input  logic [11:0] dbg_addr_i,
    input  logic [31:0] dbg_wdata_i,
    output logic        dbg_done_o,
    output logic        dbg_error_o,
    output logic [31:0] dbg_rdata_o,
    input  logic        cfg_write_i,
    input  logic [11:0] cfg_addr_i,
    input  logic [31:0] cfg_wdata_i,
    output logic        cfg_done_o,
    output logic        cfg_error_o,
    output logic [31:0] cfg_rdata_o,
    output logic        fault_corrected_o,
    output logic        fault_fatal_o,
    output logic [MAX_PAIRS-1:0] fault_pairs_o,

    // AXI master, answered by the device model of the harness
    output logic [  3:0] m_axi_awid_o,
    output logic [ 31:0] m_axi_awaddr_o,
    output logic [  7:0] m_axi_awlen_o,
    output logic [  2:0] m_axi_awsize_o,
    output logic [  1:0] m_axi_awburst_o,
    output logic         m_axi_awlock_o,
    output logic [  3:0] m_axi_awcache_o,
    output logic [  2:0] m_axi_awprot_o,
    output logic         m_axi_awvalid_o,
    input  logic         m_axi_awready_i,
    output logic [127:0] m_axi_wdata_o,
    output logic [ 15:0] m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i,
    input  logic [  3:0] m_axi_bid_i,
    input  logic [  1:0] m_axi_bresp_i,
    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o,
    output logic [  3:0] m_axi_arid_o,
    output logic [ 31:0] m_axi_araddr_o,
    output logic [  7:0] m_axi_arlen_o,
    output logic [  2:0] m_axi_arsize_o,
    output logic [  1:0] m_axi_arburst_o,
    output logic         m_axi_arlock_o,
    output logic [  3:0] m_axi_arcache_o,
    output logic [  2:0] m_axi_arprot_o,
    output logic         m_axi_arvalid_o,
    input  logic         m_axi_arready_i,
    input  logic [  3:0] m_axi_rid_i,
    input  logic [127:0] m_axi_rdata_i,
    input  logic [  1:0] m_axi_rresp_i,
    input  logic         m_axi_rlast_i,
    input  logic         m_axi_rvalid_i,
    output logic         m_axi_rready_o,

    // AXI slave, driven by the DMA model of the harness
    input  logic [  3:0] s_axi_awid_i,
    input  logic [ 31:0] s_axi_awaddr_i,
    input  logic [  7:0] s_axi_awlen_i,
    input  logic [  2:0] s_axi_awsize_i,
    input  logic [  1:0] s_axi_awburst_i,
    input  logic         s_axi_awvalid_i,
    output logic         s_axi_awready_o,
    input  logic [127:0] s_axi_wdata_i,
    input  logic [ 15:0] s_axi_wstrb_i,
    input  logic         s_axi_wlast_i,
    input  logic         s_axi_wvalid_i,
    output logic         s_axi_wready_o,
    output logic [  3:0] s_axi_bid_o,
    output logic [  1:0] s_axi_bresp_o,
    output logic         s_axi_bvalid_o,
    input  logic         s_axi_bready_i,
    input  logic [  3:0] s_axi_arid_i,
    input  logic [ 31:0] s_axi_araddr_i,
    input  logic [  7:0] s_axi_arlen_i,
    input  logic [  2:0] s_axi_arsize_i,
    input  logic [  1:0] s_axi_arburst_i,
    input  logic         s_axi_arvalid_i,
    output logic         s_axi_arready_o,
    output logic [  3:0] s_axi_rid_o,
    output logic [127:0] s_axi_rdata_o,
    output logic [  1:0] s_axi_rresp_o,
    output logic         s_axi_rlast_o,
    output logic         s_axi_rvalid_o,
    input  logic         s_axi_rready_i
);

  // Harness callbacks
  import "DPI-C" function void cor_tb_commit_slot(
    input int slot,
    input bit valid,
    input int rd,
    input bit rd_we,
    input int rd_data,
    input int acc,
    input bit acc_we,
    input longint acc_data,
    input bit ld_en,
    input bit st_en,
    input int mem_addr,
    input int st_data,
    input int st_strb
  );
  import "DPI-C" function void cor_tb_commit(
    input int bundle_pc,
    input bit trap,
    input int cause,
    input int epc,
    input int tval,
    input int next_pc
  );
  import "DPI-C" function void cor_tb_sys(
    input bit irq_taken,
    input int irq_source,
    input bit halted,
    input int priv
  );
  import "DPI-C" function void cor_tb_events(
    input bit mismatch,
    input bit withhold,
    input int withhold_cause,
    input bit split_issue,
    input int mismatch_pairs,
    input bit bus_request
  );

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_DONE
  } apb_state_e;

  apb_state_e apb_state_q;
  apb_state_e dbg_state_q;
  logic dbg_psel;
  logic dbg_penable;
  logic [31:0] dbg_prdata;
  logic dbg_pready;
  logic dbg_pslverr;
  logic apb_rst_n;
  logic cfg_psel;
  logic cfg_penable;
  logic [31:0] cfg_prdata;
  logic cfg_pready;
  logic cfg_pslverr;
  trace_t trace;
  logic [MAX_PAIRS-1:0] fault_pairs;

  assign fault_pairs_o = fault_pairs;

  // Core under test, with both AXI ports on the harness
  // Outputs that the testbench does not observe are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  cor_top dut (
      .clk_i            (clk_i),
      .bus_rst_ni       (bus_rst_ni),
      .rst_ni           (rst_ni),
      .dbg_rst_ni       (dbg_rst_ni),
      .boot_addr_i      (32'h0),
      .fetch_enable_i   (fetch_enable_i),
      .tcm_init_i       (1'b0),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awlock_o   (m_axi_awlock_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arlock_o   (m_axi_arlock_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .s_axi_awid_i     (s_axi_awid_i),
      .s_axi_awaddr_i   (s_axi_awaddr_i),
      .s_axi_awlen_i    (s_axi_awlen_i),
      .s_axi_awsize_i   (s_axi_awsize_i),
      .s_axi_awburst_i  (s_axi_awburst_i),
      .s_axi_awvalid_i  (s_axi_awvalid_i),
      .s_axi_awready_o  (s_axi_awready_o),
      .s_axi_wdata_i    (s_axi_wdata_i),
      .s_axi_wstrb_i    (s_axi_wstrb_i),
      .s_axi_wlast_i    (s_axi_wlast_i),
      .s_axi_wvalid_i   (s_axi_wvalid_i),
      .s_axi_wready_o   (s_axi_wready_o),
      .s_axi_bid_o      (s_axi_bid_o),
      .s_axi_bresp_o    (s_axi_bresp_o),
      .s_axi_bvalid_o   (s_axi_bvalid_o),
      .s_axi_bready_i   (s_axi_bready_i),
      .s_axi_arid_i     (s_axi_arid_i),
      .s_axi_araddr_i   (s_axi_araddr_i),
      .s_axi_arlen_i    (s_axi_arlen_i),
      .s_axi_arsize_i   (s_axi_arsize_i),
      .s_axi_arburst_i  (s_axi_arburst_i),
      .s_axi_arvalid_i  (s_axi_arvalid_i),
      .s_axi_arready_o  (s_axi_arready_o),
      .s_axi_rid_o      (s_axi_rid_o),
      .s_axi_rdata_o    (s_axi_rdata_o),
      .s_axi_rresp_o    (s_axi_rresp_o),
      .s_axi_rlast_o    (s_axi_rlast_o),
      .s_axi_rvalid_o   (s_axi_rvalid_o),
      .s_axi_rready_i   (s_axi_rready_i),
      .cfg_psel_i       (cfg_psel),
      .cfg_penable_i    (cfg_penable),
      .cfg_pwrite_i     (cfg_write_i),
      .cfg_paddr_i      (cfg_addr_i),
      .cfg_pwdata_i     (cfg_wdata_i),
      .cfg_pstrb_i      (4'hf),
      .cfg_prdata_o     (cfg_prdata),
      .cfg_pready_o     (cfg_pready),
      .cfg_pslverr_o    (cfg_pslverr),
      .dbg_psel_i       (dbg_psel),
      .dbg_penable_i    (dbg_penable),
      .dbg_pwrite_i     (dbg_write_i),
      .dbg_paddr_i      (dbg_addr_i),
      .dbg_pwdata_i     (dbg_wdata_i),
      .dbg_pstrb_i      (4'hf),
      .dbg_prdata_o     (dbg_prdata),
      .dbg_pready_o     (dbg_pready),
      .dbg_pslverr_o    (dbg_pslverr),
      .irq_i            (irq_i),
      .fault_corrected_o(fault_corrected_o),
      .fault_fatal_o    (fault_fatal_o),
      .fault_pairs_o    (fault_pairs)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Observe the commit record
  assign trace = dut.trace;
  assign fault_pairs_o = fault_pairs;

  // Keep a transfer's PSEL and PENABLE up while the bus reset pin falls, where the harness asks
  assign apb_rst_n = bus_rst_ni || cfg_keep_i;

  // Run one APB transfer per request, holding done until the request drops
  always_ff @(posedge clk_i or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state_q <= APB_IDLE;
      cfg_error_o <= 1'b0;
      cfg_rdata_o <= '0;
    end else begin
      unique case (apb_state_q)
        APB_IDLE:  if (cfg_req_i) apb_state_q <= APB_SETUP;
        APB_SETUP: apb_state_q <= APB_ACCESS;
        APB_ACCESS:
        if (cfg_pready) begin
          apb_state_q <= APB_DONE;
          cfg_error_o <= cfg_pslverr;
          cfg_rdata_o <= cfg_prdata;
        end
        APB_DONE:  if (!cfg_req_i) apb_state_q <= APB_IDLE;
        default:   apb_state_q <= APB_IDLE;
      endcase
    end
  end

  // Run one debug-port transfer per request, keeping the read data
  always_ff @(posedge clk_i or negedge dbg_rst_ni) begin
    if (!dbg_rst_ni) begin
      dbg_state_q <= APB_IDLE;
      dbg_error_o <= 1'b0;
      dbg_rdata_o <= '0;
    end else begin
      unique case (dbg_state_q)
        APB_IDLE:  if (dbg_req_i) dbg_state_q <= APB_SETUP;
        APB_SETUP: dbg_state_q <= APB_ACCESS;
        APB_ACCESS:
        if (dbg_pready) begin
          dbg_state_q <= APB_DONE;
          dbg_error_o <= dbg_pslverr;
          dbg_rdata_o <= dbg_prdata;
        end
        APB_DONE:  if (!dbg_req_i) dbg_state_q <= APB_IDLE;
        default:   dbg_state_q <= APB_IDLE;
      endcase
    end
  end

  assign dbg_psel = dbg_state_q == APB_SETUP || dbg_state_q == APB_ACCESS;
  assign dbg_penable = dbg_state_q == APB_ACCESS;
  assign dbg_done_o = dbg_state_q == APB_DONE;

  assign cfg_psel = apb_state_q == APB_SETUP || apb_state_q == APB_ACCESS;
  assign cfg_penable = apb_state_q == APB_ACCESS;
  assign cfg_done_o = apb_state_q == APB_DONE;

  // Hand every commit and event to the harness once fetch is enabled, because the trace
  // flops hold random values until the first clock edge of reset.
  always @(posedge clk_i) begin
    if (fetch_enable_i) begin
      cor_tb_sys(trace.irq_taken, 32'(trace.irq_source), trace.halted, 32'(trace.priv));
      if (trace.commit.valid) begin
        for (int slot = 0; slot < MAX_SLOTS; slot++) begin
          cor_tb_commit_slot(slot, trace.commit.slot[slot].valid, 32'(trace.commit.slot[slot].rd),
                             trace.commit.slot[slot].rd_we, trace.commit.slot[slot].rd_data,
                             32'(trace.commit.slot[slot].acc), trace.commit.slot[slot].acc_we,
                             trace.commit.slot[slot].acc_data, trace.commit.slot[slot].ld_en,
                             trace.commit.slot[slot].st_en, trace.commit.slot[slot].mem_addr,
                             trace.commit.slot[slot].st_data, 32'(trace.commit.slot[slot].st_strb));
        end
        cor_tb_commit(trace.commit.bundle_pc, trace.commit.trap, trace.commit.cause,
                      trace.commit.epc, trace.commit.tval, trace.commit.next_pc);
      end
      cor_tb_events(trace.mismatch, trace.withhold, 32'(trace.withhold_cause), trace.split_issue,
                    32'(trace.mismatch_pairs),
                    m_axi_awvalid_o || m_axi_arvalid_o || m_axi_wvalid_o);
    end
  end

  // Stuck-at lane faults asked for on the command line
  tb_faults #(
      .NUM_LANES((cor_cfg_pkg::SCHEME == SCHEME_PAIRED) ? cor_cfg_pkg::NUM_SLOTS
                                                        : 2 * cor_cfg_pkg::NUM_SLOTS)
  ) u_faults (
      .clk_i        (clk_i),
      .running_i    (fetch_enable_i),
      .fault_pairs_i(fault_pairs)
  );

endmodule
