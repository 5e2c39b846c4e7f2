// p2 build, synthesis
rtl/cfg/cor_cfg_p2.sv
-f rtl/cor_rtl.f
