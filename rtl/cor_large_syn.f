// large build, synthesis
rtl/cfg/cor_cfg_large.sv
-f rtl/cor_rtl.f
