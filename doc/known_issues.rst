Known issues
============

This list holds every feature not yet built, every missed target, every failing test and every
weakness found by a test, a model or by reasoning. Each line gives the reason. Tests that fail
stay in the suite, are listed here and in ``dv/tests/known_fail.txt``, and are reported by the
program runner without failing ``make test``. None of these is waived.

Failing tests
-------------

A failing program is listed in ``dv/tests/known_fail.txt`` with the builds and modes in which
it fails, and ``make test`` reports it without failing. No program is listed at present.

Missed targets and open results
-------------------------------

* The cycle rules hold on every program that is held to them, on every build (``make
  test-top``, which fails a program whose opportunistic count differs from off mode or whose
  mandatory count differs from off mode plus one per split bundle). The 43 programs that run
  without them are listed under "Weaknesses" with their reasons, so the rules are not shown
  for interrupts, DMA traffic, resets, debug commands or forced faults.
* An upper-slot divide now waits in every mode while the group in EX2 is held, so it no longer
  overlaps a device access or a bank wait of the bundle before it. This costs off mode cycles
  where a program has such a divide right behind one. Measured on the same code base with and
  without the rule, it added 20 cycles to ``randdev_p2_1`` in off mode (1463 against 1443), 21
  to ``randdev_p8_1`` (2649 against 2628) and 3 to ``rand_large_8`` (2825 against 2822), and
  the other programs of the large build kept their off-mode counts (the same runner).
* Timing at 400 MHz is not met at the ASAP7 slow corner (``make synth``). After the second
  attempt at each failing path group, the large build's worst setup slack is -333 ps and its
  total negative slack -373,307 ps, with failing endpoints in seven units: the lanes (-333 ps,
  the operand bypass through an EX1 adder), the load-store unit (-323 ps), the pipeline control
  (-174 ps), decode (-172 ps), the accumulator file (-158 ps) and the register file (-58 ps)
  behind the checker's WB record, and fetch (-48 ps). Register read and rollback meet the
  clock. Before the second attempt the same target gave -876 ps. The bus work of the latest
  release made it worse again without a path being reworked: -427 ps worst slack and
  -553,554 ps total, with failing endpoints in the lanes (-427 ps), the load-store unit
  (-361 ps), decode (-244 ps), the CSRs (-221 ps), the core pipeline (-181 ps), fetch
  (-142 ps), the register file (-41 ps) and the safety manager (-8 ps). ``doc/timing.rst``
  lists the paths and the changes. ``make pnr`` does not exist yet.
* The I-cache's F1 side misses the clock in the latest ``make synth`` of the large build. Ten
  parity read registers beside the data macros (``side_rdata_q``) miss by up to 24 ps, on a path
  from the self-test control through the fetch fire into their enable. The F2 path meets it with
  422 ps to spare (see "I-cache F2 path" in ``doc/timing.rst``).
* The full campaign (``make fi-full``: 24,000 injections, of them 20,000 into pipeline and checker
  flops, on the large build in mandatory mode) did not finish on this release, because the shared
  machine ran it at a fraction of its usual speed. This is the second attempt at the target. The
  campaign leaves out the large build's known failures, the programs whose interrupts, DMA or
  debug commands come from sidecars, which the injection harness does not replay, and
  ``phase_steer_force``, whose golden run carries planted upsets. Its first 20,368 runs (16,932
  pipeline, 1,739 register-file and 1,697 TCM flips) gave 3 data and 2 flow failures, all from
  pipeline flops (0.03 % of those runs, against an allowance of 0.1 %), and none from
  register-file or TCM flips. The failures came from the DMA sequencer state of the load-store
  unit (three wrong DTCM words), the configuration port's queue of core window writes, and a
  phase-table entry. Every replay without a divide took at most 10 cycles. Nine replays of divide
  bundles took 39 or 40 cycles, over the target: a divide whose operand was read with a
  correctable error (five register-file flips), or whose decode record carried a flip (three),
  divides again on the replay instead of reusing its kept result, and so does one divide behind a
  flip of the WB register's valid bit. In the first two cases the kept result was computed from
  the flipped operand or operation, so its tag rightly misses on the replay. Meeting the target
  there needs the divide to start from corrected operands, which the divider does not do. The
  run before, on the release before the CSRs were triplicated, gave 44 failures (0.22 %) and a
  worst replay of 12 cycles without a divide.
