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
    input logic rst_ni,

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
    input  reg_rsp_t [NUM_REG_TARGETS-1:0] reg_rsp_i
);

  localparam logic [11:0] CFG_MODE = 12'h000;
  localparam logic [11:0] CFG_ID = 12'h004;
  localparam logic [1:0] MODE_RESET = 2'd2;

  localparam word_t ID_VALUE = {
    3'd0,
    5'($clog2(DTCM_BYTES)),
    3'd0,
    5'($clog2(ITCM_BYTES)),
    8'(NUM_REGS),
    3'd0,
    1'(SCHEME),
    4'(NUM_SLOTS)
  };

  logic [1:0] mode_d, mode_q;
  logic core_ready_q;
  logic setup, access;
  logic hit_mode, hit_id, hit_own, unmapped, read_only;
  logic [NUM_REG_TARGETS-1:0] hit_target;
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

  // Decode in the setup phase and answer in the access phase
  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign hit_own = paddr_i[11:10] == 2'd0;
  assign hit_mode = paddr_i == CFG_MODE;
  assign hit_id = paddr_i == CFG_ID;
  assign unmapped = hit_own && !hit_mode && !hit_id;
  assign read_only = pwrite_i && hit_id;

  // Decode the register targets: phase table, interrupts, safety manager, self-test
  assign hit_target[RT_PHASE] = paddr_i[11:10] == 2'd1;
  assign hit_target[RT_IRQ] = paddr_i[11:10] == 2'd2;
  assign hit_target[RT_SAFETY] = paddr_i[11:9] == 3'b110;
  assign hit_target[RT_SELFTEST] = paddr_i[11:9] == 3'b111;

  for (genvar target = 0; target < NUM_REG_TARGETS; target++) begin : g_target
    always_comb begin
      reg_req_o[target].sel = psel_i && hit_target[target];
      reg_req_o[target].write = pwrite_i;
      reg_req_o[target].commit = access && pwrite_i && hit_target[target] && !error_q
                                 && core_ready_q;
      reg_req_o[target].addr = paddr_i;
      reg_req_o[target].wdata = pwdata_i;
      reg_req_o[target].strb = pstrb_i;
    end
  end

  always_comb begin
    rdata_d = '0;
    error_d = unmapped || read_only;
    if (!pwrite_i && hit_mode) begin
      rdata_d = {30'd0, mode_q};
    end else if (!pwrite_i && hit_id) begin
      rdata_d = ID_VALUE;
    end
    for (int target = 0; target < NUM_REG_TARGETS; target++) begin
      if (hit_target[target]) begin
        rdata_d = pwrite_i ? '0 : reg_rsp_i[target].rdata;
        error_d = reg_rsp_i[target].err;
      end
    end
  end

  // Hold the response on the bus reset only, so a core reset cannot cut a transfer short
  always_ff @(posedge clk_i or negedge bus_rst_ni) begin
    if (!bus_rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (setup) begin
      rdata_q <= rdata_d;
      error_q <= error_d;
    end
  end

  assign pready_o  = 1'b1;
  assign pslverr_o = access && (error_q || !core_ready_q);
  assign prdata_o  = (access && !pslverr_o) ? rdata_q : '0;

  // Write the mode register at the end of a good access
  always_comb begin
    mode_d = mode_q;
    if (access && pwrite_i && hit_mode && !error_q && pstrb_i[0]) begin
      mode_d = pwdata_i[1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= MODE_RESET;
    end else if (core_ready_q) begin
      mode_q <= mode_d;
    end
  end

  // Treat the reserved mode as mandatory
  assign default_mode_o = (mode_q == 2'd3) ? MODE_MANDATORY : mode_e'(mode_q);

  // Protocol
  `COR_ASSERT(a_enable_needs_select, penable_i |-> psel_i, clk_i, bus_rst_ni)
  `COR_ASSERT(a_access_follows_setup, access |-> $past(setup), clk_i, bus_rst_ni)
  `COR_ASSERT(a_setup_holds, setup |=> access && $stable({paddr_i, pwrite_i, pwdata_i}), clk_i,
              bus_rst_ni)
  `COR_ASSERT_KNOWN(a_response_known, {pready_o, pslverr_o}, clk_i, bus_rst_ni)

endmodule
