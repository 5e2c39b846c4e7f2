// AXI slave proof harness

module cor_axi_slave_fv
  import cor_pkg::*;
  import cor_bus_pkg::*;
#(
    parameter  int unsigned ID_W     = 2,
    parameter  int unsigned LEN_W    = 2,
    parameter  int unsigned DATA_W   = 2,
    parameter  int unsigned ADDR_W   = 22,
    parameter  int unsigned W_DEPTH  = 2,
    parameter  int unsigned INFLIGHT = 2,
    parameter  int unsigned B_DEPTH  = 2,
    parameter  int unsigned R_DEPTH  = 2,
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
      assume (b_owed_q < QUEUE_W'(QUEUE) && r_owed_q < QUEUE_W'(QUEUE));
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

  // Reach a B response and the last R beat of a burst
  always_comb begin
    if (rst_ni) begin
      reach_b : cover (b_take && bresp == RESP_OKAY);
      reach_r_last : cover (r_take && rlast && rresp == RESP_OKAY);
    end
  end

endmodule
