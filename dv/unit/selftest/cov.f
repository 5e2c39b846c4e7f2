+incdir+rtl/include
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/ck/cor_checker.sv
rtl/ck/cor_commit_gate.sv
dv/unit/selftest/tb_selftest_cov_top.sv
