// p8 build, synthesis
rtl/cfg/cor_cfg_p8.sv
-f rtl/cor_rtl.f
