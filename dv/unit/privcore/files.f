// The testbench fills the ITCM through the macro hooks of the fetch testbench.
+define+COR_RAM_HOOKS
-f rtl/cor_large.f
dv/unit/fetch/tb_fetch_dpi.cpp
dv/unit/privcore/tb_privcore.sv
