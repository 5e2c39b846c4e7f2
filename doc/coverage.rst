Coverage
========

Every unit testbench and every top-level harness is built with Verilator's line and
user-coverage counters (``--coverage-line --coverage-user``), and ``make test`` runs those same
builds. The counters are placed in the design and the cover points only. The testbench code
under ``dv/tb`` and ``dv/unit`` is built without them (``dv/cover/testbench.vlt``), because the
report never reads them and they cost compile time and time at the start and end of every run. Each unit testbench writes its counters to ``build/cover/data/unit/<name>.dat``, and each
harness run writes its own file to ``build/cover/data/top/`` (the folder named by
``COR_COVERAGE_DIR``, which the Makefile exports). ``make coverage-report`` merges them with
``verilator_coverage`` and checks the result against the targets.

The targets are 90 % of the RTL's lines and 90 % of its branches, merged over every build, test
and instance, and a hit on every cover point of the test plan. A figure under 90 %, a cover
point that is not hit, a unit testbench or build that left no data, a design file that holds a
module but no counter, and an exclusion that matches nothing each fail the check.

Running it
----------

================================ ===============================================================
Command                          What it does
================================ ===============================================================
``make coverage``                deletes the old data, runs ``make test`` and then the report
``make coverage-report``         merges the data that ``make test`` left and checks it
``make coverage-clean``          deletes the data
================================ ===============================================================

CI runs ``make coverage-clean`` before the tests and ``make coverage-report`` after them, so the
tests run only once. Set ``COVER_VFLAGS`` empty to build the models without counters, for example
to debug a test, and note that ``make coverage-report`` then fails for want of data.

The report writes these files to ``build/cover/``:

==================== ==========================================================================
File                 Contents
==================== ==========================================================================
``merged.dat``       the merged counters, for ``verilator_coverage --annotate``
``files.txt``        line and branch figures of every RTL file
``unreached.txt``    every line and branch that no test reached, as file:line
==================== ==========================================================================

Measured figures
----------------

The figures below come from ``make coverage-report`` at the end of the test stage of ``make ci``
of commit ``f51b033``, run in a clean clone on the shared 8-core machine with ``JOBS=8``. The
report merged 24 unit testbenches and 2,499 harness runs into 22,632 counters.

=========== ========= ======== ========== =========
Unit        Lines     Line %   Branches   Branch %
=========== ========= ======== ========== =========
``bus``     323       98.1     190        96.8
``ck``      404       100.0    128        99.2
``common``  27        100.0    22         100.0
``core``    655       98.9     183        94.5
``ex``      456       100.0    254        100.0
``fe``      159       100.0    92         100.0
``id``      462       100.0    236        99.6
``lsu``     445       100.0    241        99.2
``rf``      88        100.0    32         100.0
``sys``     827       97.5     394        96.2
``top``     1         100.0    0          100.0
total       3,847     99.1     1,772      98.0
=========== ========= ======== ========== =========

Both figures are over the 90 % target, all 50 cover points were hit, and the check passed. The
exclusions take out 107 lines and 22 branches, all of them in constant functions. The run left
69 lines and branches unreached, most of them in the self-test's pattern block and package
(``cor_selftest_pattern.sv`` and ``cor_selftest_pkg.sv``), in the AXI slave's burst address
arms and in the return arms of the configuration window decode in ``cor_execute.sv``. They have not been analysed yet.

What the tests leave unreached is listed in ``build/cover/unreached.txt``. In the previous
release's run it came to 9 lines and 25 branches, of these kinds:

* arms that return from a function, which Verilator never counts (see below): ``next_addr`` and
  ``transfer_resp`` of the AXI slave, ``no_pair_left`` of the rollback controller, ``pick`` of
  the interrupt controller, ``decide`` of the MPU and ``saturate33`` of the DSP ALU,
* the saturated state of two cycle counters (``div_wait_cycles_q`` in the pipeline control and
  ``stall_ex2_cycles_q`` in the load-store unit), which no program holds long enough,
* a withhold for the resume PC as seen by the safety syndrome, and a phase-table parity error
  recorded as a syndrome, in ``cor_system``,
* a write of ``mcycleh``, the next PC of an EBREAK halt in the commit gate, a debug data
  register written while a command is busy, partial-strobe writes of the self-test period and
  of the debug write merge, the default state of the ITCM DMA port, the skid register of decode
  and the held-word correction of a device load.

The resume-PC withhold has a program since this run (``cov_resume_pc``). No tests have been
written for the other items yet.

