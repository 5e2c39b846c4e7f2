// Local register window accesses in EX2

module cor_lsu_window
  import cor_pkg::*;
#(
    parameter int unsigned NUM_MEM = 2
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // EX2 accesses to the window
    input  logic  [NUM_MEM-1:0]                 access_i,
    input  logic  [NUM_MEM-1:0]                 load_i,
    input  logic  [NUM_MEM-1:0][REG_ADDR_W-1:0] offset_i,
    input  logic                                hold_ex2_i,
    input  logic                                kill_ex2_i,
    input  logic                                clear_i,
    output logic                                stall_o,
    output cw32_t [NUM_MEM-1:0]                 rdata_o,
    output logic  [NUM_MEM-1:0]                 exc_o,
    output exc_e  [NUM_MEM-1:0]                 exc_cause_o,

    // Register port
    output logic                   rd_o,
    output logic                   rd_write_o,
    output logic  [REG_ADDR_W-1:0] rd_addr_o,
    input  logic                   rd_gnt_i,
    input  word_t                  rd_data_i,
    input  logic                   rd_err_i
);

  `include "cor_assert.svh"

  logic  [NUM_MEM-1:0] store;
  logic  [NUM_MEM-1:0] retry;
  logic  [NUM_MEM-1:0] live;
  logic  [NUM_MEM-1:0] served_q;
  logic  [NUM_MEM-1:0] pick;
  logic  [NUM_MEM-1:0] serve;
  cw32_t [NUM_MEM-1:0] rdata_q;
  logic  [NUM_MEM-1:0] err_q;

  assign store = access_i & ~load_i;

  // Send a load behind a window store of its own group back to its slot
  // The store writes only at commit, so the load leaves with the retry cause of a device load,
  // the gate commits the slots before it, and the load reads again as the first of its group.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      retry[m] = 1'b0;
      for (int unsigned older = 0; older < m; older++) begin
        retry[m] |= access_i[m] && load_i[m] && store[older];
      end
    end
  end

  assign live = access_i & ~retry;

  // Take the register port once every older write has landed, lowest port first
  always_comb begin
    pick = '0;
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (live[m] && !served_q[m] && clear_i && pick == '0) begin
        pick[m] = 1'b1;
      end
    end
  end

  always_comb begin
    rd_o       = |pick;
    rd_write_o = 1'b0;
    rd_addr_o  = '0;
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (pick[m]) begin
        rd_write_o = store[m];
        rd_addr_o  = offset_i[m];
      end
    end
  end

  // The configuration port answers the APB first
  assign serve   = rd_gnt_i ? pick : '0;

  // Hold the group until every live access has had its port cycle
  assign stall_o = |(live & ~served_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
    end else if (kill_ex2_i || !hold_ex2_i) begin
      served_q <= '0;
    end else begin
      served_q <= served_q | serve;
    end
  end

  // Hold the word as a codeword, so a flip while it waits shows in the lanes' check
  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (serve[m]) begin
        rdata_q[m] <= cor_secded_pkg::secded39_encode(store[m] ? '0 : rd_data_i);
        err_q[m]   <= rd_err_i;
      end
    end
  end

  // Answer each access: a fault from its decode, or the retry
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      rdata_o[m]     = retry[m] ? cor_secded_pkg::secded39_encode('0) : rdata_q[m];
      exc_o[m]       = access_i[m] && (retry[m] || err_q[m]);
      exc_cause_o[m] = load_i[m] ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      if (retry[m]) begin
        exc_cause_o[m] = EXC_DEVICE_RETRY;
      end
    end
  end

  `COR_ASSERT(serve_when_held, |serve |-> hold_ex2_i || kill_ex2_i)
  `COR_ASSERT(one_read_per_cycle, $onehot0(serve))
  `COR_ASSERT(retry_never_read, |(retry & pick) == 1'b0)
  `COR_ASSERT(leave_after_port,
              access_i != '0 && !hold_ex2_i && !kill_ex2_i |-> (live & ~served_q) == '0)

endmodule
