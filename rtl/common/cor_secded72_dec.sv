// SECDED (72,64) decoder

module cor_secded72_dec
  import cor_pkg::*;
  import cor_secded_pkg::*;
(
    input  cw64_t  cw_i,
    output dword_t data_o,
    output logic   err_o,
    output logic   fatal_o
);

  secded64_res_t res;

  assign res     = secded72_check(cw_i);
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