* Two of the mutant rows survive and are waived in the table with their reasons (``m09``, a
  double-error flag that no unit testbench reaches, and ``m18``, a read enable that is argued to
  be redundant but not proved so). Rows m10, m19, m28, m14 and m36 left the table because
  their lines are gone, and replacements were drawn.
* The checker self-test reaches 64.0 % stuck-at coverage (plus or minus 3.0 % on a sample of
  1,000 faults) of the checker and commit-gate netlist, against the target of 95 %
  (``make selftest-coverage``). This is the second attempt: the first compared the gate's
  outputs only, and the second added the checker's WB records. The gate's trap cause, EPC and
  value, CSR write address and data, BTB update, retired-operation count and next resume PC are
  not read by the self-test, and most undetected faults lie there.
* CI time: measured phase by phase, ``make ci`` comes to about 6,900 CPU seconds, against
  9,100 for the release (``doc/ci.rst``). That is about 64 minutes on two cores, within the
  120-minute limit of CI but short of the 6,000 CPU seconds that were aimed at, and not within
  the requirements' aim of ten minutes for lint, test and elab and half an hour with the
  mutants. The mutants (2,200), the unit testbenches (1,500) and the harness builds (1,400)
  dominate. A clean run of ``.ci/run`` on this release took 6,538 CPU seconds (1,049 s on eight
  cores), which is about 55 minutes on two.
* A model build takes little from the compiler cache. Verilator puts the design into one root
  class, and a change that adds or drops a variable changes its header, which every generated
  file includes. The mutant runner therefore builds the rows of one test together, and a row
  whose change sits in a function that sets a parameter (``m31``) still costs a build of its
  own (222 CPU seconds).
* Line and branch coverage and the formal proofs do not run yet.

Safety counting
---------------

These events are not counted, or not counted where the register name says:

* ``CNT_ACC_UNCORR`` never counts. The lanes carry one flag for an uncorrectable operand, so
  every machine check counts in ``CNT_GPR_UNCORR``, accumulator errors included.
* A second bus write error that arrives while the first waits for its syndrome record is
  counted in ``CNT_BUS_WRITE`` but leaves no syndrome.
* ``CNT_PHASE_PARITY`` and ``CNT_BUS_WRITE`` are read back by the safety manager's own
  testbench only. No top-level program reads them, and the saturation preset leaves them out.
* ``CNT_ITCM_CORR`` and ``CNT_ITCM_UNCORR`` count bundles in D, and ``CNT_DTCM_CORR`` counts
  loads as they leave EX2, including bundles and loads that are flushed later, for example
  behind a mispredicted branch. Errors that DMA reads correct, and store-buffer entries that the
  drain finds uncorrectable, are not counted (the latter raise ``fault_fatal_o``). A DTCM read
  that is uncorrectable only in the first pass of its group (a wrong-row read) shows in
  ``CNT_REPLAY`` and the syndrome, not in ``CNT_DTCM_UNCORR``.
* The testbench checks the corrected pulse, the fatal level and the faulty-pair vector in every
  cycle, and the syndromes' cause, pair and bundle PC, the replay and mismatch counters and
  ``SAFE_FAULTY`` at the end of every run. It bounds the ITCM and DTCM correction counters only
  from below after planted upsets, because they count flushed visits that the reference model
  cannot predict, and it does not compare the syndromes' field mask, which the trace does not
  carry. Phase-table parity errors and two errors of one kind in one cycle are covered by the
  safety manager's own testbench only (``make test-unit-safety``). Runs with forced lane faults
  (``make test-faults``) and with forced mismatches (``irq_mismatch``, ``dbg_mismatch``,
  ``irq_device``, ``hwloop_mismatch``) skip the per-cycle checks.
