[tasks]
paired4 proof paired
dedicated2 proof
cover paired

[options]
proof: mode prove
proof: depth 2
cover: mode cover
cover: depth 3
timeout 900

[engines]
smtbmc yices

[script]
paired: read_slang -D SYNTHESIS -I . -G NUM_SLOTS=4 -G SCHEME=cor_pkg::SCHEME_PAIRED cor_pkg.sv cor_secded_pkg.sv cor_sys_pkg.sv cor_commit_gate.sv cor_rollback.sv cor_commit_fv.sv --top cor_commit_fv
dedicated2: read_slang -D SYNTHESIS -I . -G NUM_SLOTS=2 -G SCHEME=cor_pkg::SCHEME_DEDICATED cor_pkg.sv cor_secded_pkg.sv cor_sys_pkg.sv cor_commit_gate.sv cor_rollback.sv cor_commit_fv.sv --top cor_commit_fv
prep -top cor_commit_fv
async2sync

[files]
../rtl/include/cor_assert.svh
../rtl/pkg/cor_pkg.sv
../rtl/common/cor_secded_pkg.sv
../rtl/sys/cor_sys_pkg.sv
../rtl/ck/cor_commit_gate.sv
../rtl/ck/cor_rollback.sv
cor_commit_fv.sv
