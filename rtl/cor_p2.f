// p2 build, simulation and lint
rtl/cfg/cor_cfg_p2.sv
-f rtl/cor_rtl.f
rtl/common/sim/fakeram7_2048x39.sv
rtl/common/sim/fakeram7_256x256.sv
rtl/common/sim/fakeram7_128x64.sv
