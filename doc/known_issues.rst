Known issues
============

This list holds every feature not yet built, every missed target, every failing test and every
weakness found by a test, a model or by reasoning. Each line gives the reason. Tests that fail
stay in the suite, are listed here and in ``dv/tests/known_fail.txt``, and are reported by the
program runner without failing ``make test``. None of these is waived.

Features not yet built
----------------------

* Hardware loops. LPSETUP raises an illegal-instruction exception, the loop fields of the
  group record are tied to zero, and the commit gate's comparison of carried and committed loop
  state (review finding R20) does not exist yet.
* Debug run control. Every transfer on the APB debug port answers with an error and has no
  effect.
* I-cache. Code runs from the ITCM only.
* Device accesses from the pipeline. The AXI master is built and tested on its own
  (``make test-unit-axi_master``), but the load-store unit does not hand it requests, so device
  loads and stores raise access faults. The issue rules of device loads, the held response, the
  hold-off of interrupts and halts behind an issued device load (an input of the commit gate,
  tied low) and the bus write error record are not built. The testbench's device model and its
  checks run on every program, and the reference model predicts the access faults
  (``+device_bus=0``) until then. ``device_fifo`` and the random device programs
  (``randdev_*``) are not in the test list yet.
* Periodic checker self-test. The ``ST_*`` registers answer ``PSLVERR``, ``CNT_SELFTEST_FAIL``
  reads zero and syndrome cause 7 never occurs. The 95 % stuck-at coverage target of the
  self-test is not measured.
* Reset blocking of the bus and debug domains: their synchronizers raise a block ahead of the
  reset, but the AXI, APB and debug units do not take it yet, so only the core domain's TCM
  enables are blocked. The top-level tests of each reset alone in mid-traffic (core reset
  during a store drain and a read-modify-write, debug reset, bus reset during an APB transfer)
  and of an access in the first cycle after each reset are not written.
* The copy-disagreement flags of the triplicated CSRs, interrupt registers, MPU regions, retry
  state and safety registers are not connected, because the safety manager has no counter for
  them.

Failing tests
-------------

Each program below is listed in ``dv/tests/known_fail.txt`` with the builds and modes in which
it fails.

* ``hwloop``, ``hwloop_irq`` and ``hwloop_mpu`` (every build and mode): hardware loops are not
  built.
* ``dbg_run``, ``dbg_break`` and ``dbg_loop`` (every build and mode): the debug port is not
  built.
* ``phase_window`` (paired 8-slot build): the program reads ``CFG_ID`` through the local
  register window. ``CFG_ID`` now holds ``NUM_REGS / 32`` in bits 11:8, as the interface guide
  gives, and the program passes on the large and paired 2-slot builds. It has not been run
  again on the paired 8-slot build.
* ``dma_mailbox`` (small build): the load of the mailbox flag returns 0 where the model expects
  1. The cause is not found. The program does not assemble for the 2-slot builds (``.org``
  moves backwards), so it runs on the large, small and paired 8-slot builds only.
* ``rand_large_3``, ``rand_large_5`` (large build), ``rand_p8_1`` and ``randiss_p8_5`` (paired
  8-slot), mandatory mode only: the cycle count differs from off mode plus one per split
  bundle, see "Missed targets".
* ``randiss_large_2`` and ``randiss_large_5`` (large build, every mode), ``randiss_large_3``,
  ``rand_large_4``, ``randiss_large_4`` and ``rand_large_5`` (large build, opportunistic mode):
  a bundle holds a store in slot 0 and a load of the same word in slot 1, and runs in
  opportunistic mode with slot 4 live and slot 5 a NOP, so lane 5 shadows the load alone. Lane
  5's load result differs from lane 1's, the group is withheld three times and pair 1 is marked
  faulty in a fault-free run. The likely cause lies in the shadow lane's merge of the slot-0
  store, whose pair runs slot 4 unchecked in that group. ``randiss_large_2`` fails the same way
  on the design before this release's re-pairing fixes. Once pair 1 is marked, the runs go on
  with re-paired groups and end with the model's state.
* ``make test-faults`` on the large build: in every stuck-lane run an assertion fires. In
  mandatory mode it is the pipeline control's ``one_step_skipped_per_split``, a few cycles after
  the pair is marked and its slots are re-paired, which points at the step rule meeting
  re-paired groups. In off and opportunistic mode it is the phase table's
  ``grouped_select_matches``, while the testbench forces the default mode to mandatory. The
  stuck-lane runs passed, 26 of 26, before the divider rule and the phase table were merged
  with re-pairing, and the small build's runs pass. The cause is not found. The target reports
  the failure and, because it is listed in ``dv/tests/known_fail.txt``, does not fail
  ``make test``.

Missed targets and open results
-------------------------------

* Mandatory mode takes exactly one cycle more per split bundle than off mode on every program
  but the four random programs listed above, which differ by one or two cycles in either
  direction (``make test``, which now fails any other program whose count differs). This is the
  second attempt at the target: the first met it on 156 of 194 programs, and the divider rule,
  the held-group bypass and the step rule of this release brought the rest in. The cause of the
  remaining differences is not found.
* Timing at 400 MHz is not met at the ASAP7 slow corner (``make synth``). The large build's
  worst setup slack is -726 ps, with failing endpoints in ten units: fetch (-726 ps, the
  registered CK verdict into an ITCM read-row register), the lanes (-682 ps), the load-store
  unit (-545 ps), decode (-456 ps), the register read (-428 ps), the pipeline control
  (-389 ps), rollback (-348 ps), the safety manager's counters behind the APB select (-217 ps),
  the CSRs (-79 ps) and the accumulator file (-31 ps). ``doc/timing.rst`` lists the paths. This
  is the first synthesis of the whole design, and no path has been fixed in the RTL yet. The
  decode, register-read, pipeline-control and rollback paths all end on the EX1 hold behind the
  load-store unit's bank grant, and cannot be met until that grant leaves the hold. ``make
  pnr`` does not exist yet.
