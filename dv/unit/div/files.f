rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/ex/cor_ex_pkg.sv
rtl/ex/cor_div.sv
rtl/ex/cor_div_unit.sv
dv/unit/lane/tb_lane_ref_pkg.sv
dv/unit/div/tb_div.sv