* Saturation is tested at the top level by ``safety_counters``, in which the testbench presets
  every counter up to ``CNT_COPY_FIX`` to ``0xFFFF_FFFE``. Only ``CNT_REPLAY`` and the four TCM counters receive events
  there and saturate. The others are shown to hold the preset. The safety manager's own
  testbench models saturation but its counts never reach it.
* No top-level program produces a copy disagreement whose count is read back, so
  ``CNT_COPY_FIX`` is checked at the top level only as zero (or as the preset). The copy repairs
  of the checker, the commit gate and the rollback controller are checked in the commit
  testbench (``make test-unit-commit``) at their outputs, not at the counter.
  ``safety_machine_check`` reads ``CNT_GPR_UNCORR`` and both syndromes after a machine check on
  an uncorrectable ``x7``, and then resets the core after the fatal fault. ``safety_repair_count``
  reads ``CNT_FAULTY_PAIRS`` after a re-pairing. ``CNT_GPR_CORR`` and ``CNT_ACC_CORR`` are read
  after a testbench upset in ``safety_rf_upset``. The machine check is only made from the GPR
  file, so an uncorrectable accumulator is not run at the top level.

Weaknesses
----------

* A flip of one lane's CK valid bit while CK is empty makes a phantom group, which the gate
  withholds. When a divide waits in EX2 at that moment, the withhold flushes it and its replay
  divides again, so the commit can come up to ``DIV_CYCLES`` + 8 (41) cycles after the
  withhold, over the replay target. The WB stage no longer does this, because its group valid
  bit is voted. The CK valid bits are held once per lane and are not voted in the same way,
  because the CK bypass and the RR interlocks read them. A phantom CK record must therefore be
  flushed together with every consumer that took its stale result. Found by reasoning.
* A device that never answers holds the oldest group in EX2 for good, and with it every
  interrupt and halt. The master has no time-out.
* The load-store unit testbench (``make test-unit-lsu``) makes device stores but no device
  loads. Device loads are tested in the device port's own testbench (``make
  test-unit-lsu_device``), which drives the store-buffer head from a model, and by the
  top-level device programs.
* An I-cache refill is released once the bundles ahead of the miss have left D and no branch
  is left in RR or EX1, but it does not wait for an older bundle that traps or serializes. Such
  a bundle redirects fetch from WB after the refill has gone out, so the line is read off the
  program's path. If split bundles then run before that line is fetched, the refill's wait can
  absorb their cycles, and mandatory mode can take fewer cycles than the rule. Found by
  reasoning, no test program shows it.
* Holding a refill until the branches ahead have left EX1 slows code outside the ITCM in every
  mode. ``ext_calls`` on the large build took 822 cycles in off mode with refills that started
  at the miss and 880 with the release, both before the BTB held cached branches
  (``make tb-modes BUILD=large ELFS=build/tests/8/ext_calls.elf``, seed 1).
* The bank request of a load, its grant and the bank word are shared by both lanes of a pair.
  A flip that drops a load's request before its grant gives both lanes the word held from the
  previous cycle, and the address fold catches it only when that word came from another
  address.
* A window load is read once through the shared register port and held as a codeword for both
  lanes of a pair, so a fault in that read before the encoder is seen by both lanes alike. The
  access-fault decision of a window access is held once for both lanes too, so a flip of it
  raises or hides a window access fault on both lanes alike.
