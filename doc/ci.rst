Continuous integration
======================

CI runs ``.ci/run`` on a clean clone. The script installs the Debian packages that the flow
needs, checks that the tools of the machine image are present and calls ``make ci``. That
target runs ``make lint``, ``make test`` and ``make elab`` side by side, ``JOBS`` targets at a
time (``nproc`` by default), and then ``make mutants``. CI fails if any of them fails. At the
end the script prints the wall-clock time of the run and the CPU time of its children.

Models and caches
-----------------

Each top-level harness is built once per build and is shared by every target that runs it. The
large and small builds use the injection harness, whose flops are public, for the programs, the
stuck-at runs, the injection campaigns, the divide replay and the self-test programs. The
paired 2-slot, paired 8-slot and dedicated 2-slot builds use the plain harness.

Every model build goes through the compiler cache (``ccache``) in ``build/ccache``, with the
repository as its base folder. The build name reaches ``tb_main.cc`` alone
(``COR_BUILD``), so that the reference model and the Verilator library compile with the same
command line in every harness, and the harnesses built after the first take them from the
cache.

================== ==========================================================================
Model              Optimization
================== ==========================================================================
top-level harness  ``-O1`` for the evaluation code and the C++ harness, ``-O2`` for the
                   Verilator library, ``-O0`` for the code that runs once (constructors and
                   initial settling)
mutant harness     ``-O0`` for the evaluation code, because each row runs one short program
unit testbenches   ``-O0``, because each runs for a few seconds at most (``-O1`` for
                   ``lane``, ``lsu_device``, ``mpu`` and ``phase``, whose runs grow more)
================== ==========================================================================

The harness took 13 % less CPU time to compile at ``-O1`` than at ``-O2`` (296 against 341
CPU seconds for the paired 8-slot build), and eight programs run in three modes took 7.3 CPU
seconds against 8.1. At ``-O0`` the compile took 174 CPU seconds, but the same runs took 47.

The decoder testbench runs its bundle model from one ``always`` block, which each directed
case starts by an event (``predict`` in ``decode_env.sv``). Its instruction builders, the
codeword encoder and the random bundle builders carry ``no_inline_task``. Verilator inlines a
function at every call, and with a copy of the model in each case the five decode environments
came to 220 MB of C++. They now come to 27 MB, which verilates in about 25 CPU seconds and
compiles in about 160.

Note that the cache helps a model build less than a small change suggests. Verilator puts
the whole design into one root class, whose header every generated file includes through the
precompiled header. A change that adds or drops a variable changes that header, so every
generated file misses the cache. Only the C++ harness, the reference model and the Verilator
library are taken from it.

Mutant runner
-------------

``dv/mutants/run.py`` gives the rows of one test a single shared build. It copies the RTL into
``build/mutants/shared-<test>/``, puts each row's change behind a run-time choice, builds the
test once and runs it once per row with ``+mutant=<row number>``. The choice is a package
variable (``cor_mutant_pkg::selected``) that the copy reads from the plusarg before time zero,
and each changed statement keeps its old form for every other value, as in these examples:

.. code-block:: systemverilog

   assign sum = (cor_mutant_pkg::selected == 16) ? '1 : (a_i + b_i);
   begin if (cor_mutant_pkg::selected == 8) started_d[c] = '1; else started_d[c] = fetch_enable_i; end
   if ((cor_mutant_pkg::selected == 6) ? (!(commit_we[entry])) : (commit_we[entry])) begin

A case label that a row changes becomes a conditional expression in the same way. Each row's
new text is compiled as it stands, so a change that the compiler rejects shows up as an error
at its line of the shared copy. The shared copy must pass its test unchanged (``+mutant=0``)
before any row is run on it.

A row is built alone, as before, when the runner cannot express its change as a run-time
choice, when the shared build reports an error at the row's line, and for every row of a test
whose shared build fails for another reason or whose unchanged run fails. A row whose change is
in a function that sets a parameter (``m31``) is one of these, because a run-time choice is not
a constant. A row built alone that fails to build is reported as not run. Rows with a proof script (``m12``, ``m38``) run their proof as
before. ``--alone`` builds every row on its own.

