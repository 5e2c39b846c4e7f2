Known issues
============

This list holds every feature not yet built, every missed target, every failing test and every
weakness found by a test, a model or by reasoning. Each line gives the reason. Tests that fail
stay in the suite, are listed here and in ``dv/tests/known_fail.txt``, and are reported by the
program runner without failing ``make test``. None of these is waived.

Failing tests
-------------

A failing program is listed in ``dv/tests/known_fail.txt`` with the builds and modes in which
it fails, and ``make test`` reports it without failing. The programs below miss the cycle rule
on this release, and most of them were added with the pipeline programs of the generator
(``--pipeline``). ``dv/tb/mode_compare.py`` gives the bundle at which a mandatory run leaves the
rule, from the commit logs of both runs.

* ``split_divide_replay`` (p2) and ``split_divide_upset`` (large, p2 and p8), mandatory mode:
  after a correctable DTCM or register-file upset withholds one group of a split bundle with
  divides, the run is one cycle under the rule for each such replay. Off mode replays the whole
  bundle, and its replayed divide reuses the kept quotient and still spends the registered
  compare cycle in EX2. Mandatory mode replays only the withheld group and what follows it, so
  the divide is either not replayed or runs again in full. The rule does not say how a
  withheld pass counts. ``randpipe_p2_3`` and ``randpipe_p2_4`` fail the same way.
* ``randpipe_p8_4`` (p8, mandatory mode): nine cycles under the rule, three at each of three
  serializing bundles that wait for the store buffer behind a split bundle whose second group
  reads the upset ``x7`` and is withheld. Mandatory mode has already committed the first group,
  whose stores then drain before the replay, while off mode replays the whole bundle and
  drains its stores after the replay. This is the same open question of how a withheld pass
  counts.
* ``randhaz_large_3`` (large, mandatory mode) and ``randhaz_p8_4`` (p8, mandatory mode): two
  cycles under and four cycles over the rule among bursts of sub-word stores in split bundles,
  where D waits for room in a nearly full store buffer. The cause has not been found.

Missed targets and open results
-------------------------------

* The cycle rules hold on every program that is held to them, on every build, except the
  failing programs listed above (``make test-top``, which fails a program whose opportunistic
  count differs from off mode or whose mandatory count differs from off mode plus one per split
  bundle). The 74 programs that run without them are listed under "Weaknesses" with their
  reasons, so the rules are not shown for interrupts, DMA traffic, resets, debug commands or
  forced faults.
* An upper-slot divide now waits in every mode while the group in EX2 is held, so it no longer
  overlaps a device access or a bank wait of the bundle before it. This costs off mode cycles
  where a program has such a divide right behind one. Measured on the same code base with and
  without the rule, it added 20 cycles to ``randdev_p2_1`` in off mode (1463 against 1443), 21
  to ``randdev_p8_1`` (2649 against 2628) and 3 to ``rand_large_8`` (2825 against 2822), and
  the other programs of the large build kept their off-mode counts (the same runner).
* Timing at 400 MHz is not met at the ASAP7 slow corner. At commit ``c64f12e`` the large build's
  worst setup slack is -491 ps and its total negative slack -1,886,898 ps, with 9,998 failing
  endpoints (``make synth``), and the small build's are -490 ps and -1,131,146 ps, with 8,673
  (``make synth-small``). The worst path of 9,861 of the large build's failing endpoints, and
  of 8,561 of the small build's, starts at the checker self-test's triplicated pattern or
  control register, which feeds the commit gate's inputs in the WB cycle through a voter and a
  select. In the large build fetch misses by 491 ps (into a row register of an ITCM column's
  read mux), lanes by 488 ps, the load-store unit by 471 ps, core by 456 ps, decode by 441 ps,
  the CSRs by 359 ps, the commit gate by 282 ps, the safety manager and other units by 212 ps,
  the configuration port by 120 ps, the register file by 111 ps and register read by 29 ps. The
  checker, the accumulator file and rollback meet the clock. Of the paths that start elsewhere,
  the worst runs between the triplicated CSR copies (-142 ps) in the large build, and from the
  store buffer's meta register into a lane's EX2 record (-256 ps) in the small one. This run
  measures the RTL and is no further attempt. The two attempts at the pipeline's path groups
  under the timing rules were made on the timing work's RTL before its merge with the
  fault-tolerance and self-test changes, and their best figure is -455 ps (total -1,891,230 ps,
  ``make synth``), so these path groups are listed here with that figure. The hold is still a
  combinational cone from EX2 (see "Holds and kills" in ``doc/timing.rst``), and the divider
  engines start on a signal that the kill reaches. ``doc/timing.rst`` lists every run per unit.
  The large build is not laid out. The paired 2-slot build, which is, meets the clock at both
  corners after routing (``make pnr``, ``doc/layout.rst``).
