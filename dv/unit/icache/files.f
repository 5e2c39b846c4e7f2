// The testbench flips stored bits and forces copies of the valid bits to model upsets.
-Wno-MULTIDRIVEN
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/fe/cor_fe_pkg.sv
rtl/bus/cor_bus_pkg.sv
rtl/common/sim/fakeram7_256x256.sv
rtl/common/sim/fakeram7_128x64.sv
rtl/common/cor_tmr_hold.sv
rtl/common/cor_ram_wide.sv
rtl/bus/cor_icache_refill.sv
rtl/bus/cor_icache.sv
rtl/bus/cor_axi_master.sv
dv/unit/icache/tb_icache.sv