* The full campaign (``make fi-full``) misses its allowance. Its last run, before the CSRs were
  triplicated, gave 21 data and 23 flow failures from pipeline flops (0.22 %, against 0.1 %),
  and none from register-file or TCM flips. Of the 44, 30 came from the single-copy CSRs that
  are triplicated now, 2 from the reset synchronizer (triplicated since), 4 from lane EX2 and
  CK records, 2 from D's RR record, 4 from fetch's F2 fault flag and skid buffer, one from D's
  bundle register and one from the sticky fatal flag. The worst replay without a divide took
  12 cycles (a flip in the checker's WB register that the gate saw as a control-copy
  disagreement), over the 10-cycle target, and 41 cycles with a divide. The campaign has not
  been repeated on this release. ``make fi-smoke`` and ``make fi-div-replay`` run in CI and
  pass.
* A replayed bundle that serializes behind a committed sub-word store must wait for the store's
  read-modify-write, which the replay window holds back for 8 cycles. Such a replay takes up to
  16 cycles, over the 10-cycle target.
* Two of the mutant rows survive and are waived in the table with their reasons (``m09``, a
  double-error flag that no unit testbench reaches, and ``m18``, a read enable that is argued to
  be redundant but not proved so). Rows m10, m19 and m28 left the table because their lines are
  gone, and replacements were drawn.
* Line and branch coverage and the formal proofs do not run yet.

Safety counting
---------------

These events are not counted, or not counted where the register name says:

* ``CNT_ACC_UNCORR`` never counts. The lanes carry one flag for an uncorrectable operand, so
  every machine check counts in ``CNT_GPR_UNCORR``, accumulator errors included.
* ``CNT_ICACHE_PARITY`` never counts, because the I-cache is not built.
* ``CNT_ITCM_CORR`` and ``CNT_ITCM_UNCORR`` count bundles in D, and ``CNT_DTCM_CORR`` and
  ``CNT_DTCM_UNCORR`` count loads as they leave EX2, including bundles and loads that are
  flushed later, for example behind a mispredicted branch. Errors that DMA reads correct, and
  store-buffer entries that the drain finds uncorrectable, are not counted (the latter raise
  ``fault_fatal_o``).
* Phase-table parity errors have no counter. They record a syndrome (cause 8), except in a
  cycle that already records a withhold or a machine check. ``PH_CTRL`` bit 8 still shows the
  error.
* The bus write error syndrome (cause 6) has no source until device stores are built.
* The testbench's end-of-run comparison of the safety registers checks the correction counters
  only after runs with no withhold, where they must be zero. Uncorrectable errors, phase-table
  parity errors, two errors of one kind in one cycle, clears and writes of ``SAFE_LIMITS`` over
  the window are covered by the safety manager's own testbench only
  (``make test-unit-safety``).

Weaknesses
----------

* The bank request of a load, its grant and the bank word are shared by both lanes of a pair.
  A flip that drops a load's request before its grant gives both lanes the word held from the
  previous cycle, and the address fold catches it only when that word came from another
  address.
* A DTCM word read with an uncorrectable syndrome raises a load access fault at once, even when
  the cause was a transient wrong-address read, so such an upset is a flow failure rather than
  a replay.
* A window load is read once through the shared register port and held as a codeword for both
  lanes of a pair, so a fault in that read before the encoder is seen by both lanes alike.
* The DTCM address fold cannot detect every wrong-address read with seven check bits. Reads
  whose word offset differs in an odd number of bits, in two bits or in one run of adjacent
  bits always show as uncorrectable, and 1 in 64 of the other differences reads clean (see the
  specification's chapter on error-correcting codes).
* ``minstreth`` with a carry out of the earlier slots of its own bundle has no directed test.
* A stuck lane is found only by a checked pair. In off mode, and in opportunistic mode for a
  slot whose shadow slot is live, its wrong results commit unseen. The stuck-at runs of
  ``make test-faults`` therefore run mandatory mode until the pair is marked before they test
  the off and opportunistic maps.
* The DMA path holds its write data as codewords, but the beat address, the word mask, the
  strobes and the burst state of the AXI slave and of the TCM beat queues are single copies
  without parity. A flip there can write a good codeword to the wrong word of a TCM or drop a
  strobed byte, and for the DTCM the address fold is taken from the same register as the bank
  address, so such a write reads back as clean.
* A correctable error that a DMA read finds is corrected in the returned data but not in the
  TCM.
* The AXI slave treats the core as gone from the cycle its TCM enables are blocked, ahead of
  the core reset, but its own bus-domain block is not taken yet.
* A window store to an unmapped or read-only configuration register is dropped without an
  exception or a record, unlike an APB write, which answers ``PSLVERR``.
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
* ``irq_basic``, ``irq_nest``, ``irq_divide`` and ``dma_mailbox`` run without the cycle rules (their
  ``.args`` sidecars say ``no-cycle-rule``), because their interrupts arrive and their DMA
  traffic runs at fixed cycles, so each mode meets them at a different bundle.

Open points of the specification
--------------------------------

The reference model takes the readings below where the specification is silent. Each is a
question for the specification, and the model changes with its answer.

* ``lpend`` holds the address of the last bundle of the body. A count of 0 or 1 runs the body
  once. Where both loops end on one bundle, loop 0 is the inner loop. A taken branch in the last
  bundle leaves the loop without counting.
* Resuming from a breakpoint commits the bundle at the breakpoint before the breakpoint can
  halt again.
