[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 2
timeout 900
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . cor_pkg.sv cor_secded_pkg.sv cor_bus_pkg.sv cor_tmr_hold.sv cor_dma_fifo.sv cor_axi_slave.sv cor_axi_slave_fv.sv --top cor_axi_slave_fv
prep -top cor_axi_slave_fv
async2sync
memory_map
opt -fast

[files]
../rtl/include/cor_assert.svh
../rtl/pkg/cor_pkg.sv
../rtl/common/cor_secded_pkg.sv
../rtl/bus/cor_bus_pkg.sv
../rtl/common/cor_tmr_hold.sv
../rtl/bus/cor_dma_fifo.sv
../rtl/bus/cor_axi_slave.sv
cor_axi_slave_fv.sv
