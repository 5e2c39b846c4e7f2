// Single-port RAM on 2048 x 39 macros

module cor_ram_sp #(
    parameter int unsigned DEPTH  = 2048,
    parameter int unsigned WIDTH  = 39,
    // TAG and COLUMN reach the macro model only when the simulation hooks are compiled in.
    /* verilator lint_off UNUSEDPARAM */
    parameter string       TAG    = "",
    parameter int unsigned COLUMN = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  `include "cor_assert.svh"

  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_ADDR_W = 11;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  `COR_STATIC_ASSERT(gen_width_check, WIDTH == MACRO_WIDTH, "cor_ram_sp maps only 39-bit words")
  `COR_STATIC_ASSERT(gen_depth_check, DEPTH >= 2, "cor_ram_sp needs at least two words")

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row_sel;
  logic [ROWS-1:0] row_ce;
  logic [MACRO_WIDTH-1:0] row_rdata[ROWS];

  // Split the address into row and macro address
  if (ROWS > 1) begin : gen_rows
    assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
    assign row_sel    = ROW_W'(addr_i[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : gen_row
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign row_sel    = '0;
  end

  // Enable the addressed row
  for (genvar row = 0; row < ROWS; row++) begin : gen_macro
    assign row_ce[row] = req_i && (row_sel == ROW_W'(row));

`ifdef COR_RAM_HOOKS
    fakeram7_2048x39 #(
        .TAG   (TAG),
        .COLUMN(COLUMN),
        .ROW   (row)
    ) u_macro (
        .clk    (clk_i),
        .ce_in  (row_ce[row]),
        .we_in  (we_i),
        .addr_in(macro_addr),
        .wd_in  (wdata_i),
        .rd_out (row_rdata[row])
    );
`else
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (row_ce[row]),
        .we_in  (we_i),
        .addr_in(macro_addr),
        .wd_in  (wdata_i),
        .rd_out (row_rdata[row])
    );
`endif
  end

  // Select the row of the last read
  // The row of the last read is held three times and voted, because a flip there would return
  // a valid word of another macro.
  if (ROWS > 1) begin : gen_rdata_mux
    localparam int unsigned COPIES = 3;

    (* keep *) logic [COPIES-1:0][ROW_W-1:0] rd_row_q;
    logic [ROW_W-1:0] rd_row;

    assign rd_row = (rd_row_q[0] & rd_row_q[1]) | (rd_row_q[1] & rd_row_q[2])
                 | (rd_row_q[0] & rd_row_q[2]);

    // Reload every copy, from the vote when idle
    always_ff @(posedge clk_i) begin
      rd_row_q <= {COPIES{(req_i && !we_i) ? row_sel : rd_row}};
    end

    always_comb begin
      rdata_o = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (rd_row == ROW_W'(row)) begin
          rdata_o = row_rdata[row];
        end
      end
    end
  end else begin : gen_rdata_direct
    assign rdata_o = row_rdata[0];
  end

  // Check the address against the depth, the wrapper has no reset
  `COR_ASSERT_NORESET(addr_in_range, req_i |-> ({1'b0, addr_i} < (ADDR_W + 1)'(DEPTH)), clk_i)

endmodule
