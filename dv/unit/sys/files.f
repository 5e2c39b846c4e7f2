rtl/pkg/cor_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/sys/cor_csr.sv
rtl/sys/cor_cfg.sv
dv/unit/sys/tb_sys.sv
