rtl/pkg/cor_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/sys/cor_debug.sv
dv/unit/debug/tb_debug.sv
