// d2 build, synthesis
rtl/cfg/cor_cfg_d2.sv
-f rtl/cor_rtl.f
