// Single-port RAM on the wide macros

module cor_ram_wide #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  `include "cor_assert.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MACRO_W = (DEPTH == 256) ? 256 : 64;
  localparam int unsigned USED_W = (WIDTH < MACRO_W) ? WIDTH : MACRO_W;
  localparam int unsigned SIDE_W = (WIDTH > MACRO_W) ? WIDTH - MACRO_W : 1;

  `COR_STATIC_ASSERT(gen_depth_check, DEPTH == 256 || DEPTH == 128,
                     "cor_ram_wide maps only 256 or 128 words")

  logic [MACRO_W-1:0] macro_wdata;
  logic [MACRO_W-1:0] macro_rdata;

  // Pad narrow words up to the macro width
  always_comb begin
    macro_wdata = '0;
    macro_wdata[USED_W-1:0] = wdata_i[USED_W-1:0];
  end

  if (DEPTH == 256) begin : gen_macro_256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else begin : gen_macro_128
    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end

  // Keep the bits beyond the macro width in flops beside it, read on the same edge
  if (WIDTH > MACRO_W) begin : gen_side
    logic [SIDE_W-1:0] side_q[DEPTH];
    logic [SIDE_W-1:0] side_rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        side_q[addr_i] <= wdata_i[WIDTH-1:MACRO_W];
      end
      if (req_i && !we_i) begin
        side_rdata_q <= side_q[addr_i];
      end
    end

    assign rdata_o = {side_rdata_q, macro_rdata};
  end else begin : gen_no_side
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_W-1:0] unused_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_rdata = macro_rdata;
    assign rdata_o = macro_rdata[WIDTH-1:0];
  end

  `COR_ASSERT_NORESET(addr_in_range, req_i |-> ({1'b0, addr_i} < (ADDR_W + 1)'(DEPTH)), clk_i)

endmodule