* The DTCM address fold cannot detect every wrong-address read with seven check bits. Reads
  whose word offset differs in an odd number of bits, in two bits or in one run of adjacent
  bits always show as uncorrectable, and 1 in 64 of the other differences reads clean (see the
  specification's chapter on error-correcting codes).
* In a run of ``rand_p8_2`` (paired 8-slot build, opportunistic mode) in which pair 1 had been
  marked faulty by a shadow-load mismatch that is fixed since, ``csrr minstret`` at bundle
  ``0x2280`` read one less than the model expects. The cause is not found, and no stuck-lane
  run reads ``minstret`` after re-pairing.
* A fetch fault flag that fails its parity withholds the group with the ECC cause (2), so its
  syndrome reads as a corrected ECC error although no TCM word changed. The flag reaches the
  gate as the lanes' fetch ECC flag, and a cause of its own would need a new field carried from
  D through EX1, EX2 and CK in every lane record.
* A flagged register read whose group is flushed by an older group after the operand entered
  EX1 still has its entry rewritten and counted in ``CNT_GPR_CORR`` or ``CNT_ACC_CORR``. The
  replay reads a clean word, so no syndrome records that bundle.
* The steering copies are checked by their agreement assertions, the decoder testbench and
  ``phase_steer_force``, which forces the shadow copy's mode and required pairs. No test forces
  each steering flop on its own (the covering-test column of review row R7 says so).
* A stuck lane is found only by a checked pair. In off mode, and in opportunistic mode for a
  slot whose shadow slot is live, its wrong results commit unseen. The stuck-at runs of
  ``make test-faults`` therefore run mandatory mode until the pair is marked before they test
  the off and opportunistic maps.
* The AXI slave's response bookkeeping (the write tags and their IDs, the collected burst
  response, the TCM of the writes in flight, the read count and the read beat count) is held
  once without parity. A flip there gives a wrong ``BID``, ``RID`` or response, a B response
  early or late, an early or late ``RLAST``, or a burst that never completes, but never a TCM
  write. The same holds for a flip of the last flag of a beat that fails its parity check.
* The harness still clears the assertion errors of the first reset cycles
  (``context->gotError(false)`` in ``dv/tb/tb_main.cc``) although the assertions no longer fire
  there, so an assertion that did fire in those cycles would go uncounted.
* A flip of bit 41 of a phase-table entry ended in a flow failure in the partial full
  campaign, although each entry carries parity. The cause is not found.
* The MPU checks a fetch at the address of the first slot that issues, so a region boundary
  inside a bundle is not checked for the later slots of that bundle.
* The MPU data check sits in EX1 between the address add and the bank request, one of the long
  paths of the design, and has not been timed.
* Synthesis joins registers that are equal from reset on. It merged the F2 fault flag of fetch
  with the copy that its parity is taken from, so the synthesis script holds that pair apart by
  name. ``make synth`` checks that pair and every triplicated register, but a deliberate copy
  added later is not held apart until the script or the RTL names it.
* The simulator evaluated ``$past`` of a signal declared inside a generate loop with the value
  of another iteration (an assertion on phase entry 1 fired after a write to entry 0). The phase
  table's assertions avoid that form, but assertions elsewhere that use it may check the wrong
  signal.
* 43 programs run without the cycle rules (their ``.args`` sidecars say ``no-cycle-rule`` and
  give the reason), because something outside the program meets each mode at a different
  bundle or costs a mode cycles that the rule does not count:

  ========================================================= =====================================
  Programs                                                  Reason
  ========================================================= =====================================
  ``irq_basic``, ``irq_nest``, ``irq_divide``,              interrupts arrive at fixed cycles
  ``irq_mismatch``, ``irq_device``, ``hwloop_irq``
  ``dbg_run``, ``dbg_break``, ``dbg_loop``,                 the debug driver polls the status
  ``dbg_mismatch``, ``reset_dbg_halt``                      over APB, or the halt lands at a
                                                            fixed cycle
  ``dma_mailbox``, ``dma_shared``, ``dma_store_race``,      DMA takes TCM ports at fixed cycles
  ``rand_BUILD_9``, ``randdma_BUILD_1``,
  ``reset_bus_apb``, ``reset_bus_dma``,
  ``reset_bus_narrow``, ``reset_dbg_device``
  ``reset_bus_device``, ``reset_bus_refill``,               a reset meets each mode at another
  ``reset_bus_store``                                       access, and a cut access costs a trap
  ``reset_core_*``, ``safety_machine_check``                every run after a core reset takes
                                                            the reset value of ``CFG_MODE``
  ``hwloop_mismatch``, ``device_shadow``,                   forced upsets or a stuck lane replay
  ``safety_repair_count``                                   in the checked modes only
  ``selftest_*``                                            each self-test takes issue cycles
  ========================================================= =====================================

