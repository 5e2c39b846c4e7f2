// Interrupt controller

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_irq
  import cor_pkg::*;
  import cor_sys_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_IRQS-1:0] irq_i,

    // Registers IRQ_* from the configuration slave
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Current interrupt level
    input prio_t level_i,

    // Entry taken by the commit gate
    input logic    take_i,
    input irq_id_t take_source_i,

    // Device store answered with an error, or cut by a bus reset
    input logic bus_err_i,

    // Winner above the current level
    output logic    req_valid_o,
    output irq_id_t req_source_o,
    output prio_t   req_prio_o,

    // Copies disagree
    output logic err_o
);

  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned NUM_GROUPS = NUM_IRQS / GROUP_SIZE;
  localparam int unsigned NUM_SELECT = 2;
  localparam int unsigned WORD_SOURCES = XLEN;
  localparam int unsigned PRIO_PER_WORD = XLEN / PRIO_W;
  localparam int unsigned BUS_ERR_SOURCE = NUM_IRQS - 1;

  // Register offsets within the page
  localparam logic [7:0] OFS_ENABLE = 8'h00;
  localparam logic [7:0] OFS_PENDING = 8'h08;
  localparam logic [7:0] OFS_EDGE = 8'h10;
  localparam logic [7:0] OFS_PRIO = 8'h20;

  `COR_STATIC_ASSERT(g_check_sources, NUM_IRQS == 64, "the register map holds 64 sources")

  irq_cfg_t cfg_d, cfg_q;
  logic [NUM_IRQS-1:0] sample_q;
  logic cfg_err, sample_err;

  logic [NUM_IRQS-1:0] rise, pending, eligible, sw_clear, take_clear, bus_err_flag;
  logic [7:0] offset;
  logic page_ok, hit_enable, hit_pending, hit_edge, hit_prio;
  logic word_sel;
  logic [2:0] prio_sel;
  logic [7:0] write_offset;
  logic write_page_ok, write_enable, write_pending, write_edge, write_prio;
  logic write_word;
  logic [2:0] write_prio_sel;
  word_t byte_mask;

  // Sample the inputs, triplicated so a flip cannot fake an edge or a level
  cor_tmr_reg #(
      .WIDTH(NUM_IRQS)
  ) u_sample (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_i),
      .q_o   (sample_q),
      .err_o (sample_err)
  );

  // Decode the register address
  assign offset = reg_req_i.addr[7:0];
  assign page_ok = reg_req_i.addr[9:8] == 2'b00 && offset[1:0] == 2'b00;
  assign hit_enable = page_ok && offset[7:3] == OFS_ENABLE[7:3];
  assign hit_pending = page_ok && offset[7:3] == OFS_PENDING[7:3];
  assign hit_edge = page_ok && offset[7:3] == OFS_EDGE[7:3];
  assign hit_prio = page_ok && offset[7:5] == OFS_PRIO[7:5];
  assign word_sel = offset[2];
  assign prio_sel = offset[4:2];

  // Decode the write from its registered address
  assign write_offset = reg_req_i.waddr[7:0];
  assign write_page_ok = reg_req_i.commit && reg_req_i.waddr[9:8] == 2'b00
      && write_offset[1:0] == 2'b00;
  assign write_enable = write_page_ok && write_offset[7:3] == OFS_ENABLE[7:3];
  assign write_pending = write_page_ok && write_offset[7:3] == OFS_PENDING[7:3];
  assign write_edge = write_page_ok && write_offset[7:3] == OFS_EDGE[7:3];
  assign write_prio = write_page_ok && write_offset[7:5] == OFS_PRIO[7:5];
  assign write_word = write_offset[2];
  assign write_prio_sel = write_offset[4:2];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{reg_req_i.strb[b]}};
    end
  end

  // Pending state of every source, with the bus-error flag on the last one
  assign rise = irq_i & ~sample_q;
  assign bus_err_flag = NUM_IRQS'(cfg_q.bus_err) << BUS_ERR_SOURCE;
  assign pending = (cfg_q.trigger_edge & cfg_q.edge_pending) | (~cfg_q.trigger_edge & sample_q)
                   | bus_err_flag;

  // Answer reads and flag unmapped offsets
  always_comb begin
    reg_rsp_o.err   = !(hit_enable || hit_pending || hit_edge || hit_prio);
    reg_rsp_o.rdata = '0;
    if (hit_enable) begin
      reg_rsp_o.rdata = cfg_q.enable[WORD_SOURCES*word_sel+:WORD_SOURCES];
    end else if (hit_pending) begin
      reg_rsp_o.rdata = pending[WORD_SOURCES*word_sel+:WORD_SOURCES];
    end else if (hit_edge) begin
      reg_rsp_o.rdata = cfg_q.trigger_edge[WORD_SOURCES*word_sel+:WORD_SOURCES];
    end else if (hit_prio) begin
      reg_rsp_o.rdata = cfg_q.prio[PRIO_PER_WORD*prio_sel+:PRIO_PER_WORD];
    end
  end

  // Clear edge bits written with one and the source just taken
  always_comb begin
    sw_clear = '0;
    if (write_pending) begin
      sw_clear[WORD_SOURCES*write_word+:WORD_SOURCES] = reg_req_i.wdata & byte_mask;
    end
    take_clear = '0;
    take_clear[take_source_i] = take_i;
  end

  // Apply register writes and edge events. A rising edge in the cycle of a clear sets the bit
  // again, so no event is lost.
  always_comb begin
    cfg_d = cfg_q;
    if (write_enable) begin
      cfg_d.enable[WORD_SOURCES*write_word+:WORD_SOURCES] =
          (cfg_q.enable[WORD_SOURCES*write_word+:WORD_SOURCES] & ~byte_mask)
          | (reg_req_i.wdata & byte_mask);
    end
    if (write_edge) begin
      cfg_d.trigger_edge[WORD_SOURCES*write_word+:WORD_SOURCES] =
          (cfg_q.trigger_edge[WORD_SOURCES*write_word+:WORD_SOURCES] & ~byte_mask)
          | (reg_req_i.wdata & byte_mask);
    end
    if (write_prio) begin
      cfg_d.prio[PRIO_PER_WORD*write_prio_sel+:PRIO_PER_WORD] =
          (cfg_q.prio[PRIO_PER_WORD*write_prio_sel+:PRIO_PER_WORD] & ~byte_mask)
          | (reg_req_i.wdata & byte_mask);
    end
    cfg_d.edge_pending = cfg_q.trigger_edge & ((cfg_q.edge_pending & ~sw_clear & ~take_clear) | rise);

    // Keep the bus-error flag through an entry, until software clears it
    cfg_d.bus_err = (cfg_q.bus_err && !sw_clear[BUS_ERR_SOURCE]) || bus_err_i;
  end

  cor_tmr_reg #(
      .WIDTH($bits(irq_cfg_t))
  ) u_cfg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (cfg_d),
      .q_o   (cfg_q),
      .err_o (cfg_err)
  );

  // Priority 0 is never taken, so such a source does not compete
  always_comb begin
    for (int i = 0; i < NUM_IRQS; i++) begin
      eligible[i] = cfg_q.enable[i] && pending[i] && cfg_q.prio[i] != '0;
    end
  end

  // Keep the higher priority, and the lower source on a tie
  function automatic irq_cand_t pick(irq_cand_t low, irq_cand_t high);
    if (high.valid && (!low.valid || high.prio > low.prio)) begin
      return high;
    end
    return low;
  endfunction

  function automatic irq_cand_t select8(irq_cand_t [GROUP_SIZE-1:0] cand);
    irq_cand_t [3:0] level1;
    irq_cand_t [1:0] level2;
    for (int i = 0; i < 4; i++) begin
      level1[i] = pick(cand[2*i], cand[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      level2[i] = pick(level1[2*i], level1[2*i+1]);
    end
    return pick(level2[0], level2[1]);
  endfunction

  irq_cand_t [NUM_IRQS-1:0] source_cand;

  always_comb begin
    for (int i = 0; i < NUM_IRQS; i++) begin
      source_cand[i].valid  = eligible[i];
      source_cand[i].prio   = cfg_q.prio[i];
      source_cand[i].source = irq_id_t'(i);
    end
  end

  // Select in three registered steps: within groups of eight, across groups, then against
  // the level. The select runs twice on separate flops and a request needs both to agree.
  irq_cand_t [NUM_SELECT-1:0] result_q;

  for (genvar c = 0; c < NUM_SELECT; c++) begin : g_select
    irq_cand_t [NUM_GROUPS-1:0] group_d, group_q;
    irq_cand_t winner_d, winner_q;
    irq_cand_t result_d;

    always_comb begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_d[g] = select8(source_cand[GROUP_SIZE*g+:GROUP_SIZE]);
      end
      winner_d = select8(group_q);
      result_d = winner_q;
      result_d.valid = winner_q.valid && winner_q.prio > level_i;
    end

    // Drop the candidates in flight on an entry, since they predate its pending clear
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_q <= '0;
        winner_q <= '0;
        result_q[c] <= '0;
      end else if (take_i) begin
        group_q <= '0;
        winner_q <= '0;
        result_q[c] <= '0;
      end else begin
        group_q <= group_d;
        winner_q <= winner_d;
        result_q[c] <= result_d;
      end
    end
  end

  assign req_valid_o = result_q[0].valid && result_q[0] == result_q[1];
  assign req_source_o = result_q[0].source;
  assign req_prio_o = result_q[0].prio;
  assign err_o = cfg_err || sample_err || result_q[0] != result_q[1];

  // Interface rules
  `COR_ASSERT(a_take_needs_request, take_i |-> req_valid_o && take_source_i == req_source_o)
  `COR_ASSERT(a_commit_needs_select, reg_req_i.commit |-> reg_req_i.sel && reg_req_i.write)
  `COR_ASSERT(a_write_address_held, reg_req_i.commit |-> reg_req_i.waddr == reg_req_i.addr)
  `COR_ASSERT(a_request_above_level, req_valid_o |-> req_prio_o != '0)
  `COR_ASSERT(a_no_request_after_take, take_i |=> !req_valid_o)
  `COR_ASSERT(a_bus_err_sets, bus_err_i |=> pending[BUS_ERR_SOURCE])
  `COR_ASSERT(a_bus_err_kept, cfg_q.bus_err && !sw_clear[BUS_ERR_SOURCE] |=> cfg_q.bus_err)
  `COR_ASSERT_KNOWN(a_request_known, {req_valid_o, reg_rsp_o.err})
  `COR_ASSERT_KNOWN(a_bus_err_known, bus_err_i)

endmodule
