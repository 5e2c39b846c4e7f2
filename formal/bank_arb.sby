[tasks]
proof
cover

[options]
proof: mode prove
timeout 900
cover: mode cover
cover: depth 20

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . cor_bank_arb.sv cor_bank_arb_fv.sv --top cor_bank_arb_fv
prep -top cor_bank_arb_fv
async2sync

[files]
../rtl/include/cor_assert.svh
../rtl/lsu/cor_bank_arb.sv
cor_bank_arb_fv.sv
