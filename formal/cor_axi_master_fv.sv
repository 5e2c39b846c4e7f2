// AXI master proof harness

module cor_axi_master_fv
  import cor_pkg::*;
  import cor_bus_pkg::*;
#(
    parameter int unsigned ID_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      ld_valid_i,
    input word_t     ld_addr_i,
    input mem_size_e ld_size_i,
    input logic      ld_machine_i,
    input logic      st_valid_i,
    input word_t     st_addr_i,
    input word_t     st_data_i,
    input mem_size_e st_size_i,
    input logic      st_machine_i,
    input logic      rf_valid_i,
    input word_t     rf_addr_i,

    input logic                  awready_i,
    input logic                  wready_i,
    input logic [      ID_W-1:0] bid_i,
    input logic [           1:0] bresp_i,
    input logic                  bvalid_i,
    input logic                  arready_i,
    input logic [      ID_W-1:0] rid_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  rvalid_i
);

  localparam logic [ID_W-1:0] ID_REFILL = ID_W'(0);
  localparam logic [ID_W-1:0] ID_DEVICE = ID_W'(1);

  logic                   ld_ready;
  logic                   ld_done;
  cw32_t                  ld_data;
  logic                   ld_err;
  logic                   st_ready;
  logic                   st_done;
  logic                   st_err;
  logic                   rf_ready;
  logic                   rf_beat;
  logic  [AXI_DATA_W-1:0] rf_data;
  logic                   rf_last;
  logic                   rf_err;
  logic  [      ID_W-1:0] awid;
  logic  [AXI_ADDR_W-1:0] awaddr;
  logic  [           7:0] awlen;
  logic  [           2:0] awsize;
  logic  [           1:0] awburst;
  logic  [           3:0] awcache;
  logic  [           2:0] awprot;
  logic                   awvalid;
  logic  [AXI_DATA_W-1:0] wdata;
  logic  [AXI_STRB_W-1:0] wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   bready;
  logic  [      ID_W-1:0] arid;
  logic  [AXI_ADDR_W-1:0] araddr;
  logic  [           7:0] arlen;
  logic  [           2:0] arsize;
  logic  [           1:0] arburst;
  logic  [           3:0] arcache;
  logic  [           2:0] arprot;
  logic                   arvalid;
  logic                   rready;

  // One reset for both sides, with no block, so that requests run between resets
  cor_axi_master #(
      .ID_W(ID_W)
  ) dut (
      .clk_i         (clk_i),
      .bus_rst_ni    (rst_ni),
      .raw_bus_rst_ni(rst_ni),
      .core_rst_ni   (rst_ni),
      .bus_block_i   (1'b0),
      .core_block_i  (1'b0),
      .ld_valid_i    (ld_valid_i),
      .ld_addr_i     (ld_addr_i),
      .ld_size_i     (ld_size_i),
      .ld_machine_i  (ld_machine_i),
      .ld_ready_o    (ld_ready),
      .ld_done_o     (ld_done),
      .ld_data_o     (ld_data),
      .ld_err_o      (ld_err),
      .st_valid_i    (st_valid_i),
      .st_addr_i     (st_addr_i),
      .st_data_i     (st_data_i),
      .st_size_i     (st_size_i),
      .st_machine_i  (st_machine_i),
      .st_ready_o    (st_ready),
      .st_done_o     (st_done),
      .st_err_o      (st_err),
      .rf_valid_i    (rf_valid_i),
      .rf_addr_i     (rf_addr_i),
      .rf_ready_o    (rf_ready),
      .rf_beat_o     (rf_beat),
      .rf_data_o     (rf_data),
      .rf_last_o     (rf_last),
      .rf_err_o      (rf_err),
      .awid_o        (awid),
      .awaddr_o      (awaddr),
      .awlen_o       (awlen),
      .awsize_o      (awsize),
      .awburst_o     (awburst),
      .awcache_o     (awcache),
      .awprot_o      (awprot),
      .awvalid_o     (awvalid),
      .awready_i     (awready_i),
      .wdata_o       (wdata),
      .wstrb_o       (wstrb),
      .wlast_o       (wlast),
      .wvalid_o      (wvalid),
      .wready_i      (wready_i),
      .bid_i         (bid_i),
      .bresp_i       (bresp_i),
      .bvalid_i      (bvalid_i),
      .bready_o      (bready),
      .arid_o        (arid),
      .araddr_o      (araddr),
      .arlen_o       (arlen),
      .arsize_o      (arsize),
      .arburst_o     (arburst),
      .arcache_o     (arcache),
      .arprot_o      (arprot),
      .arvalid_o     (arvalid),
      .arready_i     (arready_i),
      .rid_i         (rid_i),
      .rdata_i       (rdata_i),
      .rresp_i       (rresp_i),
      .rlast_i       (rlast_i),
      .rvalid_i      (rvalid_i),
      .rready_o      (rready)
  );

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // Shadow the bus: addresses accepted, write data accepted, and beats still owed
  logic       dev_read_q;
  logic       refill_q;
  logic [1:0] refill_beats_q;
  logic       aw_done_q;
  logic       w_done_q;
  logic       ar_hs;
  logic       aw_hs;
  logic       w_hs;
  logic       r_device;
  logic       r_refill;
  logic       b_device;

  assign ar_hs    = arvalid && arready_i;
  assign aw_hs    = awvalid && awready_i;
  assign w_hs     = wvalid && wready_i;
  assign r_device = rvalid_i && rid_i == ID_DEVICE;
  assign r_refill = rvalid_i && rid_i == ID_REFILL;
  assign b_device = bvalid_i && bid_i == ID_DEVICE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_read_q     <= 1'b0;
      refill_q       <= 1'b0;
      refill_beats_q <= '0;
      aw_done_q      <= 1'b0;
      w_done_q       <= 1'b0;
    end else begin
      dev_read_q <= (dev_read_q && !r_device) || (ar_hs && arid == ID_DEVICE);
      refill_q   <= (refill_q && !(r_refill && rlast_i)) || (ar_hs && arid == ID_REFILL);
      if (r_refill) begin
        refill_beats_q <= refill_beats_q + 1'b1;
      end
      aw_done_q <= (aw_done_q && !b_device) || aw_hs;
      w_done_q  <= (w_done_q && !b_device) || w_hs;
    end
  end

  // Constrain the subordinate to the AXI rules: a response only to an accepted request, one
  // beat for a device read, four for a refill with RLAST on the fourth, and B after AW and W
  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!rvalid_i || rid_i == ID_DEVICE || rid_i == ID_REFILL);
      assume (!r_device || (dev_read_q && rlast_i));
      assume (!r_refill || (refill_q && rlast_i == (refill_beats_q == 2'd3)));
      assume (!bvalid_i || (bid_i == ID_DEVICE && aw_done_q && w_done_q));
    end
  end

  // Shadow the core side: requests handed over and not yet answered
  logic ld_wait_q;
  logic st_wait_q;
  logic rf_wait_q;
  logic ld_take;
  logic st_take;
  logic rf_take;

  assign ld_take = ld_valid_i && ld_ready;
  assign st_take = st_valid_i && st_ready;
  assign rf_take = rf_valid_i && rf_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_wait_q <= 1'b0;
      st_wait_q <= 1'b0;
      rf_wait_q <= 1'b0;
    end else begin
      ld_wait_q <= ld_take || (ld_wait_q && !ld_done);
      st_wait_q <= st_take || (st_wait_q && !st_done);
      rf_wait_q <= rf_take || (rf_wait_q && !(rf_beat && rf_last));
    end
  end

  // Valid held until ready with a stable payload
  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni)) begin
      if ($past(arvalid && !arready_i)) begin
        ar_held :
        assert (arvalid && arid == $past(
            arid
        ) && araddr == $past(
            araddr
        ) && arlen == $past(
            arlen
        ) && arsize == $past(
            arsize
        ) && arburst == $past(
            arburst
        ) && arcache == $past(
            arcache
        ) && arprot == $past(
            arprot
        ));
      end
      if ($past(awvalid && !awready_i)) begin
        aw_held :
        assert (awvalid && awid == $past(
            awid
        ) && awaddr == $past(
            awaddr
        ) && awlen == $past(
            awlen
        ) && awsize == $past(
            awsize
        ) && awburst == $past(
            awburst
        ) && awcache == $past(
            awcache
        ) && awprot == $past(
            awprot
        ));
      end
      if ($past(wvalid && !wready_i)) begin
        w_held :
        assert (wvalid && wdata == $past(wdata) && wstrb == $past(wstrb) && wlast == $past(wlast));
      end
    end
  end

  // Every request goes out once and is answered once
  always_comb begin
    if (rst_ni) begin
      load_answered_once : assert (!ld_done || ld_wait_q);
      store_answered_once : assert (!st_done || st_wait_q);
      refill_answered_once : assert (!rf_beat || rf_wait_q);
      load_answered : assert (!(ld_wait_q && r_device) || ld_done);
      store_answered : assert (!(st_wait_q && b_device) || st_done);
      refill_answered : assert (!(rf_wait_q && r_refill) || rf_beat);
      refill_last_beat : assert (!rf_beat || rf_last == rlast_i);
      read_issued_once :
      assert (!arvalid || (arid == ID_REFILL ? rf_wait_q && !refill_q : ld_wait_q && !dev_read_q));
      write_issued_once :
      assert (!(awvalid || wvalid) || (st_wait_q
                                  && !(awvalid && aw_done_q) && !(wvalid && w_done_q)));
      one_read_address : assert (!(ld_take && rf_take));
    end
  end

  // Every request taken reaches the bus in the next cycle
  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni)) begin
      if ($past(ld_take || rf_take)) begin
        read_issued : assert (arvalid && arid == ($past(rf_take) ? ID_REFILL : ID_DEVICE));
      end
      if ($past(st_take)) begin
        write_issued : assert (awvalid && wvalid);
      end
    end
  end

  // Hold the unit's outstanding flags to the shadows, so that induction closes
  always_comb begin
    if (rst_ni) begin
      outstanding_agree :
      assert (dut.ld_out_q == ld_wait_q && dut.rf_out_q == rf_wait_q
                                  && dut.st_out_q == st_wait_q && dut.ld_wait_q == ld_wait_q
                                  && dut.st_wait_q == st_wait_q && dut.rf_wait_q == rf_wait_q
                                  && !dut.ld_stale_q && !dut.st_stale_q && !dut.rf_stale_q);
      load_pending_agree :
      assert (ld_wait_q == (dev_read_q || (dut.ar_valid_q && !dut.ar_refill_q)));
      refill_pending_agree :
      assert (rf_wait_q == (refill_q || (dut.ar_valid_q && dut.ar_refill_q)));
      read_pending_one : assert (!(dut.ar_valid_q && (dut.ar_refill_q ? refill_q : dev_read_q)));
      refill_beats_idle : assert (refill_q || refill_beats_q == '0);
      write_pending_agree :
      assert ((!aw_done_q || !dut.aw_valid_q) && (!w_done_q || !dut.w_valid_q)
                                    && (st_wait_q == (dut.aw_valid_q || aw_done_q))
                                    && (st_wait_q == (dut.w_valid_q || w_done_q)));
    end
  end

  // Reach an answer of each kind
  always_comb begin
    if (rst_ni) begin
      reach_load_done : cover (ld_done && !ld_err);
      reach_store_done : cover (st_done && !st_err);
      reach_refill_done : cover (rf_beat && rf_last && !rf_err);
    end
  end

endmodule