A top-level row builds the plain harness of its build, without the public flops of the
injection harness, and compiles its evaluation code at ``-O0`` (``--top-opt``), because each row
runs one short program. Rows run about three for every four cores, and the builds in flight
share half of the machine's memory (``MUTANTS_PARALLEL`` and ``MUTANTS_MEMORY``). When a result
is known, its logs are copied to ``build/mutants/logs/`` and its folder is deleted. Use
``--keep`` to keep the folders.

The runner prints the wall-clock and CPU seconds of every row and writes both to
``build/mutants/results.tsv``. The rows of a shared build each carry an equal share of it. A
build error and a wall-clock time-out are never a kill. Such a row is reported as not run, and
a row that did not run fails CI.

CPU time
--------

The figures are CPU seconds (user and system), measured phase by phase with
``/usr/bin/time`` on a shared 8-core machine with ``JOBS=3``. Each side used a clean build
folder and an empty compiler cache of its own, except the large harness and m31 after the
change, which were built with a cache that other builds had filled. Phases that this change
does not touch were measured once and are given in both columns.

============================================================ ========= =========
Phase (make target)                                          Before    After
============================================================ ========= =========
lint, five builds (``lint``)                                 134       134
program builds and checks (``tests``, ``tests-iss-compare``) 91        91
harness builds (``tb-harness-<build>``, five builds)         2,268     2,268
programs in three modes (``tb-test-<build>``, five builds)   348       348
stuck-at lane runs (``test-faults``)                         7         7
smoke campaign (``fi-smoke``)                                107       107
divide replay (``fi-div-replay``)                            34        34
1,000-injection campaign (``fi-ci``)                         224       224
self-test programs (``selftest-top``)                        not in CI 29
synthesis lint (``elab``, five builds)                       8         8
17 unit testbenches (``test-unit-<name>``)                   1,424     1,077
decoder unit testbench (``test-unit-decoder``)               1,100     137
mutant rows of 19 units, 48 rows (``mutants``)               3,086     not run
mutant rows at top level, 3 rows (``mutants``)               1,385     465 (m31)
============================================================ ========= =========

The 17 unit testbenches are those measured on both sides, all but ``lsu``, ``regfile``,
``safety``, ``secded``, ``selftest``, ``sys`` and ``decoder``. At ``-O0`` four of them
(``lane``, ``lsu_device``, ``mpu`` and ``phase``) took more CPU time than at ``-O1``, and
they stay at ``-O1``, so their ``-O1`` figure is in both columns. The large injection
harness alone went from 677 to 647 CPU seconds with its
run-once code at ``-O0``. The other harnesses were not built again, so the table repeats
their earlier figure. The original decoder testbench came to 220 MB of C++. It verilated in
275 CPU seconds and 1.6 GB, and its compile was stopped after the first 74 MB had taken 305
CPU seconds, so its figure is extrapolated from that rate. Its three mutant rows build the same testbench. Only
one top-level mutant row was run after the change.

Run time on two cores
---------------------

The after column does not cover every phase, so the total is an estimate. The unit
testbench not run again (``lsu``) and the mutant unit rows are scaled by the ratio of the 17
unit testbenches (1,077 to 1,424), the three decoder rows are taken as three decoder builds,
and the other two top-level rows as m31. This gives about 5,000 CPU seconds for lint, test and
elab and about 4,100 for the mutants, 9,100 in all. On two cores that are kept busy 90 % of
the time, ``make ci`` should then take about 9,100 / 1.8 = 5,100 s (85 minutes). This is
within the 120-minute limit of CI, but not within the requirements' aim of ten minutes for
lint, test and elab and half an hour in all. A clean ``.ci/run`` of the release took 1,446 s
on 8 cores, and its mutant stage 555 s and 4,007 CPU seconds, close to the estimate.

The same sum before the change, with the five unit testbenches that were only measured after
it scaled back by the same ratio and four builds of the original decoder testbench, is about
14,100 CPU seconds. The change therefore cuts the CPU time of ``make ci`` by about a third,
short of half. The harness builds, the mutant unit rows and the top-level rows, which each
rebuild a whole model, are what remains.
