// The testbench forces copies of the triplicated fetch state to model upsets.
-Wno-MULTIDRIVEN
+define+COR_RAM_HOOKS
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/fe/cor_fe_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/bus/cor_bus_pkg.sv
rtl/common/sim/fakeram7_2048x39.sv
rtl/common/sim/fakeram7_256x256.sv
rtl/common/sim/fakeram7_128x64.sv
rtl/common/cor_tmr_hold.sv
rtl/common/cor_ram_sp.sv
rtl/common/cor_ram_wide.sv
rtl/fe/cor_btb.sv
rtl/fe/cor_itcm.sv
rtl/sys/cor_tmr_reg.sv
rtl/fe/cor_phase_table.sv
rtl/bus/cor_dma_fifo.sv
rtl/bus/cor_itcm_dma.sv
rtl/bus/cor_icache_refill.sv
rtl/bus/cor_icache.sv
rtl/fe/cor_hwloop.sv
rtl/fe/cor_fetch.sv
dv/unit/fetch/tb_fetch.sv
dv/unit/fetch/tb_fetch_dpi.cpp
