// Instruction cache

module cor_icache
  import cor_pkg::*;
  import cor_fe_pkg::*;
  import cor_bus_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Lookup in F1
    input  logic  lookup_i,
    input  word_t lookup_pc_i,
    output logic  ready_o,

    // Result in F2
    input  logic                  check_i,
    input  word_t                 check_pc_i,
    output logic                  hit_o,
    output logic                  miss_o,
    output logic                  fault_o,
    output cw32_t [NUM_SLOTS-1:0] cw_o,

    // Refill start once the bundles ahead have issued, and its cancel by a redirect
    input logic refill_go_i,
    input logic refill_drop_i,

    // Invalidation and parity report
    input  logic flush_i,
    output logic parity_err_o,

    // Refill port of the AXI master
    output logic                   rf_valid_o,
    output word_t                  rf_addr_o,
    input  logic                   rf_ready_i,
    input  logic                   rf_beat_i,
    input  logic  [AXI_DATA_W-1:0] rf_data_i,
    input  logic                   rf_last_i,
    input  logic                   rf_err_i
);

  `include "cor_assert.svh"

  localparam int unsigned BUNDLE_SHIFT = $clog2(4 * NUM_SLOTS);
  localparam int unsigned ENTRIES = 2 * IC_SETS;
  localparam int unsigned ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam int unsigned BUNDLES_PER_ENTRY = IC_ENTRY_WORDS / NUM_SLOTS;
  localparam int unsigned WORD_INDEX_W = $clog2(IC_ENTRY_WORDS);

  `COR_STATIC_ASSERT(gen_slots_check, NUM_SLOTS == 2 || NUM_SLOTS == 4 || NUM_SLOTS == 8,
                     "NUM_SLOTS must be 2, 4 or 8")

  typedef struct packed {
    logic     valid;
    ic_line_t line;
  } fault_rec_t;

  logic                                          refill_busy;
  ic_line_t                                      refill_line;
  logic                                          refill_way;
  logic                                          refill_write;
  logic                                          refill_half;
  ic_entry_t                                     refill_entry;
  logic                                          refill_done;
  logic                                          refill_keep;
  logic                                          refill_fault;

  logic       [      IC_WAYS-1:0]                data_we;
  logic       [ENTRY_INDEX_W-1:0]                data_addr;
  ic_entry_t  [      IC_WAYS-1:0]                data_rdata;
  logic                                          tag_req;
  logic                                          tag_we;
  ic_set_t                                       tag_addr;
  ic_tag_t    [      IC_WAYS-1:0]                tag_wdata;
  ic_tag_t    [      IC_WAYS-1:0]                tag_rdata;

  logic       [      IC_SETS-1:0][  IC_WAYS-1:0] valid;
  logic       [      IC_SETS-1:0][  IC_WAYS-1:0] valid_d;
  logic       [      IC_SETS-1:0]                lru_q;
  fault_rec_t                                    fault_rec;
  fault_rec_t                                    fault_rec_d;
  ic_tag_t                                       other_tag_q;

  ic_set_t                                       check_set;
  ic_line_t                                      check_line;
  logic       [      IC_WAYS-1:0]                way_valid;
  logic       [      IC_WAYS-1:0]                tag_good;
  logic       [      IC_WAYS-1:0]                tag_match;
  logic       [      IC_WAYS-1:0]                data_good;
  logic       [      IC_WAYS-1:0]                way_hit;
  logic       [      IC_WAYS-1:0]                way_error;
  logic       [      IC_WAYS-1:0]                way_free;
  logic                                          fault_match;
  logic                                          miss_start;
  logic                                          victim;
  logic       [ WORD_INDEX_W-1:0]                bundle_word;
  cw32_t      [      IC_WAYS-1:0][NUM_SLOTS-1:0] way_cw;

  // The entry was chosen in F1, and the tag RAM needs only the set
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          unused_offsets;
  assign unused_offsets = ^{lookup_pc_i[XLEN-1:IC_TAG_LSB], lookup_pc_i[IC_ENTRY_SHIFT-1:0],
                            check_pc_i[IC_LINE_SHIFT-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Refill sequencer
  cor_icache_refill u_refill (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (miss_start),
      .start_line_i (check_line),
      .start_way_i  (victim),
      .go_i         (refill_go_i),
      .drop_i       (refill_drop_i),
      .flush_i      (flush_i),
      .busy_o       (refill_busy),
      .line_o       (refill_line),
      .way_o        (refill_way),
      .write_o      (refill_write),
      .write_half_o (refill_half),
      .write_entry_o(refill_entry),
      .done_o       (refill_done),
      .done_keep_o  (refill_keep),
      .done_fault_o (refill_fault),
      .rf_valid_o   (rf_valid_o),
      .rf_addr_o    (rf_addr_o),
      .rf_ready_i   (rf_ready_i),
      .rf_beat_i    (rf_beat_i),
      .rf_data_i    (rf_data_i),
      .rf_last_i    (rf_last_i),
      .rf_err_i     (rf_err_i)
  );

  assign ready_o = !refill_busy;

  // Address the arrays, lookups in F1 and refill writes otherwise
  assign data_addr = refill_write ? {refill_line[IC_TAG_LSB-1:IC_LINE_SHIFT], refill_half}
                                  : lookup_pc_i[IC_TAG_LSB-1:IC_ENTRY_SHIFT];
  assign tag_req = lookup_i || refill_done;
  assign tag_we = refill_done;
  assign tag_addr = refill_done ? refill_line[IC_TAG_LSB-1:IC_LINE_SHIFT]
                                : lookup_pc_i[IC_TAG_LSB-1:IC_LINE_SHIFT];

  for (genvar way = 0; way < IC_WAYS; way++) begin : gen_way
    assign data_we[way] = refill_write && refill_way == 1'(way);

    cor_ram_wide #(
        .DEPTH(ENTRIES),
        .WIDTH($bits(ic_entry_t))
    ) u_data (
        .clk_i  (clk_i),
        .req_i  (lookup_i || data_we[way]),
        .we_i   (data_we[way]),
        .addr_i (data_addr),
        .wdata_i(refill_entry),
        .rdata_o(data_rdata[way])
    );
  end

  // Write the new tag beside the other way's tag as it was read at the miss
  always_comb begin
    for (int unsigned way = 0; way < IC_WAYS; way++) begin
      tag_wdata[way] = other_tag_q;
      if (refill_way == 1'(way)) begin
        tag_wdata[way].tag = refill_line[XLEN-1:IC_TAG_LSB];
        tag_wdata[way].parity = ^refill_line[XLEN-1:IC_TAG_LSB];
      end
    end
  end

  cor_ram_wide #(
      .DEPTH(IC_SETS),
      .WIDTH($bits(tag_wdata))
  ) u_tags (
      .clk_i  (clk_i),
      .req_i  (tag_req),
      .we_i   (tag_we),
      .addr_i (tag_addr),
      .wdata_i(tag_wdata),
      .rdata_o(tag_rdata)
  );

  // Compare tags and check parity of both ways in F2
  assign check_set  = check_pc_i[IC_TAG_LSB-1:IC_LINE_SHIFT];
  assign check_line = check_pc_i[XLEN-1:IC_LINE_SHIFT];

  always_comb begin
    for (int unsigned way = 0; way < IC_WAYS; way++) begin
      way_valid[way] = valid[check_set][way];
      tag_good[way]  = ^tag_rdata[way] == 1'b0;
      tag_match[way] = tag_rdata[way].tag == check_pc_i[XLEN-1:IC_TAG_LSB];
      data_good[way] = 1'b1;
      for (int unsigned word = 0; word < IC_ENTRY_WORDS; word++) begin
        if (^{data_rdata[way].parity[word], data_rdata[way].words[word]} != 1'b0) begin
          data_good[way] = 1'b0;
        end
      end
      way_hit[way]   = way_valid[way] && tag_good[way] && tag_match[way] && data_good[way];
      way_error[way] = way_valid[way] && (!tag_good[way] || (tag_match[way] && !data_good[way]));
      way_free[way]  = !way_valid[way] || way_error[way];
    end
  end

  // Pick the bundle's words within the entry
  if (BUNDLES_PER_ENTRY > 1) begin : gen_bundle_pick
    assign bundle_word = WORD_INDEX_W'(NUM_SLOTS * check_pc_i[IC_ENTRY_SHIFT-1:BUNDLE_SHIFT]);
  end else begin : gen_bundle_whole
    assign bundle_word = '0;
  end

  // Encode both ways before the select, so the encoders run beside the tag compare
  always_comb begin
    for (int unsigned way = 0; way < IC_WAYS; way++) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        way_cw[way][slot] =
            cor_secded_pkg::secded39_encode(data_rdata[way].words[bundle_word+WORD_INDEX_W'(slot)]);
      end
    end
  end

  // Report the result, a recorded bus error first
  assign fault_match = fault_rec.valid && fault_rec.line == check_line;
  assign fault_o = check_i && fault_match;
  assign hit_o = check_i && !fault_match && |way_hit;
  assign miss_o = check_i && !fault_match && !(|way_hit);
  assign cw_o = way_hit[0] ? way_cw[0] : way_cw[1];
  assign parity_err_o = check_i && |way_error;

  // Refill a free way first, else the least recently used one
  assign victim = way_free[0] ? 1'b0 : way_free[1] ? 1'b1 : lru_q[check_set];
  assign miss_start = miss_o;

  always_ff @(posedge clk_i) begin
    if (miss_start) begin
      other_tag_q <= tag_rdata[!victim];
    end
  end

  // Update the valid bits: flush, parity errors, the victim once its request is out, the line at
  // the end. The victim stays valid while its refill waits, because a dropped miss must leave the
  // cache as it was. No lookup runs while the sequencer is busy.
  always_comb begin
    valid_d = valid;
    if (check_i) begin
      for (int unsigned way = 0; way < IC_WAYS; way++) begin
        if (way_error[way]) begin
          valid_d[check_set][way] = 1'b0;
        end
      end
    end
    if (rf_valid_o) begin
      valid_d[refill_line[IC_TAG_LSB-1:IC_LINE_SHIFT]][refill_way] = 1'b0;
    end
    if (refill_keep) begin
      valid_d[refill_line[IC_TAG_LSB-1:IC_LINE_SHIFT]][refill_way] = 1'b1;
    end
    if (flush_i) begin
      valid_d = '0;
    end
  end

  cor_tmr_hold #(
      .WIDTH(IC_SETS * IC_WAYS)
  ) u_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (valid_d),
      .q_o   (valid)
  );

  // Point each set at the way used least recently
  // The LRU bits steer only the choice of victim, so a flip costs a refill and needs no copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lru_q <= '0;
    end else if (refill_keep) begin
      lru_q[refill_line[IC_TAG_LSB-1:IC_LINE_SHIFT]] <= !refill_way;
    end else if (hit_o) begin
      lru_q[check_set] <= !way_hit[1];
    end
  end

  // Keep the line of a failed refill, so the bundle that waits for it takes the fault
  always_comb begin
    fault_rec_d = fault_rec;
    if (fault_o || miss_start || flush_i) begin
      fault_rec_d.valid = 1'b0;
    end
    if (refill_fault) begin
      fault_rec_d.valid = 1'b1;
      fault_rec_d.line  = refill_line;
    end
  end

  cor_tmr_hold #(
      .WIDTH($bits(fault_rec_t))
  ) u_fault_rec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (fault_rec_d),
      .q_o   (fault_rec)
  );

  `COR_ASSERT(lookup_when_ready, lookup_i |-> ready_o)
  `COR_ASSERT(check_when_idle, check_i |-> !refill_busy)
  `COR_ASSERT(one_refill_outstanding, miss_start |-> !refill_busy)
  `COR_ASSERT(no_lookup_during_write, !(lookup_i && (refill_write || refill_done)))
  `COR_ASSERT(hit_on_valid_line,
              hit_o |-> (way_hit[0] && valid[check_set][0]) || (way_hit[1] && valid[check_set][1]))
  `COR_ASSERT(line_in_one_way, check_i |-> !(way_hit[0] && way_hit[1]))
  `COR_ASSERT(kept_line_written, refill_keep |-> refill_write)
  `COR_ASSERT_KNOWN(result_known, {ready_o, hit_o, miss_o, fault_o, parity_err_o})
  `COR_ASSERT(hit_data_known, hit_o |-> !$isunknown(cw_o))

endmodule
