rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
dv/unit/secded/tb_secded_ref_pkg.sv
rtl/common/cor_secded39_enc.sv
rtl/common/cor_secded39_dec.sv
rtl/common/cor_secded72_enc.sv
rtl/common/cor_secded72_dec.sv
dv/unit/secded/tb_secded.sv
