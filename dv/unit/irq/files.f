rtl/pkg/cor_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/sys/cor_irq.sv
dv/unit/irq/tb_irq.sv
