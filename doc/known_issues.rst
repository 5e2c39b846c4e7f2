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
* Phase-table parity reports: the pulse for the safety manager is built but goes nowhere until
  the safety manager exists, so no syndrome or counter records it. ``PH_CTRL`` bit 8 shows the
  error.
* Permanent-fault marking and re-pairing: retry counts are kept but no pair is ever marked
  faulty, and ``fault_pairs_o`` reads zero.
* Phase table: every bundle takes the default mode of ``CFG_MODE``.
* ``SAFE_LIMITS``: the retry limits are tied to their reset values (3 and 8) in ``cor_top``
  until the safety manager drives them.
* Safety manager and the periodic checker self-test, so the 95 % stuck-at coverage target of
  the self-test is not measured.
  The copy-disagreement flags of the triplicated CSRs, interrupt registers and MPU regions are
  left unconnected until the safety manager can count them.
* Reset blocking of the bus and debug domains: their synchronizers raise a block ahead of the
  reset, but the AXI, APB and debug units do not take it yet, so only the core domain's TCM
  enables are blocked. The top-level tests of each reset alone in mid-traffic (core
  reset during a store drain and a read-modify-write, debug reset, bus reset during an APB
  transfer) and of an access in the first cycle after each reset are not written, and the
  harness has no option yet to assert a reset at a given cycle.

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
* Safety registers in the testbench: the end-of-run comparison of the safety counters and
  syndromes (``+safety=1``) is off until the safety manager is built. It compares the replay
  count with the number of withheld groups, which is how the testbench reads "replays", and
  it compares the correction counters only after runs with no withhold.
* DMA in the testbench: the DMA model (``+dma=N``, ``+dma_mailbox=1``) is off by default
  until the AXI slave is built, because every transfer waits forever on a slave that holds its
  ready outputs low. The directed program ``dma_mailbox`` needs it and is not in the test list
  until then.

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
* The 1,000-injection subset (``make fi-ci``) passes its allowance with one data failure in
  1,000 pipeline, register-file and TCM injections: a flip of bit 2453 of D's RR record in
  ``mul_div`` dropped a GPR write of a ``lui`` with no mismatch. Its cause is not found yet.
  Register-file and TCM flips caused none, and the worst replay took 8 cycles. A divide in the
  replayed bundle still takes up to 40 cycles.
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
  injections on every large-build program in mandatory mode) misses its allowance. After the
  write-port correction, the per-lane load paths and the triplicated sequencer state,
  pipeline flops gave 21 data and 23 flow failures (0.22 %, against 0.1 %), and
  register-file and TCM flips none. Of the 44, 30 come from single-copy CSRs (``mtvec``,
  ``mtval``, ``mscratch``, ``minstret``, ``mcause``), 2 from the reset synchronizer
  (triplicated since that run), 4 from lane EX2 and CK records, 2 from D's RR record, 4 from
  fetch's F2 fault flag and skid buffer, one from D's bundle register and one from the sticky
  fatal flag. The worst replay without a divide took 12 cycles, after a flip in the checker's
  WB register that the gate saw as a control-copy disagreement, over the 10-cycle target, and
  41 cycles with a divide. The earlier run gave 0.36 % and one TCM hang (``rand_large_2``),
  which is now corrected.
* A replayed bundle that serializes behind a committed sub-word store must wait for the store's
  read-modify-write, which the replay window holds back for 8 cycles. Such a replay takes up to
  16 cycles (the ITCM flip of ``rand_large_2`` at ``0x1c5c``), over the 10-cycle target.
* Two of the 30 mutant rows survive and are waived in the table with their reasons (``m09``, a
  double-error flag that no unit testbench reaches, and ``m18``, a read enable that is argued
  to be redundant but not proved so).
* Coverage and formal proofs do not run yet.

Failing tests
-------------

These top-level programs fail against the reference model in every build and mode, and are
listed in ``dv/tests/known_fail.txt``. In both the design follows the specification and the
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

Weaknesses
----------

* ``lrw_access`` and ``phase_window`` fail on the paired 2-slot build in every mode since the
  merge of the window loads into the per-lane load paths (``dv/tests/known_fail.txt``).
  ``lrw_access`` ends with its own check failing (exit code 517) at cycle 111. In
  ``phase_window`` the load in slot 0 of the bundle at ``0x230`` (``lw x14``) reads
  ``0x0e0e2002`` at cycle 132, where the model expects ``0x0e0e0102``. The cause is not found
  yet. The other builds were not run before the merge was committed.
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
* A window store to an unmapped or read-only configuration register is dropped without an
  exception or a record, unlike an APB write, which answers ``PSLVERR``.
* ``CFG_ID`` holds ``NUM_REGS`` in bits 15:8, where the interface guide gives ``NUM_REGS / 32``
  in bits 11:8. The CSR and configuration testbench expects the built encoding, so the two
  must change together. ``sw/include/cor_regs.h`` follows the interface guide.
* The DTCM address fold cannot detect every wrong-address read with seven check bits. Reads
  whose word offset differs in an odd number of bits, in two bits or in one run of adjacent
  bits always show as uncorrectable, and 1 in 64 of the other differences reads clean (see
  the specification's chapter on error-correcting codes).
* The rollback record's cause and the retry counters carry no ECC or triplication.
* A stuck lane is found only by a checked pair. In off mode, and in opportunistic mode for a
  slot whose shadow slot is live, its wrong results commit unseen. The stuck-at runs of
  ``make test-faults`` therefore run mandatory mode until the pair is marked before they test
  the off and opportunistic maps.
* The bank request of a load, its grant and the bank word are shared by both lanes of a pair.
  A flip that drops a load's request before its grant gives both lanes the word held from the
  previous cycle, and the address fold catches it only when that word came from another
  address.
* A DTCM word read with an uncorrectable syndrome raises a load access fault at once, even when
  the cause was a transient wrong-address read, so such an upset is a flow failure rather than
  a replay.
* A window load is read once through the shared register port and held as a codeword for
  both lanes of a pair, so a fault in that read before the encoder is seen by both lanes alike.
* ``minstreth`` with a carry out of the earlier slots of its own bundle has no directed test.
* The triplicated state of fetch, the store buffer, the commit gate, the load-store
  sequencers, the RAM wrappers, the CSRs, the interrupt controller and the MPU, and the two
  copies of the interrupt select, must be kept apart by synthesis, which has not been checked
  on a netlist. The triplicated registers carry a keep attribute.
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
