// Machine CSRs

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_csr
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    localparam int unsigned INC_W = $clog2(MAX_SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read port in EX1
    input  logic  [CSR_W-1:0] raddr_i,
    input  logic              rd_i,
    input  logic              will_write_i,
    output word_t             rdata_o,
    output logic              illegal_o,

    // Write port at commit
    input logic              we_i,
    input logic  [CSR_W-1:0] waddr_i,
    input word_t             wdata_i,

    // Trap entry and return
    input logic             trap_i,
    input logic  [XLEN-1:0] cause_i,
    input word_t            epc_i,
    input word_t            tval_i,
    input logic             mret_i,

    // Retired operations this cycle
    input logic [INC_W-1:0] instret_inc_i,

    output word_t mtvec_o,
    output word_t mepc_o,
    output logic  mie_o,
    output word_t instret_low_o
);

  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  localparam word_t MISA_VALUE = 32'h4080_1100;
  localparam int unsigned MSTATUS_MIE = 3;
  localparam int unsigned MSTATUS_MPIE = 7;
  localparam word_t MSTATUS_MPP = 32'h0000_1800;
  localparam word_t MTVEC_MASK = ~word_t'((1 << OFFSET_W) - 1);
  localparam word_t MEPC_MASK = 32'hffff_fffc;

  logic mie_d, mie_q;
  logic mpie_d, mpie_q;
  word_t mtvec_d, mtvec_q;
  word_t mscratch_d, mscratch_q;
  word_t mepc_d, mepc_q;
  word_t mcause_d, mcause_q;
  word_t mtval_d, mtval_q;
  dword_t mcycle_d, mcycle_q;
  dword_t minstret_d, minstret_q;

  logic known, read_only;

  // Read and decode the address
  always_comb begin
    rdata_o = '0;
    known = 1'b1;
    read_only = 1'b0;
    unique case (raddr_i)
      CSR_MSTATUS: begin
        rdata_o = MSTATUS_MPP;
        rdata_o[MSTATUS_MIE] = mie_q;
        rdata_o[MSTATUS_MPIE] = mpie_q;
      end
      CSR_MISA: begin
        rdata_o   = MISA_VALUE;
        read_only = 1'b1;
      end
      CSR_MIE: rdata_o = '0;
      CSR_MTVEC: rdata_o = mtvec_q;
      CSR_MSCRATCH: rdata_o = mscratch_q;
      CSR_MEPC: rdata_o = mepc_q;
      CSR_MCAUSE: rdata_o = mcause_q;
      CSR_MTVAL: rdata_o = mtval_q;
      CSR_MIP: read_only = 1'b1;
      CSR_MCYCLE: rdata_o = mcycle_q[31:0];
      CSR_MINSTRET: rdata_o = minstret_q[31:0];
      CSR_MCYCLEH: rdata_o = mcycle_q[63:32];
      CSR_MINSTRETH: rdata_o = minstret_q[63:32];
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID: read_only = 1'b1;
      default: known = 1'b0;
    endcase
  end

  assign illegal_o = rd_i && (!known || (will_write_i && read_only));

  // Apply trap entry, return and software writes
  always_comb begin
    mie_d = mie_q;
    mpie_d = mpie_q;
    mtvec_d = mtvec_q;
    mscratch_d = mscratch_q;
    mepc_d = mepc_q;
    mcause_d = mcause_q;
    mtval_d = mtval_q;

    if (trap_i) begin
      mepc_d = epc_i & MEPC_MASK;
      mcause_d = cause_i;
      mtval_d = tval_i;
      mpie_d = mie_q;
      mie_d = 1'b0;
    end else if (mret_i) begin
      mie_d  = mpie_q;
      mpie_d = 1'b1;
    end else if (we_i) begin
      unique case (waddr_i)
        CSR_MSTATUS: begin
          mie_d  = wdata_i[MSTATUS_MIE];
          mpie_d = wdata_i[MSTATUS_MPIE];
        end
        CSR_MTVEC: mtvec_d = wdata_i & MTVEC_MASK;
        CSR_MSCRATCH: mscratch_d = wdata_i;
        CSR_MEPC: mepc_d = wdata_i & MEPC_MASK;
        CSR_MCAUSE: mcause_d = wdata_i;
        CSR_MTVAL: mtval_d = wdata_i;
        default: ;
      endcase
    end
  end

  // Count cycles and retired operations, where a write replaces that cycle's increment
  always_comb begin
    mcycle_d   = mcycle_q + 64'd1;
    minstret_d = minstret_q + 64'(instret_inc_i);
    if (we_i && !trap_i && !mret_i) begin
      unique case (waddr_i)
        CSR_MCYCLE: mcycle_d = {mcycle_q[63:32], wdata_i};
        CSR_MCYCLEH: mcycle_d = {wdata_i, mcycle_q[31:0]};
        CSR_MINSTRET: minstret_d = {minstret_q[63:32], wdata_i};
        CSR_MINSTRETH: minstret_d = {wdata_i, minstret_q[31:0]};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mie_q <= 1'b0;
      mpie_q <= 1'b0;
      mtvec_q <= '0;
      mscratch_q <= '0;
      mepc_q <= '0;
      mcause_q <= '0;
      mtval_q <= '0;
      mcycle_q <= '0;
      minstret_q <= '0;
    end else begin
      mie_q <= mie_d;
      mpie_q <= mpie_d;
      mtvec_q <= mtvec_d;
      mscratch_q <= mscratch_d;
      mepc_q <= mepc_d;
      mcause_q <= mcause_d;
      mtval_q <= mtval_d;
      mcycle_q <= mcycle_d;
      minstret_q <= minstret_d;
    end
  end

  assign mtvec_o = mtvec_q;
  assign mepc_o  = mepc_q;
  assign mie_o   = mie_q;

  // Invariants
  `COR_ASSERT(a_one_event, $onehot0({trap_i, mret_i, we_i}))
  `COR_ASSERT(a_mtvec_aligned, mtvec_q[OFFSET_W-1:0] == '0)
  `COR_ASSERT(a_mepc_aligned, mepc_q[1:0] == 2'b00)
  `COR_ASSERT_KNOWN(a_read_known, {rdata_o, illegal_o})

  assign instret_low_o = minstret_q[31:0];

endmodule
