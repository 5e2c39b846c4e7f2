Fault-injection results
=======================

Each injection run flips one bit of one flop of the large build for one cycle, in mandatory
mode, and compares the run with a golden run of the same program. The classes, the flop
classes and the allowance are defined in the specification's chapter on fault injection. This
page gives the results measured on this release, each with the make target that measured it.
Every campaign fails a run whose replay takes more than 10 cycles from the mismatch or withhold
to the next commit, divide bundles included.

Running the campaigns
---------------------

============================ ================================================================
Make target                  Runs
============================ ================================================================
``make fi-smoke``            100 and 60 random injections on the large and small builds, then
                             the directed upsets (``make fi-directed`` alone)
``make fi-ci``               1,000 random injections (part of ``make test``)
``make fi-div-replay``       14 upsets of split divide bundles in every cycle of ``div_replay``
``make fi-full``             24,000 random injections (outside CI)
============================ ================================================================

The random campaigns draw every injection from the fixed seed 20261 and run them in batches of
one program. Each batch keeps its result under ``build/fi/<campaign>/state``, keyed by the
harness, the flop list, the programs, the counts and the seed. When you stop ``make fi-full``
and call it again, only the batches without a result run. ``FI_FULL_LIMIT=N`` runs only the
first N batches, and ``FI_FULL_JOBS`` sets the number of harness processes (every core by
default). The report of a campaign is ``build/fi/<campaign>/summary.txt``, and every run is
listed in ``results.csv`` beside it.

Full campaign
-------------

``make fi-full`` runs every program of the large build except the following:

* the large build's known failures in every mode or in mandatory mode, the mode of the campaign
* the programs whose interrupts, DMA, debug commands or planted flips come from sidecars,
  which the injection harness does not replay
* ``phase_steer_force``, whose golden run holds planted upsets
* ``window_fault`` and ``window_access_fault``, which check that ``CNT_REPLAY`` reads zero, so
  that every corrected upset changes their flow

That leaves 81 programs. The campaign has not finished on this release, so the requirement
(data and flow failures under 0.1 % of the 20,000 pipeline and checker injections, none from
register-file or TCM flips, every replay within 10 cycles) is not shown. On the final RTL it
ran 1,729 of the 24,000 injections in the time available, the longest programs first
(``illegal``, ``priv_csr``, ``mpu_perm``, ``randpipe_large_1``, ``randpipe_large_2``,
``rand_large_4`` and ``rand_large_8``). The rest was stopped at the end of the release.

============ ======== ========= ============= ============= ======
Flop class   Masked   Corrected Data failure  Flow failure  Hang
============ ======== ========= ============= ============= ======
pipeline     1,356    88        0             0             0
regfile      100      43        0             0             0
tcm          74       68        0             0             0
all          1,530    199       0             0             0
============ ======== ========= ============= ============= ======

No run failed, and none hung. Of the 180 replays, 37 were of divide bundles. The worst replay
took 9 cycles, after a flip of bit 334 of lane 1's EX2 record at cycle 265 of ``rand_large_4``
(a write-control withhold of a divide bundle).

An earlier run of ``make fi-full`` on the RTL before the kept-result look-up on operation and
operands and before the voted CK group bit, with the two window-fault programs still in, ran
20,518 of the 24,000 injections.

============ ======== ========= ============= ============= ======
Flop class   Masked   Corrected Data failure  Flow failure  Hang
============ ======== ========= ============= ============= ======
pipeline     15,743   1,326     0             19            0
regfile      1,463    252       0             5             0
tcm          962      735       0             13            0
all          18,168   2,313     0             37            0
============ ======== ========= ============= ============= ======

All 37 flow failures came from ``window_fault`` and ``window_access_fault``, whose own check of
``CNT_REPLAY`` failed after the first replay (for example after a flip of bit 16 of lane 4's CK
record at cycle 240 of ``window_access_fault``). That is why the campaign now leaves them out.
Of the 2,228 replays, 255 were of divide bundles. Every replay without a divide took at most 9
cycles. Two divide replays were over the target:

* 41 cycles after a flip of bit 508 of D's bundle register at cycle 632 of
  ``randhaz_large_1``. The upset moved the slot address of a divide in both lanes alike, so the
  kept result, whose tag held the address, missed on the replay. The look-up now matches the
  operation and operands only, and with it the same injection replays in 9 cycles.
