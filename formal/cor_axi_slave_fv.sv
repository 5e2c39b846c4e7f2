// AXI slave proof harness

module cor_axi_slave_fv
  import cor_pkg::*;
  import cor_bus_pkg::*;
#(
    parameter  int unsigned ID_W     = 2,
    parameter  int unsigned LEN_W    = 2,
    parameter  int unsigned DATA_W   = 2,
    parameter  int unsigned ADDR_W   = 22,
    localparam int unsigned W_DEPTH  = 2,
    localparam int unsigned INFLIGHT = 2,
    localparam int unsigned B_DEPTH  = 2,
    localparam int unsigned R_DEPTH  = 2,
    localparam int unsigned QUEUE    = 8,
    localparam int unsigned QUEUE_W  = $clog2(QUEUE + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic core_live_i,

    input logic [      ID_W-1:0] awid_i,
    input logic [    ADDR_W-1:0] awaddr_i,
    input logic [           7:0] awlen_i,
    input logic [           2:0] awsize_i,
    input logic [           1:0] awburst_i,
    input logic                  awvalid_i,
    input logic [    DATA_W-1:0] wdata_i,
    input logic [AXI_STRB_W-1:0] wstrb_i,
    input logic                  wlast_i,
    input logic                  wvalid_i,
    input logic                  bready_i,
    input logic [      ID_W-1:0] arid_i,
    input logic [    ADDR_W-1:0] araddr_i,
    input logic [           7:0] arlen_i,
    input logic [           2:0] arsize_i,
    input logic [           1:0] arburst_i,
    input logic                  arvalid_i,
    input logic                  rready_i,

    input logic [NUM_DMA_TCMS-1:0]             beat_ready_i,
    input logic [NUM_DMA_TCMS-1:0]             done_valid_i,
    input logic [NUM_DMA_TCMS-1:0]             done_write_i,
    input logic [NUM_DMA_TCMS-1:0]             done_err_i,
    input logic [NUM_DMA_TCMS-1:0][DATA_W-1:0] done_rdata_i,
    input logic [NUM_DMA_TCMS-1:0]             idle_i
);

  logic                         awready;
  logic                         wready;
  logic      [        ID_W-1:0] bid;
  logic      [             1:0] bresp;
  logic                         bvalid;
  logic                         arready;
  logic      [        ID_W-1:0] rid;
  logic      [  AXI_DATA_W-1:0] rdata;
  logic      [             1:0] rresp;
  logic                         rlast;
  logic                         rvalid;
  logic      [NUM_DMA_TCMS-1:0] beat_valid;
  dma_beat_t [NUM_DMA_TCMS-1:0] beat;

  // Narrow addresses and data: the address reaches the TCM apertures and the region above them,
  // and no property depends on a data value beyond its stability
  dma_done_t [NUM_DMA_TCMS-1:0] done;

  always_comb begin
    for (int unsigned tcm = 0; tcm < NUM_DMA_TCMS; tcm++) begin
      done[tcm].write = done_write_i[tcm];
      done[tcm].err   = done_err_i[tcm];
      done[tcm].rdata = AXI_DATA_W'(done_rdata_i[tcm]);
    end
  end

  cor_axi_slave #(
      .ID_W    (ID_W),
      .W_DEPTH (W_DEPTH),
      .INFLIGHT(INFLIGHT),
      .B_DEPTH (B_DEPTH),
      .R_DEPTH (R_DEPTH)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raw_rst_ni  (rst_ni),
      .bus_block_i (1'b0),
      .core_live_i (core_live_i),
      .awid_i      (awid_i),
      .awaddr_i    (AXI_ADDR_W'(awaddr_i)),
      .awlen_i     (awlen_i),
      .awsize_i    (awsize_i),
      .awburst_i   (awburst_i),
      .awvalid_i   (awvalid_i),
      .awready_o   (awready),
      .wdata_i     (AXI_DATA_W'(wdata_i)),
      .wstrb_i     (wstrb_i),
      .wlast_i     (wlast_i),
      .wvalid_i    (wvalid_i),
      .wready_o    (wready),
      .bid_o       (bid),
      .bresp_o     (bresp),
      .bvalid_o    (bvalid),
      .bready_i    (bready_i),
      .arid_i      (arid_i),
      .araddr_i    (AXI_ADDR_W'(araddr_i)),
      .arlen_i     (arlen_i),
      .arsize_i    (arsize_i),
      .arburst_i   (arburst_i),
      .arvalid_i   (arvalid_i),
      .arready_o   (arready),
      .rid_o       (rid),
      .rdata_o     (rdata),
      .rresp_o     (rresp),
      .rlast_o     (rlast),
      .rvalid_o    (rvalid),
      .rready_i    (rready_i),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .beat_ready_i(beat_ready_i),
      .done_valid_i(done_valid_i),
      .done_i      (done),
      .idle_i      (idle_i)
  );

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;

  assign aw_take = awvalid_i && awready;
  assign w_take  = wvalid_i && wready;
  assign b_take  = bvalid && bready_i;
  assign ar_take = arvalid_i && arready;
  assign r_take  = rvalid && rready_i;

  // Shadow the write bursts: the open burst's beats, then the IDs owed a response in order
  logic                         w_open_q;
  logic [        7:0]           w_left_q;
  logic [   ID_W-1:0]           w_id_q;
  logic [  QUEUE-1:0][ID_W-1:0] b_ids_q;
  logic [QUEUE_W-1:0]           b_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q <= 1'b0;
      w_left_q <= '0;
      w_id_q   <= '0;
      b_owed_q <= '0;
    end else begin
      if (aw_take) begin
        w_open_q <= 1'b1;
        w_left_q <= awlen_i;
        w_id_q   <= awid_i;
      end else if (w_take) begin
        w_open_q <= !wlast_i;
        w_left_q <= w_left_q - 1'b1;
      end
      if (w_take && wlast_i && !b_take) begin
        b_ids_q[b_owed_q] <= w_id_q;
        b_owed_q <= b_owed_q + 1'b1;
      end else if (b_take && !(w_take && wlast_i)) begin
        b_ids_q  <= b_ids_q >> ID_W;
        b_owed_q <= b_owed_q - 1'b1;
      end else if (b_take) begin
        b_ids_q <= b_ids_q >> ID_W;
        b_ids_q[b_owed_q-1] <= w_id_q;
      end
    end
  end

  // Shadow the read bursts: IDs and beats still owed, oldest first
  logic [  QUEUE-1:0][ ID_W-1:0] r_ids_q;
  logic [  QUEUE-1:0][LEN_W-1:0] r_lens_q;
  logic [QUEUE_W-1:0]            r_owed_q;
  logic [  LEN_W-1:0]            r_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_owed_q <= '0;
      r_beat_q <= '0;
    end else begin
      if (r_take) begin
        r_beat_q <= rlast ? '0 : r_beat_q + 1'b1;
      end
      if (ar_take && !(r_take && rlast)) begin
        r_ids_q[r_owed_q]  <= arid_i;
        r_lens_q[r_owed_q] <= arlen_i[LEN_W-1:0];
        r_owed_q           <= r_owed_q + 1'b1;
      end else if (r_take && rlast && !ar_take) begin
        r_ids_q  <= r_ids_q >> ID_W;
        r_lens_q <= r_lens_q >> LEN_W;
        r_owed_q <= r_owed_q - 1'b1;
      end else if (r_take && rlast) begin
        r_ids_q <= r_ids_q >> ID_W;
        r_lens_q <= r_lens_q >> LEN_W;
        r_ids_q[r_owed_q-1] <= arid_i;
        r_lens_q[r_owed_q-1] <= arlen_i[LEN_W-1:0];
      end
    end
  end

  // Shadow each TCM port: the direction of every beat handed over and not yet done. The core
  // side goes into reset once it is no longer live, and its TCMs then drop the beats they hold.
  localparam int unsigned PORT_DEPTH = INFLIGHT + R_DEPTH;
  localparam int unsigned PORT_W = $clog2(PORT_DEPTH + 1);

  logic [NUM_DMA_TCMS-1:0][PORT_DEPTH-1:0] port_write_q;
  logic [NUM_DMA_TCMS-1:0][    PORT_W-1:0] port_count_q;

  for (genvar tcm = 0; tcm < NUM_DMA_TCMS; tcm++) begin : g_port
    logic take;
    logic done;

    assign take = beat_valid[tcm] && beat_ready_i[tcm];
    assign done = done_valid_i[tcm];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_count_q[tcm] <= '0;
      end else begin
        port_count_q[tcm] <= core_live_i ? port_count_q[tcm] + PORT_W'(take) - PORT_W'(done) : '0;
        if (done) begin
          port_write_q[tcm] <= port_write_q[tcm] >> 1;
        end
        if (take) begin
          port_write_q[tcm][port_count_q[tcm]-PORT_W'(done)] <= beat[tcm].write;
        end
      end
    end

    // Constrain the TCM to finish every beat once, in order, and to report idle only when
    // it holds none
    always_comb begin
      if (rst_ni) begin
        assume (!done || (port_count_q[tcm] != '0 && done_write_i[tcm] == port_write_q[tcm][0]));
        assume (!idle_i[tcm] || port_count_q[tcm] == '0);
      end
    end
  end

  // Constrain the master to the AXI rules: VALID held until READY with a stable payload, the
  // data of a write burst after its address with WLAST on its last beat, and WRAP lengths of 2
  // or 4. Bursts are short, up to 2**LEN_W beats.
  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    assume (awlen_i[7:LEN_W] == '0 && arlen_i[7:LEN_W] == '0);
    assume (awburst_i != BURST_WRAP || awlen_i inside {8'd1, 8'd3});
    assume (arburst_i != BURST_WRAP || arlen_i inside {8'd1, 8'd3});
    if (rst_ni) begin
      assume (!wvalid_i || (w_open_q && wlast_i == (w_left_q == '0)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni)) begin
      if ($past(awvalid_i && !awready)) begin
        assume (awvalid_i && awid_i == $past(awid_i) && awaddr_i == $past(awaddr_i) && awlen_i ==
                $past(awlen_i) && awsize_i == $past(awsize_i) && awburst_i == $past(awburst_i));
      end
      if ($past(wvalid_i && !wready)) begin
        assume (wvalid_i && wdata_i == $past(wdata_i) && wstrb_i == $past(wstrb_i) &&
                wlast_i == $past(wlast_i));
      end
      if ($past(arvalid_i && !arready)) begin
        assume (arvalid_i && arid_i == $past(arid_i) && araddr_i == $past(araddr_i) && arlen_i ==
                $past(arlen_i) && arsize_i == $past(arsize_i) && arburst_i == $past(arburst_i));
      end
    end
  end

  // B and R held until READY with a stable payload
  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni)) begin
      if ($past(bvalid && !bready_i)) begin
        b_held : assert (bvalid && bid == $past(bid) && bresp == $past(bresp));
      end
      if ($past(rvalid && !rready_i)) begin
        r_held :
        assert (rvalid && rid == $past(
            rid
        ) && rresp == $past(
            rresp
        ) && rlast == $past(
            rlast
        ) && rdata == $past(
            rdata
        ));
      end
    end
  end

  // One B for each write burst, after its last beat, in order and with its ID
  always_comb begin
    if (rst_ni) begin
      b_once : assert (!bvalid || (b_owed_q != '0 && bid == b_ids_q[0]));
    end
  end

  // Exactly the burst's beats on R, in order, with its ID and RLAST on the last
  always_comb begin
    if (rst_ni) begin
      r_once :
      assert (!rvalid || (r_owed_q != '0 && rid == r_ids_q[0]
                                   && rlast == (r_beat_q == r_lens_q[0])));
    end
  end

  // Hand the TCMs only beats they can finish, and no beat while the channel refuses
  always_comb begin
    if (rst_ni) begin
      port_bounded :
      assert (port_count_q[0] <= PORT_W'(PORT_DEPTH) && port_count_q[1] <= PORT_W'(PORT_DEPTH));
    end
  end

  // Hold the unit's queues and burst state to their invariants, so that induction closes. The
  // invariants are written for the queues of two entries that this harness builds. Every
  // triplicated register, and the voted fields of every queued entry, hold three equal copies.
  `define FV_HOLD_OK(hold) (hold.copies_q[0] == hold.copies_q[1] && hold.copies_q[0] == hold.copies_q[2])
  `define FV_POINTERS_OK(queue) (`FV_HOLD_OK(queue.u_pointers) && queue.count <= 2 \
      && queue.tail == queue.head + queue.count[0])
  `define FV_SPARES_OK(queue, index, top) (queue.gen_vote.spare_q[0][index] == (top) \
      && queue.gen_vote.spare_q[1][index] == (top))
  `define FV_VOTED_OK(queue, TOP) ((queue.count == 0 || `FV_SPARES_OK(queue, queue.head, `TOP(queue.head))) \
      && (queue.count != 2 || `FV_SPARES_OK(queue, !queue.head, `TOP(!queue.head))))
  `define FV_B_TOP(index) dut.u_b.entries_q[index]
  `define FV_TAG_TOP(index) dut.u_wtag.entries_q[index]
  `define FV_WQ_TOP(index) {dut.u_wq.entries_q[index].id, dut.u_wq.entries_q[index].last}
  `define FV_R_TOP(index) {dut.u_r.entries_q[index].id, dut.u_r.entries_q[index].resp, dut.u_r.entries_q[index].last}

  always_comb begin
    if (rst_ni) begin
      b_queue_ok : assert (`FV_POINTERS_OK(dut.u_b) && `FV_VOTED_OK(dut.u_b, FV_B_TOP));
      r_queue_ok : assert (`FV_POINTERS_OK(dut.u_r) && `FV_VOTED_OK(dut.u_r, FV_R_TOP));
      tag_queue_ok : assert (`FV_POINTERS_OK(dut.u_wtag) && `FV_VOTED_OK(dut.u_wtag, FV_TAG_TOP));
      beat_queue_ok : assert (`FV_POINTERS_OK(dut.u_wq) && `FV_VOTED_OK(dut.u_wq, FV_WQ_TOP));
      held_ok :
      assert (`FV_HOLD_OK(dut.u_aw) && `FV_HOLD_OK(dut.u_aw_open) && `FV_HOLD_OK(dut.u_ar_open)
              && `FV_HOLD_OK(dut.u_w_state) && `FV_HOLD_OK(dut.u_r_state)
              && `FV_HOLD_OK(dut.u_resp_acc) && `FV_HOLD_OK(dut.u_flush));
      w_burst_ok :
      assert (w_open_q == dut.aw_open_q && (!w_open_q || (w_id_q == dut.aw_q.id
                           && w_left_q == dut.aw_q.len - dut.aw_q.count
                           && dut.aw_q.len[7:LEN_W] == '0 && dut.aw_q.count <= dut.aw_q.len)));
    end
  end

  `undef FV_R_TOP
  `undef FV_WQ_TOP
  `undef FV_TAG_TOP
  `undef FV_B_TOP
  `undef FV_VOTED_OK
  `undef FV_SPARES_OK
  `undef FV_POINTERS_OK
  `undef FV_HOLD_OK

  // Tie the read shadow to the R queue and the open read burst
  logic [        1:0] r_fifo_count;
  logic               r_e0_last;
  logic               r_e1_last;
  logic [   ID_W-1:0] r_e0_id;
  logic [   ID_W-1:0] r_e1_id;
  logic [QUEUE_W-1:0] r_in_fifo;
  logic [        1:0] r_trailing;

  assign r_fifo_count = dut.u_r.count;
  assign r_e0_last    = dut.u_r.entries_q[dut.u_r.head].last;
  assign r_e1_last    = dut.u_r.entries_q[!dut.u_r.head].last;
  assign r_e0_id      = dut.u_r.entries_q[dut.u_r.head].id;
  assign r_e1_id      = dut.u_r.entries_q[!dut.u_r.head].id;

  // Count the beats queued behind the last RLAST, which belong to the open burst
  always_comb begin
    r_trailing = '0;
    if (r_fifo_count >= 1) begin
      r_trailing = r_e0_last ? 2'd0 : 2'd1;
    end
    if (r_fifo_count == 2) begin
      r_trailing = r_e1_last ? 2'd0 : r_trailing + 2'd1;
    end
  end

  assign r_in_fifo = QUEUE_W'(r_fifo_count >= 1 && r_e0_last)
      + QUEUE_W'(r_fifo_count == 2 && r_e1_last);

  always_comb begin
    if (rst_ni) begin
      owed_bounded : assert (b_owed_q < QUEUE_W'(QUEUE) && r_owed_q < QUEUE_W'(QUEUE));
      r_beat_ok : assert ((r_owed_q != '0 || r_beat_q == '0) && r_beat_q <= r_lens_q[0]);
      r_owed_ok : assert (r_owed_q == r_in_fifo + QUEUE_W'(dut.ar_open_q));
      r_open_ok :
      assert (!dut.ar_open_q || (r_ids_q[r_owed_q-1] == dut.ar_q.id
                          && r_lens_q[r_owed_q-1] == dut.ar_q.len[LEN_W-1:0]
                          && dut.ar_q.len[7:LEN_W] == '0 && dut.r_pushed_q <= dut.ar_q.len));
      if (r_fifo_count >= 1) begin
        r_e0_ok : assert (r_e0_id == r_ids_q[0] && r_e0_last == (r_beat_q == r_lens_q[0]));
      end
      if (r_fifo_count == 2 && r_e0_last) begin
        r_e1_next_ok : assert (r_e1_id == r_ids_q[1] && r_e1_last == (r_lens_q[1] == '0));
      end
      if (r_fifo_count == 2 && !r_e0_last) begin
        r_e1_same_ok :
        assert (r_e1_id == r_ids_q[0] && r_e1_last == (r_beat_q + 1'b1 == r_lens_q[0]));
      end
      if (dut.ar_open_q) begin
        r_pushed_ok :
        assert (dut.r_pushed_q == 8'(r_trailing) + ((r_owed_q == 1) ? 8'(r_beat_q) : 8'd0));
      end
      if (!dut.ar_open_q) begin
        r_closed_ok :
        assert (r_fifo_count == '0 || (r_fifo_count == 2'd1 && r_e0_last)
                              || (r_fifo_count == 2'd2 && r_e1_last));
      end
    end
  end

  // Tie the beats in flight to the shadow of each TCM port
  logic [NUM_DMA_TCMS-1:0][PORT_W-1:0] port_reads;
  logic [NUM_DMA_TCMS-1:0][PORT_W-1:0] port_writes;

  always_comb begin
    for (int unsigned t = 0; t < NUM_DMA_TCMS; t++) begin
      port_reads[t]  = '0;
      port_writes[t] = '0;
      for (int unsigned k = 0; k < PORT_DEPTH; k++) begin
        if (PORT_W'(k) < port_count_q[t]) begin
          port_reads[t]  = port_reads[t] + PORT_W'(!port_write_q[t][k]);
          port_writes[t] = port_writes[t] + PORT_W'(port_write_q[t][k]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      reads_room_ok : assert (32'(dut.r_inflight_q) + 32'(dut.r_count) <= R_DEPTH);
      reads_port_ok :
      assert (dut.r_lost_q ? (port_reads[0] == '0 && port_reads[1] == '0)
                              : (PORT_W'(dut.r_inflight_q) == port_reads[dut.ar_q.tcm]
                                 && port_reads[!dut.ar_q.tcm] == '0));
      writes_port_ok :
      assert (dut.w_lost_q ? (port_writes[0] == '0 && port_writes[1] == '0)
                               : (PORT_W'(dut.w_inflight) == port_writes[dut.w_tcm_q]
                                  && port_writes[!dut.w_tcm_q] == '0));
      read_count_ok :
      assert (dut.ar_open_q
                              ? (dut.r_pushed_q + 8'(dut.r_inflight_q) == dut.ar_q.count
                                 && dut.ar_issued_q == (dut.ar_q.count == dut.ar_q.len + 1'b1)
                                 && dut.ar_q.count <= dut.ar_q.len + 1'b1)
                              : dut.r_inflight_q == '0);
      flush_ok :
      assert (!dut.flush_q || (port_count_q == '0 && !dut.aw_open_q && !dut.ar_open_q
                         && dut.u_wq.count == '0 && dut.w_inflight == '0 && dut.r_inflight_q == '0
                         && dut.u_b.count == '0 && dut.u_r.count == '0 && b_owed_q == '0
                         && r_owed_q == '0));
      lost_ok :
      assert ((!dut.r_lost_q || dut.r_inflight_q != '0) && (!dut.w_lost_q || dut.w_inflight != '0));
    end
  end

  // Tie the write shadow to the B queue and the beats not yet answered, oldest first
  logic [  QUEUE-1:0][ID_W-1:0] w_pend_ids;
  logic [QUEUE_W-1:0]           w_pend_count;
  logic                         w_trailing;
  logic                         w_trailing_id_ok;

  // List the IDs of the bursts owed a B, from the B queue, then the last beats with a TCM, then
  // the last beats still queued
  always_comb begin
    w_pend_ids = '0;
    w_pend_count = '0;
    w_trailing = 1'b0;
    w_trailing_id_ok = 1'b1;
    for (int unsigned k = 0; k < B_DEPTH; k++) begin
      if (k < 32'(dut.u_b.count)) begin
        w_pend_ids[w_pend_count] = dut.u_b.entries_q[(dut.u_b.head+k)%B_DEPTH].id;
        w_pend_count = w_pend_count + 1'b1;
      end
    end
    for (int unsigned k = 0; k < INFLIGHT; k++) begin
      if (k < 32'(dut.u_wtag.count)) begin
        if (dut.u_wtag.entries_q[(dut.u_wtag.head+k)%INFLIGHT].last) begin
          w_pend_ids[w_pend_count] = dut.u_wtag.entries_q[(dut.u_wtag.head+k)%INFLIGHT].id;
          w_pend_count = w_pend_count + 1'b1;
          w_trailing = 1'b0;
          w_trailing_id_ok = 1'b1;
        end else begin
          w_trailing = 1'b1;
          if (dut.u_wtag.entries_q[(dut.u_wtag.head+k)%INFLIGHT].id != w_id_q) begin
            w_trailing_id_ok = 1'b0;
          end
        end
      end
    end
    for (int unsigned k = 0; k < W_DEPTH; k++) begin
      if (k < 32'(dut.u_wq.count)) begin
        if (dut.u_wq.entries_q[(dut.u_wq.head+k)%W_DEPTH].last) begin
          w_pend_ids[w_pend_count] = dut.u_wq.entries_q[(dut.u_wq.head+k)%W_DEPTH].id;
          w_pend_count = w_pend_count + 1'b1;
          w_trailing = 1'b0;
          w_trailing_id_ok = 1'b1;
        end else begin
          w_trailing = 1'b1;
          if (dut.u_wq.entries_q[(dut.u_wq.head+k)%W_DEPTH].id != w_id_q) begin
            w_trailing_id_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      b_room_ok : assert (32'(dut.b_count) + 32'(dut.w_inflight) <= B_DEPTH);
      w_pend_ok : assert (w_pend_count == b_owed_q);
      for (int unsigned k = 0; k < QUEUE; k++) begin
        if (QUEUE_W'(k) < b_owed_q) begin
          assert (w_pend_ids[k] == b_ids_q[k]);
        end
      end
      w_trailing_ok : assert (!w_trailing || (w_open_q && w_trailing_id_ok));
    end
  end

  // Reach a B response and the last R beat of a burst
  always_comb begin
    if (rst_ni) begin
      reach_b : cover (b_take && bresp == RESP_OKAY);
      reach_r_last : cover (r_take && rlast && rresp == RESP_OKAY);
    end
  end

endmodule
