// Core CSRs, interrupts, memory protection and fault reports

`include "cor_assert.svh"

module cor_system
  import cor_pkg::*;
  import cor_sys_pkg::*;
  import cor_core_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned NUM_MEM   = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Interrupt sources and the IRQ_* registers
    input  logic     [NUM_IRQS-1:0] irq_i,
    input  reg_req_t                irq_reg_req_i,
    output reg_rsp_t                irq_reg_rsp_o,

    // CSR port
    input  csr_rd_t csr_rd_i,
    input  csr_wr_t csr_wr_i,
    output word_t   csr_rdata_o,
    output logic    csr_illegal_o,
    output word_t   minstret_low_o,

    // Commit events
    input commit_t                               commit_i,
    input trap_t                                 trap_i,
    input logic                                  mret_i,
    input logic        [$clog2(MAX_SLOTS+1)-1:0] instret_inc_i,
    input loop_setup_t                           loop_setup_i,
    input logic        [          NUM_LOOPS-1:0] loop_counted_i,
    input logic                                  irq_take_i,
    input logic                                  bundle_done_i,

    // Machine state
    output cor_sys_pkg::loop_regs_t loop_regs_o,
    output cor_sys_pkg::loop_regs_t loop_fetch_o,
    output priv_e                   priv_o,
    output word_t                   mtvec_o,
    output word_t                   mepc_o,
    output logic                    irq_valid_o,
    output irq_id_t                 irq_source_o,
    output logic                    irq_enable_o,

    // Memory protection
    input  word_t                 mpu_fetch_addr_i,
    output logic                  mpu_fetch_deny_o,
    input  word_t [2*NUM_MEM-1:0] mpu_data_base_i,
    input  word_t [2*NUM_MEM-1:0] mpu_data_offset_i,
    input  logic  [2*NUM_MEM-1:0] mpu_data_store_i,
    output logic  [2*NUM_MEM-1:0] mpu_data_deny_o,

    // Verdicts and fault events
    input logic                        withhold_i,
    input withhold_e                   withhold_cause_i,
    input logic        [NUM_PAIRS-1:0] mismatch_i,
    input field_mask_t [NUM_PAIRS-1:0] mismatch_mask_i,
    input logic                        wb_valid_i,
    input word_t                       wb_pc_i,
    input logic        [NUM_PAIRS-1:0] faulty_pairs_i,
    input logic                        pair_marked_i,
    input logic                        fatal_i,
    input logic                        st_fail_i,
    input word_t                       st_fail_pattern_i,
    input logic                        st_copy_err_i,
    input logic                        ck_copy_err_i,
    input logic                        phase_parity_i,
    input logic                        icache_parity_i,
    input logic                        itcm_fix_i,
    input logic                        itcm_lost_i,
    input logic                        flag_err_i,
    input word_t                       flag_pc_i,
    input logic                        gpr_fix_i,
    input logic                        acc_fix_i,
    input logic                        load_corr_i,
    input logic                        load_uncorr_i,
    input logic        [            1:0] uncorr_files_i,
    input logic                        dev_write_err_i,
    input word_t                       dev_err_addr_i,
    input logic                        split_second_i,
    input logic                        dbg_halted_i,

    // Reports
    output logic                       copy_err_o,
    output logic                       fault_corrected_o,
    output logic                       fault_fatal_o,
    output logic       [MAX_PAIRS-1:0] fault_pairs_o,
    output safety_ev_t                 safety_ev_o,
    output trace_t                     trace_o
);

  localparam int unsigned NUM_MPU_PORTS = 2 * NUM_MEM;

  logic       mpu_hit;
  word_t      mpu_rdata;
  logic       mstatus_mie;
  logic       meie;
  prio_t      irq_level;
  prio_t      irq_prio;
  logic       csr_copy_err;
  logic       mpu_copy_err;
  logic       irq_copy_err;

  // Register the commit events of the CSR state, and decode the writes whose effect fetch sees
  // in the next cycle
  csr_event_t csr_event_d;
  csr_event_t csr_event_q;
  logic       event_copy_err;
  priv_e      fetch_priv;

  always_comb begin
    csr_event_d            = '0;
    csr_event_d.we         = csr_wr_i.we;
    csr_event_d.addr       = csr_wr_i.addr;
    csr_event_d.data       = csr_wr_i.data;
    csr_event_d.trap       = trap_i.valid;
    csr_event_d.cause_irq  = trap_i.cause[XLEN-1];
    csr_event_d.cause_code = trap_i.cause[TRAP_CODE_W-1:0];
    csr_event_d.epc        = trap_i.epc;
    csr_event_d.tval       = trap_i.tval;
    csr_event_d.irq_take   = irq_take_i;
    csr_event_d.irq_prio   = irq_prio;
    csr_event_d.mret       = mret_i;
    csr_event_d.instret    = instret_inc_i;
    csr_event_d.bundle_done = bundle_done_i;
    for (int unsigned i = 0; i < NUM_LOOPS; i++) begin
      csr_event_d.start_we[i] = csr_wr_i.we && csr_wr_i.addr == CSR_LPSTART0 + CSR_W'(i);
      csr_event_d.last_we[i]  = csr_wr_i.we && csr_wr_i.addr == CSR_LPEND0 + CSR_W'(i);
      csr_event_d.count_we[i] = csr_wr_i.we && csr_wr_i.addr == CSR_LPCOUNT0 + CSR_W'(i);
    end
    for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
      csr_event_d.base_we[r]  = csr_wr_i.we && csr_wr_i.addr == CSR_MPUBASE0 + CSR_W'(r);
      csr_event_d.limit_we[r] = csr_wr_i.we && csr_wr_i.addr == CSR_MPULIMIT0 + CSR_W'(r);
    end
    for (int unsigned k = 0; k < NUM_MPU_CFG; k++) begin
      csr_event_d.perm_we[k] = csr_wr_i.we && csr_wr_i.addr == CSR_MPUCFG0 + CSR_W'(k);
    end
  end

  cor_tmr_reg #(
      .WIDTH($bits(csr_event_t))
  ) u_csr_event (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (csr_event_d),
      .q_o   (csr_event_q),
      .err_o (event_copy_err)
  );

  cor_csr #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .raddr_i           (csr_rd_i.addr),
      .rd_i              (csr_rd_i.rd),
      .will_write_i      (csr_rd_i.will_write),
      .debug_i           (csr_rd_i.debug),
      .rdata_o           (csr_rdata_o),
      .illegal_o         (csr_illegal_o),
      .mpu_hit_i         (mpu_hit),
      .mpu_rdata_i       (mpu_rdata),
      .event_i           (csr_event_q),
      .meip_i            (irq_valid_o),
      .loop_setup_i      (loop_setup_i.valid),
      .loop_setup_field_i(loop_setup_i.field),
      .loop_setup_count_i(loop_setup_i.count),
      .loop_setup_pc_i   (commit_i.bundle_pc),
      .loop_counted_i    (loop_counted_i),
      .loop_o            (loop_regs_o),
      .loop_fetch_o      (loop_fetch_o),
      .mtvec_o           (mtvec_o),
      .mepc_o            (mepc_o),
      .mie_o             (mstatus_mie),
      .instret_low_o     (minstret_low_o),
      .priv_o            (priv_o),
      .priv_fetch_o      (fetch_priv),
      .meie_o            (meie),
      .level_o           (irq_level),
      .tmr_err_o         (csr_copy_err)
  );

  assign irq_enable_o = mstatus_mie && meie;

  // Memory protection unit
  cor_mpu #(
      .NUM_PORTS(NUM_MPU_PORTS),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_mpu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .raddr_i      (csr_rd_i.addr),
      .hit_o        (mpu_hit),
      .rdata_o      (mpu_rdata),
      .event_i      (csr_event_q),
      .priv_i       (priv_o),
      .fetch_priv_i (fetch_priv),
      .fetch_addr_i (mpu_fetch_addr_i),
      .fetch_deny_o (mpu_fetch_deny_o),
      .data_base_i  (mpu_data_base_i),
      .data_offset_i(mpu_data_offset_i),
      .data_store_i (mpu_data_store_i),
      .data_deny_o  (mpu_data_deny_o),
      .err_o        (mpu_copy_err)
  );

  // Interrupt controller
  cor_irq u_irq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .irq_i        (irq_i),
      .reg_req_i    (irq_reg_req_i),
      .reg_rsp_o    (irq_reg_rsp_o),
      .level_i      (irq_level),
      .take_i       (irq_take_i),
      .take_source_i(irq_source_o),
      .bus_err_i    (dev_write_err_i),
      .req_valid_o  (irq_valid_o),
      .req_source_o (irq_source_o),
      .req_prio_o   (irq_prio),
      .err_o        (irq_copy_err)
  );

  // Faults and trace
  assign copy_err_o = csr_copy_err || event_copy_err || mpu_copy_err || irq_copy_err
      || st_copy_err_i || ck_copy_err_i;
  assign fault_corrected_o = withhold_i && withhold_cause_i == WH_ECC;
  assign fault_fatal_o = fatal_i || st_fail_i;
  assign fault_pairs_o = MAX_PAIRS'(faulty_pairs_i);

  // Report safety events
  logic machine_check;
  logic [PAIR_W-1:0] first_pair;
  logic any_mismatch;

  assign machine_check = trap_i.valid && trap_i.cause == XLEN'(EXC_MACHINE_CHECK);

  always_comb begin
    first_pair   = '0;
    any_mismatch = 1'b0;
    for (int pair = NUM_PAIRS - 1; pair >= 0; pair--) begin
      if (mismatch_i[pair]) begin
        first_pair   = PAIR_W'(pair);
        any_mismatch = 1'b1;
      end
    end
  end

  // Hold the bundle PC of a fetch-flag parity error until a withhold, trap or interrupt
  // flushes the bundle. A withhold for a correctable error at that PC is then recorded with the
  // flag's own cause, because the lanes carry one fetch error flag for both.
  logic  flag_valid_q;
  word_t flag_pc_q;
  logic  flag_withheld;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_valid_q <= 1'b0;
      flag_pc_q    <= '0;
    end else if (withhold_i || trap_i.valid || irq_take_i) begin
      flag_valid_q <= 1'b0;
    end else if (flag_err_i) begin
      flag_valid_q <= 1'b1;
      flag_pc_q    <= flag_pc_i;
    end
  end

  assign flag_withheld = flag_valid_q && flag_pc_q == wb_pc_i;

  always_comb begin
    safety_ev_o = '0;

    // Record a syndrome, a withhold ahead of a machine check ahead of a phase-table parity error
    if (withhold_i) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.pair = first_pair;
      safety_ev_o.syndrome.mask = any_mismatch ? mismatch_mask_i[first_pair] : '0;
      safety_ev_o.syndrome.pc = wb_pc_i;
      unique case (withhold_cause_i)
        WH_MISMATCH: safety_ev_o.syndrome.cause = SYN_MISMATCH;
        WH_ECC: safety_ev_o.syndrome.cause = flag_withheld ? SYN_FETCH_FLAG : SYN_ECC_CORR;
        WH_CONTROL: safety_ev_o.syndrome.cause = SYN_CONTROL;
        WH_RESUME_PC: safety_ev_o.syndrome.cause = SYN_RESUME_PC;
        default: safety_ev_o.syndrome.cause = SYN_NONE;
      endcase
    end else if (machine_check) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.cause = SYN_ECC_UNCORR;
      safety_ev_o.syndrome.pc = wb_pc_i;
    end else if (st_fail_i) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.cause = SYN_SELFTEST;
      safety_ev_o.syndrome.pc = st_fail_pattern_i;
    end else if (phase_parity_i) begin
      safety_ev_o.syndrome.valid = 1'b1;
      safety_ev_o.syndrome.cause = SYN_PHASE_PARITY;
    end

    // Count the events
    safety_ev_o.mismatch[NUM_PAIRS-1:0] = wb_valid_i ? mismatch_i : '0;
    safety_ev_o.replay = withhold_i;
    safety_ev_o.gpr_corr = gpr_fix_i;
    safety_ev_o.gpr_uncorr = machine_check && (uncorr_files_i[0] || !uncorr_files_i[1]);
    safety_ev_o.acc_uncorr = machine_check && uncorr_files_i[1];
    safety_ev_o.acc_corr = acc_fix_i;
    safety_ev_o.itcm_corr = itcm_fix_i;
    safety_ev_o.itcm_uncorr = itcm_lost_i;
    safety_ev_o.dtcm_corr = load_corr_i;
    safety_ev_o.dtcm_uncorr = load_uncorr_i;
    safety_ev_o.phase_parity = phase_parity_i;
    safety_ev_o.bus_write_err = dev_write_err_i;
    safety_ev_o.bus_write_addr = dev_err_addr_i;
    safety_ev_o.icache_parity = icache_parity_i;
    safety_ev_o.selftest_fail = st_fail_i;
    safety_ev_o.pair_faulty = pair_marked_i;
  end

  always_comb begin
    trace_o = '0;
    trace_o.commit = commit_i;
    trace_o.withhold = withhold_i;
    trace_o.withhold_cause = withhold_cause_i;
    trace_o.mismatch = |mismatch_i && wb_valid_i;
    trace_o.mismatch_pairs[NUM_PAIRS-1:0] = mismatch_i;
    trace_o.split_issue = split_second_i;
    trace_o.priv = priv_o;
    trace_o.irq_taken = irq_take_i;
    trace_o.irq_source = irq_source_o;
    trace_o.halted = dbg_halted_i;
    trace_o.faulty_pairs = MAX_PAIRS'(faulty_pairs_i);
    trace_o.fatal = fatal_i;
  end

  // A trap, a return or a CSR write flushes the groups behind it, so none reaches WB while its
  // registered event applies
  `COR_ASSERT(event_alone_in_wb,
              csr_event_q.trap || csr_event_q.mret || csr_event_q.we |-> !wb_valid_i)
  `COR_ASSERT(trap_cause_short, trap_i.valid |-> trap_i.cause[XLEN-2:TRAP_CODE_W] == '0)
  `COR_ASSERT(event_copy_rewritten, event_copy_err |=> !event_copy_err)
  `COR_ASSERT_KNOWN(system_state_known, {priv_o, irq_valid_o})

endmodule
