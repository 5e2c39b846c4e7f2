// AXI4 master for refills and device accesses

`include "cor_assert.svh"

module cor_axi_master
  import cor_pkg::*;
  import cor_bus_pkg::*;
#(
    parameter int unsigned ID_W = 4
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic bus_rst_ni,
    input logic raw_bus_rst_ni,
    input logic core_rst_ni,
    input logic bus_block_i,
    input logic core_block_i,
    /* verilator lint_on SYNCASYNCNET */

    // Device load, one at a time
    input  logic      ld_valid_i,
    input  word_t     ld_addr_i,
    input  mem_size_e ld_size_i,
    input  logic      ld_machine_i,
    output logic      ld_ready_o,
    output logic      ld_done_o,
    output cw32_t     ld_data_o,
    output logic      ld_err_o,

    // Device store, posted, one at a time
    input  logic      st_valid_i,
    input  word_t     st_addr_i,
    input  word_t     st_data_i,
    input  mem_size_e st_size_i,
    input  logic      st_machine_i,
    output logic      st_ready_o,
    output logic      st_done_o,
    output logic      st_err_o,

    // I-cache refill of one line in four beats
    input  logic                   rf_valid_i,
    input  word_t                  rf_addr_i,
    output logic                   rf_ready_o,
    output logic                   rf_beat_o,
    output logic  [AXI_DATA_W-1:0] rf_data_o,
    output logic                   rf_last_o,
    output logic                   rf_err_o,

    // Write address and data
    output logic [      ID_W-1:0] awid_o,
    output logic [AXI_ADDR_W-1:0] awaddr_o,
    output logic [           7:0] awlen_o,
    output logic [           2:0] awsize_o,
    output logic [           1:0] awburst_o,
    output logic [           3:0] awcache_o,
    output logic [           2:0] awprot_o,
    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic                  wlast_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    input  logic [      ID_W-1:0] bid_i,
    input  logic [           1:0] bresp_i,
    input  logic                  bvalid_i,
    output logic                  bready_o,

    // Read address and data
    output logic [      ID_W-1:0] arid_o,
    output logic [AXI_ADDR_W-1:0] araddr_o,
    output logic [           7:0] arlen_o,
    output logic [           2:0] arsize_o,
    output logic [           1:0] arburst_o,
    output logic [           3:0] arcache_o,
    output logic [           2:0] arprot_o,
    output logic                  arvalid_o,
    input  logic                  arready_i,
    input  logic [      ID_W-1:0] rid_i,
    input  logic [AXI_DATA_W-1:0] rdata_i,
    input  logic [           1:0] rresp_i,
    input  logic                  rlast_i,
    input  logic                  rvalid_i,
    output logic                  rready_o
);

  localparam logic [ID_W-1:0] ID_REFILL = ID_W'(0);
  localparam logic [ID_W-1:0] ID_DEVICE = ID_W'(1);
  localparam int unsigned LINE_BEATS = 4;
  localparam int unsigned LINE_SHIFT = 6;

  // Bus side: channels and outstanding requests, reset by the bus reset only
  logic ar_valid_q;
  logic ar_refill_q;
  word_t ar_addr_q;
  logic [2:0] ar_size_q;
  logic [2:0] ar_prot_q;
  logic aw_valid_q;
  logic w_valid_q;
  word_t aw_addr_q;
  logic [2:0] aw_size_q;
  logic [2:0] aw_prot_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;

  logic ld_out_q;
  logic st_out_q;
  logic rf_out_q;
  logic ld_stale_q;
  logic st_stale_q;
  logic rf_stale_q;
  logic [1:0] ld_lane_q;

  // Core side: requests handed over and not yet answered, reset by the core reset only
  logic ld_wait_q;
  logic st_wait_q;
  logic rf_wait_q;

  logic bus_live;
  logic any_stale;
  logic ld_take;
  logic st_take;
  logic rf_take;
  logic r_device;
  logic r_refill;
  logic b_device;

  // Refills are line aligned, and only the error bit of a response matters
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{rf_addr_i[LINE_SHIFT-1:0], bresp_i[0], rresp_i[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Count the bus side as gone from the cycle before its reset
  assign bus_live = bus_rst_ni && !bus_block_i;
  assign any_stale = ld_stale_q || st_stale_q || rf_stale_q;

  // Take a request only with its channel free and no response left over from before a core reset,
  // and none in the cycle before the core reset
  assign rf_ready_o = bus_live && !core_block_i && !any_stale && !rf_out_q && !ar_valid_q
                      && !rf_wait_q;
  assign ld_ready_o = bus_live && !core_block_i && !any_stale && !ld_out_q && !ar_valid_q
                      && !ld_wait_q && !rf_valid_i;
  assign st_ready_o = bus_live && !core_block_i && !any_stale && !st_out_q && !st_wait_q;
  assign rf_take = rf_valid_i && rf_ready_o;
  assign ld_take = ld_valid_i && ld_ready_o;
  assign st_take = st_valid_i && st_ready_o;

  // Route responses by ID, dropping those of requests from before a core reset
  assign r_device = rvalid_i && rid_i == ID_DEVICE;
  assign r_refill = rvalid_i && rid_i == ID_REFILL;
  assign b_device = bvalid_i && bid_i == ID_DEVICE;
  assign rready_o = 1'b1;
  assign bready_o = 1'b1;

  always_ff @(posedge clk_i or negedge bus_rst_ni) begin
    if (!bus_rst_ni) begin
      ar_valid_q  <= 1'b0;
      ar_refill_q <= 1'b0;
      aw_valid_q  <= 1'b0;
      w_valid_q   <= 1'b0;
      ld_out_q    <= 1'b0;
      st_out_q    <= 1'b0;
      rf_out_q    <= 1'b0;
      ld_stale_q  <= 1'b0;
      st_stale_q  <= 1'b0;
      rf_stale_q  <= 1'b0;
    end else begin
      // Read address, held until its handshake
      if (arvalid_o && arready_i) begin
        ar_valid_q <= 1'b0;
      end
      if (rf_take || ld_take) begin
        ar_valid_q  <= 1'b1;
        ar_refill_q <= rf_take;
      end

      // Write address and data, each held until its own handshake
      if (awvalid_o && awready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (wvalid_o && wready_i) begin
        w_valid_q <= 1'b0;
      end
      if (st_take) begin
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
      end

      // Outstanding requests per kind, stale once the core side has been reset
      ld_out_q   <= ld_take || (ld_out_q && !r_device);
      st_out_q   <= st_take || (st_out_q && !b_device);
      rf_out_q   <= rf_take || (rf_out_q && !(r_refill && rlast_i));
      ld_stale_q <= (ld_stale_q || !core_rst_ni) && ld_out_q && !r_device;
      st_stale_q <= (st_stale_q || !core_rst_ni) && st_out_q && !b_device;
      rf_stale_q <= (rf_stale_q || !core_rst_ni) && rf_out_q && !(r_refill && rlast_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rf_take) begin
      ar_addr_q <= {rf_addr_i[XLEN-1:LINE_SHIFT], {LINE_SHIFT{1'b0}}};
      ar_size_q <= 3'(AXI_SIZE_MAX);
      ar_prot_q <= 3'b110;
    end else if (ld_take) begin
      ar_addr_q <= ld_addr_i;
      ar_size_q <= 3'(ld_size_i);
      ar_prot_q <= {2'b00, ld_machine_i};
      ld_lane_q <= ld_addr_i[BEAT_SHIFT-1:2];
    end
    if (st_take) begin
      aw_addr_q <= st_addr_i;
      aw_size_q <= 3'(st_size_i);
      aw_prot_q <= {2'b00, st_machine_i};
      w_data_q <= {BEAT_WORDS{st_data_i}};
      w_strb_q <= AXI_STRB_W'(size_strb(
          st_size_i, st_addr_i[1:0]
      )) << {st_addr_i[BEAT_SHIFT-1:2], 2'b00};
    end
  end

  // Drive the channels, valids low straight from the reset pin
  assign arvalid_o = ar_valid_q && raw_bus_rst_ni;
  assign arid_o    = ar_refill_q ? ID_REFILL : ID_DEVICE;
  assign araddr_o  = ar_addr_q;
  assign arlen_o   = ar_refill_q ? 8'(LINE_BEATS - 1) : 8'd0;
  assign arsize_o  = ar_size_q;
  assign arburst_o = BURST_INCR;
  assign arcache_o = ar_refill_q ? 4'b0010 : 4'b0000;
  assign arprot_o  = ar_prot_q;

  assign awvalid_o = aw_valid_q && raw_bus_rst_ni;
  assign awid_o    = ID_DEVICE;
  assign awaddr_o  = aw_addr_q;
  assign awlen_o   = 8'd0;
  assign awsize_o  = aw_size_q;
  assign awburst_o = BURST_INCR;
  assign awcache_o = 4'b0000;
  assign awprot_o  = aw_prot_q;
  assign wvalid_o  = w_valid_q && raw_bus_rst_ni;
  assign wdata_o   = w_data_q;
  assign wstrb_o   = w_strb_q;
  assign wlast_o   = 1'b1;

  // Core side: answer every request once, with an error if the bus side was reset under it
  always_ff @(posedge clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      ld_wait_q <= 1'b0;
      st_wait_q <= 1'b0;
      rf_wait_q <= 1'b0;
    end else begin
      ld_wait_q <= ld_take || (ld_wait_q && !ld_done_o);
      st_wait_q <= st_take || (st_wait_q && !st_done_o);
      rf_wait_q <= rf_take || (rf_wait_q && !(rf_beat_o && rf_last_o));
    end
  end

  // The load response travels in SECDED form, so both lanes can check their copy
  always_comb begin
    ld_done_o = ld_wait_q && (!bus_live || (r_device && !ld_stale_q));
    ld_err_o  = !bus_live || rresp_i[1];
    ld_data_o = cor_secded_pkg::secded39_encode(rdata_i[XLEN*ld_lane_q+:XLEN]);
    if (!bus_live) begin
      ld_data_o = '0;
    end
  end

  assign st_done_o = st_wait_q && (!bus_live || (b_device && !st_stale_q));
  assign st_err_o  = !bus_live || bresp_i[1];

  assign rf_beat_o = rf_wait_q && (!bus_live || (r_refill && !rf_stale_q));
  assign rf_data_o = rdata_i;
  assign rf_last_o = !bus_live || rlast_i;
  assign rf_err_o  = !bus_live || rresp_i[1];

  // Count refill beats for the burst check
  logic [1:0] rf_beats_q;

  always_ff @(posedge clk_i or negedge bus_rst_ni) begin
    if (!bus_rst_ni) begin
      rf_beats_q <= '0;
    end else if (rvalid_i && rready_o && rid_i == ID_REFILL) begin
      rf_beats_q <= rlast_i ? '0 : rf_beats_q + 1'b1;
    end
  end

  // Valid held until ready, with a stable payload
  // The reset pin may cut a pending handshake, so these checks stop at the pin rather than at
  // the synchronized reset two or three edges later.
  `COR_ASSERT(ar_held, arvalid_o && !arready_i |=> arvalid_o && $stable
                       ({arid_o, araddr_o, arlen_o, arsize_o, arburst_o, arcache_o, arprot_o}),
              clk_i, bus_rst_ni && raw_bus_rst_ni)
  `COR_ASSERT(aw_held, awvalid_o && !awready_i |=> awvalid_o && $stable
                       ({awid_o, awaddr_o, awlen_o, awsize_o, awburst_o, awcache_o, awprot_o}),
              clk_i, bus_rst_ni && raw_bus_rst_ni)
  `COR_ASSERT(w_held, wvalid_o && !wready_i |=> wvalid_o && $stable({wdata_o, wstrb_o, wlast_o}),
              clk_i, bus_rst_ni && raw_bus_rst_ni)

  // Burst lengths
  `COR_ASSERT(refill_line_burst, arvalid_o && arid_o == ID_REFILL |-> arlen_o == 8'(LINE_BEATS - 1),
              clk_i, bus_rst_ni)
  `COR_ASSERT(refill_full_beats, arvalid_o && arid_o == ID_REFILL |-> arsize_o == 3'(AXI_SIZE_MAX),
              clk_i, bus_rst_ni)
  `COR_ASSERT(refill_line_aligned,
              arvalid_o && arid_o == ID_REFILL |-> araddr_o[LINE_SHIFT-1:0] == '0, clk_i,
              bus_rst_ni)
  `COR_ASSERT(device_read_one_beat, arvalid_o && arid_o == ID_DEVICE |-> arlen_o == '0, clk_i,
              bus_rst_ni)
  `COR_ASSERT(device_write_one_beat, awvalid_o |-> awlen_o == '0 && awid_o == ID_DEVICE, clk_i,
              bus_rst_ni)
  `COR_ASSERT(write_data_last, wvalid_o |-> wlast_o, clk_i, bus_rst_ni)
  `COR_ASSERT(refill_last_on_fourth,
              rvalid_i && rid_i == ID_REFILL |-> rlast_i == (rf_beats_q == 2'(LINE_BEATS - 1)),
              clk_i, bus_rst_ni)
  `COR_ASSERT(device_read_single, rvalid_i && rid_i == ID_DEVICE |-> rlast_i, clk_i, bus_rst_ni)
  `COR_ASSERT(narrow_strobes_in_size, wvalid_o |-> $countones(wstrb_o) <= (1 << aw_size_q), clk_i,
              bus_rst_ni)

  // One outstanding request of each kind, and only expected responses
  `COR_ASSERT(one_load_outstanding, ld_take |-> !ld_out_q, clk_i, bus_rst_ni)
  `COR_ASSERT(one_store_outstanding, st_take |-> !st_out_q, clk_i, bus_rst_ni)
  `COR_ASSERT(one_refill_outstanding, rf_take |-> !rf_out_q, clk_i, bus_rst_ni)
  `COR_ASSERT(r_expected,
              rvalid_i |-> (rid_i == ID_DEVICE && ld_out_q) || (rid_i == ID_REFILL && rf_out_q),
              clk_i, bus_rst_ni)
  `COR_ASSERT(b_expected, bvalid_i |-> bid_i == ID_DEVICE && st_out_q, clk_i, bus_rst_ni)
  `COR_ASSERT(one_read_address, !(ld_take && rf_take), clk_i, bus_rst_ni)
  `COR_ASSERT(nothing_new_while_stale, any_stale |-> !(ld_take || st_take || rf_take), clk_i,
              bus_rst_ni)

  // Core side: every request answered exactly once
  `COR_ASSERT(load_answered_once, ld_done_o |-> ld_wait_q, clk_i, core_rst_ni)
  `COR_ASSERT(store_answered_once, st_done_o |-> st_wait_q, clk_i, core_rst_ni)
  `COR_ASSERT(refill_answered_once, rf_beat_o |-> rf_wait_q, clk_i, core_rst_ni)
  `COR_ASSERT_KNOWN(valids_known, {arvalid_o, awvalid_o, wvalid_o}, clk_i, bus_rst_ni)
  `COR_ASSERT_KNOWN(responses_known, {rvalid_i, bvalid_i}, clk_i, bus_rst_ni)

  // Check the pin-forced outputs on the falling edge, because the pin may change with the
  // rising edge and the sampled values would then mix the two sides of the change
  `COR_ASSERT_NORESET(valids_low_at_pin, !raw_bus_rst_ni |-> !(arvalid_o || awvalid_o || wvalid_o),
                      !clk_i)
  `COR_ASSERT(write_data_with_address, w_valid_q || aw_valid_q |-> st_out_q, clk_i, bus_rst_ni)
  `COR_ASSERT(read_address_with_request, ar_valid_q |-> (ar_refill_q ? rf_out_q : ld_out_q), clk_i,
              bus_rst_ni)

  // Every request taken reaches the bus, and its response reaches the core
  `COR_ASSERT(load_answered, ld_wait_q && r_device && !ld_stale_q |-> ld_done_o, clk_i,
              core_rst_ni && bus_rst_ni)
  `COR_ASSERT(store_answered, st_wait_q && b_device && !st_stale_q |-> st_done_o, clk_i,
              core_rst_ni && bus_rst_ni)
  `COR_ASSERT(refill_answered, rf_wait_q && r_refill && !rf_stale_q |-> rf_beat_o, clk_i,
              core_rst_ni && bus_rst_ni)
  `COR_ASSERT(read_issued, ld_take || rf_take |=> arvalid_o, clk_i, bus_rst_ni && raw_bus_rst_ni)
  `COR_ASSERT(write_issued, st_take |=> awvalid_o && wvalid_o, clk_i, bus_rst_ni && raw_bus_rst_ni)

endmodule