* The routed netlist of the paired 2-slot build is not proved equal to the RTL at commit
  ``c64f12e`` (``make pnr-eqcheck``). Its first proof, routed netlist against synthesized
  netlist, passed with exit code 0. The second, synthesized netlist against the RTL, has no
  answer (exit 2 after 5,923 s): the search for a relation between the registers used up its
  share of the budget, with 2,462 registers of the reference left without a partner. No further
  attempt is made.
* The I-cache's F1 side misses the clock in the small build at commit ``c64f12e`` (``make
  synth-small``). 126 of its 128 LRU bit endpoints miss by up to 182 ps, on paths from the
  self-test's pattern register. In the large build (``make synth``) they meet the clock with 8 ps
  to spare. The parity read registers beside the data macros meet it by 67 ps in the large build
  and 289 ps in the small one, and the F2 path by 360 ps and 384 ps (see "I-cache F2 path" in
  ``doc/timing.rst``).
* The full campaign (``make fi-full``: 20,000 injections into pipeline and checker flops, 2,000
  into the register files and 2,000 into the TCMs, on the large build in mandatory mode) has not
  finished on this release's final RTL, so its target (data and flow failures under 0.1 % of the
  20,000, none from register-file or TCM flips, every replay within 10 cycles) is neither met
  nor missed. The shared machine ran 1,729 of the injections in the time available, on a set of
  81 programs without the device-bus, I-cache, bus-timing and periodic self-test programs, with
  no data or flow failure, no hang and a worst replay of 9 cycles. The campaign now runs 113
  programs, every checking-mode write of their configuration set to mandatory, and has only been
  started on them (one batch of 100 injections on commit ``b5613f7``). An earlier run on the RTL before
  the last two fault-tolerance changes ran 20,518 injections with no data failure, 37 flow
  failures that all came from the two window-fault programs, which the campaign now leaves out
  because they check that ``CNT_REPLAY`` reads zero, and two divide replays over the target (41
  cycles, now 9, and the ITCM case below). The figures are in ``doc/fault_injection.rst``. Call
  ``make fi-full`` again on the same RTL to finish the campaign, because it keeps every finished
  batch.
* Replays of more than 10 cycles in programs that make device accesses or run code outside the
  ITCM, which every campaign fails. Trial campaigns of the campaign script on the programs that
  the full campaign now holds gave these:

  ==================== ============================== ===== =============
  Program              Upset                          Cycle Replay
  ==================== ============================== ===== =============
  ``device_fifo``      ``regs_q`` bit 710             183   11 (ECC)
  ``device_fifo``      ``regs_q`` bit 715             374   11 (ECC)
  ``device_fifo``      ITCM word ``0xfac`` bit 19     93    11 (ECC)
  ``store_device``     ITCM word ``0xe84`` bit 26     197   11 (ECC)
  ``store_device``     ITCM word ``0xe8c`` bit 31     45    11 (ECC)
  ``exc_mem_slot0``    ITCM word ``0x2fcc`` bit 15    1592  13 (ECC)
  ``ext_refill_error`` bit 243 of lane 6's EX2 record 358   18 (mismatch)
  ``ext_calls``        checker ``mask_q`` bit 20      488   19 (mismatch)
  ==================== ============================== ===== =============

  The requirement sets the 10-cycle target for TCM-resident code, and the two mismatch replays
  are of code fetched through the I-cache, which it does not cover. The ECC replays are of ITCM
  code in programs with device accesses, and their extra cycles have not been traced. The
  campaign applies the limit to every replay, so the full campaign will fail on such replays
  until the specification says whether they count, and the CI subset holds none of these
  programs.
* A flip of bit 0 of the AXI master's ``ld_out_q`` at cycle 61 of ``retry_divide`` hangs the
  core: the run made 76 of its 86 commits and then waited until the bound (``make fi-ci``, the
  one failure that the CI allowance takes). The master has no time-out (see "Weaknesses").
