rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
dv/unit/secded/tb_secded_ref_pkg.sv
rtl/rf/cor_regfile.sv
rtl/rf/cor_accfile.sv
dv/unit/regfile/tb_regfile_env.sv
dv/unit/regfile/tb_accfile_env.sv
dv/unit/regfile/tb_regfile.sv
