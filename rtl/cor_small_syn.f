// small build, synthesis
rtl/cfg/cor_cfg_small.sv
-f rtl/cor_rtl.f
