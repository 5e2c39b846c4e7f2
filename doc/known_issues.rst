Known issues
============

This list holds every feature not yet built, every missed target and every weakness found by a
test, a model or by reasoning. Each line gives the reason. Tests that fail stay in the suite and
are listed here. None of these is waived.

Features not yet built
----------------------

* AXI4 master: device loads and stores raise access faults, and the port holds its valid outputs
  low.
* AXI4 slave (DMA): the port holds its ready outputs low, so the TCMs can be loaded only through
  the simulation hooks of the macro models. The arbiters' DMA inputs are tied off.
* Local register window: core accesses raise access faults. The configuration registers are
  reached over the APB configuration port only.
* APB debug port and run control: every transfer answers with an error and has no effect.
* Interrupt controller: ``irq_i`` is ignored.
* Machine/user privilege and the MPU: the core always runs in machine mode.
* Hardware loops: LPSETUP raises an illegal-instruction exception. The fetch and gate interfaces
  for loop state are declared and tied off.
* I-cache: code runs from the ITCM only.
* Phase table: every bundle takes the default mode of ``CFG_MODE``.
* Permanent-fault marking and re-pairing: retry counts are kept but no pair is ever marked
  faulty, and ``fault_pairs_o`` reads zero.
* Safety manager and the periodic checker self-test, so the 95 % stuck-at coverage target of
  the self-test is not measured.
* Reset blocking of the bus and debug domains: their synchronizers raise a block ahead of the
  reset, but the AXI, APB and debug units that must honour it are not built, so only the core
  domain's TCM enables are blocked. The top-level tests of each reset alone in mid-traffic (core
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
* The 1,000-injection subset (``make fi-ci``) passes its allowance with one data failure in
  1,000 pipeline, register-file and TCM injections: a flip of bit 2453 of D's RR record in
  ``mul_div`` dropped a GPR write of a ``lui`` with no mismatch. Its cause is not found yet.
  Register-file and TCM flips caused none, and the worst replay took 8 cycles. A divide in the
  replayed bundle still takes up to 40 cycles.
* The full campaign (``make fi-full``: 20,000 pipeline, 2,000 register-file and 2,000 TCM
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

Weaknesses
----------

* The DTCM address fold cannot detect every wrong-address read with seven check bits. Reads
  whose word offset differs in an odd number of bits, in two bits or in one run of adjacent
  bits always show as uncorrectable, and 1 in 64 of the other differences reads clean (see
  the specification's chapter on error-correcting codes).
* CSR registers, the rollback record's cause and the retry counters carry no ECC or triplication.
* The bank request of a load, its grant and the bank word are shared by both lanes of a pair.
  A flip that drops a load's request before its grant gives both lanes the word held from the
  previous cycle, and the address fold catches it only when that word came from another
  address.
* A DTCM word read with an uncorrectable syndrome raises a load access fault at once, even when
  the cause was a transient wrong-address read, so such an upset is a flow failure rather than
  a replay.
* ``minstreth`` with a carry out of the earlier slots of its own bundle has no directed test.
* The triplicated state of fetch, the store buffer, the commit gate, the load-store sequencers
  and the RAM wrappers must be kept apart by synthesis, which has not been checked on a
  netlist. The copies carry a keep attribute.
