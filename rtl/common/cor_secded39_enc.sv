// SECDED (39,32) encoder

module cor_secded39_enc
  import cor_pkg::*;
  import cor_secded_pkg::*;
#(
    parameter bit ADDR_FOLD = 1'b0
) (
    input  word_t      data_i,
    input  dtcm_addr_t word_addr_i,
    output cw32_t      cw_o
);

  if (ADDR_FOLD) begin : gen_fold
    assign cw_o = dtcm_encode(data_i, word_addr_i);
  end else begin : gen_plain
    logic unused_word_addr;
    assign unused_word_addr = ^word_addr_i;
    assign cw_o = secded39_encode(data_i);
  end

endmodule
