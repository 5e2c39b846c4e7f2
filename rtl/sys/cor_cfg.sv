// APB configuration slave

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_cfg
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_REGS = 64,
    parameter int unsigned ITCM_BYTES = 128 * 1024,
    parameter int unsigned DTCM_BYTES = 256 * 1024
) (
    input logic clk_i,
    input logic bus_rst_ni,
    input logic raw_bus_rst_ni,
    input logic rst_ni,
    input logic bus_block_i,
    input logic core_block_i,

    // APB slave
    input  logic         psel_i,
    input  logic         penable_i,
    input  logic         pwrite_i,
    input  logic  [11:0] paddr_i,
    input  word_t        pwdata_i,
    input  logic  [ 3:0] pstrb_i,
    output word_t        prdata_o,
    output logic         pready_o,
    output logic         pslverr_o,

    output mode_e default_mode_o,

    // Register targets of the other units
    output reg_req_t [NUM_REG_TARGETS-1:0] reg_req_o,
    input  reg_rsp_t [NUM_REG_TARGETS-1:0] reg_rsp_i,

    // Core accesses through the local register window
    input  logic                                      core_rd_i,
    input  logic                                      core_rd_write_i,
    input  logic  [   REG_ADDR_W-1:0]                 core_rd_addr_i,
    output logic                                      core_rd_gnt_o,
    output word_t                                     core_rd_data_o,
    output logic                                      core_rd_err_o,
    input  logic  [NUM_MEM_PORTS-1:0]                 core_wr_i,
    input  logic  [NUM_MEM_PORTS-1:0][REG_ADDR_W-1:0] core_wr_addr_i,
    input  word_t [NUM_MEM_PORTS-1:0]                 core_wr_data_i,
    output logic                                      core_wr_busy_o,

    // Copy disagreement of the triplicated core-side state
    output logic copy_err_o
);

  localparam logic [11:0] CFG_MODE = 12'h000;
  localparam logic [11:0] CFG_ID = 12'h004;
  localparam logic [1:0] MODE_RESET = 2'd2;

  localparam word_t ID_VALUE = {
    3'd0,
    5'($clog2(DTCM_BYTES)),
    3'd0,
    5'($clog2(ITCM_BYTES)),
    4'd0,
    4'(NUM_REGS / 32),
    3'd0,
    1'(SCHEME),
    4'(NUM_SLOTS)
  };

  localparam int unsigned WQ_DEPTH = NUM_MEM_PORTS;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  logic [1:0] mode_d, mode_q;
  logic settle_d, settle_q;
  logic core_ready_q;
  logic apb_live;
  logic setup, access;
  logic apb_port;
  logic core_wr_go;
  logic port_sel;
  logic port_write;
  logic port_commit;
  logic [REG_ADDR_W-1:0] port_addr;
  logic [REG_ADDR_W-1:0] port_waddr;
  word_t port_wdata;
  logic [3:0] port_strb;
  logic hit_mode, hit_id, hit_own, unmapped, read_only;
  logic [NUM_REG_TARGETS-1:0] hit_target;
  logic [NUM_REG_TARGETS-1:0] write_target;
  word_t rdata_d, rdata_q;
  logic error_d;
  logic error_q;

  // Mark the core side live from the first edge after its reset ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_ready_q <= 1'b0;
    end else begin
      core_ready_q <= 1'b1;
    end
  end

  // Refuse APB transfers from the cycle before either domain enters reset
  assign apb_live = !bus_block_i && !core_block_i;

  // APB write taken in its setup phase
  typedef struct packed {
    logic pending;
    logic [REG_ADDR_W-1:0] addr;
    word_t data;
    logic [3:0] strb;
  } apb_write_t;

  // Core writes wait in a short queue for a cycle without an APB transfer
  typedef struct packed {
    logic [REG_ADDR_W-1:0] addr;
    word_t data;
  } wq_entry_t;

  // Core-side state, triplicated as one register
  typedef struct packed {
    logic [1:0] mode;
    logic settle;
    logic [WQ_CNT_W-1:0] count;
    wq_entry_t [WQ_DEPTH-1:0] entries;
  } core_state_t;

  localparam core_state_t CORE_STATE_RESET = '{mode: MODE_RESET, default: '0};

  apb_write_t apb_write_d;
  apb_write_t apb_write_q;
  logic apb_write_err;
  logic core_state_err;

  wq_entry_t [WQ_DEPTH-1:0] wq_q;
  logic [WQ_CNT_W-1:0] wq_count_q;
  wq_entry_t [WQ_DEPTH-1:0] wq_d;
  logic [WQ_CNT_W-1:0] wq_count_d;

  // Decode in the setup phase and answer in the access phase
  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  // Give the register port to the APB, then to a core read, then to a queued core write
  assign apb_port = setup || (access && pwrite_i);
  assign core_rd_gnt_o = core_rd_i && !apb_port;
  assign core_wr_go = wq_count_q != '0 && !apb_port && !apb_write_q.pending && !core_rd_i;

  always_comb begin
    port_sel   = psel_i;
    port_write = pwrite_i;
    port_addr  = paddr_i;
    if (core_rd_gnt_o) begin
      port_sel   = 1'b1;
      port_write = core_rd_write_i;
      port_addr  = core_rd_addr_i;
    end else if (core_wr_go) begin
      port_sel   = 1'b1;
      port_write = 1'b1;
      port_addr  = wq_q[0].addr;
    end
  end

  // Take an APB write into a register in its setup phase, where the bus already holds its
  // address, data and strobes, so the targets decode it from flops in the access phase
  always_comb begin
    apb_write_d = '0;
    if (setup && pwrite_i) begin
      apb_write_d = '{pending: 1'b1, addr: paddr_i, data: pwdata_i, strb: pstrb_i};
    end
  end

  cor_tmr_reg #(
      .WIDTH($bits(apb_write_t))
  ) u_apb_write (
      .clk_i (clk_i),
      .rst_ni(bus_rst_ni),
      .d_i   (apb_write_d),
      .q_o   (apb_write_q),
      .err_o (apb_write_err)
  );

  // Drive the write bus from the APB register or from the head of the window queue. The queue
  // writes only while the APB is idle, and its stores were decoded before they were queued.
  always_comb begin
    port_waddr = wq_q[0].addr;
    port_wdata = wq_q[0].data;
    port_strb  = '1;
    if (apb_write_q.pending) begin
      port_waddr = apb_write_q.addr;
      port_wdata = apb_write_q.data;
      port_strb  = apb_write_q.strb;
    end
  end

  assign port_commit = (access && pwrite_i && apb_write_q.pending && !error_q && core_ready_q
                        && apb_live) || core_wr_go;

  assign hit_own = port_addr[11:10] == 2'd0;
  assign hit_mode = port_addr == CFG_MODE;
  assign hit_id = port_addr == CFG_ID;
  assign unmapped = hit_own && !hit_mode && !hit_id;
  assign read_only = port_write && hit_id;

  // Decode the register targets: phase table, interrupts, safety manager, self-test
  assign hit_target[RT_PHASE] = port_addr[11:10] == 2'd1;
  assign hit_target[RT_IRQ] = port_addr[11:10] == 2'd2;
  assign hit_target[RT_SAFETY] = port_addr[11:9] == 3'b110;
  assign hit_target[RT_SELFTEST] = port_addr[11:9] == 3'b111;

  assign write_target[RT_PHASE] = port_waddr[11:10] == 2'd1;
  assign write_target[RT_IRQ] = port_waddr[11:10] == 2'd2;
  assign write_target[RT_SAFETY] = port_waddr[11:9] == 3'b110;
  assign write_target[RT_SELFTEST] = port_waddr[11:9] == 3'b111;

  for (genvar target = 0; target < NUM_REG_TARGETS; target++) begin : g_target
    always_comb begin
      reg_req_o[target].sel = port_sel && hit_target[target];
      reg_req_o[target].write = port_write;
      reg_req_o[target].commit = port_commit && write_target[target];
      reg_req_o[target].addr = port_addr;
      reg_req_o[target].waddr = port_waddr;
      reg_req_o[target].wdata = port_wdata;
      reg_req_o[target].strb = port_strb;
    end
  end

  always_comb begin
    rdata_d = '0;
    error_d = unmapped || read_only;
    if (!port_write && hit_mode) begin
      rdata_d = {30'd0, mode_q};
    end else if (!port_write && hit_id) begin
      rdata_d = ID_VALUE;
    end
    for (int target = 0; target < NUM_REG_TARGETS; target++) begin
      if (hit_target[target]) begin
        rdata_d = port_write ? '0 : reg_rsp_i[target].rdata;
        error_d = reg_rsp_i[target].err;
      end
    end
  end

  // Hold the response on the bus reset only, so a core reset cannot cut a transfer short
  // Reset the error flag set, and set it in a blocked setup phase, because a setup phase that the
  // bus reset held took neither the write nor the read data while its access phase may be live.
  always_ff @(posedge clk_i or negedge bus_rst_ni) begin
    if (!bus_rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b1;
    end else if (setup) begin
      rdata_q <= rdata_d;
      error_q <= error_d || !apb_live;
    end
  end

  assign pready_o = 1'b1;
  assign pslverr_o = access && (error_q || !core_ready_q || !apb_live);
  assign prdata_o = (access && !pslverr_o) ? rdata_q : '0;

  assign core_rd_data_o = rdata_d;
  assign core_rd_err_o = error_d;

  // Queue core writes from commit, the oldest port first
  always_comb begin
    wq_d       = wq_q;
    wq_count_d = wq_count_q;
    if (core_wr_go) begin
      for (int unsigned i = 0; i + 1 < WQ_DEPTH; i++) begin
        wq_d[i] = wq_q[i+1];
      end
      wq_count_d = wq_count_q - 1'b1;
    end
    for (int unsigned m = 0; m < NUM_MEM_PORTS; m++) begin
      if (core_wr_i[m] && 32'(wq_count_d) < WQ_DEPTH) begin
        wq_d[wq_count_d[$clog2(WQ_DEPTH)-1:0]] = '{addr: core_wr_addr_i[m],
                                                   data: core_wr_data_i[m]};
        wq_count_d = wq_count_d + 1'b1;
      end
    end
  end

  // Keep the port busy for one cycle after each core write, because the safety manager takes a
  // clear one cycle late and a window load right behind it would read the old counters
  assign settle_d = core_wr_go;

  assign core_wr_busy_o = wq_count_q != '0 || settle_q;

  // Write the mode register at the end of a good access
  always_comb begin
    mode_d = mode_q;
    if (port_commit && port_waddr == CFG_MODE && port_strb[0]) begin
      mode_d = port_wdata[1:0];
    end
  end

  // Triplicate the mode, the settle cycle and the write queue
  core_state_t core_state_d;
  core_state_t core_state_q;

  assign core_state_d = '{
          mode: core_ready_q ? mode_d : mode_q,
          settle: settle_d,
          count: wq_count_d,
          entries: wq_d
      };

  cor_tmr_reg #(
      .WIDTH      ($bits(core_state_t)),
      .RESET_VALUE(CORE_STATE_RESET)
  ) u_core_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (core_state_d),
      .q_o   (core_state_q),
      .err_o (core_state_err)
  );

  assign copy_err_o     = core_state_err || apb_write_err;

  assign mode_q         = core_state_q.mode;
  assign settle_q       = core_state_q.settle;
  assign wq_count_q     = core_state_q.count;
  assign wq_q           = core_state_q.entries;

  // Treat the reserved mode as mandatory
  assign default_mode_o = (mode_q == 2'd3) ? MODE_MANDATORY : mode_e'(mode_q);

  // Protocol
  // A master may drop PSEL with the reset pin, two or three edges before this slave's reset, and
  // the transfer it cuts has no access phase and so no effect. The transfer checks stop at the pin.
  `COR_ASSERT(a_enable_needs_select, penable_i |-> psel_i, clk_i, bus_rst_ni)
  `COR_ASSERT(a_access_follows_setup, access |-> $past(setup), clk_i, bus_rst_ni && raw_bus_rst_ni)
  `COR_ASSERT(a_setup_holds, setup |=> access && $stable({paddr_i, pwrite_i, pwdata_i}), clk_i,
              bus_rst_ni && raw_bus_rst_ni)
  `COR_ASSERT(a_setup_strobes_hold, setup |=> $stable(pstrb_i), clk_i, bus_rst_ni && raw_bus_rst_ni)
  `COR_ASSERT(a_transfer_ends, access && pready_o |=> !access, clk_i, bus_rst_ni)
  // A write may still end at the first and second edges that see the pin low, and none ends at a
  // later edge up to the third that sees the pin high again.
  `COR_ASSERT_NORESET(a_no_write_at_pin,
                      $past(!raw_bus_rst_ni, 2) || $past(!raw_bus_rst_ni, 3)
                      |-> !(port_commit && !core_wr_go))
  `COR_ASSERT(a_error_only_on_ready, pslverr_o && access |-> pready_o, clk_i, bus_rst_ni)
  `COR_ASSERT_KNOWN(a_read_data_known, access && pready_o && !pwrite_i ? prdata_o : '0, clk_i,
                    bus_rst_ni)
  `COR_ASSERT_KNOWN(a_response_known, {pready_o, pslverr_o}, clk_i, bus_rst_ni)
  `COR_ASSERT_NORESET(a_blocked_refused,
                      access && pwrite_i && !apb_live |-> pslverr_o && !port_commit, clk_i)

  // Core port
  `COR_ASSERT(a_queue_room, 32'(wq_count_q) + 32'($countones(core_wr_i)
              ) - 32'(core_wr_go) <= WQ_DEPTH)
  `COR_ASSERT(a_read_after_writes, core_rd_i |-> wq_count_q == '0 && !settle_q)
  `COR_ASSERT(a_probe_commits_nothing, core_rd_gnt_o |-> !port_commit)
  `COR_ASSERT(a_queue_waits_for_apb, core_wr_go |-> !apb_write_q.pending)
  `COR_ASSERT(
      a_apb_write_held,
      access && pwrite_i && apb_write_q.pending |-> apb_write_q.addr == paddr_i && apb_write_q.data == pwdata_i && apb_write_q.strb == pstrb_i,
      clk_i, bus_rst_ni && raw_bus_rst_ni)
  `COR_ASSERT(a_apb_write_copy_rewritten, apb_write_err |=> !apb_write_err, clk_i, bus_rst_ni)
  `COR_ASSERT_KNOWN(a_core_port_known, {core_rd_gnt_o, core_wr_busy_o})

endmodule