* A correctable flip of ITCM word ``0x1d60`` (bit 6) of ``randiss_large_6``, which makes slot 0
  of a bundle whose slot 1 divides decode as an illegal system operation, withholds the group
  as it should, but the replay divides again, so the bundle commits 40 cycles after the
  withhold, over the replay target. It is one of the two replays over the target in the earlier
  full run, and the same injection gives the same result on the final RTL. The divisor (``t2``,
  written by the bundle before) came from the bypass, and the group's fetch ECC flag made the
  divider correct it with the check bits of the register-file read, which belong to the older
  word of ``t2``. The first pass divided by the wrongly corrected word (``0x20001`` instead of
  1), so its kept result missed on the replay (traced in a waveform of that run). By the same
  reasoning a bypassed operand beside a correctable register-file read in the same lane is
  corrected wrongly too. The fix is to correct only an operand that
  was read from the file, which needs the RR stage's per-operand source flags at the divider.
* One mutant row survives and is waived in the table with its reason (``m18``, a read enable
  that is argued to be redundant but not proved so). Rows m10, m19, m28, m14, m36, m09 and m16
  left the table because their lines are gone, and replacements were drawn. The whole table ran
  on this release's RTL in ``make ci``: 64 killed, 3 proved equivalent, ``m18`` survived.
* The checker self-test misses its target of 95 % stuck-at coverage of the checker and
  commit-gate netlist, over the whole collapsed fault list (``make selftest-coverage``). At
  commit ``c64f12e`` its patterns reach 74.35 % (144,210 of 193,958 classes), 80.25 % without the
  14,256 redundant classes and 81.95 % without the 3,736 reset pins held at their inactive value
  as well. Two attempts at the patterns were made (79.49 % and 81.24 %, from 67.49 % on the
  merged tree), each on a tree without the gate's loop write and divide let-through, and no third
  is made. The loop write applies a loop write of a bundle-end group before that bundle's
  count-down. Its 13,678 undetected classes show only in a test that commits a bundle-end group
  with a kept loop write, and the patterns do not make one. The gate's deferral flag keeps 34
  classes undetected, because the gate ignores its divide input and holds the flag while a test
  group is in WB. The other remaining faults lie in the gate's withhold decision where a higher
  cause masks a term, in the write-back multiplexers over eight lanes, in the resume-PC load
  that the test marker holds, and in the store-data correction and copy compares, which see no
  error during a test. ``doc/selftest_coverage.rst`` lists them by group. The redundant faults,
  the reset pins and the resume-PC load alone keep the whole list below 89 % for any set of
  patterns. Without the redundant faults and reset pins, 95 % leaves room for 8,798 undetected
  classes, fewer than the withhold decision (9,635) or the loop write leaves alone, so both
  would have to be found almost in full.
* CI time: a clean ``.ci/run`` of commit ``f51b033`` (empty home and compiler cache) used
  9,082 CPU seconds in 1,470 s on the 8-core machine, about 84 minutes on two cores by the
  estimate of ``doc/ci.rst``. This is within the 120-minute limit of CI and its margin of a
  quarter (9,720 CPU seconds), with 638 CPU seconds to spare, but far from the aim of half an
  hour.
* A model build takes little from the compiler cache. Verilator puts the design into one root
  class, and a change that adds or drops a variable changes its header, which every generated
  file includes. The mutant runner therefore builds the rows of one test together, and a row
  whose change sits in a function that sets a parameter (``m31``) still costs a build of its
  own (222 CPU seconds).

Safety counting
---------------

These events are not counted, or not counted where the register name says:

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
  after a testbench upset in ``safety_rf_upset``. ``safety_acc_uncorr`` reads ``CNT_ACC_UNCORR``
  after a machine check on an uncorrectable ``acc1``.

Weaknesses
----------

* A program listed as a known failure in one mode is not held to that mode's checks, so a new
  failure of ``randpipe_*`` in mandatory mode is hidden behind the listed one until the listed
  cause is fixed. ``dv/tb/mode_compare.py`` lists every departure from the rule, and the
  generator's ``--motifs`` option builds the same kind of program without the motifs whose
  failures are known.

