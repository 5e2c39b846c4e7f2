[tasks]
proof
cover

[options]
proof: mode prove
timeout 900
proof: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . cor_pkg.sv cor_secded_pkg.sv cor_bus_pkg.sv cor_axi_master.sv cor_axi_master_fv.sv --top cor_axi_master_fv
prep -top cor_axi_master_fv
async2sync

[files]
../rtl/include/cor_assert.svh
../rtl/pkg/cor_pkg.sv
../rtl/common/cor_secded_pkg.sv
../rtl/bus/cor_bus_pkg.sv
../rtl/bus/cor_axi_master.sv
cor_axi_master_fv.sv
