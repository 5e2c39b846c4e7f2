+incdir+rtl/include
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/sys/cor_selftest_pkg.sv
rtl/sys/cor_selftest_pattern.sv
rtl/sys/cor_selftest_expect.sv
rtl/sys/cor_selftest_signature.sv
dv/unit/selftest_blocks/tb_selftest_blocks.sv
