[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 2
timeout 900
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . cor_pkg.sv cor_secded_pkg.sv cor_lsu_pkg.sv cor_store_buffer.sv cor_store_buffer_fv.sv --top cor_store_buffer_fv
prep -top cor_store_buffer_fv
async2sync
memory_map
opt -fast

[files]
../rtl/include/cor_assert.svh
../rtl/pkg/cor_pkg.sv
../rtl/common/cor_secded_pkg.sv
../rtl/lsu/cor_lsu_pkg.sv
../rtl/lsu/cor_store_buffer.sv
cor_store_buffer_fv.sv
