[tasks]
paired4
dedicated2

[options]
mode prove
timeout 900
depth 2

[engines]
smtbmc yices

[script]
paired4: read_slang -D SYNTHESIS -I . -G NUM_SLOTS=4 -G SCHEME=cor_pkg::SCHEME_PAIRED cor_pkg.sv cor_secded_pkg.sv cor_sys_pkg.sv cor_commit_gate.sv cor_rollback.sv cor_commit_fv.sv --top cor_commit_fv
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
