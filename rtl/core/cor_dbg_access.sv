// Debug register access

module cor_dbg_access
  import cor_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 8,
    parameter int unsigned NUM_GPR_WR = 8,
    parameter int unsigned NUM_MAC    = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Debug unit
    input  logic                  cmd_valid_i,
    input  cor_sys_pkg::dbg_cmd_t cmd_i,
    input  logic                  halted_i,
    output logic                  cmd_done_o,
    output logic                  cmd_error_o,
    output dword_t                cmd_rdata_o,
    output logic                  restart_o,

    // Register-file and CSR ports as the pipeline drives them
    input reg_t    [2*NUM_LANES-1:0] gpr_raddr_i,
    input gpr_wr_t [ NUM_GPR_WR-1:0] gpr_wr_i,
    input acc_t    [  NUM_LANES-1:0] acc_raddr_i,
    input acc_wr_t [    NUM_MAC-1:0] acc_wr_i,
    input logic    [      CSR_W-1:0] csr_raddr_i,
    input logic                      csr_rd_i,
    input logic                      csr_will_write_i,
    input logic                      csr_debug_i,
    input logic                      csr_we_i,
    input logic    [      CSR_W-1:0] csr_waddr_i,
    input word_t                     csr_wdata_i,

    // The same ports with a command applied
    output reg_t    [2*NUM_LANES-1:0] gpr_raddr_o,
    output gpr_wr_t [ NUM_GPR_WR-1:0] gpr_wr_o,
    output acc_t    [  NUM_LANES-1:0] acc_raddr_o,
    output acc_wr_t [    NUM_MAC-1:0] acc_wr_o,
    output logic    [      CSR_W-1:0] csr_raddr_o,
    output logic                      csr_rd_o,
    output logic                      csr_will_write_o,
    output logic                      csr_debug_o,
    output logic                      csr_we_o,
    output logic    [      CSR_W-1:0] csr_waddr_o,
    output word_t                     csr_wdata_o,

    // Read data of port 0 of each file and of the CSR port
    input word_t  gpr_rdata_i,
    input dword_t acc_rdata_i,
    input word_t  csr_rdata_i,
    input logic   csr_illegal_i
);

  `include "cor_assert.svh"

  logic   access;
  logic   done_q;
  logic   error_q;
  dword_t rdata_q;
  logic   halted_q;
  logic   error;
  dword_t rdata;

  assign access = cmd_valid_i && !done_q;

  // Borrow port 0 of each file and the CSR port for one cycle
  // The empty pipeline leaves them idle while the core is halted.
  always_comb begin
    gpr_raddr_o = gpr_raddr_i;
    gpr_wr_o = gpr_wr_i;
    acc_raddr_o = acc_raddr_i;
    acc_wr_o = acc_wr_i;
    csr_raddr_o = csr_raddr_i;
    csr_rd_o = csr_rd_i;
    csr_will_write_o = csr_will_write_i;
    csr_debug_o = csr_debug_i;
    csr_we_o = csr_we_i;
    csr_waddr_o = csr_waddr_i;
    csr_wdata_o = csr_wdata_i;
    error = 1'b0;
    rdata = '0;
    if (access) begin
      unique case (cmd_i.space)
        cor_sys_pkg::SPACE_GPR: begin
          gpr_raddr_o[0] = reg_t'(cmd_i.index);
          gpr_wr_o[0].en = cmd_i.write && cmd_i.index != '0;
          gpr_wr_o[0].armed = gpr_wr_o[0].en;
          gpr_wr_o[0].addr = reg_t'(cmd_i.index);
          gpr_wr_o[0].data = cor_secded_pkg::secded39_encode(cmd_i.data[XLEN-1:0]);
          rdata = dword_t'(gpr_rdata_i);
        end
        cor_sys_pkg::SPACE_ACC: begin
          acc_raddr_o[0] = acc_t'(cmd_i.index);
          acc_wr_o[0].en = cmd_i.write;
          acc_wr_o[0].armed = cmd_i.write;
          acc_wr_o[0].addr = acc_t'(cmd_i.index);
          acc_wr_o[0].data = cor_secded_pkg::secded72_encode(cmd_i.data);
          rdata = acc_rdata_i;
        end
        default: begin
          csr_raddr_o = cmd_i.index;
          csr_rd_o = 1'b1;
          csr_will_write_o = cmd_i.write;
          csr_debug_o = 1'b1;
          csr_we_o = cmd_i.write && !csr_illegal_i;
          csr_waddr_o = cmd_i.index;
          csr_wdata_o = cmd_i.data[XLEN-1:0];
          error = csr_illegal_i;
          rdata = dword_t'(csr_rdata_i);
        end
      endcase
    end
  end

  // Report the command a cycle later, and restart fetch when the halt ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= 1'b0;
      error_q  <= 1'b0;
      rdata_q  <= '0;
      halted_q <= 1'b0;
    end else begin
      done_q   <= access;
      error_q  <= error;
      rdata_q  <= rdata;
      halted_q <= halted_i;
    end
  end

  assign restart_o   = halted_q && !halted_i;
  assign cmd_done_o  = done_q;
  assign cmd_error_o = error_q;
  assign cmd_rdata_o = rdata_q;

  `COR_ASSERT(command_while_halted, cmd_valid_i |-> halted_i)

endmodule
