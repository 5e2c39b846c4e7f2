// Memory protection unit

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_mpu
  import cor_pkg::*;
  import cor_sys_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // CSR read in EX1
    input  logic  [CSR_W-1:0] raddr_i,
    output logic              hit_o,
    output word_t             rdata_o,

    // CSR write at commit
    input logic              we_i,
    input logic  [CSR_W-1:0] waddr_i,
    input word_t             wdata_i,

    input priv_e priv_i,

    // Fetch check in F1
    input  word_t fetch_addr_i,
    output logic  fetch_deny_o,

    // Data checks in EX1
    input  word_t [NUM_PORTS-1:0] data_addr_i,
    input  logic  [NUM_PORTS-1:0] data_store_i,
    output logic  [NUM_PORTS-1:0] data_deny_o,

    // Copies of the regions disagree
    output logic err_o
);

  localparam int unsigned REGION_SEL_W = $clog2(NUM_REGIONS);
  localparam int unsigned CFG_BITS = 8;
  localparam int unsigned CFG_PER_WORD = XLEN / CFG_BITS;
  localparam int unsigned LOCK_BIT = 7;

  // Regions hold whole bundles, so the word address bits inside a bundle take no part
  localparam int unsigned GRAIN_W = $clog2(NUM_SLOTS);
  localparam logic [WADDR_W-1:0] GRAIN_MASK = {{(WADDR_W - GRAIN_W) {1'b1}}, {GRAIN_W{1'b0}}};

  mpu_region_t [NUM_REGIONS-1:0] region_d, region_q;

  // Pack the fields of one region as mpucfg holds them
  function automatic logic [CFG_BITS-1:0] cfg_byte(mpu_perm_t perm);
    return {perm.lock, 3'b000, perm.user, perm.execute, perm.write, perm.read};
  endfunction

  function automatic mpu_perm_t cfg_perm(logic [CFG_BITS-1:0] value);
    return
    '{
        lock: value[LOCK_BIT],
        user: value[3],
        execute: value[2],
        write: value[1],
        read: value[0]
    }
    ;
  endfunction

  // Decide one access: the lowest region that holds the address rules
  function automatic logic deny(mpu_region_t [NUM_REGIONS-1:0] regions,
                                logic [WADDR_W-GRAIN_W-1:0] bundle, access_e access, priv_e priv);
    logic found;
    logic allowed;
    mpu_perm_t perm;
    found = 1'b0;
    perm  = '0;
    for (int r = NUM_REGIONS - 1; r >= 0; r--) begin
      if (bundle >= regions[r].base[WADDR_W-1:GRAIN_W]
          && bundle <= regions[r].limit[WADDR_W-1:GRAIN_W]) begin
        found = 1'b1;
        perm  = regions[r].perm;
      end
    end
    unique case (access)
      ACCESS_FETCH: allowed = perm.execute;
      ACCESS_LOAD: allowed = perm.read;
      default: allowed = perm.write;
    endcase
    if (priv == PRIV_U) begin
      return !(found && perm.user && allowed);
    end
    return found && perm.lock && !allowed;
  endfunction

  // Read the region CSRs
  logic [REGION_SEL_W-1:0] read_region;

  assign read_region = raddr_i[REGION_SEL_W-1:0];

  always_comb begin
    hit_o   = 1'b1;
    rdata_o = '0;
    if (raddr_i[CSR_W-1:REGION_SEL_W] == CSR_MPUBASE0[CSR_W-1:REGION_SEL_W]) begin
      rdata_o = {region_q[read_region].base, 2'b00};
    end else if (raddr_i[CSR_W-1:REGION_SEL_W] == CSR_MPULIMIT0[CSR_W-1:REGION_SEL_W]) begin
      rdata_o = {region_q[read_region].limit | ~GRAIN_MASK, 2'b00};
    end else if (raddr_i == CSR_MPUCFG0 || raddr_i == CSR_MPUCFG1) begin
      for (int k = 0; k < CFG_PER_WORD; k++) begin
        rdata_o[CFG_BITS*k+:CFG_BITS] = cfg_byte(region_q[CFG_PER_WORD*raddr_i[0]+k].perm);
      end
    end else begin
      hit_o = 1'b0;
    end
  end

  // Write at commit, except into a locked region
  logic [REGION_SEL_W-1:0] write_region;

  assign write_region = waddr_i[REGION_SEL_W-1:0];

  always_comb begin
    region_d = region_q;
    if (we_i && !region_q[write_region].perm.lock) begin
      if (waddr_i[CSR_W-1:REGION_SEL_W] == CSR_MPUBASE0[CSR_W-1:REGION_SEL_W]) begin
        region_d[write_region].base = wdata_i[XLEN-1:2] & GRAIN_MASK;
      end else if (waddr_i[CSR_W-1:REGION_SEL_W] == CSR_MPULIMIT0[CSR_W-1:REGION_SEL_W]) begin
        region_d[write_region].limit = wdata_i[XLEN-1:2] & GRAIN_MASK;
      end
    end
    if (we_i && (waddr_i == CSR_MPUCFG0 || waddr_i == CSR_MPUCFG1)) begin
      for (int k = 0; k < CFG_PER_WORD; k++) begin
        if (!region_q[CFG_PER_WORD*waddr_i[0]+k].perm.lock) begin
          region_d[CFG_PER_WORD*waddr_i[0]+k].perm = cfg_perm(wdata_i[CFG_BITS*k+:CFG_BITS]);
        end
      end
    end
  end

  cor_tmr_reg #(
      .WIDTH($bits(region_q))
  ) u_regions (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (region_d),
      .q_o   (region_q),
      .err_o (err_o)
  );

  // Check the fetch and every data port. Regions hold whole bundles, so the offset is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS:0][GRAIN_W+1:0] unused_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_deny_o = deny(region_q, fetch_addr_i[XLEN-1:GRAIN_W+2], ACCESS_FETCH, priv_i);

  always_comb begin
    unused_offset[NUM_PORTS] = fetch_addr_i[GRAIN_W+1:0];
    for (int port = 0; port < NUM_PORTS; port++) begin
      unused_offset[port] = data_addr_i[port][GRAIN_W+1:0];
      data_deny_o[port] = deny(
        region_q,
        data_addr_i[port][XLEN-1:GRAIN_W+2],
        data_store_i[port] ? ACCESS_STORE : ACCESS_LOAD,
        priv_i
      );
    end
  end

  // A locked region keeps its fields
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_lock
    `COR_ASSERT(a_locked_holds, region_q[r].perm.lock |=> $stable(region_q[r]))
  end

  // Stored bounds keep the bits inside a bundle clear
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_grain
    `COR_ASSERT(a_grain_clear, ((region_q[r].base | region_q[r].limit) & ~GRAIN_MASK) == '0)
  end

  `COR_ASSERT_KNOWN(a_deny_known, {fetch_deny_o, data_deny_o})

endmodule
