rtl/pkg/cor_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/fe/cor_hwloop.sv
dv/unit/hwloop/tb_hwloop.sv
