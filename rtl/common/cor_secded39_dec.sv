// SECDED (39,32) decoder

module cor_secded39_dec
  import cor_pkg::*;
  import cor_secded_pkg::*;
#(
    parameter bit ADDR_FOLD = 1'b0
) (
    input  cw32_t      cw_i,
    input  dtcm_addr_t word_addr_i,
    output word_t      data_o,
    output logic       err_o,
    output logic       fatal_o
);

  secded32_res_t res;

  if (ADDR_FOLD) begin : gen_fold
    assign res = dtcm_check(cw_i, word_addr_i);
  end else begin : gen_plain
    logic unused_word_addr;
    assign unused_word_addr = ^word_addr_i;
    assign res = secded39_check(cw_i);
  end

  assign data_o  = res.data;
  assign err_o   = res.err;
  assign fatal_o = res.fatal;

  // Check flag exclusion, no clock here for the concurrent macros
`ifndef SYNTHESIS
  always_comb begin
    assert final (!(err_o && fatal_o))
    else $error("%m: err_o and fatal_o both set");
  end
`endif

endmodule
