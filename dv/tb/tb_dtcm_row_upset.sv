// One-cycle upset of a DTCM bank's row address

// Row address of one DTCM bank, named here and nowhere else
`define TB_DTCM_ROW(BANK) cor_core.u_lsu.u_dtcm.gen_bank[BANK].ram_row

// With +dtcm_row_upset=ADDR the first access to the word at ADDR reads the row next to it, with
// bit 0 of the row address inverted for one clock edge. The word read then carries another
// address in its check bits, which the fold shows as an uncorrectable error. The program must
// make its first access to ADDR a load.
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

  initial begin
    enabled = $value$plusargs("dtcm_row_upset=%h", target);
    target_bank = ((target - DTCM_BASE) >> 2) % BANKS;
    target_row = ((target - DTCM_BASE) >> 2) / BANKS;
    if (enabled) begin
      $display("dtcm row upset: first access to %08h, bank %0d row %0d", target, target_bank,
               target_row);
    end
  end

  // Invert the row bit from the falling edge on which the row appears to the next one
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always @(negedge clk_i) begin
      if (enabled && bank == target_bank) begin
        if (!rst_ni) begin
          if (forcing) release `TB_DTCM_ROW(bank);
          forcing = 1'b0;
        end else if (forcing) begin
          release `TB_DTCM_ROW(bank);
          forcing = 1'b0;
        end else if (!done && tb_top.fetch_enable_i && 32'(`TB_DTCM_ROW(bank)) == target_row) begin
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
