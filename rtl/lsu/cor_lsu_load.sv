// Load path of one side of the memory pairs

module cor_lsu_load
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter  int unsigned NUM_MEM    = 2,
    parameter  int unsigned DTCM_BYTES = 256 * 1024,
    parameter  int unsigned SB_ENTRIES = 16,
    localparam int unsigned IDX_W      = $clog2(SB_ENTRIES)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // EX1 requests of this side and the shared bank grants
    input mem_req_t [NUM_MEM-1:0] ex1_req_i,
    // Slot 0's request, whose store merges into slot 1's load of the same group
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_req_t               ex1_slot0_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_MEM-1:0] ld_gnt_i,
    input logic                   hold_ex1_i,
    input logic                   kill_ex1_i,
    input logic                   hold_ex2_i,
    input logic                   kill_ex2_i,

    // Banks as read and written this cycle
    input logic   [NUM_BANKS-1:0] bank_req_i,
    input logic   [NUM_BANKS-1:0] bank_we_i,
    input waddr_t [NUM_BANKS-1:0] bank_waddr_i,
    input cw32_t  [NUM_BANKS-1:0] bank_wdata_i,
    input cw32_t  [NUM_BANKS-1:0] bank_rdata_i,

    // Store buffer
    input sb_view_t [SB_ENTRIES-1:0] sb_view_i,
    input logic     [     IDX_W-1:0] sb_tail_i,
    input logic                      sb_meta_err_i,

    // Local register window words held for EX2
    input cw32_t [NUM_MEM-1:0] window_rdata_i,

    // EX2 results
    output mem_rsp_t [NUM_MEM-1:0]            ex2_rsp_o,
    output logic     [NUM_MEM-1:0]            ld_wait_o,
    output logic     [NUM_MEM-1:0]            ld_pend_o,
    output logic     [NUM_MEM-1:0]            await_o,
    output logic     [NUM_MEM-1:0]            fwd_bad_o,
    output logic     [NUM_MEM-1:0][IDX_W-1:0] fwd_idx_o,
    output logic     [NUM_MEM-1:0]            ex2_load_o,
    output waddr_t   [NUM_MEM-1:0]            ex2_waddr_o,
    output cw32_t    [NUM_MEM-1:0]            ex2_image_o
);

  `include "cor_assert.svh"

  localparam int unsigned WADDR_W = $clog2(DTCM_BYTES / BYTES);

  // EX1 state
  waddr_t [NUM_MEM-1:0] ex1_waddr;
  logic [NUM_MEM-1:0] ex1_bank_load;
  logic ex1_leave;

  // EX2 register
  logic [NUM_MEM-1:0] ex2_valid_q;
  logic [NUM_MEM-1:0] ex2_load_q;
  logic [NUM_MEM-1:0] ex2_window_q;
  // Slot 0's store of the same group, read only with two memory ports
  /* verilator lint_off UNUSEDSIGNAL */
  logic ex2_slot0_store_q;
  mem_size_e ex2_slot0_size_q;
  logic [1:0] ex2_slot0_offset_q;
  waddr_t ex2_slot0_waddr_q;
  logic ex2_slot0_window_q;
  /* verilator lint_on UNUSEDSIGNAL */
  mem_size_e [NUM_MEM-1:0] ex2_size_q;
  logic [NUM_MEM-1:0][1:0] ex2_offset_q;
  waddr_t [NUM_MEM-1:0] ex2_waddr_q;
  word_t ex2_slot0_data_q;
  logic [NUM_MEM-1:0] ex2_read_q;
  logic [NUM_MEM-1:0] ex2_pend_q;
  cw32_t [NUM_MEM-1:0] ex2_cap_q;
  cw32_t [NUM_MEM-1:0] ex2_image;
  cw32_t [NUM_MEM-1:0] ex2_snooped;
  cw32_t [NUM_MEM-1:0] ex2_word_cw;
  logic [NUM_MEM-1:0] snoop_we_q;
  waddr_t [NUM_MEM-1:0] snoop_waddr_q;
  cw32_t [NUM_MEM-1:0] snoop_data_q;

  // Forwarding and merge
  strb_t [NUM_MEM-1:0] ld_strb;
  // Read only with two memory ports, where slot 0's store merges into slot 1's load
  /* verilator lint_off UNUSEDSIGNAL */
  strb_t slot0_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  strb_t [NUM_MEM-1:0] same_strb;
  strb_t [NUM_MEM-1:0] sb_strb;
  logic [NUM_MEM-1:0] fwd_hit;
  logic [NUM_MEM-1:0] fwd_partial;
  cw32_t [NUM_MEM-1:0] fwd_cw;
  logic [NUM_MEM-1:0] fwd_lost;

  // Snoop a bank write into a held load word
  // A load reads its bank once. While its group is held in EX2, every later write to that word
  // is copied into the held word, so the load sees the bank as it stands when the group moves on
  // without taking the bank again. The write of the load's bank is registered first and applied
  // in the next cycle, which keeps the bank grant off the path into the held word. A write and
  // the load's own read never share a cycle, because the bank has one port.

  // EX1

  for (genvar m = 0; m < NUM_MEM; m++) begin : gen_ex1
    assign ex1_waddr[m] = waddr_t'(ex1_req_i[m].addr[2+:WADDR_W]);
    assign ex1_bank_load[m] = ex1_req_i[m].valid && ex1_req_i[m].load && addr_region(
        ex1_req_i[m].addr
    ) != REGION_LRW;
  end

  assign ex1_leave = !hold_ex1_i && !kill_ex1_i;

  // EX2

  // Wait in EX2 for a bank that was not granted as the group left EX1
  // The load asks again from EX2 each step until granted, and its word arrives a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_pend_q <= '0;
    end else if (kill_ex2_i) begin
      ex2_pend_q <= '0;
    end else if (!hold_ex2_i) begin
      ex2_pend_q <= ex1_leave ? (ex1_bank_load & ~ld_gnt_i) : '0;
    end else begin
      ex2_pend_q <= ex2_pend_q & ~ld_gnt_i;
    end
  end

  assign ld_pend_o = ex2_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_valid_q <= '0;
      ex2_load_q <= '0;
      ex2_window_q <= '0;
      ex2_slot0_store_q <= 1'b0;
      ex2_slot0_window_q <= 1'b0;
      ex2_read_q <= '0;
    end else if (kill_ex2_i) begin
      ex2_valid_q <= '0;
      ex2_read_q <= '0;
      ex2_slot0_store_q <= 1'b0;
    end else if (!hold_ex2_i) begin
      ex2_slot0_store_q  <= ex1_leave && ex1_slot0_i.valid && ex1_slot0_i.store;
      ex2_slot0_window_q <= addr_region(ex1_slot0_i.addr) == REGION_LRW;
      for (int unsigned m = 0; m < NUM_MEM; m++) begin
        ex2_valid_q[m]  <= ex1_leave && ex1_req_i[m].valid;
        ex2_load_q[m]   <= ex1_req_i[m].load;
        ex2_window_q[m] <= addr_region(ex1_req_i[m].addr) == REGION_LRW;
        ex2_read_q[m]   <= ld_gnt_i[m];
      end
    end else begin
      ex2_read_q <= ex2_pend_q & ld_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_ex2_i) begin
      ex2_slot0_data_q   <= ex1_slot0_i.st_data;
      ex2_slot0_size_q   <= ex1_slot0_i.size;
      ex2_slot0_offset_q <= ex1_slot0_i.addr[1:0];
      ex2_slot0_waddr_q  <= waddr_t'(ex1_slot0_i.addr[2+:WADDR_W]);
    end
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (!hold_ex2_i) begin
        ex2_size_q[m]   <= ex1_req_i[m].size;
        ex2_offset_q[m] <= ex1_req_i[m].addr[1:0];
        ex2_waddr_q[m]  <= ex1_waddr[m];
      end
      ex2_cap_q[m] <= ex2_image[m];
      snoop_waddr_q[m] <= bank_waddr_i[ex2_waddr_q[m][BANK_W-1:0]];
      snoop_data_q[m] <= bank_wdata_i[ex2_waddr_q[m][BANK_W-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_we_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MEM; m++) begin
        snoop_we_q[m] <= bank_req_i[ex2_waddr_q[m][BANK_W-1:0]]
                         && bank_we_i[ex2_waddr_q[m][BANK_W-1:0]];
      end
    end
  end

  // Byte strobes, the same bundle's slot-0 store goes over a slot-1 load
  assign slot0_strb = ex2_slot0_store_q ? size_strb(ex2_slot0_size_q, ex2_slot0_offset_q) : '0;

  for (genvar m = 0; m < NUM_MEM; m++) begin : gen_ex2
    assign ld_strb[m] = (ex2_valid_q[m] && ex2_load_q[m]) ? size_strb(
        ex2_size_q[m], ex2_offset_q[m]
    ) : '0;

    if (m == 1) begin : gen_same
      assign same_strb[m] = (ex2_slot0_waddr_q == ex2_waddr_q[1]
                             && ex2_slot0_window_q == ex2_window_q[1])
                          ? (slot0_strb & ld_strb[1]) : '0;
    end else begin : gen_first
      assign same_strb[m] = '0;
    end
    assign sb_strb[m] = ex2_window_q[m] ? '0 : ld_strb[m] & ~same_strb[m];

    assign ex2_snooped[m] = (snoop_we_q[m] && snoop_waddr_q[m] == ex2_waddr_q[m])
                          ? snoop_data_q[m] : ex2_cap_q[m];
    assign ex2_image[m] = ex2_read_q[m] ? bank_rdata_i[ex2_waddr_q[m][BANK_W-1:0]]
                                        : ex2_snooped[m];

    // Fold the address into a window word, so it checks like a bank word
    assign ex2_word_cw[m] = ex2_window_q[m] ? {
      window_rdata_i[m][CW32_W-1:XLEN] ^ cor_secded_pkg::dtcm_addr_parity(
        ex2_waddr_q[m]
    ), window_rdata_i[m][XLEN-1:0]} : ex2_image[m];

    cor_lsu_forward #(
        .ENTRIES(SB_ENTRIES)
    ) u_forward (
        .view_i   (sb_view_i),
        .tail_i   (sb_tail_i),
        .valid_i  (sb_strb[m] != '0),
        .waddr_i  (ex2_waddr_q[m]),
        .strb_i   (sb_strb[m]),
        .hit_o    (fwd_hit[m]),
        .partial_o(fwd_partial[m]),
        .idx_o    (fwd_idx_o[m]),
        .data_cw_o(fwd_cw[m])
    );

    // Check the forwarded entry beside the merge
    // Only the flags of the check are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    cor_secded_pkg::secded32_res_t fwd_res;
    /* verilator lint_on UNUSEDSIGNAL */
    logic fwd_err;
    logic fwd_fatal;
    assign fwd_res      = cor_secded_pkg::secded39_check(fwd_cw[m]);
    assign fwd_err      = fwd_res.err;
    assign fwd_fatal    = fwd_res.fatal;
    assign fwd_bad_o[m] = fwd_hit[m] && !fwd_partial[m] && (fwd_err || fwd_fatal);
    assign fwd_lost[m]  = fwd_hit[m] && !fwd_partial[m] && fwd_fatal;

    // Load word
    word_t merged;
    assign merged = merge_bytes(
        merge_bytes(
            ex2_word_cw[m][XLEN-1:0], fwd_cw[m][XLEN-1:0], fwd_hit[m] ? sb_strb[m] : '0
        ),
        ex2_slot0_data_q,
        same_strb[m]
    );

    assign ld_wait_o[m] = ex2_valid_q[m] && ex2_load_q[m] && (fwd_partial[m] || sb_meta_err_i);
    assign await_o[m] = ex2_valid_q[m] && ex2_load_q[m] && fwd_partial[m];

    // Return zero without a load, so that both lanes of a faulting load see the same word
    always_comb begin
      ex2_rsp_o[m]           = '0;
      ex2_rsp_o[m].exc_cause = EXC_LOAD_ACCESS;
      if (ex2_valid_q[m] && ex2_load_q[m]) begin
        ex2_rsp_o[m].valid     = 1'b1;
        ex2_rsp_o[m].bank_cw   = ex2_word_cw[m];
        ex2_rsp_o[m].word      = merged;
        ex2_rsp_o[m].fwd_err   = fwd_bad_o[m];
        ex2_rsp_o[m].exc_valid = fwd_lost[m];
      end
    end
  end

  assign ex2_load_o  = ex2_valid_q & ex2_load_q & ~ex2_window_q;
  assign ex2_waddr_o = ex2_waddr_q;
  assign ex2_image_o = ex2_word_cw;

  `COR_ASSERT(no_read_when_killed, kill_ex2_i |=> ex2_valid_q == '0)
  `COR_ASSERT(pending_load_in_ex2, |ex2_pend_q |-> |(ex2_valid_q & ex2_load_q))
  `COR_ASSERT(pending_load_holds_ex2, |ex2_pend_q |-> hold_ex2_i || kill_ex2_i)

endmodule
