rtl/pkg/cor_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/ck/cor_checker.sv
rtl/ck/cor_ck_divide.sv
rtl/ck/cor_commit_gate.sv
rtl/ck/cor_rollback.sv
dv/unit/commit/tb_commit_env.sv
dv/unit/commit/tb_commit.sv
