// The testbench flips one copy of a table entry to model upsets.
-Wno-MULTIDRIVEN
rtl/pkg/cor_pkg.sv
rtl/sys/cor_tmr_reg.sv
rtl/fe/cor_phase_table.sv
dv/unit/phase/phase_env.sv
dv/unit/phase/tb_phase.sv
