rtl/pkg/cor_pkg.sv
rtl/sys/cor_sys_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/sys/cor_mpu.sv
dv/unit/mpu/tb_mpu.sv