* The commit gate's three assertions on the divide let-through restate its own set and take
  rules, so they cannot catch a wrong rule. The divide flag itself is compared with a
  recomputation from the WB group. The formal proof of the gate ties the interrupt request and
  the halt request low, so it does not cover the let-through either. The rule is checked by the
  commit and interrupt unit testbenches and by the top-level programs against the reference
  model, and no cover point counts a let-through. No top-level program puts a divide behind a
  user-mode MRET or an uncorrectable operand of its group, so the flag's recomputation has met
  only its exception stop there.

* A divide behind a device load that gives way or answers an error holds off its engine's
  restart while that cut is set. If a divider upset asks for the restart before the group has
  taken its load data, and the cut then falls away because the interrupt request was withdrawn,
  the restart is lost, the pair's quotients differ, and the group is withheld and replayed
  instead of restarting. No test reaches this case.

* The harness counts a divide let-through only once the request is overdue, so a core that lets
  a divide through just before the bound and then once more passes every program that does not
  check its exact pass counts. ``irq_divide_handler`` has no run with a handler that does not
  divide to compare against. ``irq_divide_split`` and ``irq_divide_device`` reach their rare
  cases through the timing of their pulses and do not assert that they reached them. The
  asynchronous halts of ``dbg_step_divide`` are compared only with the model. No program places
  a window load behind a window store ahead of a divide while an interrupt waits, so the
  harness's rule for that case has not run.

* ``s_axi_rlast_o`` is unknown in a four-state run of the netlist from reset until the first
  read burst, because it comes from the unreset head of the AXI slave's read-response queue
  (``make gl-reset``). AXI reads it only with ``s_axi_rvalid_o``, which is known and low, but an
  interconnect or checker that flags unknown values on idle channels will flag it.
* The self-test places a test only while the gate has no replay pending and the resume PC starts
  a bundle. A replay flag or a resume PC that never meets these conditions holds every test back,
  and nothing reports that no test has run.
* A device that never answers holds the oldest group in EX2 for good, and with it every
  interrupt and halt. The master has no time-out.
* The load-store unit testbench (``make test-unit-lsu``) makes device stores but no device
  loads. Device loads are tested in the device port's own testbench (``make
  test-unit-lsu_device``), which drives the store-buffer head from a model, and by the
  top-level device programs.
* An interrupt, a halt or a replay can still redirect fetch after an I-cache refill has been
  released, so that line is read off the program's path. Cached code then waits for the refill
  to end, and that wait can absorb the cycles of split bundles that run meanwhile. The
  ``refill_*`` programs place an illegal word, an ECALL, a CSR write, a misaligned load, a window
  access fault and a device error response ahead of a miss, but no program places a retried
  device or window load there.
* Holding a refill until every group ahead of the miss has left EX2 slows code outside the ITCM
  in every mode, most of all behind a group that waits in EX2, because the refill does not
  overlap the wait. ``ext_calls`` on the large build takes 644 cycles in off mode, and 578 with
  the release tied to the miss (``make tb-modes BUILD=large ELFS=build/tests/8/ext_calls.elf``,
  seed 1).
* The bank request of a load, its grant and the bank word are shared by both lanes of a pair.
  A flip that drops a load's request before its grant gives both lanes the word held from the
  previous cycle, and the address fold catches it only when that word came from another
  address.
* A window load is read once through the shared register port and held as a codeword for both
  lanes of a pair, so a fault in that read before the encoder is seen by both lanes alike. The
  access-fault decision of a window access is held once for both lanes too, so a flip of it
  raises or hides a window access fault on both lanes alike.
* The DTCM address fold cannot detect every wrong-address read with seven check bits. Some
  differences of the word offset read clean (the specification's chapter on error-correcting
  codes gives the classes that never do and the share that does).
* In a run of ``rand_p8_2`` (paired 8-slot build, opportunistic mode) in which pair 1 had been
  marked faulty by a shadow-load mismatch that is fixed since, ``csrr minstret`` at bundle
  ``0x2280`` read one less than the model expects. The cause is not found. The stuck-lane runs
  of ``make test-faults`` that read ``minstret`` and ``minstreth`` after re-pairing
  (``repair_counters``, a main and a shadow lane of a multiply pair and of an ALU pair) pass on
  the large and paired 8-slot builds, so that case is not reproduced.
