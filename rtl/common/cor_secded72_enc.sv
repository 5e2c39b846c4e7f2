// SECDED (72,64) encoder

module cor_secded72_enc
  import cor_pkg::*;
  import cor_secded_pkg::*;
(
    input  dword_t data_i,
    output cw64_t  cw_o
);

  assign cw_o = secded72_encode(data_i);

endmodule
