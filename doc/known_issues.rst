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
* Safety manager and the periodic checker self-test, so the 95 % stuck-at coverage target of
  the self-test is not measured.
  The copy-disagreement flags of the triplicated CSRs, interrupt registers and MPU regions are
  left unconnected until the safety manager can count them.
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
* Timing at 400 MHz is not met by the lanes in a synthesis run of the lane alone: the multiply
  partial products in EX1 behind the operand bypass miss by about 140 ps at the slow corner.
  The full design has not been synthesized or timed (``make synth`` and ``make pnr`` do not
  exist yet).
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
  replay took 9 cycles, and 41 cycles with a divide in the replayed bundle (the stated limit).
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

These top-level programs fail against the reference model in every build and mode, and are
listed in ``dv/tests/known_fail.txt``. In both the design follows the specification and the
model does not yet.

* ``csr_access``: the model reads ``mie`` as 0 and takes CSR ``0x7C0`` as illegal. ``mie`` now
  holds MEIE, and ``0x7C0`` is ``mintlevel``. The program also expects ``0x7C0`` to be illegal.
* ``ecall_ebreak``: the model keeps ``mstatus.MPP`` at 3. MRET now sets it to 0 (user).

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
