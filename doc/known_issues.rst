Known issues
============

This list holds every feature not yet built, every missed target and every weakness found by a
test, a model or by reasoning. Each line gives the reason. Tests that fail stay in the suite and
are listed here. None of these is waived.

Features not yet built
----------------------

* Device accesses: the AXI master is built and tested on its own (``make
  test-unit-axi_master``), but the pipeline does not hand it requests, so device loads and
  stores raise access faults. The issue rules of device loads, the held response, the hold-off
  of interrupts and halts behind an issued device load and the bus-error record
  (``bus_write_err``) are not built.
* Top-level programs that use DMA or the local register window need the harness options
  ``+dma_mailbox=1`` (or ``+dma=N``) and ``+local_window=1``, which the program runner does not
  pass yet. ``dma_mailbox`` and ``lrw_access`` pass in all three modes on the large build when
  run by hand with them, and are not listed in ``dv/tests/testlist.txt``. In CI, DMA is covered
  by the AXI slave testbenches and the window by its own testbench (``make test-unit-lrw``).
  ``store_device`` and ``exc_mem`` now use a halfword window access, which still faults.
* APB debug port and run control: every transfer answers with an error and has no effect.
* Interrupt hold after a device load: device loads are not built, and the commit gate's hold
  input is tied low.
* Hardware loops: LPSETUP raises an illegal-instruction exception. The fetch and gate interfaces
  for loop state are declared and tied off.
* I-cache: code runs from the ITCM only.
* Permanent-fault marking and re-pairing: retry counts are kept but no pair is ever marked
  faulty, and ``fault_pairs_o`` reads zero.
* Phase table: every bundle takes the default mode of ``CFG_MODE``.
* ``SAFE_LIMITS``: the retry limits are tied to their reset values (3 and 8) in ``cor_top``
  until the safety manager drives them.
* Safety manager and the periodic checker self-test, so the 95 % stuck-at coverage target of
  the self-test is not measured.
  The copy-disagreement flags of the triplicated CSRs, interrupt registers and MPU regions are
  left unconnected until the safety manager can count them.
  faulty, and ``fault_pairs_o``, ``SAFE_FAULTY`` and ``CNT_FAULTY_PAIRS`` read zero. The
  limits in ``SAFE_LIMITS`` are not connected to the rollback controller, so neither limit
  acts.
* Periodic checker self-test, so the 95 % stuck-at coverage target of the self-test is not
  measured. ``CNT_SELFTEST_FAIL`` reads zero, the syndrome cause 7 never occurs and the ST_*
  registers answer ``PSLVERR``.
* The copy-disagreement flags of the triplicated CSRs, interrupt registers, MPU regions and
  safety registers are left unconnected, because the safety manager has no counter for them.
* Synchronized assertion of each reset and the blocking of TCM enables ahead of a reset: each
  reset is still asserted asynchronously. A reset that falls just before a clock edge can
  therefore catch a TCM write or a boundary flop in its setup window, which RTL simulation does
  not show.

* Random phase tables: the random program generator writes a phase-table sidecar for the
  paired builds (``gen_random.py --cfg``), but ``make test`` leaves it off
  (``TESTS_PHASE_CFG=0``) until the phase table is built, because writes to ``PH_START``,
  ``PH_END`` and ``PH_CTRL`` answer with an error before that. For the same reason the directed
  program ``phase_regions`` (code regions in each mode, overlapping, empty and invalid entries,
  mode 3, a region entered inside a bundle) is not in the test list yet, and neither is
  ``phase_window`` (table writes through the local register window ordered by FENCE), which
  also needs the window and ``+local_window=1``.
* Device accesses in the testbench: the device model and its checks run on every program, but
  the reference model predicts access faults (``+device_bus=0``) until the AXI master is
  built. The directed program ``device_fifo`` is not in the test list until then, and the
  random programs with device accesses (``randdev_BUILD_SEED``) are not run by ``make test``.
  The model does not predict the bus-error interrupt of a device store that meets an error
  response.
* Safety registers in the testbench: the end-of-run comparison compares the correction and
  uncorrectable-error counters only after runs with no withhold, where they must be zero. No
  test plants an uncorrectable error, a phase-table parity error or a second error of one kind
  in one cycle, and no test clears the registers or writes ``SAFE_LIMITS`` over the core's
  window, so these cases are covered by the safety manager's own testbench only
  (``make test-unit-safety``).
* DMA in the testbench: the DMA model (``+dma=N``, ``+dma_mailbox=1``) is off by default
  until the AXI slave is built, because every transfer waits forever on a slave that holds its
  ready outputs low. The directed program ``dma_mailbox`` needs it and is not in the test list
  until then.

