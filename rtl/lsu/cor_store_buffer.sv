// Store buffer

module cor_store_buffer
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter  int unsigned NUM_MEM = 2,
    parameter  int unsigned ENTRIES = 16,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned CNT_W   = IDX_W + 1
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic step_i,
    input logic pause_i,

    // Allocation from EX2, port order is program order
    input logic     [NUM_MEM-1:0] alloc_i,
    input sb_kind_t [NUM_MEM-1:0] alloc_kind_i,
    input cw32_t    [NUM_MEM-1:0] alloc_meta_i,
    input cw32_t    [NUM_MEM-1:0] alloc_data_i,
    input logic                   alloc_step_i,

    // Commit and flush from WB
    input logic [NUM_MEM-1:0] commit_i,
    input logic               flush_i,

    // Issue control
    input  logic [CNT_W-1:0] inflight_i,
    output logic             sb_stall_o,
    output logic             empty_o,
    output logic             uncommitted_o,

    // Forwarding view
    output sb_view_t [ENTRIES-1:0] view_o,
    output logic     [  IDX_W-1:0] tail_o,
    output logic                   meta_err_o,

    // Head for the drain sequencer, or for the device port when it is a device store
    output logic      head_ready_o,
    output logic      head_device_o,
    output waddr_t    head_waddr_o,
    output strb_t     head_strb_o,
    output cw32_t     head_meta_o,
    output cw32_t     head_data_o,
    output mem_size_e head_size_o,
    output logic      head_machine_o,
    output logic      head_lost_o,
    input  logic      pop_i,

    // In-place data correction
    input logic             fix_i,
    input logic [IDX_W-1:0] fix_idx_i
);

  `include "cor_assert.svh"

  localparam int unsigned COPIES = 3;
  localparam logic [1:0] STEPS_ELIGIBLE = 2'd3;

  // Triplicated control
  logic [COPIES-1:0][CNT_W-1:0] head_q;
  logic [COPIES-1:0][CNT_W-1:0] tail_q;
  logic [COPIES-1:0][CNT_W-1:0] cmt_q;
  logic [COPIES-1:0][ENTRIES-1:0] valid_q;
  logic [COPIES-1:0][ENTRIES-1:0] committed_q;
  sb_kind_t [COPIES-1:0][ENTRIES-1:0] kind_q;
  logic [CNT_W-1:0] head;
  logic [CNT_W-1:0] tail;
  logic [CNT_W-1:0] cmt;
  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] committed;
  sb_kind_t [ENTRIES-1:0] kind;
  logic [CNT_W-1:0] head_d;
  logic [CNT_W-1:0] tail_d;
  logic [CNT_W-1:0] cmt_d;
  logic [ENTRIES-1:0] valid_d;
  logic [ENTRIES-1:0] committed_d;
  sb_kind_t [ENTRIES-1:0] kind_d;
  logic [ENTRIES-1:0] device;

  // Entries
  cw32_t meta_q[ENTRIES];
  cw32_t data_q[ENTRIES];
  logic [1:0] steps_q[ENTRIES];
  logic [ENTRIES-1:0] meta_fatal;
  logic [ENTRIES-1:0] meta_fix;
  cw32_t meta_fixed[ENTRIES];

  logic [IDX_W-1:0] head_idx;
  logic [CNT_W-1:0] used;
  logic [CNT_W-1:0] num_alloc;
  logic [CNT_W-1:0] num_commit;
  logic [CNT_W+1:0] demand;
  logic stall_calc;
  logic sb_stall_q;
  logic [NUM_MEM-1:0][IDX_W-1:0] alloc_idx;
  cor_secded_pkg::secded32_res_t fix_res;

  `COR_STATIC_ASSERT(gen_entries_check, ENTRIES >= 8 && (ENTRIES & (ENTRIES - 1)) == 0,
                     "store buffer needs a power of two of at least 8 entries")

  // Vote the triplicated pointers and bits
  assign head = (head_q[0] & head_q[1]) | (head_q[0] & head_q[2]) | (head_q[1] & head_q[2]);
  assign tail = (tail_q[0] & tail_q[1]) | (tail_q[0] & tail_q[2]) | (tail_q[1] & tail_q[2]);
  assign cmt = (cmt_q[0] & cmt_q[1]) | (cmt_q[0] & cmt_q[2]) | (cmt_q[1] & cmt_q[2]);
  assign valid = (valid_q[0] & valid_q[1]) | (valid_q[0] & valid_q[2]) | (valid_q[1] & valid_q[2]);
  assign committed = (committed_q[0] & committed_q[1]) | (committed_q[0] & committed_q[2])
                   | (committed_q[1] & committed_q[2]);
  assign kind = (kind_q[0] & kind_q[1]) | (kind_q[0] & kind_q[2]) | (kind_q[1] & kind_q[2]);

  for (genvar i = 0; i < ENTRIES; i++) begin : gen_device
    assign device[i] = kind[i].device;
  end

  assign head_idx = head[IDX_W-1:0];
  assign used = tail - head;

  // Count allocations and commits
  always_comb begin
    num_alloc  = '0;
    num_commit = '0;
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      alloc_idx[m] = tail[IDX_W-1:0] + num_alloc[IDX_W-1:0];
      num_alloc    = num_alloc + CNT_W'(alloc_i[m]);
      num_commit   = num_commit + CNT_W'(commit_i[m]);
    end
  end

  // Next pointers, commit before flush so a partly committed group keeps its stores
  always_comb begin
    head_d      = head + CNT_W'(pop_i);
    cmt_d       = cmt + num_commit;
    tail_d      = flush_i ? cmt_d : tail + num_alloc;
    valid_d     = valid;
    committed_d = committed;
    kind_d      = kind;
    for (int unsigned k = 0; k < NUM_MEM; k++) begin
      if (CNT_W'(k) < num_commit) begin
        committed_d[cmt[IDX_W-1:0]+IDX_W'(k)] = 1'b1;
      end
    end
    if (pop_i) begin
      valid_d[head_idx]     = 1'b0;
      committed_d[head_idx] = 1'b0;
    end
    if (flush_i) begin
      valid_d = valid_d & committed_d;
    end
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (alloc_i[m]) begin
        valid_d[alloc_idx[m]] = 1'b1;
        kind_d[alloc_idx[m]]  = alloc_kind_i[m];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      cmt_q       <= '0;
      valid_q     <= '0;
      committed_q <= '0;
      kind_q      <= '0;
    end else begin
      head_q      <= {COPIES{head_d}};
      tail_q      <= {COPIES{tail_d}};
      cmt_q       <= {COPIES{cmt_d}};
      valid_q     <= {COPIES{valid_d}};
      committed_q <= {COPIES{committed_d}};
      kind_q      <= {COPIES{kind_d}};
    end
  end

  // Check every address and strobe word, correct in place
  for (genvar i = 0; i < ENTRIES; i++) begin : gen_meta
    cor_secded_pkg::secded32_res_t meta_res;
    assign meta_res      = cor_secded_pkg::secded39_check(meta_q[i]);
    assign meta_fix[i]   = valid[i] && meta_res.err && !meta_res.fatal;
    assign meta_fatal[i] = valid[i] && meta_res.fatal;
    assign meta_fixed[i] = cor_secded_pkg::secded39_encode(meta_res.data);
  end

  assign fix_res = cor_secded_pkg::secded39_check(data_q[fix_idx_i]);

  // Entry storage
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (meta_fix[i]) begin
        meta_q[i] <= meta_fixed[i];
      end
    end
    if (fix_i && fix_res.err && !fix_res.fatal) begin
      data_q[fix_idx_i] <= cor_secded_pkg::secded39_encode(fix_res.data);
    end
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (alloc_i[m]) begin
        meta_q[alloc_idx[m]] <= alloc_meta_i[m];
        data_q[alloc_idx[m]] <= alloc_data_i[m];
      end
    end
  end

  // Count steps from the cycle the store left EX2
  // Steps its group waited in EX2 do not count. In off mode such a store is committed only
  // three cycles after EX2 anyway, and counting the wait would let the first group of a split
  // bundle drain one step early in mandatory mode. A first group leaves EX2 in the skipped step,
  // so its entries are the ones still at zero, and they wait there while the pause marks that
  // the second group waits for a quotient.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        steps_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (step_i && steps_q[i] != STEPS_ELIGIBLE && !(pause_i && steps_q[i] == '0)) begin
          steps_q[i] <= steps_q[i] + 1'b1;
        end
      end
      for (int unsigned m = 0; m < NUM_MEM; m++) begin
        if (alloc_i[m]) begin
          steps_q[alloc_idx[m]] <= 2'(alloc_step_i);
        end
      end
    end
  end

  // Forwarding view with raw fields, device stores never forward
  for (genvar i = 0; i < ENTRIES; i++) begin : gen_view
    assign view_o[i].valid   = valid[i] && !device[i];
    assign view_o[i].waddr   = meta_q[i][MAX_WADDR_W-1:0];
    assign view_o[i].strb    = meta_q[i][MAX_WADDR_W+:BYTES];
    assign view_o[i].data_cw = data_q[i];
  end

  assign tail_o = tail[IDX_W-1:0];
  assign meta_err_o = |meta_fix;

  // Head, eligible on the fourth step counted from its EX2 leave
  // A device store waits for its fourth step too. In off mode that is the cycle after its
  // commit, and a split between the two then delays the store as it delays a drain.
  assign head_ready_o = valid[head_idx] && committed[head_idx] && !meta_fix[head_idx]
                     && steps_q[head_idx] == STEPS_ELIGIBLE;
  assign head_device_o = device[head_idx];
  assign head_lost_o = meta_fatal[head_idx];
  assign head_waddr_o = meta_q[head_idx][MAX_WADDR_W-1:0];
  assign head_strb_o = meta_q[head_idx][MAX_WADDR_W+:BYTES];
  assign head_meta_o = meta_q[head_idx];
  assign head_data_o = data_q[head_idx];
  assign head_size_o = kind[head_idx].size;
  assign head_machine_o = kind[head_idx].machine;

  // Stall issue while the stores that may still arrive could overflow
  assign demand = (CNT_W + 2)'(used) + (CNT_W + 2)'(inflight_i) + (CNT_W + 2)'(2 * NUM_MEM);
  assign stall_calc = demand > (CNT_W + 2)'(ENTRIES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_stall_q <= 1'b0;
    end else if (step_i) begin
      sb_stall_q <= stall_calc;
    end
  end

  assign sb_stall_o    = step_i ? stall_calc : sb_stall_q;
  assign empty_o       = ~|valid;
  assign uncommitted_o = |(valid & ~committed);

  `COR_ASSERT(no_overflow, used + num_alloc <= CNT_W'(ENTRIES) || flush_i)
  `COR_ASSERT(used_in_range, used <= CNT_W'(ENTRIES))
  `COR_ASSERT(pop_only_committed, pop_i |-> valid[head_idx] && committed[head_idx])
  `COR_ASSERT(commit_only_allocated, (cmt_d - head) <= (tail - head) || flush_i)
  `COR_ASSERT(flush_leaves_committed, flush_i |=> (valid & ~committed) == '0)
  `COR_ASSERT(no_alloc_on_flush, flush_i |-> alloc_i == '0)
  `COR_ASSERT(valid_matches_pointers, $countones(valid) == 32'(used))
  `COR_ASSERT_KNOWN(stall_known, sb_stall_o)
  `COR_ASSERT(head_ready_committed, head_ready_o |-> valid[head_idx] && committed[head_idx])
  `COR_ASSERT(flush_keeps_committed, flush_i |=> tail == $past(cmt_d) && cmt == $past(cmt_d))

  // Head entry as the drain sees it
`ifndef SYNTHESIS
  logic  head_valid;
  word_t head_addr;

  assign head_valid = valid[head_idx];
  assign head_addr  = cor_secded_pkg::secded39_check(head_meta_o).data;
`endif

  `COR_ASSERT(head_kept, $past(head_valid && !pop_i && !fix_i) |-> $stable(head_data_o) && $stable
                         (head_addr) && $stable({head_device_o, head_size_o, head_machine_o}))

endmodule
