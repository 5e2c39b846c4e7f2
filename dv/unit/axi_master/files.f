-Irtl/include
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/bus/cor_bus_pkg.sv
rtl/common/cor_rst_sync.sv
rtl/bus/cor_axi_master.sv
dv/unit/axi_master/tb_axi_master.sv
