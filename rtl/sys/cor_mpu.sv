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

    // Commit events of the previous cycle
    // Each unit takes its own fields of the event.
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_event_t event_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Mode of the data checks, and of the fetch check with the previous cycle's trap or return
    input priv_e priv_i,
    input priv_e fetch_priv_i,

    // Fetch check in F1
    input  word_t fetch_addr_i,
    output logic  fetch_deny_o,

    // Data checks in EX1, on the base and offset of the address add
    input  word_t [NUM_PORTS-1:0] data_base_i,
    input  word_t [NUM_PORTS-1:0] data_offset_i,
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

  // Decide one access from the regions that hold its address: the lowest one rules
  function automatic logic decide(logic [NUM_REGIONS-1:0] holds,
                                  mpu_region_t [NUM_REGIONS-1:0] regions, access_e access,
                                  priv_e priv);
    logic found;
    logic allowed;
    mpu_perm_t perm;
    found = 1'b0;
    perm  = '0;
    for (int r = NUM_REGIONS - 1; r >= 0; r--) begin
      if (holds[r]) begin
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

  // Compare the carry-save form of an address with a region bound before the sum is known, so
  // the compare runs beside the address add. The carry of the add tells whether the address
  // wrapped.
  function automatic logic sum_at_least(word_t half_sum, word_t half_carry, logic wrapped,
                                        logic [XLEN:0] bound);
    logic [XLEN+2:0] diff;
    diff = (XLEN + 3)'(half_sum) + ((XLEN + 3)'(half_carry) << 1) - (XLEN + 3)'(bound);
    return wrapped ? !diff[XLEN+2] && diff[XLEN] : !diff[XLEN+2];
  endfunction

  function automatic logic sum_at_most(word_t half_sum, word_t half_carry, logic wrapped,
                                       word_t bound);
    logic [XLEN+2:0] diff;
    diff = (XLEN + 3)'(bound) - (XLEN + 3)'(half_sum) - ((XLEN + 3)'(half_carry) << 1);
    return wrapped ? diff[XLEN+2:XLEN] == 3'b000 || diff[XLEN+2:XLEN] == 3'b111 : !diff[XLEN+2];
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
      rdata_o = {region_q[read_region].limit, 2'b00};
    end else if (raddr_i == CSR_MPUCFG0 || raddr_i == CSR_MPUCFG1) begin
      for (int k = 0; k < CFG_PER_WORD; k++) begin
        rdata_o[CFG_BITS*k+:CFG_BITS] = cfg_byte(region_q[CFG_PER_WORD*raddr_i[0]+k].perm);
      end
    end else begin
      hit_o = 1'b0;
    end
  end

  // Apply the previous cycle's write, except into a locked region
  always_comb begin
    region_d = region_q;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (!region_q[r].perm.lock) begin
        if (event_i.base_we[r]) begin
          region_d[r].base = event_i.data[XLEN-1:2] & GRAIN_MASK;
        end
        if (event_i.limit_we[r]) begin
          region_d[r].limit = event_i.data[XLEN-1:2] & GRAIN_MASK;
        end
        if (event_i.perm_we[r/CFG_PER_WORD]) begin
          region_d[r].perm = cfg_perm(event_i.data[CFG_BITS*(r%CFG_PER_WORD)+:CFG_BITS]);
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

  // Check the fetch with the regions as the write of the previous cycle leaves them, because the
  // serialized refetch behind that write starts in this cycle
  logic [NUM_REGIONS-1:0] fetch_holds;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      fetch_holds[r] = fetch_addr_i[XLEN-1:GRAIN_W+2] >= region_d[r].base[WADDR_W-1:GRAIN_W]
          && fetch_addr_i[XLEN-1:GRAIN_W+2] <= region_d[r].limit[WADDR_W-1:GRAIN_W];
    end
  end

  assign fetch_deny_o = decide(fetch_holds, region_d, ACCESS_FETCH, fetch_priv_i);

  // Fetches are checked by bundle, so the offset inside the bundle is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GRAIN_W+1:0] unused_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_offset = fetch_addr_i[GRAIN_W+1:0];

  // Check every data port. A region holds the bundles from its base to its limit, so the address
  // is compared with the base and with the last byte of the limit bundle. The base and offset pass
  // through one half-adder layer of their own first, which keeps the sixteen compares off the
  // operand nets that the lane's adders share.
  (* keep *) word_t [NUM_PORTS-1:0] half_sum;
  (* keep *) word_t [NUM_PORTS-1:0] half_carry;
  logic [NUM_PORTS-1:0][NUM_REGIONS-1:0] data_holds;
  logic [NUM_PORTS-1:0] data_wrapped;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      half_sum[port] = data_base_i[port] ^ data_offset_i[port];
      half_carry[port] = data_base_i[port] & data_offset_i[port];
      data_wrapped[port] = ((XLEN + 1)'(half_sum[port]) + ((XLEN + 1)'(half_carry[port]) << 1))
          >> XLEN != '0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        data_holds[port][r] = sum_at_least(half_sum[port], half_carry[port], data_wrapped[port],
                                           {1'b0, region_q[r].base, 2'b00})
            && sum_at_most(half_sum[port], half_carry[port], data_wrapped[port],
                           {region_q[r].limit | ~GRAIN_MASK, 2'b11});
      end
      data_deny_o[port] = decide(data_holds[port], region_q,
                                 data_store_i[port] ? ACCESS_STORE : ACCESS_LOAD, priv_i);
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

  `COR_ASSERT(a_write_decoded,
              {event_i.base_we, event_i.limit_we, event_i.perm_we} != '0 |-> event_i.we)
  `COR_ASSERT(a_one_target, $onehot0({event_i.base_we, event_i.limit_we, event_i.perm_we}))
  `COR_ASSERT_KNOWN(a_deny_known, {fetch_deny_o, data_deny_o})

endmodule
