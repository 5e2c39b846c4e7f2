-Irtl/include
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/lsu/cor_lsu_pkg.sv
rtl/common/cor_tmr_hold.sv
rtl/lsu/cor_lsu_device.sv
dv/unit/lsu_device/tb_lsu_device.sv
