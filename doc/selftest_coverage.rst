Self-test coverage
==================

The periodic checker self-test must detect at least 95 % of the stuck-at faults of the
synthesized checker and commit-gate netlist. This guide describes how you measure that figure,
what the measurement assumes, the figures of each set of patterns, and the faults that stay
undetected. The patterns themselves are described in the specification's section "Self-test".

Measurement
-----------

You run the measurement with ``make selftest-coverage``. It is not part of CI. The target
installs the fault simulator from ``dv/unit/selftest/requirements.txt`` (kyupy and numba, with
numpy) into a virtual environment at ``build/venv``, synthesizes the checker and the gate of the
large build alone, runs the unit testbench with ``+dump`` to write the patterns of one clean
round, and runs ``dv/unit/selftest/stuck_at.py``. ``SELFTEST_FAULTS=N`` samples ``N`` fault
classes instead of simulating the whole list, and the report then gives the confidence interval
at 95 % (normal approximation). The report goes to ``build/unit/selftest/coverage.txt`` and
every undetected fault to ``build/unit/selftest/undetected.txt``. The target fails when the
figure over the whole list is below 95 %, as it is at present.

Netlist
~~~~~~~

The synthesis script ``tools/synth_selftest.tcl`` reads the checker, the gate and the wrapper
``dv/unit/selftest/tb_selftest_cov_top.sv`` with the constraints ``syn/selftest_cov.sdc``. The
wrapper brings every input and output of both units to a port, and keeps only the fields of the
commit record that the rest of the core reads. The netlist is split into the primitives of each
cell's Liberty function (two-input AND and OR, inverters and buffers), and the asynchronous set
and reset of every flop are folded into its next state.

Fault list
~~~~~~~~~~

Both stuck-at values sit on every line of the split netlist, that is on every cell pin, on every
branch of a net and inside every cell. Equivalent faults are merged through buffers and
inverters and through the controlling value of AND and OR, and the figure counts the classes
that remain. The lines behind cell outputs that nothing reads (the carry of a full adder whose
carry is unused) are left out and counted apart.

Two kinds of fault cannot be found by any test that runs with the reset released, and the report
gives the figure without them as well:

- Redundant faults. A line tied to a constant held at that constant (the set input of every flop,
  which the synthesis ties high), and a fault inside a cell that has one net on two of its pins
  when the cell's outputs are the same with and without the fault for every value of its input
  nets. The script checks every such cell exhaustively.
- A reset pin held at its inactive value. It acts only while the reset is asserted, so no test
  that runs with the reset released can find it.

Simulation
~~~~~~~~~~

Every test group of the round is simulated in parallel, one bit per test. The netlist runs
fault-free from reset through fetch start, so the test starts from the fault-free state at its
placement, and each fault is then held for two cycles: the test group in CK and the test group
in WB. The simulation evaluates, level by level, only the logic that the fault and the
registers it changed reach, and only while its values differ from the fault-free run.

A fault is detected when one of these differs from the fault-free run:

======================================= ==================================================
Read back                               Outputs
======================================= ==================================================
direct compare, any difference in any   write enables, addresses and data of every GPR and
test                                    accumulator port, store commits, CSR write enable,
                                        withhold and cause, commit, trap, machine check,
                                        interrupt entry, the checker's compared, mismatch
                                        and fast-verdict outputs, WB records and their
                                        bypass views, store data and strobes, resume PC
signature, the folded word of any test  the other outputs, folded as the self-test folds
                                        them, with the PC words taken relative to the
                                        test's bundle PC and left out where the pattern
                                        flips a PC bit
gate registers after the WB cycle       any copy of the resume PC or start flag, or the
                                        three copies of the replay flag disagreeing
======================================= ==================================================

Before the faults are simulated, the script requires the fault-free netlist to give the RTL's
capture register and folded signature word in every test, as the unit testbench wrote them.

The measurement assumes the following:

- A copy of the resume PC or start flag that differs after the WB cycle is taken as detected,
  because the gate's copy error then shows in the signature of the next test group.
- The signature register is taken as lossless. Two different sequences of folded words give the
  same signature with a chance of about one in 2^32.
- The pending-replay output is not read back. It only holds a test back.

Results
-------

Every figure is over the whole collapsed list of the large build (``make selftest-coverage``).
On commit ``c64f12e`` the patterns reach 74.35 % (144,210 of 193,958 classes), so the target of
95 % is missed. Two attempts at the patterns were made, and no third is made. The better attempt
reached 81.24 % on its own tree, which has neither the gate's loop write nor its divide
let-through. The patterns reach neither (see "Undetected faults"). The miss is listed in
``doc/known_issues.rst``.

On commit ``c64f12e`` the netlist has 21,098 cells and 3,735 flops. The list holds 447,638 faults
on 223,819 lines in 193,958 equivalence classes, with 27,936 faults of unused cell outputs left
out. Of the classes, 14,256 are redundant and 3,736 hold a reset pin at its inactive value.

=========================== =========== ========== ================= ==================
Patterns                    Classes     Whole      Without           Without redundant
                            detected    list       redundant faults  faults and reset
                                                                     pins
=========================== =========== ========== ================= ==================
merged tree, before this    120,809     67.49 %    72.63 %           74.29 %
work (1,030 tests)
first attempt (1,308)       142,282     79.49 %    85.53 %           87.50 %
second attempt (2,019),     145,410     81.24 %    87.42 %           89.42 %
in the RTL
second attempt on commit    144,210     74.35 %    80.25 %           81.95 %
``c64f12e``
=========================== =========== ========== ================= ==================