All 50 cover points were hit in this run. Four of them had no test before it, and each now has
a program of its own: ``cov_replay_limit`` (``c_replay_limit``), ``cov_bank_dma_age``
(``c_bank_dma_before_load``), ``cov_bank_scrub`` (``c_bank_load_scrub``) and
``cov_resume_pc`` (``c_withhold_resume_pc``). The run counted the commit gate's points with the
self-test's test groups included, which hid that no core group was withheld for its resume PC.
The points now leave test groups out (see "Test plan cover points"), and the gate's points
were checked again with the large build's programs on a harness built with the new points: each
of them is hit, ``c_withhold_control`` and ``c_withhold_resume_pc`` by ``phase_steer_force``
and ``cov_resume_pc``. The other builds have not been run again with the new points.

Lines and branches
------------------

Verilator places one counter on every block of statements and one on every arm of an ``if``
and of a ``case``. A line counts as reached when a counter that spans it was hit. A branch is an
arm counter (``if``, ``elsif``, ``else`` or a ``case`` item). Counters are merged by file and
line across instances, builds and tests, so a line of a parameterized module counts once. A
generate branch that no build elaborates has no counter and does not count, and neither does a
file that holds only packages without functions.

Verilator does not count an arm whose body returns from a function. The arm of ``if (bad)
return RESP_SLVERR;`` in a function reads 0 even when the function returned there, and so do
the ``case`` items of a function that returns from each item. Such arms count as unreached, so
the figures understate what the tests reach. They are not excluded, because a test reaches them.
In the measured run they are the case items of ``next_addr`` and the arms of ``transfer_resp``
in ``cor_axi_slave.sv`` and the case items of ``class_length`` in ``cor_selftest.sv``.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/cover/exclusions.txt`` with the file and line, the source text
of that line and the reason. The report removes the counters that start at that line, or inside
the function that the line opens, and the lines that they span. The rows at present are the
constant functions that compute parameters (the lane masks of ``cor_execute``, the slot masks of
``cor_bundle_check``, the repair tables of ``cor_repair_map`` and the field masks of
``cor_selftest_expect``). They run at elaboration only, so no simulation can count them. An exclusion is only for code that no test can reach by design, never
for code that a test could reach. A row whose text is no longer at or near its line fails the
report, so you must update it when the RTL moves.

Test plan cover points
----------------------

The cover points are cover properties in ``dv/cover/cor_cover.sv``, bound into the design
modules. Only the top-level harness carries them. Verilator counts a cover property in the same
database, so the report reads its hits from there (``get_coverage()`` returns 0 in Verilator).
The points at the commit gate count the core's own groups only. The self-test drives the gate
with test groups whose withholds, traps and mismatches never leave it, so they are left out.

============================== ===============================================================
Cover points                   Condition
============================== ===============================================================
``c_mode_off``, ``_opp``,      a bundle starts to issue in off, opportunistic or mandatory mode
``_mand``
``c_mode_<a>_to_<b>``          a bundle in mode ``b`` follows one in mode ``a``, for each of the
                               six changes
``c_split_two_groups``         a bundle ends in its second group
``c_split_three_groups``,      a re-paired bundle ends in its third or fourth group
``c_split_four_groups``
``c_split_entered_inside``     a split bundle entered at a slot between 1 and ``H - 1``
``c_split_unchecked_mode``     a bundle split in off or opportunistic mode, after re-pairing
``c_withhold_<cause>``         a withhold for a mismatch, an ECC flag, a control difference and
                               a resume-PC difference
``c_exc_<cause>``              a trap for each exception cause, and a device load retried at
                               its slot (``c_exc_device_retry``)
``c_replay_after_replay``      a replayed group withheld again
``c_retry_limit``,             a pair reaches its retry limit, and a bundle its replay limit
``c_replay_limit``
``c_repair_pair<p>``           pair ``p`` is marked faulty and re-paired (paired scheme)
``c_bank_load_drain``,         a load and a drain, scrub or DMA request meet at one bank
``_scrub``, ``_dma``
``c_bank_awaited_drain``       a load meets the drain that a partial overlap waits for
``c_bank_dma_before_load``     DMA takes a bank ahead of a load by its age limit
``c_sb_full``                  the store buffer is full and stalls issue
``c_partial_overlap_wait``     a load waits for a partly overlapping store to drain
``c_device_load_behind_store`` a device load waits for older stores in the buffer
``c_irq_nested``               an interrupt is taken inside a handler of a lower level
``c_irq_between_halves``,      an interrupt or halt request waits while the second group of a
``c_halt_between_halves``      split bundle is in WB
``c_irq_at_mismatch``,         an interrupt or halt request is present in the cycle of a
``c_halt_at_mismatch``         mismatch
============================== ===============================================================
