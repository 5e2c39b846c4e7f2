rtl/pkg/cor_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/sys/cor_safety.sv
dv/unit/safety/tb_safety.sv