The first three rows were measured on the tree of their attempt, whose netlist had 18,574 cells,
3,729 flops and 178,996 classes. Over the uncollapsed list the four rows reach 70.42 %,
79.93 %, 81.36 % and 76.13 %. The round of the second set has 8,076 test groups, of which the
fault-free netlist withholds 5,516 and commits 2,544. On commit ``c64f12e`` the fault simulation
took 215 s with two processes, and the whole target about 16 minutes on the loaded shared
machine.

The merged tree flipped each record bit in one lane of the pair under test and placed every
pair on its own slot. The first attempt set each bit in one lane and cleared it in the other, so
that every comparator sees both differences, and added the unpaired layout in off mode, the
system operations, the tests in which one lane alone writes a CSR, sets up a loop, branches and
loads, a trap test of each kind in every lane, the flips of every loop register bit and more
interrupt tests. It also read back the bypass views and the armed enables, which the merged tree
did not read. The second attempt split the tests with the verdict forced clean into one that
sets the bit in every lane and clears it in the main lane and one that does the reverse, so
that each lane's compare against lane 0 at the gate sees both differences, varied the slots of
the unpaired layout, put two lanes on one slot, and doubled the trap tests and quadrupled the
single-lane tests.

Undetected faults
-----------------

The table groups the 49,748 undetected classes of commit ``c64f12e`` by cause.
``build/unit/selftest/undetected.txt`` lists every one with the outputs and registers that it
reaches, and whether any test excites it.

============================================= ======== ======== ==========================
Group                                         Stuck    Stuck    Cause
                                              at 0     at 1
============================================= ======== ======== ==========================
redundant faults                              4,048    10,208   no test can find them
loop write and count-down of the gate         5,107    8,571    not aimed at by the
                                                                patterns
withhold decision of the gate                 3,319    6,316    masked by a higher cause
reset pins at their inactive value            0        3,736    act only in reset
resume PC load, debug PC write, boot address  1,645    1,834    held by the test marker
store-data correction and copy compares       1,073    1,656    need a codeword or copy
                                                                error
write-back selection                          779      1,139    too few selecting tests
checker verdict registers                     65       216      masked by a higher cause
deferral flag of the gate                     16       18       held during a test
pending-replay tap                            1        1        not read back
============================================= ======== ======== ==========================

The groups are these:

- Redundant faults. They lie on the set pins of the flops, which the synthesis ties high, and in
  the cells that have one net on two input pins (for example an AO32 whose inputs A2 and A3
  share a net).
- The loop write and count-down of the gate. The gate applies a loop write (LPSETUP, or a CSR
  write to a loop's start, end or count) of a group that ends its bundle before that bundle's
  count-down. It forms the loop registers after the write, steps the loops from them to the
  next PC, and counts a written count down in the CSR write data. These faults reach only the
  next PC, the gate's resume PC, the loop count-down and the CSR write data, and only in a test
  that commits a bundle-end group with a kept loop write and falls through, and the patterns do
  not aim at it. Of its undetected classes, 12,547 are excited, but no read-back sees them.
- The withhold decision of the gate. Each term (the group and pair compares, the lane layout
  and slot checks, the loop compares, the verdict recompute and the resume-PC match) is seen
  only in a test where no higher-ranked cause withholds the group. A mismatch or an ECC flag
  masks every term below it, and most undetected faults here sit in compares of a lane against
  lane 0 or against another lane's slot in layouts that the patterns reach too rarely. The
  last rule adds 872 classes, most of which reach the BTB target together with the next PC
  (419) or the trap and debug outputs (428).
- The resume PC load. The test marker keeps the gate from loading its next resume PC, the debug
  PC write is never driven, and the boot address is read only before fetch starts, so the
  multiplexer inputs of these paths and the replay flag's withhold path are never selected
  while a test runs.
- The store-data correction and the copy compares. The SECDED correction of the WB store data
  and the votes and compares of the triplicated strobes, resume PC and start, replay and
  deferral flags act only when a codeword or a copy is wrong, which no pattern can cause.
- The write-back selection. The loop setup count and field, the CSR write data and address, the
  trap value and cause, the BTB target, the commit record's slot bits and PC and the write
  ports' overwrite checks are priority multiplexers over eight lanes. A fault on one lane's path
  shows only when that lane alone is selected with the right data bit, which the single-lane
  tests give about sixteen times per lane and round.
- The checker verdict registers. The fast verdict and the field masks of a pair are masked in
  the same way as the gate's decision where another lane already fails.
- The deferral flag of the gate. The gate holds a triplicated flag once it has let a group with
  a committing divide go ahead of an interrupt entry (``deferred_q``). The divide flag is
  formed outside the checker and gate, from the core's own CK records, and reaches the netlist
  as a port that the fault simulation holds at 0. The gate ignores that port and holds the
  deferral flag while a test group is in WB, so no test changes either decision, and the flag is
  not read back. Of these classes, 26 are excited.

The report lists each undetected class with the outputs and registers that it reaches, and the
table merges those lists by the following rules, in this order:

1. A class on a redundant line or on a reset pin at its inactive value is counted as such.
2. One that reaches many outputs through shared logic is counted with the withhold decision.
3. One that reaches the loop count-down output is counted with the loop write.
4. One that reaches only the gate's deferral flag is counted with that flag.
5. One that reaches only the resume PC, the next PC, the architectural PC or the gate's start
   and replay flags is counted with the resume PC load.
6. One that reaches only the store data, its strobes, the checker's store codeword or a copy
   error output is counted with the store-data correction.
7. One that reaches only checker registers is counted with the verdict registers.
8. One that reaches only the pending-replay output is counted with its tap.
9. One that reaches only the write-back outputs named above is counted with the write-back
   selection, and the rest (trap, debug break, serialize and withhold cause outputs) with the
   withhold decision.
