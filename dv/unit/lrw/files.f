+define+COR_RAM_HOOKS
-Irtl/include
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/lsu/cor_lsu_pkg.sv
rtl/bus/cor_bus_pkg.sv
rtl/common/sim/fakeram7_2048x39.sv
rtl/common/cor_tmr_hold.sv
rtl/common/cor_ram_sp.sv
rtl/bus/cor_dma_fifo.sv
rtl/lsu/cor_dtcm.sv
rtl/lsu/cor_bank_arb.sv
rtl/lsu/cor_store_buffer.sv
rtl/lsu/cor_lsu_forward.sv
rtl/lsu/cor_lsu_load.sv
rtl/lsu/cor_lsu_drain.sv
rtl/lsu/cor_lsu_scrub.sv
rtl/lsu/cor_lsu_dma.sv
rtl/lsu/cor_lsu_window.sv
rtl/lsu/cor_lsu_device.sv
rtl/lsu/cor_lsu.sv
rtl/sys/cor_tmr_reg.sv
rtl/sys/cor_cfg.sv
dv/unit/lrw/tb_lrw_dpi.cpp
dv/unit/lrw/tb_lrw.sv
