# Equivalence of mutant m12 in the decode stage

# Only the lane agreement flag changes between the two sides, and it is read
# by an assertion alone. The flag is compared with the lane registers as free
# inputs and every other output dropped. Create the mutated copy first with
# dv/mutants/run.py --prepare m12.

[options]

[gold]
read_slang -DSYNTHESIS -I rtl/include --top cor_decode rtl/pkg/cor_pkg.sv rtl/common/cor_secded_pkg.sv rtl/fe/cor_fe_pkg.sv rtl/common/cor_secded39_dec.sv rtl/id/cor_decoder.sv rtl/id/cor_bundle_check.sv rtl/id/cor_repair_map.sv rtl/id/cor_steer.sv rtl/id/cor_decode.sv
hierarchy -top cor_decode
proc
flatten
expose w:rr_copies_agree
expose -cut w:rr_q
delete -output o:* w:rr_copies_agree %d
prep -top cor_decode

[gate]
read_slang -DSYNTHESIS -I build/mutants/m12/rtl/include --top cor_decode build/mutants/m12/rtl/pkg/cor_pkg.sv build/mutants/m12/rtl/common/cor_secded_pkg.sv build/mutants/m12/rtl/fe/cor_fe_pkg.sv build/mutants/m12/rtl/common/cor_secded39_dec.sv build/mutants/m12/rtl/id/cor_decoder.sv build/mutants/m12/rtl/id/cor_bundle_check.sv build/mutants/m12/rtl/id/cor_repair_map.sv build/mutants/m12/rtl/id/cor_steer.sv build/mutants/m12/rtl/id/cor_decode.sv
hierarchy -top cor_decode
proc
flatten
expose w:rr_copies_agree
expose -cut w:rr_q
delete -output o:* w:rr_copies_agree %d
prep -top cor_decode

[strategy sat]
use sat
depth 1

[partition cor_decode]
merge *