Safety counting
---------------

These events are not counted, or not counted where the register name says:

* ``CNT_ACC_UNCORR`` never counts. The lanes carry one flag for an uncorrectable operand, so
  every machine check counts in ``CNT_GPR_UNCORR``, accumulator errors included.
* ``CNT_ICACHE_PARITY`` never counts, because the I-cache is not built.
* ``CNT_ITCM_CORR`` and ``CNT_ITCM_UNCORR`` count bundles in D, and ``CNT_DTCM_CORR`` and
  ``CNT_DTCM_UNCORR`` count loads as they leave EX2, including bundles and loads that are
  flushed later, for example behind a mispredicted branch. Errors that DMA reads correct, and store-buffer entries that
  the drain finds uncorrectable, are not counted (the latter raise ``fault_fatal_o``).
* Phase-table parity errors have no counter. They record a syndrome (cause 8), except in a
  cycle that already records a withhold or a machine check. ``PH_CTRL`` bit 8 still shows the
  error.
* The bus write error syndrome (cause 6) has no source until device stores are built.

Missed targets and open results
-------------------------------

* Mandatory mode does not yet take exactly one cycle more per split bundle than off mode on
  every program (``dv/tb/run_modes.sh --strict-mandatory``). The large build meets the rule on
  45 of its 48 programs, the paired 2-slot build on 43 of 44, and the random paired 8-slot
  programs on 14 of 16 when run on the large harness. The others are random programs that
  differ by one to three cycles in either direction, and their cause is not found yet. The
  paired 8-slot harness was not built in this round. The dedicated builds never split. The harness reports these differences and does not fail on them.
* Timing at 400 MHz is not met by the lanes in a synthesis run of the lane alone: the multiply
  partial products in EX1 behind the operand bypass miss by about 140 ps at the slow corner.
  The full design has not been synthesized or timed (``make synth`` and ``make pnr`` do not
  exist yet).
* Mandatory mode takes exactly one cycle more per split bundle than off mode on most programs
  (``make test``), but not on all of them. A split bundle with a divide in both groups runs the
  divides one after the other (a stated limit), and a few store-heavy programs differ by a few
  cycles in either direction, which points at the memory back end's step rule. The harness
  reports these differences and does not fail on them.
* A bundle whose slot 1 faults and whose slot 5 divides runs faster in mandatory mode than in
  off mode. ``div_trap_split`` (large build, seed 1): off mode 780 cycles, mandatory mode 675
  where the cycle rule gives 840 (off plus 60 split bundles). Off mode takes 33 cycles more
  per trapping pass, about one divide, which points at the divide behind the faulting slot
  holding its group in off mode, while mandatory mode flushes the second group before its
  divide starts. The specification states the rule without this exception, so this is for the
  pipeline's stall logic. The harness reports the difference without failing, as it does for
  every mandatory-mode difference. The same pattern costs 163 cycles in the random program of
  seed 20 of the large build, which is not in the test list.
* Timing at 400 MHz is not met at the ASAP7 slow corner (``make synth``). The large build's
  worst setup slack is -475 ps, with 1,719 failing endpoints in six units. The load-store unit
  misses by 475 ps (a correctable-error report from CK into the scrub stack), the lanes by 397 ps (the
  multiply partial products behind the operand bypass), the core pipeline by 165 ps (the EX1
  branch compare into the mispredict register), register read by 75 ps, decode by 43 ps and the
  CSRs by 32 ps. The small build misses by 453 ps (``make synth-small``). ``doc/timing.rst``
  lists the paths. Place and route has not been run, because ``make pnr`` does not exist yet.
* The 1,000-injection subset (``make fi-ci``) misses its allowance, so it is not part of CI. It
  found two data failures in 1,000 pipeline, register-file and TCM injections. A flip of a
  result bit in the WB register of the main copy reaches the register file as a correctable
  codeword, and the commit record shows the flipped value. Its replay, after a second withhold
  for the register-file error, commits 14 cycles after the mismatch, over the 10-cycle target.
  A flip of the role bit of a main lane's EX1 record in ``mul_div`` lost a ``rem`` result. The
  cause of the second is not found yet.
