# Equivalence of mutant m72 in the MPU

# The found flag of an access that no region holds changes from 0 to 1. Such
# an access keeps the zero permissions it starts from, so both of its rules
# read them as denied: user mode needs the user bit, and machine mode needs
# the lock bit before it can deny. The region hits of the fetch and of each
# data port, and the regions before and after their register, are cut to free
# inputs on both sides. The logic that drives them is the same on both sides
# and too large for the solver. The module is then proved as one partition by
# SAT over one cycle. Create the mutated copy first with
# dv/mutants/run.py --prepare m72.

[options]

[gold]
read_slang -DSYNTHESIS -I rtl/include --top cor_mpu rtl/pkg/cor_pkg.sv rtl/sys/cor_sys_pkg.sv rtl/sys/cor_tmr_reg.sv rtl/sys/cor_mpu.sv
hierarchy -top cor_mpu
proc
flatten
expose -cut w:fetch_holds w:data_holds w:region_q w:region_d
prep -top cor_mpu

[gate]
read_slang -DSYNTHESIS -I build/mutants/m72/rtl/include --top cor_mpu build/mutants/m72/rtl/pkg/cor_pkg.sv build/mutants/m72/rtl/sys/cor_sys_pkg.sv build/mutants/m72/rtl/sys/cor_tmr_reg.sv build/mutants/m72/rtl/sys/cor_mpu.sv
hierarchy -top cor_mpu
proc
flatten
expose -cut w:fetch_holds w:data_holds w:region_q w:region_d
prep -top cor_mpu

[strategy sat]
use sat
depth 1

[partition cor_mpu]
merge *
