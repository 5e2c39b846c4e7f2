+incdir+rtl/include
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/sys/cor_selftest_pkg.sv
rtl/sys/cor_selftest_table_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/ck/cor_checker.sv
rtl/ck/cor_ck_divide.sv
rtl/ck/cor_commit_gate.sv
rtl/sys/cor_selftest_pattern.sv
rtl/sys/cor_selftest_expect.sv
rtl/sys/cor_selftest_capture.sv
rtl/sys/cor_selftest_signature.sv
rtl/sys/cor_selftest.sv
dv/unit/selftest/tb_selftest.sv