* The full campaign (``make fi-full``: 20,000 pipeline, 2,000 register-file and 2,000 TCM
  injections on every large-build program in mandatory mode) misses its allowance. Pipeline
  flops gave 51 data and 21 flow failures (0.36 %, against 0.1 %), register-file flops none,
  and TCM words one flow failure (a hang after an ITCM flip in ``rand_large_2``). The worst
  replay took 9 cycles, and 41 cycles with a divide in the replayed bundle. That run predates
  the divider with two engines and kept, tagged results, and has not been repeated since.
  Most pipeline failures come from single-copy state: the CSRs (``mtvec``, ``mepc``,
  ``mscratch``, ``minstret``, triplicated since that run, which has not been repeated), the WB
  result register, the drain and scrub state machines of
  the load-store unit, the read-row registers of the RAM wrappers and the sticky fatal flag.
* Two of the 44 mutant rows survive and are waived in the table with their reasons (``m09``, a
  double-error flag that no unit testbench reaches, and ``m18``, a read enable that is argued
  to be redundant but not proved so).
* Coverage and formal proofs do not run yet.

Failing tests
-------------

These top-level programs fail against the reference model in every mode, and are listed in
``dv/tests/known_fail.txt``. In the first two the design follows the specification and the
model does not yet.

* ``csr_access``: the model reads ``mie`` as 0 and takes CSR ``0x7C0`` as illegal. ``mie`` now
  holds MEIE, and ``0x7C0`` is ``mintlevel``. The program also expects ``0x7C0`` to be illegal.
* ``ecall_ebreak``: the model keeps ``mstatus.MPP`` at 3. MRET now sets it to 0 (user).
Programs that fail until their unit is built
--------------------------------------------

These programs are in the test list and in ``dv/tests/known_fail.txt``, which the mode runner
reads, so their failure does not fail ``make test``. Each passes on the reference model alone
with every unit switched on (``build/tb/run_model --units=all``, given the program's ``.cfg``
and ``.irq`` files with ``--cfg`` and ``--irq-file``), except ``dbg_run``, whose checks need its
debug commands. The model follows only the units that the specification describes as built
(``UNITS_BUILT`` in ``dv/model/cor_model_sys.h``), and ``+units=`` on the harness overrides it.

* ``priv_modes`` and ``priv_csr`` (every build, every mode): user mode is not built.
  ``priv_modes`` ends with exit code 3 (its first check, ``mstatus.MPP`` written with 0 reads
  3), and ``priv_csr`` with exit code 37 (check 18, a machine CSR read in user mode that does
  not trap). Both figures are from the large build in mandatory mode.
* ``irq_basic``, ``irq_nest``, ``irq_split`` and ``irq_divide`` (every build, every mode): the
  interrupt controller is not built, so the harness stops at the first write of the program's
  interrupt configuration, which answers with an error.
* ``mpu_perm``, ``mpu_lock`` and ``mpu_slot`` (every build they run on, every mode): the MPU
  is not built, so its CSR writes raise illegal-instruction exceptions, and each program ends
  with exit code 3 at its first check.
* ``hwloop``, ``hwloop_irq`` and ``hwloop_mpu`` (every build, every mode): hardware loops are
  not built, so LPSETUP raises an illegal-instruction exception and the loop CSRs do not exist.
* ``dbg_run``, ``dbg_break`` and ``dbg_loop`` (every build, every mode): the debug port is not
  built, so the first debug transfer of the program's command list answers with an error.

The harness checks every interrupt entry against the model: the source pending and enabled,
``mstatus.MIE`` and ``mie.MEIE`` set, its priority above the level, no better source pending
for longer than the latency bound, the resume PC on a bundle boundary and no withheld group
waiting. It also fails a bundle that starts on a boundary while an eligible source has been
pending for longer than the bound. The bound is the specification's entry latency of 4 cycles
(``+irq_bound`` changes it).

The harness runs a program's debug commands (``NAME.dbg``) over the debug port and checks a
halt between bundles only, no commit while halted, exactly one bundle per single step, a halt
at every enabled breakpoint and every register read against the model. The EBREAK entry into
debug mode and halt-on-reset have no program yet.

An interrupt in the same cycle as a mismatch, and a replay inside a hardware-loop body, need
an injected fault and have no directed program yet.

Open points of the specification
--------------------------------

The reference model takes the readings below where the specification is silent. Each is a
question for the specification, and the model changes with its answer.

* ``lpend`` holds the address of the last bundle of the body. A count of 0 or 1 runs the body
  once. Where both loops end on one bundle, loop 0 is the inner loop. A taken branch in the
  last bundle leaves the loop without counting.
* Resuming from a breakpoint commits the bundle at the breakpoint before the breakpoint can
  halt again.