* The bundle PC of a fetch-flag parity error is held once, without parity, from the issue of
  the bundle's first group until the next withhold, trap or interrupt entry. When a
  mispredicted branch flushes that bundle before it is withheld, the PC stays, and a later
  correctable ECC withhold at the same bundle PC, with no withhold in between, records cause 9
  instead of 2. A flip of the held PC or its valid bit gives the same kind of wrong cause.
  ``safety_fetch_flag`` covers one upset on a bundle that is not flushed.
* A flagged register read whose group is flushed by an older group after the operand entered
  EX1 still has its entry rewritten and counted in ``CNT_GPR_CORR`` or ``CNT_ACC_CORR``. The
  replay reads a clean word, so no syndrome records that bundle.
* The steering copies are checked by their agreement assertions, the decoder testbench and
  ``phase_steer_force``, which forces the shadow copy's mode and required pairs. No test forces
  each steering flop on its own (the covering-test column of review row R7 says so).
* No test measures a replay while DMA traffic runs, or shows that no DMA transfer is granted
  in the replay window. Only the injection harness measures replay latency, and it replays no
  DMA sidecar (review row R9).
* A stuck lane is found only by a checked pair. In off mode, and in opportunistic mode for a
  slot whose shadow slot is live, its wrong results commit unseen. The stuck-at runs of
  ``make test-faults`` therefore run mandatory mode until the pair is marked before they test
  the off and opportunistic maps.
* The full injection campaign leaves out six programs whose own flow or committed values
  depend on timing that a corrected upset changes, so its figure does not cover them:

  ============================== ================================================================
  Program                        Reason
  ============================== ================================================================
  ``window_fault``,              They check that ``CNT_REPLAY`` reads zero, so every corrected
  ``window_access_fault``        upset changes their flow.
  ``selftest_run``               It checks that ``CNT_REPLAY`` and ``SAFE_FIRST`` read zero.
  ``selftest_period0``           It keeps the count of completed self-tests from ``ST_STATUS``
                                 in a register, and a replay before the read changes that count
                                 (a trial gave a data failure with ``0x3d`` tests against
                                 ``0x3c``, after a flip of bit 227 of ``skid_q[0]`` at cycle 696).
  ``device_store_error``         Its wait loop ends at the bus-error interrupt, whose timing
                                 the device model sets apart from the program, so a replay
                                 before it moves the interrupt to another pass of the loop. The handler also records ``SAFE_LAST``, which a withhold
                                 between the bus error and the read overwrites. A trial of 180
                                 injections gave 8 flow failures of these two kinds and no other
                                 failure.
  ``device_error_divide``        It requires each pass with a divide to trap exactly as early as
                                 the pass without one, so a replay inside a timed pass reads as
                                 a failure.
  ============================== ================================================================

  So no injection of the full campaign lands while a bus-error interrupt from a device store is
  taken. Periodic self-tests run in ``randpipe_large_5``, and device stores in the other
  device-bus programs.
* An injection run compares the commit trace and the final DTCM only (found by reading the
  harness). A device store that commits correctly but is corrupted on its way to the bus counts
  as masked, because the harness's check of each device write against its committed store
  does not enter the run's verdict, and the device RAM is not compared.
* The random programs run in the injection campaigns without the random interrupts that the
  program runner adds to them (``+irq_random``), because the injection runs cannot replay them.
* The MPU data check sits in EX1 between the address add and the bank request, one of the long
  paths of the design, and has not been timed.
* Synthesis joins registers that are equal from reset on, such as the F2 fault flag of fetch and
  the copy that its parity is taken from, so the synthesis script holds that pair apart by name.
  ``make synth`` checks that pair and the triplicated registers on its list, but a deliberate
  copy added later is not held apart until the script or the RTL names it. The list leaves out
  the reset synchronizers, the TCM read rows, the rollback state, the store buffer's entry kinds,
  the ITCM start-up state and the ``cor_tmr_hold`` registers, whose copies no run checks
  (``doc/timing.rst``).
* ``make tb-sva-build``, which builds the top-level harness in the simulator of ``tools/`` for
  its concurrent assertions, stops at the compile of ``tb_main.cc``, because the injection
  support header that the harness includes needs ``verilated_syms.h``, which that front end does
  not provide. It is not part of CI, and the unit testbenches' assertion runs (``make
  sva-units``) are not affected.
* The simulator evaluated ``$past`` of a signal declared inside a generate loop with the value
  of another iteration (an assertion on phase entry 1 fired after a write to entry 0). The phase
  table's assertions avoid that form, but assertions elsewhere that use it may check the wrong
  signal.
