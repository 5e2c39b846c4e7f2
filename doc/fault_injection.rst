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

The full campaign was started on this release in the background and had not finished when the
release was made, so it has no figures here. The figures of the earlier release are in the
README.

CI subset
---------

``make fi-ci`` ran 1,000 injections on ``load_store``, ``mem_same_bundle``,
``store_drain_split``, ``mac_chain``, ``dsp_acc``, ``mul_div``, ``rand_large_1``,
``rand_large_2`` and ``randiss_large_3``.

============ ======== ========= ============= ============= ======
Flop class   Masked   Corrected Data failure  Flow failure  Hang
============ ======== ========= ============= ============= ======
pipeline     728      72        0             0             0
regfile      90       10        0             0             0
tcm          55       45        0             0             0
all          873      127       0             0             0
============ ======== ========= ============= ============= ======

Of the 122 replays, 16 were of divide bundles. The worst replay took 9 cycles, after a flip of
bit 322 of lane 2's EX2 record at cycle 275 of ``mul_div`` (a write-control withhold of a
divide bundle). By cause, 35 mismatch replays took at most 8 cycles, 57 ECC replays at most 7
and 30 write-control replays at most 9. The campaign took 0.72 CPU seconds per run.

Divide replays
--------------

``make fi-div-replay`` applied each upset in every cycle from the first to the last commit of
``div_replay``, 206 cycles, which gave 2,884 runs. No run failed, and the worst of the 509
replays took 8 cycles.

====================================== ========= ========= ============================
Upset                                  Masked    Corrected Replays (of divide bundles)
====================================== ========= ========= ============================
CK result bit 0, lane 0                170       36        36 (6)
CK result bit 7, lane 0                170       36        36 (6)
register file ``a1`` bit 3             166       40        40 (2)
register file ``a2`` bit 30            205       1         1 (1)
register file ``a3`` bit 12            97        109       109 (69)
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

``make fi-directed`` sweeps each case over every cycle of its program. No run failed.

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
======================== ================== ====== ========= ========= =============

The second upset of ``second_upset_in_replay`` lands in the replay of the first, so its
episode spans two replays and is allowed 20 cycles. In ``wb_valid`` every flip in an empty WB
stage was masked, and every flip in a real group withheld that group.
