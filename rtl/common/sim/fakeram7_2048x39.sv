// Simulation model of the 2048 x 39 SRAM macro

module fakeram7_2048x39 #(
`ifdef COR_RAM_HOOKS
    parameter string TAG    = "",
    parameter int    COLUMN = 0,
    parameter int    ROW    = 0
`endif
) (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int unsigned WORDS = 2048;

  logic [38:0] mem[WORDS];

  // Write or read on an enabled edge
  // The testbench writes mem through the hooks as well, so a plain always is used.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

`ifdef COR_RAM_HOOKS
  import "DPI-C" context function void cor_ram_register(
    input string tag,
    input int    column,
    input int    row
  );

  export "DPI-C" function cor_ram_write;
  export "DPI-C" function cor_ram_read;

  function automatic void cor_ram_write(input int index, input longint unsigned codeword);
    mem[index] = codeword[38:0];
  endfunction

  function automatic longint unsigned cor_ram_read(input int index);
    return {25'd0, mem[index]};
  endfunction

  // Register this macro with the testbench
  initial begin
    cor_ram_register(TAG, COLUMN, ROW);
  end
`endif

endmodule
