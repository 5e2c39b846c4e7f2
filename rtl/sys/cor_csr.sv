// Machine CSRs

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_csr
  import cor_pkg::*;
  import cor_sys_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Read port in EX1
    input  logic  [CSR_W-1:0] raddr_i,
    input  logic              rd_i,
    input  logic              will_write_i,
    input  logic              debug_i,
    output word_t             rdata_o,
    output logic              illegal_o,

    // Registers of the MPU, read in the same port
    input logic  mpu_hit_i,
    input word_t mpu_rdata_i,

    // Commit events of the previous cycle
    // Each unit takes its own fields of the event.
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_event_t event_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Interrupt request
    input logic meip_i,

    // Hardware-loop setup and count-down at commit
    input  logic                       loop_setup_i,
    input  logic       [    CSR_W-1:0] loop_setup_field_i,
    input  word_t                      loop_setup_count_i,
    input  word_t                      loop_setup_pc_i,
    input  logic       [NUM_LOOPS-1:0] loop_counted_i,
    output loop_regs_t                 loop_o,
    output loop_regs_t                 loop_fetch_o,

    output word_t mtvec_o,
    output word_t mepc_o,
    output logic  mie_o,
    output word_t instret_low_o,
    output priv_e priv_o,
    output priv_e priv_fetch_o,
    output logic  meie_o,
    output prio_t level_o,

    // Copies of the state disagree
    output logic tmr_err_o
);

  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  localparam word_t MISA_VALUE = 32'h4080_1100;
  localparam int unsigned MSTATUS_MIE = 3;
  localparam int unsigned MSTATUS_MPIE = 7;
  localparam int unsigned MSTATUS_MPP_LO = 11;
  localparam int unsigned MSTATUS_MPP_HI = 12;
  localparam int unsigned MEIE_BIT = 11;
  localparam int unsigned MEIP_BIT = 11;
  localparam word_t MTVEC_MASK = ~word_t'((1 << OFFSET_W) - 1);
  localparam word_t MEPC_MASK = 32'hffff_fffc;

  localparam word_t BUNDLE_BYTES = word_t'(4 * NUM_SLOTS);

  csr_state_t state_d, state_q;
  loop_regs_t loop_d, loop_q;
  logic loop_err;
  logic state_err;

  logic known, read_only;
  dword_t minstret_view;
  dword_t minstret_before;

  // Count the operations committed in the previous cycle into every read of minstret
  assign minstret_view = state_q.minstret + dword_t'(event_i.instret);

  // Take out the operations of the current bundle's earlier groups
  assign minstret_before = state_q.minstret - dword_t'(state_q.bundle_ops);

  // Read and decode the address
  always_comb begin
    rdata_o = '0;
    known = 1'b1;
    read_only = 1'b0;
    unique case (raddr_i)
      CSR_MSTATUS: begin
        rdata_o[MSTATUS_MPP_HI:MSTATUS_MPP_LO] = {2{state_q.mpp == PRIV_M}};
        rdata_o[MSTATUS_MIE] = state_q.mie;
        rdata_o[MSTATUS_MPIE] = state_q.mpie;
      end
      CSR_MISA: begin
        rdata_o   = MISA_VALUE;
        read_only = 1'b1;
      end
      CSR_MIE: rdata_o[MEIE_BIT] = state_q.meie;
      CSR_MTVEC: rdata_o = state_q.mtvec;
      CSR_MSCRATCH: rdata_o = state_q.mscratch;
      CSR_MEPC: rdata_o = state_q.mepc;
      CSR_MCAUSE: rdata_o = state_q.mcause;
      CSR_MTVAL: rdata_o = state_q.mtval;
      CSR_MIP: begin
        rdata_o[MEIP_BIT] = meip_i;
        read_only = 1'b1;
      end
      CSR_MINTLEVEL: rdata_o = {24'd0, state_q.level_saved, state_q.level};
      CSR_MCYCLE: rdata_o = state_q.mcycle[31:0];
      CSR_MINSTRET: rdata_o = minstret_view[31:0];
      CSR_MCYCLEH: rdata_o = state_q.mcycle[63:32];
      CSR_MINSTRETH: rdata_o = minstret_view[63:32];
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID: read_only = 1'b1;
      CSR_LPSTART0, CSR_LPSTART0 + 1: rdata_o = loop_q.start[raddr_i[0]];
      CSR_LPEND0, CSR_LPEND0 + 1: rdata_o = loop_q.last[raddr_i[0]];
      CSR_LPCOUNT0, CSR_LPCOUNT0 + 1: rdata_o = loop_q.count[raddr_i[0]];
      default: begin
        known   = mpu_hit_i;
        rdata_o = mpu_rdata_i;
      end
    endcase
  end

  // User mode reaches no CSR, but a debug command is not bound by the halted mode
  assign illegal_o = rd_i && ((state_q.priv == PRIV_U && !debug_i) || !known
      || (will_write_i && read_only));

  // Apply the previous cycle's trap entry, return or software write
  always_comb begin
    state_d = state_q;

    if (event_i.trap) begin
      state_d.mepc = event_i.epc & MEPC_MASK;
      state_d.mcause = {event_i.cause_irq, (XLEN - 1)'(event_i.cause_code)};
      state_d.mtval = event_i.tval;
      state_d.mpie = state_q.mie;
      state_d.mie = 1'b0;
      state_d.mpp = state_q.priv;
      state_d.priv = PRIV_M;
      state_d.level_saved = state_q.level;
      if (event_i.irq_take) begin
        state_d.level = event_i.irq_prio;
      end
    end else if (event_i.mret) begin
      state_d.mie   = state_q.mpie;
      state_d.mpie  = 1'b1;
      state_d.priv  = state_q.mpp;
      state_d.mpp   = PRIV_U;
      state_d.level = state_q.level_saved;
    end else if (event_i.we) begin
      unique case (event_i.addr)
        CSR_MSTATUS: begin
          state_d.mie  = event_i.data[MSTATUS_MIE];
          state_d.mpie = event_i.data[MSTATUS_MPIE];
          state_d.mpp  = (&event_i.data[MSTATUS_MPP_HI:MSTATUS_MPP_LO]) ? PRIV_M : PRIV_U;
        end
        CSR_MIE: state_d.meie = event_i.data[MEIE_BIT];
        CSR_MINTLEVEL: begin
          state_d.level = event_i.data[PRIO_W-1:0];
          state_d.level_saved = event_i.data[PRIO_W+:PRIO_W];
        end
        CSR_MTVEC: state_d.mtvec = event_i.data & MTVEC_MASK;
        CSR_MSCRATCH: state_d.mscratch = event_i.data;
        CSR_MEPC: state_d.mepc = event_i.data & MEPC_MASK;
        CSR_MCAUSE: state_d.mcause = event_i.data;
        CSR_MTVAL: state_d.mtval = event_i.data;
        default: ;
      endcase
    end

    // Count cycles and retired operations. A counter write drops the writing bundle's own
    // operations, which are the increment registered beside it and the counts of the bundle's
    // earlier groups, committed in earlier cycles of a split or re-paired bundle.
    state_d.mcycle     = state_q.mcycle + 64'd1;
    state_d.minstret   = minstret_view;
    state_d.bundle_ops = event_i.bundle_done ? '0 : state_q.bundle_ops + event_i.instret;
    if (event_i.we && !event_i.trap && !event_i.mret) begin
      unique case (event_i.addr)
        CSR_MCYCLE: state_d.mcycle = {state_q.mcycle[63:32], event_i.data};
        CSR_MCYCLEH: state_d.mcycle = {event_i.data, state_q.mcycle[31:0]};
        CSR_MINSTRET: state_d.minstret = {minstret_before[63:32], event_i.data};
        CSR_MINSTRETH: state_d.minstret = {event_i.data, minstret_before[31:0]};
        default: ;
      endcase
    end
  end

  // Hold the state in three copies
  localparam csr_state_t STATE_RESET = '{priv: PRIV_M, mpp: PRIV_M, default: '0};

  cor_tmr_reg #(
      .WIDTH      ($bits(csr_state_t)),
      .RESET_VALUE(STATE_RESET)
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (state_d),
      .q_o   (state_q),
      .err_o (state_err)
  );

  // Apply the previous cycle's software write, which fetch sees at once
  loop_regs_t loop_view;

  always_comb begin
    loop_view = loop_q;
    for (int unsigned i = 0; i < NUM_LOOPS; i++) begin
      if (event_i.start_we[i]) begin
        loop_view.start[i] = event_i.data & MEPC_MASK;
      end
      if (event_i.last_we[i]) begin
        loop_view.last[i] = event_i.data & MEPC_MASK;
      end
      if (event_i.count_we[i]) begin
        loop_view.count[i] = event_i.data;
      end
    end
  end

  // Count down at a loop end, then apply a setup. The decrement is kept apart from the select,
  // because synthesis otherwise folds the late count-down flag into the subtraction.
  logic loop_sel;
  (* keep *) word_t [NUM_LOOPS-1:0] count_less;

  assign loop_sel = loop_setup_field_i[LOOP_SEL_BIT];

  always_comb begin
    for (int unsigned i = 0; i < NUM_LOOPS; i++) begin
      count_less[i] = loop_view.count[i] - word_t'(1);
    end
  end

  always_comb begin
    loop_d = loop_view;
    for (int unsigned i = 0; i < NUM_LOOPS; i++) begin
      if (loop_counted_i[i]) begin
        loop_d.count[i] = count_less[i];
      end
    end
    if (loop_setup_i) begin
      loop_d.start[loop_sel] = loop_setup_pc_i + BUNDLE_BYTES;
      loop_d.last[loop_sel]  = loop_setup_pc_i + BUNDLE_BYTES
          + (word_t'(loop_setup_field_i[LOOP_IMM_W-1:0]) << $clog2(4 * NUM_SLOTS));
      loop_d.count[loop_sel] = loop_setup_count_i;
    end
  end

  cor_tmr_reg #(
      .WIDTH($bits(loop_regs_t))
  ) u_loop (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (loop_d),
      .q_o   (loop_q),
      .err_o (loop_err)
  );

  assign loop_o = loop_q;
  assign loop_fetch_o = loop_view;
  assign tmr_err_o = state_err || loop_err;

  assign mtvec_o = state_q.mtvec;
  assign mepc_o = state_q.mepc;
  assign mie_o = state_q.mie;
  assign priv_o = state_q.priv;

  // Give fetch the mode that a trap or return of the previous cycle enters, because the redirect
  // behind it fetches in this cycle
  assign priv_fetch_o = event_i.trap ? PRIV_M : event_i.mret ? state_q.mpp : state_q.priv;
  assign meie_o = state_q.meie;
  assign level_o = state_q.level;

  // Invariants
  // No group commits in the cycle after a trap, a return or a CSR write, so the registered event
  // never meets a loop event of its own cycle.
  `COR_ASSERT(a_one_event, $onehot0({event_i.trap, event_i.mret, event_i.we}))
  `COR_ASSERT(a_take_is_trap, event_i.irq_take |-> event_i.trap)
  `COR_ASSERT(
      a_loop_alone,
      loop_setup_i || loop_counted_i != '0 |-> !event_i.trap && !event_i.mret && !event_i.we)
  `COR_ASSERT(a_loop_write_decoded,
              {event_i.start_we, event_i.last_we, event_i.count_we} != '0 |-> event_i.we)
  `COR_ASSERT(a_bundle_ops_bounded, 32'(state_q.bundle_ops) <= NUM_SLOTS)
  `COR_ASSERT(a_mtvec_aligned, state_q.mtvec[OFFSET_W-1:0] == '0)
  `COR_ASSERT(a_mepc_aligned, state_q.mepc[1:0] == 2'b00)
  `COR_ASSERT(a_loop_count_nonzero,
              (loop_counted_i & ~{loop_view.count[1] != '0, loop_view.count[0] != '0}) == '0)
  `COR_ASSERT(a_loop_start_aligned, loop_q.start[0][1:0] == 2'b00 && loop_q.start[1][1:0] == 2'b00)
  `COR_ASSERT_KNOWN(a_read_known, {rdata_o, illegal_o})

  assign instret_low_o = minstret_view[31:0];

endmodule
