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

    // One pulse per newly seen entry parity error
    output logic parity_event_o
);

  localparam int unsigned BUNDLE_SHIFT = $clog2(4 * NUM_SLOTS);
  localparam int unsigned BOUND_W = XLEN - BUNDLE_SHIFT;
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned NUM_GROUPS = (PHASE_ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned PADDED = NUM_GROUPS * GROUP_SIZE;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned ERROR_BIT = 8;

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
    logic       start_parity;
    bound_t     limit;
    logic       limit_parity;
    logic       valid;
    logic [1:0] mode;
    logic       ctrl_parity;
  } entry_t;

  entry_t [PHASE_ENTRIES-1:0] entry_q;
  logic   [PHASE_ENTRIES-1:0] entry_error;

  // Check each entry's parity, one bit per register
  for (genvar n = 0; n < PHASE_ENTRIES; n++) begin : g_parity
    assign entry_error[n] = (^{entry_q[n].start, entry_q[n].start_parity})
        || (^{entry_q[n].limit, entry_q[n].limit_parity})
        || (^{entry_q[n].valid, entry_q[n].mode, entry_q[n].ctrl_parity});
  end

  // Decode the register address
  logic   [INDEX_W-1:0] index;
  field_e               field;
  logic                 bad_address;
  word_t                strobe_mask;
  word_t                old_word;
  // Each register keeps only its own bits of the merged word.
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                new_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 write;

  assign index = reg_req_i.addr[4+:INDEX_W];
  assign field = field_e'(reg_req_i.addr[3:2]);
  assign bad_address = reg_req_i.addr[11:10] != 2'b01 || 32'(index) >= PHASE_ENTRIES
      || field == FIELD_NONE;
  assign write = reg_req_i.sel && reg_req_i.commit && !bad_address;

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{reg_req_i.strb[b]}};
  end

  // Read the addressed register
  always_comb begin
    // The parity bits are read through the entry's error flag.
    /* verilator lint_off UNUSEDSIGNAL */
    entry_t selected;
    /* verilator lint_on UNUSEDSIGNAL */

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
        for (int n = 0; n < PHASE_ENTRIES; n++) begin
          if (index == INDEX_W'(n)) begin
            old_word[ERROR_BIT] = entry_error[n];
          end
        end
      end
      default: old_word = '0;
    endcase
  end

  assign new_word = (old_word & ~strobe_mask) | (reg_req_i.wdata & strobe_mask);
  assign reg_rsp_o.rdata = bad_address ? '0 : old_word;
  assign reg_rsp_o.err = bad_address;

  // Write one register of one entry, with fresh parity
  for (genvar n = 0; n < PHASE_ENTRIES; n++) begin : g_entry
    logic selected_write;

    assign selected_write = write && index == INDEX_W'(n);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[n] <= '0;
      end else if (selected_write) begin
        unique case (field)
          FIELD_START: begin
            entry_q[n].start        <= new_word[XLEN-1:BUNDLE_SHIFT];
            entry_q[n].start_parity <= ^new_word[XLEN-1:BUNDLE_SHIFT];
          end
          FIELD_LIMIT: begin
            entry_q[n].limit        <= new_word[XLEN-1:BUNDLE_SHIFT];
            entry_q[n].limit_parity <= ^new_word[XLEN-1:BUNDLE_SHIFT];
          end
          default: begin
            entry_q[n].valid       <= new_word[0];
            entry_q[n].mode        <= new_word[2:1];
            entry_q[n].ctrl_parity <= ^new_word[2:0];
          end
        endcase
      end
    end
  end

  // Compare every range against the bundle PC. An entry with a parity error holds every PC in
  // mandatory mode, because its range and valid bit can no longer be trusted.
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
      assign hit[n] = (entry_q[n].valid && in_range) || entry_error[n];
      assign hit_mode[n] = (entry_error[n] || entry_q[n].mode == 2'd3) ? MODE_MANDATORY
                                                                          : mode_e'(entry_q[n].mode);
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

  // Report each entry error once, when it appears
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

  // Flat priority select over every entry, for the grouped lookup to match, and the entries
  // written in the last cycle, which must hold no parity error
`ifndef SYNTHESIS
  logic [PHASE_ENTRIES-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int n = 0; n < PHASE_ENTRIES; n++) begin
        written_q[n] <= write && index == INDEX_W'(n);
      end
    end
  end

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
  `COR_ASSERT(written_entry_clean, (written_q & entry_error) == '0)
  `COR_ASSERT(reset_table_clean, $rose(rst_ni) |-> entry_error == '0)
  `COR_ASSERT(grouped_select_matches, $past(lookup_i) && !f2_error |-> mode_o == flat_mode_q)
  `COR_ASSERT(mode_legal, $past(lookup_i) |-> mode_o != mode_e'(2'd3))
  `COR_ASSERT_KNOWN(response_known, reg_rsp_o.err)
  `COR_ASSERT_KNOWN(event_known, parity_event_o)

endmodule
