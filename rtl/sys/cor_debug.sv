// Debug run control

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_debug
  import cor_pkg::*;
  import cor_sys_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned NUM_REGS  = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Reset notices of this domain and of the core
    input logic block_i,
    input logic core_block_i,

    // APB debug slave
    input  logic         psel_i,
    input  logic         penable_i,
    input  logic         pwrite_i,
    input  logic  [11:0] paddr_i,
    input  word_t        pwdata_i,
    input  logic  [ 3:0] pstrb_i,
    output word_t        prdata_o,
    output logic         pready_o,
    output logic         pslverr_o,

    // Run control
    input  word_t arch_pc_i,
    input  logic  halt_take_i,
    input  logic  ebreak_take_i,
    input  logic  bundle_done_i,
    input  logic  commit_i,
    output logic  halt_req_o,
    output logic  halted_o,
    output logic  ebreak_en_o,
    output logic  pc_we_o,
    output word_t pc_wdata_o,

    // Register commands
    output logic     cmd_valid_o,
    output dbg_cmd_t cmd_o,
    input  logic     cmd_done_i,
    input  logic     cmd_error_i,
    input  dword_t   cmd_rdata_i
);

  localparam int unsigned BUNDLE_SHIFT = $clog2(4 * NUM_SLOTS);
  localparam int unsigned CTRL_HALT = 0;
  localparam int unsigned CTRL_RESUME = 1;
  localparam int unsigned CTRL_STEP = 2;
  localparam int unsigned CTRL_HALT_ON_RESET = 3;
  localparam int unsigned CTRL_EBREAK = 4;
  localparam int unsigned CMD_SPACE_LO = 12;
  localparam int unsigned CMD_WRITE = 16;

  dbg_state_t state_d;
  dbg_state_t state_q;
  logic       access;
  logic       write;
  logic       known;
  word_t      wdata;
  word_t      rdata;
  logic       bp_hit;
  logic       take_break;
  logic       index_bad;

  // Merge the written bytes into the old value
  function automatic word_t merge(word_t old, word_t value, logic [3:0] strobe);
    word_t merged;
    for (int unsigned b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? value[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  // Decode the APB access phase
  assign access = psel_i && penable_i && !block_i;
  assign write  = access && pwrite_i;

  always_comb begin
    known = 1'b1;
    rdata = '0;
    unique case (paddr_i)
      DBG_CTRL: begin
        rdata[CTRL_HALT_ON_RESET] = state_q.halt_on_reset;
        rdata[CTRL_EBREAK] = state_q.ebreak_en;
      end
      DBG_STATUS: rdata = {24'd0, state_q.cause, 1'b0, state_q.error, state_q.busy, state_q.halted};
      DBG_PC: rdata = arch_pc_i;
      DBG_BP0, DBG_BP0 + 12'd4, DBG_BP0 + 12'd8, DBG_BP0 + 12'd12: begin
        rdata = {state_q.bp_addr[paddr_i[3:2]], 1'b0, state_q.bp_en[paddr_i[3:2]]};
      end
      DBG_CMD: begin
        rdata[CSR_W-1:0] = state_q.cmd.index;
        rdata[CMD_SPACE_LO+:2] = state_q.cmd.space;
        rdata[CMD_WRITE] = state_q.cmd.write;
      end
      DBG_DATA0: rdata = state_q.cmd.data[XLEN-1:0];
      DBG_DATA1: rdata = state_q.cmd.data[2*XLEN-1:XLEN];
      default: known = 1'b0;
    endcase
  end

  assign wdata     = merge(rdata, pwdata_i, pstrb_i);
  assign prdata_o  = (access && !pwrite_i && known) ? rdata : '0;
  assign pready_o  = 1'b1;
  assign pslverr_o = psel_i && penable_i && (block_i || !known);

  // Match the breakpoints at a bundle boundary
  always_comb begin
    bp_hit = 1'b0;
    for (int unsigned b = 0; b < NUM_BPS; b++) begin
      if (state_q.bp_en[b] && state_q.bp_addr[b][XLEN-3:BUNDLE_SHIFT-2] == arch_pc_i[XLEN-1:BUNDLE_SHIFT]) begin
        bp_hit = 1'b1;
      end
    end
    bp_hit = bp_hit && arch_pc_i[BUNDLE_SHIFT-1:0] == '0;
  end

  assign take_break = bp_hit && !state_q.skip_break;
  assign halt_req_o = !block_i && !state_q.halted && (state_q.halt_pending
      || state_q.reset_pending || state_q.stepped || take_break);

  // Check a command's index against the build
  always_comb begin
    unique case (dbg_space_e'(wdata[CMD_SPACE_LO+:2]))
      SPACE_GPR: index_bad = wdata[CSR_W-1:0] >= CSR_W'(NUM_REGS);
      SPACE_ACC: index_bad = wdata[CSR_W-1:0] >= CSR_W'(NUM_ACCS);
      SPACE_CSR: index_bad = 1'b0;
      default:   index_bad = 1'b1;
    endcase
  end

  // Apply core events, then the APB write
  always_comb begin
    state_d = state_q;

    // Stop at a boundary, the cause ranked as the request was raised
    if (halt_take_i || ebreak_take_i) begin
      state_d.halted        = 1'b1;
      state_d.halt_pending  = 1'b0;
      state_d.reset_pending = 1'b0;
      state_d.step_pending  = 1'b0;
      state_d.stepped       = 1'b0;
      if (ebreak_take_i) begin
        state_d.cause = HALT_EBREAK;
      end else if (state_q.reset_pending) begin
        state_d.cause = HALT_RESET;
      end else if (state_q.stepped) begin
        state_d.cause = HALT_STEP;
      end else if (take_break) begin
        state_d.cause = HALT_BREAK;
      end else begin
        state_d.cause = HALT_REQUEST;
      end
    end

    // Count the stepped bundle and leave the resumed breakpoint behind. An EBREAK halt ends the
    // step in the same cycle, so its bundle leaves no step to count after the next resume.
    if (bundle_done_i && state_q.step_pending && !ebreak_take_i) begin
      state_d.stepped = 1'b1;
    end
    if (commit_i) begin
      state_d.skip_break = 1'b0;
    end

    // Finish a register command
    if (cmd_done_i && state_q.busy) begin
      state_d.busy  = 1'b0;
      state_d.error = cmd_error_i;
      if (!state_q.cmd.write && !cmd_error_i) begin
        state_d.cmd.data = cmd_rdata_i;
      end
    end

    // Restart with the core, halting again first when asked to
    if (core_block_i) begin
      state_d.halted        = 1'b0;
      state_d.halt_pending  = 1'b0;
      state_d.step_pending  = 1'b0;
      state_d.stepped       = 1'b0;
      state_d.skip_break    = 1'b0;
      state_d.reset_pending = state_q.halt_on_reset;
      if (state_q.busy) begin
        state_d.busy  = 1'b0;
        state_d.error = 1'b1;
      end
    end

    if (write) begin
      unique case (paddr_i)
        DBG_CTRL: begin
          state_d.halt_on_reset = wdata[CTRL_HALT_ON_RESET];
          state_d.ebreak_en = wdata[CTRL_EBREAK];
          if (wdata[CTRL_HALT] && !state_q.halted) begin
            state_d.halt_pending = 1'b1;
          end
          if (wdata[CTRL_RESUME] && state_q.halted && !state_q.busy && !core_block_i) begin
            state_d.halted = 1'b0;
            state_d.skip_break = 1'b1;
            state_d.step_pending = wdata[CTRL_STEP];
          end
        end
        DBG_BP0, DBG_BP0 + 12'd4, DBG_BP0 + 12'd8, DBG_BP0 + 12'd12: begin
          state_d.bp_addr[paddr_i[3:2]] = wdata[XLEN-1:2];
          state_d.bp_en[paddr_i[3:2]]   = wdata[0];
        end
        DBG_CMD: begin
          if (!state_q.busy) begin
            state_d.cmd.index = wdata[CSR_W-1:0];
            state_d.cmd.space = dbg_space_e'(wdata[CMD_SPACE_LO+:2]);
            state_d.cmd.write = wdata[CMD_WRITE];
            state_d.error = !state_q.halted || core_block_i || index_bad;
            state_d.busy = state_q.halted && !core_block_i && !index_bad;
          end
        end
        DBG_DATA0: begin
          if (!state_q.busy) begin
            state_d.cmd.data[XLEN-1:0] = wdata;
          end
        end
        DBG_DATA1: begin
          if (!state_q.busy) begin
            state_d.cmd.data[2*XLEN-1:XLEN] = wdata;
          end
        end
        default: ;
      endcase
    end
  end

  // Hold the state in three copies
  cor_tmr_reg #(
      .WIDTH($bits(dbg_state_t))
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (state_d),
      .q_o   (state_q),
      .err_o ()
  );

  // Drive the core, nothing while this domain enters reset
  assign halted_o    = state_q.halted && !block_i;
  assign ebreak_en_o = state_q.ebreak_en && !block_i;
  assign pc_we_o     = write && paddr_i == DBG_PC && state_q.halted && !state_q.busy;
  assign pc_wdata_o  = {wdata[XLEN-1:2], 2'b00};
  assign cmd_valid_o = state_q.busy && state_q.halted && !block_i;
  assign cmd_o       = state_q.cmd;

  `COR_ASSERT(busy_only_halted, state_q.busy |-> state_q.halted)
  `COR_ASSERT(take_needs_request, halt_take_i |-> halt_req_o)
  `COR_ASSERT(no_take_while_halted, !(halt_take_i && state_q.halted))
  `COR_ASSERT(no_commit_while_halted, state_q.halted && !block_i |-> !commit_i)
  `COR_ASSERT(done_needs_command, cmd_done_i |-> state_q.busy)
  `COR_ASSERT_KNOWN(outputs_known, {halt_req_o, halted_o, pc_we_o, cmd_valid_o, pslverr_o})

endmodule
