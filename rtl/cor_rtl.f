// Design sources shared by every build
+incdir+rtl/include
rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/fe/cor_fe_pkg.sv
rtl/lsu/cor_lsu_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/bus/cor_bus_pkg.sv
rtl/ex/cor_ex_pkg.sv
rtl/core/cor_core_pkg.sv
rtl/sys/cor_selftest_pkg.sv
rtl/sys/cor_selftest_table_pkg.sv
rtl/common/cor_secded39_enc.sv
rtl/common/cor_secded39_dec.sv
rtl/common/cor_secded72_enc.sv
rtl/common/cor_secded72_dec.sv
rtl/common/cor_ram_sp.sv
rtl/common/cor_ram_wide.sv
rtl/common/cor_rst_sync.sv
rtl/common/cor_tmr_hold.sv
rtl/fe/cor_btb.sv
rtl/fe/cor_itcm.sv
rtl/fe/cor_phase_table.sv
rtl/bus/cor_dma_fifo.sv
rtl/bus/cor_itcm_dma.sv
rtl/bus/cor_icache_refill.sv
rtl/bus/cor_icache.sv
rtl/fe/cor_hwloop.sv
rtl/fe/cor_fetch.sv
rtl/id/cor_decoder.sv
rtl/id/cor_bundle_check.sv
rtl/id/cor_repair_map.sv
rtl/id/cor_steer.sv
rtl/id/cor_decode.sv
rtl/rf/cor_regfile.sv
rtl/rf/cor_accfile.sv
rtl/core/cor_fwd_pick.sv
rtl/core/cor_acc_pick.sv
rtl/core/cor_rr_stage.sv
rtl/ex/cor_alu.sv
rtl/ex/cor_dsp_alu.sv
rtl/ex/cor_branch.sv
rtl/ex/cor_mac.sv
rtl/ex/cor_div.sv
rtl/ex/cor_div_unit.sv
rtl/ex/cor_lane_ex2.sv
rtl/ex/cor_lane.sv
rtl/lsu/cor_dtcm.sv
rtl/lsu/cor_bank_arb.sv
rtl/lsu/cor_lsu_forward.sv
rtl/lsu/cor_lsu_load.sv
rtl/lsu/cor_lsu_drain.sv
rtl/lsu/cor_lsu_scrub.sv
rtl/lsu/cor_lsu_dma.sv
rtl/lsu/cor_lsu_window.sv
rtl/lsu/cor_lsu_device.sv
rtl/lsu/cor_store_buffer.sv
rtl/lsu/cor_lsu.sv
rtl/ck/cor_checker.sv
rtl/ck/cor_ck_divide.sv
rtl/ck/cor_commit_gate.sv
rtl/ck/cor_rollback.sv
rtl/sys/cor_tmr_reg.sv
rtl/sys/cor_csr.sv
rtl/sys/cor_debug.sv
rtl/sys/cor_irq.sv
rtl/sys/cor_mpu.sv
rtl/sys/cor_cfg.sv
rtl/sys/cor_safety.sv
rtl/sys/cor_selftest_pattern.sv
rtl/sys/cor_selftest_expect.sv
rtl/sys/cor_selftest_capture.sv
rtl/sys/cor_selftest_signature.sv
rtl/sys/cor_selftest.sv
rtl/bus/cor_axi_slave.sv
rtl/bus/cor_axi_master.sv
rtl/core/cor_pipe_ctrl.sv
rtl/core/cor_dbg_access.sv
rtl/core/cor_front.sv
rtl/core/cor_execute.sv
rtl/core/cor_check_commit.sv
rtl/core/cor_system.sv
rtl/core/cor_core.sv
rtl/top/cor_top.sv