* The core-reset programs and the random programs with DMA traffic (``rand_BUILD_9``) do not
  run on the paired 8-slot build, the core-reset programs not on the paired 2-slot build either,
  and ``dma_shared``, whose DMA rewrites words that the program loads, runs on the large and
  small builds only. In ``dma_store_race`` and the ``randdma_*`` programs DMA and the core write
  the same words at the same time but never the same bytes (DMA the upper halfword, the core the
  lower one), so the free order of a DMA write and a core store to one byte is not run.
* The first request of the AXI master after a reset is the program's next device access or
  refill, a few cycles after the pin rises, because only the core makes requests on that port.
  The master's own testbench (``make test-unit-axi_master``) makes one in the first cycle.
* After a core reset the testbench takes the device RAM words of the device stores that it still
  expected, and of every write requested before the reset, as the device holds them, so a
  committed device store lost at a core reset is not checked.
* A device load or refill that a bus reset cuts is accepted as an access fault only when the
  fault comes in the first commit record of its bundle and within 32 cycles after the pin
  rises, so ``reset_bus_device`` places each device load alone in slot 0. A committed device
  store that does not reach the bus by then is taken as cut without further check there. The
  bus-error interrupt of a store cut by a bus reset is checked in ``reset_bus_store``.
* The reference model alone (``make tests-model``) cannot run the reset programs, which wait
  for a reset that only the testbench gives, nor the programs that need ``+icache=1``,
  ``+device_bus=1`` or ``+refill_error``.

Hardware loops and debug
------------------------

* An LPSETUP or a write to a loop CSR in the last bundle of a running loop body counts the
  bundle down with the registers from before the write, where the reference model applies the
  write first. The specification tells you to avoid both, and no test runs them.
* The CSR port refuses every access in user mode, so a CSR register command while the core is
  halted in user mode answers with the error bit.
* EBREAK entry is covered by the debug unit's testbench only (``make test-unit-debug``). No
  top-level program enables it, and the reference model does not follow it.
* An upset in the fetch copy of a loop count is tested in the core-level testbench (``make
  test-unit-irqcore``) only. Halts and interrupts that meet a withheld group run at the top level
  in ``dbg_mismatch`` and ``irq_mismatch``, where the testbench flips one result of a marked
  group instead of injecting into a flop.

Open points of the specification
--------------------------------

The reference model takes the readings below where the specification is silent. Each is a
question for the specification, and the model changes with its answer.

* A load that takes every byte from an older store-buffer entry over a DTCM word with an
  uncorrectable error raises a load access fault in the design. The specification does not say
  whether the bank word's check applies when no byte of it is used, so ``ecc_uncorrectable``
  lets the store drain first.
* An uncorrectable ITCM word in a slot before the one at which execution enters its bundle is
  taken to raise nothing, because that slot is not issued. ``ecc_uncorrectable`` resumes after
  the fault at the next bundle and does not test this.

* ``lpend`` holds the address of the last bundle of the body. A count of 0 or 1 runs the body
  once. Where both loops end on one bundle, loop 0 is the inner loop. A taken branch in the last
  bundle leaves the loop without counting.
* Resuming from a breakpoint commits the bundle at the breakpoint before the breakpoint can
  halt again.
* A breakpoint at the bundle of a withheld group does not halt before the replay, because a
  halt follows the interrupt's boundary rule and the replay commits first. The testbench takes
  this reading (``dbg_mismatch``).
