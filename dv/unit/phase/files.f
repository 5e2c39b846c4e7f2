// The testbench flips stored table bits to model upsets.
-Wno-MULTIDRIVEN
rtl/pkg/cor_pkg.sv
rtl/fe/cor_phase_table.sv
dv/unit/phase/phase_env.sv
dv/unit/phase/tb_phase.sv
