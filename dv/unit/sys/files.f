rtl/pkg/cor_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/common/cor_rst_sync.sv
rtl/sys/cor_tmr_reg.sv
rtl/sys/cor_csr.sv
rtl/sys/cor_cfg.sv
dv/unit/sys/tb_sys.sv