* 40 cycles after a flip of bit 6 of ITCM word ``0x1d60`` at cycle 1392 of
  ``randiss_large_6``. The group's fetch ECC flag made the divider correct its bypassed
  divisor with the check bits of an older register-file word, so the kept result missed. The
  same injection still takes 40 cycles on the final RTL (see ``doc/known_issues.rst``).

CI subset
---------

``make fi-ci`` ran 1,000 injections on ``load_store``, ``mem_same_bundle``,
``store_drain_split``, ``mac_chain``, ``dsp_acc``, ``mul_div``, ``rand_large_1``,
``rand_large_2`` and ``randiss_large_3``.

============ ======== ========= ============= ============= ======
Flop class   Masked   Corrected Data failure  Flow failure  Hang
============ ======== ========= ============= ============= ======
pipeline     732      68        0             0             0
regfile      88       12        0             0             0
tcm          55       45        0             0             0
all          875      125       0             0             0
============ ======== ========= ============= ============= ======

Of the 120 replays, 11 were of divide bundles. The worst replay took 9 cycles, after a flip of
bit 267 of lane 2's EX2 record at cycle 275 of ``mul_div`` (a write-control withhold of a
divide bundle). By cause, 27 mismatch replays took at most 8 cycles, 59 ECC replays at most 7
and 34 write-control replays at most 9. The campaign took 0.95 CPU seconds per run on the
loaded machine.

Divide replays
--------------

``make fi-div-replay`` applied each upset in every cycle from the first to the last commit of
``div_replay``, 206 cycles, which gave 2,884 runs. No run failed, and the worst of the 431
replays took 8 cycles.

====================================== ========= ========= ============================
Upset                                  Masked    Corrected Replays (of divide bundles)
====================================== ========= ========= ============================
CK result bit 0, lane 0                170       36        36 (6)
CK result bit 7, lane 0                170       36        36 (6)
register file ``a1`` bit 3             204       2         2 (2)
register file ``a2`` bit 30            205       1         1 (1)
register file ``a3`` bit 12            137       69        69 (69)
decode operation bit 0, lane 0         73        133       133 (105)
decode operation bit 1, lane 4         73        133       133 (105)
EX1 operand a bit 5, lane 0            189       17        17 (5)
EX1 operand b bit 2, lane 4            202       4         4 (4)
divisor bit 1, lane 0 engine 0         206       0         0
dividend bit 9, lane 4 engine 1        206       0         0
tag operand a bit 4, lane 0 engine 0   206       0         0
tag operand b bit 0, lane 4 engine 1   206       0         0
kept result bit 3, lane 0 engine 1     206       0         0
====================================== ========= ========= ============================

Directed upsets
---------------

``make fi-directed`` sweeps each case over every cycle of its program. No run failed. A full
disk stopped the first call after ``wb_store_data``, so the last five cases were run again on
their own with the same script and harness.

======================== ================== ====== ========= ========= =============
Case                     Program            Runs   Masked    Corrected Worst replay
======================== ================== ====== ========= ========= =============
branch_and_store         fi_branch_store    161    105       56        7 cycles
second_upset_in_replay   fi_branch_store    369    252       117       14 cycles
ecc_on_one_port          fi_branch_store    161    105       56        7 cycles
serial_after_store       fi_serial_store    206    162       44        9 cycles
wb_store_data            load_store         371    371       0         none
wb_store_strobe          load_store         371    371       0         none
wb_valid                 div_replay         214    156       58        9 cycles
wb_group_copy            div_replay         214    214       0         none
ck_valid                 div_replay         214    156       58        9 cycles
ck_group_copy            div_replay         214    214       0         none
======================== ================== ====== ========= ========= =============

The second upset of ``second_upset_in_replay`` lands in the replay of the first, so its
episode spans two replays and is allowed 20 cycles. In ``wb_valid`` every flip in an empty WB
stage was masked, and every flip in a real group withheld that group. The same holds for
``ck_valid`` in CK. The same sweep of lane 0's and lane 7's CK valid bit on the RTL before the
CK group bit was voted, run with the injection harness alone, flushed the waiting divide and
gave replays of 40 and 41 cycles.