* ``phase_window`` (large, paired 2-slot and paired 8-slot builds): the program reads
  ``CFG_ID`` through the local register window, and the design returns ``NUM_REGS`` in bits
  15:8 where the model follows the interface guide (see "Weaknesses"). Here the design is at
  fault.
* ``dma_mailbox`` (small build): the load of the mailbox flag returns 0 where the model
  expects 1. The cause is not found. For the 2-slot builds the program does not assemble
  (``.org`` moves backwards), so ``make tb-test-p2`` and ``make tb-test-d2`` stop before they
  run any program.
* ``lrw_access`` (paired 2-slot build): the program's own window checks fail (exit code 517).
  The cause is not found.

Weaknesses
----------

* ``phase_core_write`` fails on every paired build in every mode (``dv/tests/known_fail.txt``).
  It writes the phase table from the core through the local register window, which is not
  built, so its first store raises a store access fault.
* ``phase_modes`` and ``phase_loop`` fail on the paired 2-slot build in every mode
  (``dv/tests/known_fail.txt``). The bundle at ``0x21f0`` takes an illegal-instruction trap
  that the model does not expect, whatever its contents. A probe program that runs NOP bundles
  from ``0x2000`` fails the same way in off mode on the design without the phase table, so the
  cause lies outside it. It is not found yet.
* The DMA path holds its write data as codewords, but the beat address, the word mask, the
  strobes and the burst state of the AXI slave and of the TCM beat queues are single copies
  without parity. A flip there can write a good codeword to the wrong word of a TCM or drop a
  strobed byte. For the DTCM the address fold is taken from the same register as the bank
  address, so such a write reads back as clean.
* A correctable error that a DMA read finds is corrected in the returned data but not in the
  TCM, and it is not counted.
* The AXI slave takes the level of the core reset and of the TCM zeroing as data. Until the
  synchronized assertion of the core reset is built, the reset reaches the slave's decisions
  without synchronization.
* A window store to an unmapped or read-only configuration register is dropped without an
  exception or a record, unlike an APB write, which answers ``PSLVERR``.
* ``CFG_ID`` holds ``NUM_REGS`` in bits 15:8, where the interface guide gives ``NUM_REGS / 32``
  in bits 11:8. The CSR and configuration testbench expects the built encoding, so the two
  must change together. ``sw/include/cor_regs.h`` follows the interface guide.

* The DTCM address fold uses weight-2 columns, so a wrong-row read that differs in three address
  bits can cancel out and read as clean.
* The rollback record's cause and the retry counters carry no ECC or triplication.
* CSR registers carry no ECC or triplication.
* A stuck lane is found only by a checked pair. In off mode, and in opportunistic mode for a
  slot whose shadow slot is live, its wrong results commit unseen. The stuck-at runs of
  ``make test-faults`` therefore run mandatory mode until the pair is marked before they test
  the off and opportunistic maps.
* The EX2 load-address register of the load-store unit is a single copy without parity, so a
  flip there can make store-buffer forwarding miss an entry.
* The load merge and forwarding logic is shared by both lanes of a pair, so a fault in it is
  seen by both lanes alike.
* ``minstreth`` read in a bundle does not see a carry out of the earlier slots of its own
  bundle.
* The triplicated state of fetch, the store buffer, the commit gate, the CSRs, the interrupt
  controller and the MPU, and the two copies of the interrupt select, must be kept apart by
  synthesis, which has not been checked.
* The MPU checks a fetch at the address of the first slot that issues, so a region boundary
  inside a bundle is not checked for the later slots of that bundle.
* The MPU data check sits in EX1 between the address add and the bank request, one of the long
  paths of the design, and has not been timed.
* User mode, interrupts and the MPU are covered by unit testbenches and by two core-level
  testbenches (``make test-unit-irqcore`` and ``make test-unit-privcore``), not yet by
  top-level programs against the reference model. The top-level harness ties ``irq_i`` low.
* The required pairs of a group are computed from the identity slot-to-pair map. Once
  re-pairing is built they must follow the substitute map, or a re-paired group is withheld.
* The simulator evaluated ``$past`` of a signal declared inside a generate loop with the value
  of another iteration (an assertion on phase entry 1 fired after a write to entry 0). The phase
  table's assertions avoid that form, but assertions elsewhere that use it may check the wrong
  signal.
* Synthesis joins registers that are equal from reset on. It merged the F2 fault flag of fetch
  with the copy that its parity is taken from, so the synthesis script holds that pair apart by
  name. ``make synth`` checks that pair and every triplicated register, but a deliberate copy
  added later is not held apart until the script or the RTL names it.
