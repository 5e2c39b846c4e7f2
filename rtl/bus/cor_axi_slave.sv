// AXI4 slave for DMA into the TCMs

`include "cor_assert.svh"

module cor_axi_slave
  import cor_pkg::*;
  import cor_bus_pkg::*;
#(
    parameter int unsigned ID_W = 4,
    parameter int unsigned ITCM_BYTES = 128 * 1024,
    parameter int unsigned DTCM_BYTES = 256 * 1024,
    parameter int unsigned W_DEPTH = 2,
    parameter int unsigned INFLIGHT = 4,
    parameter int unsigned B_DEPTH = 4,
    parameter int unsigned R_DEPTH = 4
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic raw_rst_ni,
    input logic bus_block_i,
    input logic core_live_i,

    // Write address
    input  logic [      ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,

    // Write data
    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [AXI_STRB_W-1:0] wstrb_i,
    input  logic                  wlast_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,

    // Write response
    output logic [ID_W-1:0] bid_o,
    output logic [     1:0] bresp_o,
    output logic            bvalid_o,
    input  logic            bready_i,

    // Read address
    input  logic [      ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,

    // Read data
    output logic [      ID_W-1:0] rid_o,
    output logic [AXI_DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i,

    // Beat ports of the ITCM and the DTCM
    output logic      [NUM_DMA_TCMS-1:0] beat_valid_o,
    output dma_beat_t [NUM_DMA_TCMS-1:0] beat_o,
    input  logic      [NUM_DMA_TCMS-1:0] beat_ready_i,
    input  logic      [NUM_DMA_TCMS-1:0] done_valid_i,
    input  dma_done_t [NUM_DMA_TCMS-1:0] done_i,
    input  logic      [NUM_DMA_TCMS-1:0] idle_i
);

  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT + 1);
  localparam int unsigned W_CNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned B_CNT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned R_CNT_W = $clog2(R_DEPTH + 1);
  localparam int unsigned PAGE_BITS = 12;

  typedef logic [ID_W-1:0] id_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;

  // Burst being taken on one channel
  typedef struct packed {
    id_t id;
    word_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [7:0] count;
    logic tcm;
    logic [1:0] resp;
  } burst_t;

  // Write beat waiting for its TCM, with parity over its routing fields
  typedef struct packed {
    id_t id;
    logic last;
    logic tcm;
    logic [1:0] resp;
    logic par;
    dma_beat_t beat;
  } wbeat_t;

  typedef struct packed {
    id_t  id;
    logic last;
  } wtag_t;

  typedef struct packed {
    id_t id;
    logic [1:0] resp;
  } bresp_t;

  // Read beat, its data held as codewords until it leaves
  typedef struct packed {
    id_t id;
    logic [1:0] resp;
    logic last;
    cw32_t [BEAT_WORDS-1:0] data_cw;
  } rbeat_t;

  // The helpers take whole records and read only some of their fields.
  /* verilator lint_off UNUSEDSIGNAL */

  // Byte lanes one transfer of a burst uses, from its address to the end of its aligned size
  function automatic logic [AXI_STRB_W-1:0] lane_mask(word_t addr, logic [2:0] size);
    logic [  BEAT_SHIFT:0] bytes;
    logic [BEAT_SHIFT-1:0] aligned;
    logic [  AXI_STRB_W:0] ones;
    logic [AXI_STRB_W-1:0] from_start;
    bytes = (BEAT_SHIFT + 1)'(1) << size;
    aligned = addr[BEAT_SHIFT-1:0] & ~(bytes[BEAT_SHIFT-1:0] - 1'b1);
    ones = ((AXI_STRB_W + 1)'(1) << bytes) - 1'b1;
    from_start = ~((AXI_STRB_W'(1) << addr[BEAT_SHIFT-1:0]) - 1'b1);
    return (AXI_STRB_W'(ones) << aligned) & from_start;
  endfunction

  // Address of the next transfer, kept inside the 4 KiB page
  function automatic word_t next_addr(burst_t burst);
    logic [PAGE_BITS-1:0] bytes;
    logic [PAGE_BITS-1:0] aligned;
    logic [PAGE_BITS-1:0] wrap_mask;
    logic [PAGE_BITS-1:0] incr;
    bytes = PAGE_BITS'(1) << burst.size;
    aligned = burst.addr[PAGE_BITS-1:0] & ~(bytes - 1'b1);
    wrap_mask = ((PAGE_BITS'(burst.len) + 1'b1) << burst.size) - 1'b1;
    incr = aligned + bytes;
    unique case (burst.burst)
      BURST_FIXED: return burst.addr;
      BURST_WRAP:
      return {
        burst.addr[XLEN-1:PAGE_BITS], (burst.addr[PAGE_BITS-1:0] & ~wrap_mask) | (incr & wrap_mask)
      };
      default: return {burst.addr[XLEN-1:PAGE_BITS], incr};
    endcase
  endfunction

  // Open a burst on the TCM its first address selects
  function automatic burst_t open_burst(id_t id, word_t addr, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst);
    burst_t  open;
    region_e region;
    open.id = id;
    open.addr = addr;
    open.len = len;
    open.size = size;
    open.burst = burst;
    open.count = '0;
    region = addr_region(addr);
    open.tcm = region == REGION_DTCM;
    open.resp = RESP_OKAY;
    if (region != REGION_ITCM && region != REGION_DTCM) begin
      open.resp = RESP_DECERR;
    end else if (size > 3'(AXI_SIZE_MAX) || burst == 2'b11) begin
      open.resp = RESP_SLVERR;
    end
    return open;
  endfunction

  // Check that a transfer lies inside its TCM
  function automatic logic in_tcm(word_t addr, logic tcm);
    word_t offset;
    offset = XLEN'(addr[TCM_APERTURE_BITS-1:0]);
    return tcm ? offset < XLEN'(DTCM_BYTES) : offset < XLEN'(ITCM_BYTES);
  endfunction

  function automatic logic wbeat_parity(wbeat_t entry);
    return ^{entry.id, entry.last, entry.tcm, entry.resp};
  endfunction

  // Response of one transfer before it reaches a TCM
  function automatic logic [1:0] transfer_resp(burst_t burst, logic live);
    if (burst.resp != RESP_OKAY) begin
      return burst.resp;
    end
    if (!in_tcm(burst.addr, burst.tcm)) begin
      return RESP_DECERR;
    end
    return live ? RESP_OKAY : RESP_SLVERR;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Write channel
  burst_t aw_q;
  burst_t aw_d;
  logic aw_open_q;
  logic aw_open_d;
  logic aw_take;
  logic w_take;
  wbeat_t w_entry;
  logic [AXI_STRB_W-1:0] w_strb;

  wbeat_t wq_head;
  logic wq_valid;
  logic wq_full;
  logic wq_pop;
  logic [W_CNT_W-1:0] wq_count;
  logic [W_CNT_W-1:0] stale_q;
  logic [W_CNT_W-1:0] stale_d;
  logic w_tcm_d;
  logic w_lost_d;
  logic wq_drop;
  logic wq_bad;
  logic w_want;
  logic w_issue;
  logic w_discard;

  wtag_t wtag_head;
  logic wtag_valid;
  logic wtag_full;
  logic wtag_pop;
  inflight_t w_inflight;
  logic w_tcm_q;
  logic w_lost_q;
  logic w_done;

  logic w_complete;
  logic [1:0] w_complete_resp;
  id_t w_complete_id;
  logic w_complete_last;
  logic [1:0] resp_acc_q;
  logic [1:0] resp_acc_d;

  bresp_t b_head;
  logic b_valid;
  logic b_full;
  logic b_push;
  logic [B_CNT_W-1:0] b_count;

  // Read channel
  burst_t ar_q;
  burst_t ar_d;
  logic ar_open_q;
  logic ar_open_d;
  logic ar_take;
  logic ar_issued_q;
  logic ar_issued_d;
  logic [7:0] r_pushed_q;
  logic [7:0] r_pushed_d;
  logic [1:0] r_beat_resp;
  logic r_want;
  logic r_issue;
  logic r_error;
  inflight_t r_inflight_q;
  inflight_t r_inflight_d;
  logic r_lost_q;
  logic r_lost_d;
  logic r_done;
  logic r_push;
  rbeat_t r_entry;
  rbeat_t r_head;
  logic r_valid;
  logic r_full;
  logic [R_CNT_W-1:0] r_count;
  logic r_room;

  logic [AXI_STRB_W-1:0] r_lanes;
  logic [NUM_DMA_TCMS-1:0] prio_write_q;
  logic [NUM_DMA_TCMS-1:0] w_gnt;
  logic [NUM_DMA_TCMS-1:0] r_gnt;

  // After a bus reset, wait until the TCM ports have finished the beats they still hold
  // The flag is held three times, because a flip into the flush would drop the completions of
  // beats in flight and leave their bursts open.
  logic flush_q;
  logic [NUM_DMA_TCMS-1:0] done_valid;

  cor_tmr_hold #(
      .WIDTH(1),
      .RESET(1'b1)
  ) u_flush (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (&idle_i),
      .d_i   (1'b0),
      .q_o   (flush_q)
  );

  assign done_valid = flush_q ? '0 : done_valid_i;

  // Take a write burst once the previous one has all its data, and nothing in the cycle before
  // the bus reset. Every READY drops with the reset pin, like the VALIDs, so a master that is
  // cut by the pin completes no handshake in the edges before the synchronized reset.
  assign awready_o = !aw_open_q && !flush_q && !bus_block_i && raw_rst_ni;
  assign aw_take = awvalid_i && awready_o;

  // Take write data into the beat queue
  assign wready_o = aw_open_q && !wq_full && !bus_block_i && raw_rst_ni;
  assign w_take = wvalid_i && wready_o;
  assign w_strb = wstrb_i & lane_mask(aw_q.addr, aw_q.size);

  // Encode the data with the DTCM fold of the burst address, which the DTCM never recomputes
  // from its bank address
  always_comb begin
    cor_secded_pkg::dtcm_addr_t word_addr;
    w_entry                = '0;
    w_entry.id             = aw_q.id;
    w_entry.last           = wlast_i;
    w_entry.tcm            = aw_q.tcm;
    w_entry.resp           = transfer_resp(aw_q, core_live_i);
    w_entry.beat.write     = 1'b1;
    w_entry.beat.addr      = aw_q.addr[TCM_APERTURE_BITS-1:BEAT_SHIFT];
    w_entry.beat.fold_addr = aw_q.addr[TCM_APERTURE_BITS-1:BEAT_SHIFT];
    for (int unsigned k = 0; k < BEAT_WORDS; k++) begin
      word_addr = cor_secded_pkg::dtcm_addr_t'({
        aw_q.addr[TCM_APERTURE_BITS-1:BEAT_SHIFT], $clog2(BEAT_WORDS)'(k)
      });
      w_entry.beat.words[k] = |w_strb[4*k+:4];
      w_entry.beat.wstrb[k] = w_strb[4*k+:4];
      w_entry.beat.wdata[k] = aw_q.tcm ?
          cor_secded_pkg::dtcm_encode(wdata_i[XLEN*k+:XLEN], word_addr) :
          cor_secded_pkg::secded39_encode(wdata_i[XLEN*k+:XLEN]);
    end
    w_entry.beat.par = dma_beat_parity(w_entry.beat);
    w_entry.par      = wbeat_parity(w_entry);
  end

  // Poison the rest of an open burst once the core side goes down. The burst ends on WLAST
  // rather than on its count, so the rest of a burst's data never opens the next one.
  always_comb begin
    aw_d = aw_q;
    aw_open_d = aw_open_q;
    if (aw_take) begin
      aw_d = open_burst(awid_i, awaddr_i, awlen_i, awsize_i, awburst_i);
      aw_open_d = 1'b1;
    end else if (w_take) begin
      aw_d.addr  = next_addr(aw_q);
      aw_d.count = aw_q.count + 1'b1;
      aw_open_d  = !wlast_i;
    end
    if (aw_open_q && !core_live_i && aw_q.resp == RESP_OKAY) begin
      aw_d.resp = RESP_SLVERR;
    end
  end

  // Hold the burst state three times, because its ID and length decide BID, RID and RLAST
  cor_tmr_hold #(
      .WIDTH($bits(burst_t))
  ) u_aw (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (aw_d),
      .q_o   (aw_q)
  );

  cor_tmr_hold u_aw_open (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (aw_open_d),
      .q_o   (aw_open_q)
  );

  // Vote the ID and last flag of each beat, which a beat that fails parity still needs for its
  // response
  cor_dma_fifo #(
      .DEPTH (W_DEPTH),
      .T     (wbeat_t),
      .VOTE_W(ID_W + 1)
  ) u_wq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_take),
      .data_i (w_entry),
      .full_o (wq_full),
      .pop_i  (wq_pop),
      .data_o (wq_head),
      .valid_o(wq_valid),
      .count_o(wq_count)
  );

  // Beats queued while the core side was down are dropped, and so is a beat that fails parity
  assign wq_drop = stale_q != '0 || !core_live_i;
  assign wq_bad = wbeat_parity(
      wq_head
  ) != wq_head.par || dma_beat_parity(
      wq_head.beat
  ) != wq_head.beat.par;

  always_comb begin
    stale_d = stale_q;
    if (!core_live_i) begin
      stale_d = wq_count + W_CNT_W'(w_take) - W_CNT_W'(wq_pop);
    end else if (wq_pop && stale_q != '0) begin
      stale_d = stale_q - 1'b1;
    end
  end

  // Keep completions in order: one TCM at a time, errors after the beats ahead of them
  assign w_want = wq_valid && !wq_drop && !wq_bad && wq_head.resp == RESP_OKAY && !w_lost_q
                  && !bus_block_i
                  && (w_inflight == '0 || w_tcm_q == wq_head.tcm) && !wtag_full
                  && inflight_t'(b_count) + w_inflight < inflight_t'(B_DEPTH);
  assign w_issue = w_want && w_gnt[wq_head.tcm] && beat_ready_i[wq_head.tcm];
  assign w_discard = wq_valid && (wq_drop || wq_bad || wq_head.resp != RESP_OKAY) && w_inflight == '0
                     && !w_lost_q && !b_full;
  assign wq_pop = w_issue || w_discard;

  cor_dma_fifo #(
      .DEPTH (INFLIGHT),
      .T     (wtag_t),
      .VOTE_W($bits(wtag_t))
  ) u_wtag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_issue),
      .data_i ('{id: wq_head.id, last: wq_head.last}),
      .full_o (wtag_full),
      .pop_i  (wtag_pop),
      .data_o (wtag_head),
      .valid_o(wtag_valid),
      .count_o(w_inflight)
  );

  assign w_done   = done_valid[w_tcm_q] && done_i[w_tcm_q].write;
  assign wtag_pop = w_done || (w_lost_q && wtag_valid);

  assign w_tcm_d  = w_issue ? wq_head.tcm : w_tcm_q;
  assign w_lost_d = (w_lost_q || !core_live_i) && w_inflight > inflight_t'(wtag_pop);

  // Hold the write bookkeeping three times
  cor_tmr_hold #(
      .WIDTH(2 + W_CNT_W)
  ) u_w_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({w_tcm_d, w_lost_d, stale_d}),
      .q_o   ({w_tcm_q, w_lost_q, stale_q})
  );

  // Collect the response of each burst from its beats
  always_comb begin
    w_complete      = 1'b0;
    w_complete_resp = RESP_OKAY;
    w_complete_id   = wtag_head.id;
    w_complete_last = wtag_head.last;
    if (w_discard) begin
      w_complete      = 1'b1;
      w_complete_resp = (wq_head.resp != RESP_OKAY && !wq_bad) ? wq_head.resp : RESP_SLVERR;
      w_complete_id   = wq_head.id;
      w_complete_last = wq_head.last;
    end else if (wtag_pop) begin
      w_complete      = 1'b1;
      w_complete_resp = (w_lost_q || done_i[w_tcm_q].err) ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign resp_acc_d = resp_worse(resp_acc_q, w_complete_resp);
  assign b_push = w_complete && w_complete_last;

  cor_tmr_hold #(
      .WIDTH(2),
      .RESET(RESP_OKAY)
  ) u_resp_acc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (w_complete),
      .d_i   (w_complete_last ? RESP_OKAY : resp_acc_d),
      .q_o   (resp_acc_q)
  );

  cor_dma_fifo #(
      .DEPTH (B_DEPTH),
      .T     (bresp_t),
      .VOTE_W($bits(bresp_t))
  ) u_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_push),
      .data_i ('{id: w_complete_id, resp: resp_acc_d}),
      .full_o (b_full),
      .pop_i  (bvalid_o && bready_i),
      .data_o (b_head),
      .valid_o(b_valid),
      .count_o(b_count)
  );

  // Force the valid low from the reset pin itself
  assign bvalid_o = b_valid && raw_rst_ni;
  assign bid_o = b_head.id;
  assign bresp_o = b_head.resp;

  // Take a read burst once the previous one has returned all its beats
  assign arready_o = !ar_open_q && !flush_q && !bus_block_i && raw_rst_ni;
  assign ar_take = arvalid_i && arready_o;

  // Issue reads only with room for their data
  assign r_room = R_CNT_W'(r_count) + R_CNT_W'(r_inflight_q) < R_CNT_W'(R_DEPTH) && !r_full;
  assign r_beat_resp = transfer_resp(ar_q, core_live_i);
  assign r_want = ar_open_q && !ar_issued_q && r_room && !r_lost_q && !bus_block_i;
  assign r_issue = r_want && r_beat_resp == RESP_OKAY && r_gnt[ar_q.tcm] && beat_ready_i[ar_q.tcm];
  assign r_error = r_want && r_beat_resp != RESP_OKAY && r_inflight_q == '0;

  assign r_done = done_valid[ar_q.tcm] && !done_i[ar_q.tcm].write;
  assign r_push = r_done || r_error || (r_lost_q && r_inflight_q != '0);

  always_comb begin
    r_entry = '0;
    r_entry.id   = ar_q.id;
    r_entry.last = r_pushed_q == ar_q.len;
    if (r_done) begin
      r_entry.resp = done_i[ar_q.tcm].err ? RESP_SLVERR : RESP_OKAY;
      for (int unsigned k = 0; k < BEAT_WORDS; k++) begin
        r_entry.data_cw[k] = cor_secded_pkg::secded39_encode(done_i[ar_q.tcm].rdata[XLEN*k+:XLEN]);
      end
    end else if (r_error) begin
      r_entry.resp = r_beat_resp;
    end else begin
      r_entry.resp = RESP_SLVERR;
    end
  end

  always_comb begin
    ar_d = ar_q;
    ar_open_d = ar_open_q;
    if (ar_take) begin
      ar_d = open_burst(arid_i, araddr_i, arlen_i, arsize_i, arburst_i);
      ar_open_d = 1'b1;
    end else begin
      if (r_issue || r_error) begin
        ar_d.addr  = next_addr(ar_q);
        ar_d.count = ar_q.count + 1'b1;
      end
      if (r_push && r_entry.last) begin
        ar_open_d = 1'b0;
      end
    end
    if (ar_open_q && !core_live_i && ar_q.resp == RESP_OKAY) begin
      ar_d.resp = RESP_SLVERR;
    end
  end

  cor_tmr_hold u_ar_open (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (ar_open_d),
      .q_o   (ar_open_q)
  );

  // Count the read beats
  always_comb begin
    ar_issued_d = ar_issued_q;
    r_pushed_d  = r_pushed_q;
    if (ar_take) begin
      ar_issued_d = 1'b0;
      r_pushed_d  = '0;
    end else begin
      if ((r_issue || r_error) && ar_q.count == ar_q.len) begin
        ar_issued_d = 1'b1;
      end
      if (r_push) begin
        r_pushed_d = r_pushed_q + 1'b1;
      end
    end
  end

  assign r_inflight_d = r_inflight_q + inflight_t'(r_issue)
                        - inflight_t'(r_done || (r_lost_q && r_inflight_q != '0));
  assign r_lost_d = (r_lost_q || !core_live_i)
                    && r_inflight_q > inflight_t'(r_done || (r_lost_q && r_inflight_q != '0));

  // Hold the read burst and its counts three times
  cor_tmr_hold #(
      .WIDTH($bits(burst_t) + 1 + 8 + INFLIGHT_W + 1)
  ) u_r_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({ar_d, ar_issued_d, r_pushed_d, r_inflight_d, r_lost_d}),
      .q_o   ({ar_q, ar_issued_q, r_pushed_q, r_inflight_q, r_lost_q})
  );

  cor_dma_fifo #(
      .DEPTH (R_DEPTH),
      .T     (rbeat_t),
      .VOTE_W(ID_W + 3)
  ) u_r (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r_push),
      .data_i (r_entry),
      .full_o (r_full),
      .pop_i  (rvalid_o && rready_i),
      .data_o (r_head),
      .valid_o(r_valid),
      .count_o(r_count)
  );

  assign rvalid_o = r_valid && raw_rst_ni;
  assign rid_o    = r_head.id;
  assign rresp_o  = r_head.resp;
  assign rlast_o  = r_head.last;

  // Correct the read data on its way out
  for (genvar k = 0; k < BEAT_WORDS; k++) begin : g_rdata
    // A corrected or uncorrectable word needs no flag here, the response is already queued
    /* verilator lint_off UNUSEDSIGNAL */
    cor_secded_pkg::secded32_res_t word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign word = cor_secded_pkg::secded39_check(r_head.data_cw[k]);
    assign rdata_o[XLEN*k+:XLEN] = word.data;
  end

  assign r_lanes = lane_mask(ar_q.addr, ar_q.size);

  // Share each TCM port between the channels, turn about when both want it
  for (genvar tcm = 0; tcm < NUM_DMA_TCMS; tcm++) begin : g_port
    logic w_wants;
    logic r_wants;

    assign w_wants = w_want && wq_head.tcm == 1'(tcm);
    assign r_wants = r_want && r_beat_resp == RESP_OKAY && ar_q.tcm == 1'(tcm);
    assign w_gnt[tcm] = w_wants && (!r_wants || prio_write_q[tcm]);
    assign r_gnt[tcm] = r_wants && (!w_wants || !prio_write_q[tcm]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prio_write_q[tcm] <= 1'b0;
      end else if (w_wants && r_wants && beat_ready_i[tcm]) begin
        prio_write_q[tcm] <= !prio_write_q[tcm];
      end
    end

    `COR_ASSERT(write_done_on_channel, done_valid[tcm] && done_i[tcm].write |-> w_tcm_q == 1'(tcm))
    `COR_ASSERT(read_done_on_channel, done_valid[tcm] && !done_i[tcm].write |-> ar_q.tcm == 1'(tcm))

    always_comb begin
      beat_valid_o[tcm] = w_gnt[tcm] || r_gnt[tcm];
      beat_o[tcm] = wq_head.beat;
      if (r_gnt[tcm]) begin
        beat_o[tcm] = '0;
        beat_o[tcm].addr = ar_q.addr[TCM_APERTURE_BITS-1:BEAT_SHIFT];
        beat_o[tcm].fold_addr = ar_q.addr[TCM_APERTURE_BITS-1:BEAT_SHIFT];
        for (int unsigned k = 0; k < BEAT_WORDS; k++) begin
          beat_o[tcm].words[k] = |r_lanes[4*k+:4];
        end
        beat_o[tcm].par = dma_beat_parity(beat_o[tcm]);
      end
    end
  end

  // Protocol on the port
  // A handshake cut by the reset pin is legal, so these checks stop at the pin rather than at
  // the synchronized reset two or three edges later.
  `COR_ASSERT(aw_held, awvalid_i && !awready_o |=> awvalid_i && $stable
                       ({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}), clk_i,
              rst_ni && raw_rst_ni)
  `COR_ASSERT(w_held, wvalid_i && !wready_o |=> wvalid_i && $stable({wdata_i, wstrb_i, wlast_i}),
              clk_i, rst_ni && raw_rst_ni)
  `COR_ASSERT(ar_held, arvalid_i && !arready_o |=> arvalid_i && $stable
                       ({arid_i, araddr_i, arlen_i, arsize_i, arburst_i}), clk_i,
              rst_ni && raw_rst_ni)
  `COR_ASSERT(b_held, bvalid_o && !bready_i |=> bvalid_o && $stable({bid_o, bresp_o}), clk_i,
              rst_ni && raw_rst_ni)
  `COR_ASSERT(r_held, rvalid_o && !rready_i |=> rvalid_o && $stable
                      ({rid_o, rresp_o, rlast_o, rdata_o}), clk_i, rst_ni && raw_rst_ni)
  `COR_ASSERT(wlast_counts_beats, w_take |-> wlast_i == (aw_q.count == aw_q.len))
  `COR_ASSERT(wrap_length,
              aw_take && awburst_i == BURST_WRAP |-> awlen_i inside {8'd1, 8'd3, 8'd7, 8'd15})
  `COR_ASSERT(rlast_counts_beats, r_push |-> r_entry.last == (r_pushed_q == ar_q.len))

  // Completions keep to the beats handed out
  `COR_ASSERT(write_done_expected, w_done |-> wtag_valid && !w_lost_q)
  `COR_ASSERT(read_done_expected, r_done |-> r_inflight_q != '0 && !r_lost_q)
  `COR_ASSERT(read_room, r_push |-> !r_full)
  `COR_ASSERT(b_room, b_push |-> !b_full)
  `COR_ASSERT(one_issue_per_port, !(w_issue && r_issue && wq_head.tcm == ar_q.tcm))
  `COR_ASSERT(nothing_taken_when_blocked,
              bus_block_i |-> !(awready_o || wready_o || arready_o || (|beat_valid_o)))

  // One burst open per direction, and reads in flight within the response buffer
  `COR_ASSERT(one_write_burst, aw_take |-> !aw_open_q)
  `COR_ASSERT(one_read_burst, arvalid_i && arready_o |-> !ar_open_q)
  `COR_ASSERT(reads_in_flight_bounded, 32'(r_inflight_q) + 32'(r_count) <= R_DEPTH)
  `COR_ASSERT(no_b_before_last_beat, b_push |-> w_complete_last)
  `COR_ASSERT_KNOWN(valids_known, {awready_o, wready_o, bvalid_o, arready_o, rvalid_o})

  // Check the pin-forced outputs on the falling edge, because the pin may change with the
  // rising edge and the sampled values would then mix the two sides of the change
  `COR_ASSERT_NORESET(valids_low_at_pin, !raw_rst_ni |-> !(bvalid_o || rvalid_o), !clk_i)
  `COR_ASSERT_NORESET(nothing_taken_at_pin, !raw_rst_ni |-> !(awready_o || wready_o || arready_o),
                      !clk_i)
  `COR_ASSERT_KNOWN(requests_known, {awvalid_i, wvalid_i, arvalid_i, bready_i, rready_i}, clk_i,
                    rst_ni && raw_rst_ni)

  // Count the responses owed: one B per write burst, and each read burst's beats
`ifndef SYNTHESIS
  logic [ 7:0] b_owed_q;
  logic [ 7:0] r_bursts_q;
  logic [11:0] r_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_owed_q   <= '0;
      r_bursts_q <= '0;
      r_beats_q  <= '0;
    end else begin
      b_owed_q   <= b_owed_q + 8'(w_take && wlast_i) - 8'(bvalid_o && bready_i);
      r_bursts_q <= r_bursts_q + 8'(ar_take) - 8'(rvalid_o && rready_i && rlast_o);
      r_beats_q  <= r_beats_q + (ar_take ? 12'(arlen_i) + 12'd1 : 12'd0)
                    - 12'(rvalid_o && rready_i);
    end
  end
`endif

  `COR_ASSERT(b_once, bvalid_o |-> b_owed_q != '0, clk_i, rst_ni && raw_rst_ni)
  `COR_ASSERT(r_once, rvalid_o |-> r_beats_q != '0 && r_bursts_q != '0, clk_i, rst_ni && raw_rst_ni)

endmodule
