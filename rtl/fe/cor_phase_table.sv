// Phase table

`include "cor_assert.svh"

module cor_phase_table
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS     = 8,
    parameter int unsigned PHASE_ENTRIES = 64
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register port
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Range compare in F1
    input logic  lookup_i,
    // The offset inside the bundle takes no part in the lookup.
    /* verilator lint_off UNUSEDSIGNAL */
    input word_t lookup_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input mode_e default_mode_i,

    // Selected mode in F2
    output mode_e mode_o,
    output logic  mode_parity_o,

    // One pulse for each entry whose copies newly disagree
    output logic parity_event_o
);

  localparam int unsigned BUNDLE_SHIFT = $clog2(4 * NUM_SLOTS);
  localparam int unsigned BOUND_W = XLEN - BUNDLE_SHIFT;
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned NUM_GROUPS = (PHASE_ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned PADDED = NUM_GROUPS * GROUP_SIZE;
  localparam int unsigned INDEX_W = 6;

  `COR_STATIC_ASSERT(g_check_entries, PHASE_ENTRIES >= 8 && PHASE_ENTRIES <= 64,
                     "PHASE_ENTRIES must be from 8 to 64")

  typedef logic [BOUND_W-1:0] bound_t;

  typedef enum logic [1:0] {
    FIELD_START = 2'd0,
    FIELD_LIMIT = 2'd1,
    FIELD_CTRL  = 2'd2,
    FIELD_NONE  = 2'd3
  } field_e;

  typedef struct packed {
    bound_t     start;
    bound_t     limit;
    logic       valid;
    logic [1:0] mode;
  } entry_t;

  // Each entry is held in three copies behind a voter, so an upset in one copy is outvoted at
  // once and rewritten at the next edge
  entry_t [PHASE_ENTRIES-1:0] entry_d;
  entry_t [PHASE_ENTRIES-1:0] entry_q;
  logic   [PHASE_ENTRIES-1:0] entry_error;

  // Decode the read from the port address
  logic   [      INDEX_W-1:0] index;
  field_e                     field;
  logic                       bad_address;
  word_t                      old_word;

  assign index = reg_req_i.addr[4+:INDEX_W];
  assign field = field_e'(reg_req_i.addr[3:2]);
  assign bad_address = reg_req_i.addr[11:10] != 2'b01 || 32'(index) >= PHASE_ENTRIES
      || field == FIELD_NONE;

  // Decode the write from its registered address
  logic   [INDEX_W-1:0] write_index;
  field_e               write_field;
  logic                 write;
  word_t                strobe_mask;

  assign write_index = reg_req_i.waddr[4+:INDEX_W];
  assign write_field = field_e'(reg_req_i.waddr[3:2]);
  assign write = reg_req_i.commit && reg_req_i.waddr[11:10] == 2'b01 && write_field != FIELD_NONE;

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{reg_req_i.strb[b]}};
  end

  // Read the addressed register
  always_comb begin
    entry_t selected;

    selected = entry_q[0];
    for (int n = 0; n < PHASE_ENTRIES; n++) begin
      if (index == INDEX_W'(n)) begin
        selected = entry_q[n];
      end
    end

    old_word = '0;
    unique case (field)
      FIELD_START: old_word = {selected.start, {BUNDLE_SHIFT{1'b0}}};
      FIELD_LIMIT: old_word = {selected.limit, {BUNDLE_SHIFT{1'b0}}};
      FIELD_CTRL: begin
        old_word[0]   = selected.valid;
        old_word[2:1] = selected.mode;
      end
      default: old_word = '0;
    endcase
  end

  assign reg_rsp_o.rdata = bad_address ? '0 : old_word;
  assign reg_rsp_o.err   = bad_address;

  // Merge the written bytes into one register of one entry
  for (genvar n = 0; n < PHASE_ENTRIES; n++) begin : g_entry
    logic  selected_write;
    // Each register keeps only its own bits of the merged word.
    /* verilator lint_off UNUSEDSIGNAL */
    word_t start_word;
    word_t limit_word;
    word_t ctrl_word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign selected_write = write && write_index == INDEX_W'(n);
    assign start_word = ({entry_q[n].start, {BUNDLE_SHIFT{1'b0}}} & ~strobe_mask)
        | (reg_req_i.wdata & strobe_mask);
    assign limit_word = ({entry_q[n].limit, {BUNDLE_SHIFT{1'b0}}} & ~strobe_mask)
        | (reg_req_i.wdata & strobe_mask);
    assign ctrl_word = (word_t'({entry_q[n].mode, entry_q[n].valid}) & ~strobe_mask)
        | (reg_req_i.wdata & strobe_mask);

    always_comb begin
      entry_d[n] = entry_q[n];
      if (selected_write) begin
        unique case (write_field)
          FIELD_START: entry_d[n].start = start_word[XLEN-1:BUNDLE_SHIFT];
          FIELD_LIMIT: entry_d[n].limit = limit_word[XLEN-1:BUNDLE_SHIFT];
          default: begin
            entry_d[n].valid = ctrl_word[0];
            entry_d[n].mode  = ctrl_word[2:1];
          end
        endcase
      end
    end

    cor_tmr_reg #(
        .WIDTH($bits(entry_t))
    ) u_entry (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (entry_d[n]),
        .q_o   (entry_q[n]),
        .err_o (entry_error[n])
    );
  end

  // Compare every range against the bundle PC
  bound_t                  bundle;
  logic   [    PADDED-1:0] hit;
  mode_e  [    PADDED-1:0] hit_mode;
  logic   [NUM_GROUPS-1:0] group_hit;
  mode_e  [NUM_GROUPS-1:0] group_mode;
  logic                    f1_parity;

  assign bundle = lookup_pc_i[XLEN-1:BUNDLE_SHIFT];

  for (genvar n = 0; n < PADDED; n++) begin : g_compare
    if (n < PHASE_ENTRIES) begin : g_built
      logic in_range;

      assign in_range = entry_q[n].start <= bundle && bundle < entry_q[n].limit;
      assign hit[n] = entry_q[n].valid && in_range;
      assign hit_mode[n] = (entry_q[n].mode == 2'd3) ? MODE_MANDATORY : mode_e'(entry_q[n].mode);
    end else begin : g_pad
      assign hit[n] = 1'b0;
      assign hit_mode[n] = MODE_MANDATORY;
    end
  end

  // Reduce each group of eight to its lowest hit, still in F1. The modes are captured here with
  // the ranges, so a table write between F1 and F2 cannot pair old ranges with new modes.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    always_comb begin
      group_hit[g]  = |hit[g*GROUP_SIZE+:GROUP_SIZE];
      group_mode[g] = hit_mode[g*GROUP_SIZE+GROUP_SIZE-1];
      for (int k = GROUP_SIZE - 1; k >= 0; k--) begin
        if (hit[g*GROUP_SIZE+k]) begin
          group_mode[g] = hit_mode[g*GROUP_SIZE+k];
        end
      end
    end
  end

  assign f1_parity = ^{group_hit, group_mode, default_mode_i};

  // Carry the group results into F2 beside the bundle
  logic  [NUM_GROUPS-1:0] group_hit_q;
  mode_e [NUM_GROUPS-1:0] group_mode_q;
  mode_e                  default_q;
  logic                   parity_q;

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      group_hit_q  <= group_hit;
      group_mode_q <= group_mode;
      default_q    <= default_mode_i;
      parity_q     <= f1_parity;
    end
  end

  // Select the lowest group with a hit in F2, and fall back to mandatory on a parity error
  mode_e selected_mode;
  logic  f2_error;

  always_comb begin
    selected_mode = default_q;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (group_hit_q[g]) begin
        selected_mode = group_mode_q[g];
      end
    end
  end

  assign f2_error = ^{group_hit_q, group_mode_q, default_q, parity_q};
  assign mode_o = (f2_error || selected_mode == mode_e'(2'd3)) ? MODE_MANDATORY : selected_mode;
  assign mode_parity_o = ^mode_o;

  // Report an entry whose copies disagree once, when the disagreement appears
  logic [PHASE_ENTRIES-1:0] error_q;
  logic                     event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      event_q <= 1'b0;
    end else begin
      error_q <= entry_error;
      event_q <= |(entry_error & ~error_q);
    end
  end

  assign parity_event_o = event_q;

  // Flat priority select over every entry, for the grouped lookup to match
`ifndef SYNTHESIS
  mode_e flat_mode;
  mode_e flat_mode_q;

  always_comb begin
    flat_mode = default_mode_i;
    for (int n = PADDED - 1; n >= 0; n--) begin
      if (hit[n]) begin
        flat_mode = hit_mode[n];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      flat_mode_q <= flat_mode;
    end
  end
`endif

  `COR_ASSERT(write_needs_select, reg_req_i.commit |-> reg_req_i.sel && reg_req_i.write)
  `COR_ASSERT(write_address_held, reg_req_i.commit |-> reg_req_i.waddr == reg_req_i.addr)
  // A copy that differs from its twins is rewritten at the next edge
  `COR_ASSERT(copies_rewritten, (entry_error & $past(entry_error)) == '0)
  `COR_ASSERT(grouped_select_matches, $past(lookup_i) && !f2_error |-> mode_o == flat_mode_q)
  `COR_ASSERT(mode_legal, $past(lookup_i) |-> mode_o != mode_e'(2'd3))
  `COR_ASSERT_KNOWN(response_known, reg_rsp_o.err)
  `COR_ASSERT_KNOWN(event_known, parity_event_o)

endmodule
