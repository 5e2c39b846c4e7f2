# Equivalence of mutant m38 in the phase table

# The default entry of the read mux is used only for an index past the last
# entry, and such an address reads zero and writes nothing. The proof takes
# the 8-entry table of the small builds, where indices 8 to 63 reach the
# default. With 64 entries every index selects its own entry.
#
# The read word and the address decode differ or are cut at such an index, so
# they are left unmatched and the module is proved as one partition. It goes
# to the SMT solver because the SAT strategy did not finish in ten minutes.
# Create the mutated copy first with dv/mutants/run.py --prepare m38.

[options]

[gold]
read_slang -DSYNTHESIS -I rtl/include -G NUM_SLOTS=4 -G PHASE_ENTRIES=8 --top cor_phase_table rtl/pkg/cor_pkg.sv rtl/sys/cor_tmr_reg.sv rtl/fe/cor_phase_table.sv
hierarchy -top cor_phase_table
proc
flatten
prep -top cor_phase_table

[gate]
read_slang -DSYNTHESIS -I build/mutants/m38/rtl/include -G NUM_SLOTS=4 -G PHASE_ENTRIES=8 --top cor_phase_table build/mutants/m38/rtl/pkg/cor_pkg.sv build/mutants/m38/rtl/sys/cor_tmr_reg.sv build/mutants/m38/rtl/fe/cor_phase_table.sv
hierarchy -top cor_phase_table
proc
flatten
prep -top cor_phase_table

[match cor_phase_table]
gold-nomatch old_word
gold-nomatch new_word
gold-nomatch bad_address
gold-nomatch write
gold-nomatch index
gold-nomatch field
gold-nomatch strobe_mask
gold-nomatch g_entry*
gate-nomatch old_word
gate-nomatch new_word
gate-nomatch bad_address
gate-nomatch write
gate-nomatch index
gate-nomatch field
gate-nomatch strobe_mask
gate-nomatch g_entry*

[strategy sby]
use sby
depth 1

[partition cor_phase_table]
merge *