* 74 programs run without the cycle rules (their ``.args`` sidecars say ``no-cycle-rule`` and
  give the reason), because something outside the program meets each mode at a different
  bundle or costs a mode cycles that the rule does not count:

  ========================================================= =====================================
  Programs                                                  Reason
  ========================================================= =====================================
  ``irq_basic``, ``irq_nest``, ``irq_divide``,              interrupts arrive at fixed cycles, or
  ``irq_mismatch``, ``irq_device``, ``hwloop_irq``,         a set time after a device store
  ``irq_divide_ack``, ``irq_divide_handler``,
  ``irq_divide_tight``, ``irq_divide_split``,
  ``irq_divide_device``
  ``dbg_run``, ``dbg_break``, ``dbg_loop``,                 the debug driver polls the status
  ``dbg_mismatch``, ``dbg_ebreak``, ``dbg_user_csr``,       over APB, or the halt lands at a
  ``dbg_split_withhold``, ``reset_dbg_halt``,               fixed cycle
  ``device_loop_stop``, ``dbg_step_divide``,
  ``dbg_break_divide_irq``, ``dbg_halt_divide_yield``
  ``dma_mailbox``, ``dma_shared``, ``dma_store_race``,      DMA takes TCM ports at fixed cycles
  ``dma_byte_race``, ``cov_bank_dma_age``,
  ``cov_bank_scrub``,
  ``rand_BUILD_9``, ``randdma_BUILD_1``,
  ``reset_bus_apb``, ``reset_bus_dma``,
  ``reset_bus_narrow``, ``reset_dbg_device``
  ``reset_bus_device``, ``reset_bus_refill``,               a reset meets each mode at another
  ``reset_bus_store``, ``reset_bus_apb_edges``,             access, and a cut access costs a trap
  ``reset_bus_apb_hold``
  ``reset_core_*``, ``safety_machine_check``,               every run after a core reset takes
  ``safety_acc_uncorr``                                     the reset value of ``CFG_MODE``
  ``cov_replay_limit``                                      the configuration sets mandatory mode
                                                            in every run
  ``hwloop_mismatch``, ``device_shadow``,                   forced upsets or a stuck lane replay
  ``safety_repair_count``, ``repair_minstret``,             in the checked modes only
  ``repair_minstret_main``
  ``selftest_*``, ``randpipe_BUILD_5``                      each self-test takes issue cycles
  ========================================================= =====================================

* The core-reset programs and the random programs with DMA traffic (``rand_BUILD_9``) do not
  run on the paired 8-slot build, the core-reset programs not on the paired 2-slot build either,
  and ``dma_shared``, whose DMA rewrites words that the program loads, runs on the large and
  small builds only. In ``dma_store_race`` and the ``randdma_*`` programs DMA and the core write
  the same words at the same time but never the same bytes. ``dma_byte_race`` writes the same
  bytes from both sides, and the testbench accepts either order for a DMA write whose response
  comes within 64 cycles after a store to the same byte has committed. It does not see when the
  store drained, so it also accepts the store's value for a store that drained before the DMA
  write within that window, and a store that stayed in the buffer longer than 64 cycles would
  fail the run although its order is allowed. The program loads none of these words, so a core
  load that meets a DMA write to the same bytes is run only in ``dma_shared``, with full-word
  DMA writes.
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
* A CSR operation in a shadow lane whose main lane holds no CSR operation, which only an upset
  causes, reads the CSR port without a read request. The specification does not say what it
  reads or whether it sees the illegal flag, so mutant ``m18``, which raises the read request
  for every group, only changes the syndrome's field mask, which no test can predict yet.
* A withhold for the resume PC records the bundle PC that the withheld group carries, which
  differs from the architectural one when an upset moved it. ``cov_resume_pc`` checks only the
  cause and the pair of that syndrome.
* An uncorrectable ITCM word in a slot before the one at which execution enters its bundle is
  taken to raise nothing, because that slot is not issued. ``ecc_uncorrectable`` resumes after
  the fault at the next bundle and does not test this.

* ``lpend`` holds the address of the last bundle of the body. A count of 0 or 1 runs the body
  once. Where both loops end on one bundle, loop 0 is the inner loop. A taken branch in the last
  bundle leaves the loop without counting.
* Resuming from a breakpoint commits the bundle at the breakpoint before the breakpoint can
  halt again.
