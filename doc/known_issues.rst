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
  replay took 9 cycles, and 41 cycles with a divide in the replayed bundle (the stated limit).
  Most pipeline failures come from single-copy state: the CSRs (``mtvec``, ``mepc``,
  ``mscratch``, ``minstret``), the WB result register, the drain and scrub state machines of
  the load-store unit, the read-row registers of the RAM wrappers and the sticky fatal flag.
* Two of the 30 mutant rows survive and are waived in the table with their reasons (``m09``, a
  double-error flag that no unit testbench reaches, and ``m18``, a read enable that is argued
  to be redundant but not proved so).
* Coverage and formal proofs do not run yet.

Weaknesses
----------

* The DTCM address fold uses weight-2 columns, so a wrong-row read that differs in three address
  bits can cancel out and read as clean.
* CSR registers, the rollback record's cause and the retry counters carry no ECC or triplication.
* The EX2 load-address register of the load-store unit is a single copy without parity, so a
  flip there can make store-buffer forwarding miss an entry.
* The load merge and forwarding logic is shared by both lanes of a pair, so a fault in it is
  seen by both lanes alike.
* ``minstreth`` read in a bundle does not see a carry out of the earlier slots of its own
  bundle.
* Synthesis joins registers that are equal from reset on. It merged the F2 fault flag of fetch
  with the copy that its parity is taken from, so the synthesis script holds that pair apart by
  name. ``make synth`` checks that pair and every triplicated register, but a deliberate copy
  added later is not held apart until the script or the RTL names it.
