rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/ex/cor_ex_pkg.sv
rtl/ex/cor_alu.sv
rtl/ex/cor_dsp_alu.sv
rtl/ex/cor_branch.sv
rtl/ex/cor_mac.sv
rtl/ex/cor_div.sv
rtl/ex/cor_div_unit.sv
rtl/ex/cor_lane_ex2.sv
rtl/ex/cor_lane.sv
dv/unit/lane/tb_lane_ref_pkg.sv
dv/unit/lane/tb_lane.sv
