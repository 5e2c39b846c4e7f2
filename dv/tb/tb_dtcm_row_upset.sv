// One-cycle upset of a DTCM bank's row address

// Row address of one DTCM bank, named here and nowhere else
`define TB_DTCM_ROW(BANK) cor_core.u_lsu.u_dtcm.gen_bank[BANK].ram_row

// With +dtcm_row_upset=ADDR the first load of the word at ADDR reads the row next to it: bit 0
// of its bank's row address is inverted while the load's request sits in EX1 and released in
// the cycle after. The word read then carries another address in its check bits, which the
// fold shows as an uncorrectable error. The row net also moves without a load, so the load's
// request from a memory lane and the row must both match. The first such request must be one
// that reaches the gate, so the program keeps serializing bundles, whose younger bundles run
// ahead and are flushed, away from the load.
module tb_dtcm_row_upset
  import cor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned BANKS = 8;

  bit          enabled;
  bit          done;
  bit          forcing;
  word_t       target;
  int unsigned target_bank;
  int unsigned target_row;
  logic [31:0] upset_row;
  logic        requested;

  initial begin
    enabled = $value$plusargs("dtcm_row_upset=%h", target);
    target_bank = ((target - DTCM_BASE) >> 2) % BANKS;
    target_row = ((target - DTCM_BASE) >> 2) / BANKS;
    if (enabled) begin
      $display("dtcm row upset: first load of %08h, bank %0d row %0d", target, target_bank,
               target_row);
    end
  end

  // A load of the target word from either memory lane
  for (genvar lane = 0; lane < NUM_MEM_PORTS; lane++) begin : g_port
    logic hit;
    assign hit = u_execute.g_lane[lane].u_lane.mem_req_o.valid
                 && u_execute.g_lane[lane].u_lane.mem_req_o.load
                 && u_execute.g_lane[lane].u_lane.mem_req_o.addr[XLEN-1:2] == target[XLEN-1:2];
  end
  assign requested = g_port[0].hit || g_port[1].hit;

  // Hold the inverted row while the request stays, then release it for good
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always @(negedge clk_i) begin
      if (enabled && bank == target_bank) begin
        if (forcing && (!rst_ni || !requested)) begin
          release `TB_DTCM_ROW(bank);
          forcing = 1'b0;
        end else if (!done && rst_ni && requested && 32'(`TB_DTCM_ROW(bank)) == target_row) begin
          upset_row = 32'(`TB_DTCM_ROW(bank)) ^ 32'h1;
          force `TB_DTCM_ROW(bank) = upset_row;
          $display("dtcm row upset: bank %0d row %0d read as row %0d at %0t", bank, target_row,
                   upset_row, $time);
          done = 1'b1;
          forcing = 1'b1;
        end
      end
    end
  end

endmodule

`undef TB_DTCM_ROW

bind cor_core tb_dtcm_row_upset u_dtcm_row_upset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
