Continuous integration
======================

CI runs ``.ci/run`` on a clean clone. The script installs the Debian packages that the flow
needs, checks that the tools of the machine image are present and calls ``make ci``. That
target deletes old coverage data, runs ``make lint``, ``make test``, ``make elab``, ``make
formal`` and ``make sva-units`` side by side, ``JOBS`` targets at a time (``nproc`` by default),
then ``make coverage-report`` on the data that the tests left, and then ``make mutants``. CI
fails if any of them fails. At the end the script prints the wall-clock time of the run and the
CPU time of its children.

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

Every unit testbench and harness is built with line and user-coverage counters, and ``make
test`` runs those builds (see ``doc/coverage.rst``). A second set of builds for coverage alone
would have cost more, because the coverage data needs the same runs. On the paired 8-slot
harness (``tb-build BUILD=p8``, no compiler cache) the counters raised the compile from 360 to
538 CPU seconds, and 29 programs in three modes took 130 CPU seconds against 59
(``dv/tb/run_modes.sh``). Of the 0.41 CPU seconds that each run gained, about 0.14 go to
registering the counters at start and 0.16 to writing them at the end, so short runs pay the
most. The mutant copies are built without counters.

The harness took 13 % less CPU time to compile at ``-O1`` than at ``-O2`` (296 against 341 CPU
seconds for the paired 8-slot build, ``tb-harness-p8``), and eight programs run in three modes
took 7.3 CPU seconds against 8.1. At ``-O0`` the compile took 174 CPU seconds, but the same
runs took 47.

The decoder testbench runs its bundle model from one ``always`` block, which each directed
case starts by an event (``predict`` in ``decode_env.sv``). Its instruction builders, the
codeword encoder and the random bundle builders carry ``no_inline_task``. Verilator inlines a
function at every call, and with a copy of the model in each case the five decode environments
came to 220 MB of C++. They now come to 27 MB, which verilates in about 25 CPU seconds and
compiles in about 160. The column functions of the SECDED reference (``tb_secded_ref_pkg.sv``)
carry ``no_inline_task`` for the same reason, which took the ``regfile`` testbench from 53 to
25 MB of C++ and the ``regfile`` and ``secded`` builds together from 201 to 169 CPU seconds.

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
before any row is run on it. If it fails, every row of that test is reported as not run,
because a test that fails without a fault kills nothing.

A row is built alone, as before, when the runner cannot express its change as a run-time
choice, when the shared build reports an error at the row's line, and for every row of a test
whose shared build fails for another reason. A row whose change is in a function that sets a
parameter (``m31``) or in a return statement (``m79``) is one of these. A row built alone that
fails to build is reported as not run. Note that a row built alone has no unchanged run of its
own, so its test must pass in ``make test`` (or ``make mutants-baseline``) for its kill to
count. Rows with a proof script (``m12``, ``m38``, ``m72``) run their proof as before.
``--alone`` builds every row on its own.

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

The figures are CPU seconds (user and system) of each phase, measured with ``/usr/bin/time`` on
the shared 8-core machine in a clean worktree with an empty compiler cache of its own, with
``JOBS=2`` and ``BUILD_JOBS`` at 1 or 2. Other builds and simulations shared the machine
throughout, and the load average stayed between 25 and 43, so every figure is larger than it
would be on an idle machine. The previous column repeats the after column of the
last measurement, which had a load average of about 25 and no formal proofs.

============================================================== ========= =========
Phase (make target)                                            Previous  Measured
============================================================== ========= =========
lint, five builds (``lint``)                                   122       184
synthesis lint, five builds (``elab``)                         7         13
tests with coverage counters (``test``)                        4,600     8,740
formal proofs and cover runs (``formal``)                      not run   152
assertion twins in the simulator (``sva-units``)               not run   21
coverage report (``coverage-report``)                          not run   90
mutant rows (``mutants``)                                      2,217     2,612
total                                                          6,946     11,812
============================================================== ========= =========

The ``test`` figure is one run of ``make -k -j2 test`` from an empty coverage folder, which is
what ``make coverage`` runs. It was not split by phase. In that run the ``lane`` unit testbench
and ``fi-div-replay`` failed, the first after its full run and the second at its start, so the
figure leaves out about 45 CPU seconds of the divide replay. The previous figure is the sum of
the test phases of the last measurement (program builds, harness builds, programs, stuck-at runs,
campaigns, self-test programs and unit testbenches).

The mutant figure is ``make mutants`` with ``MUTANTS_PARALLEL=1`` and ``BUILD_JOBS=1`` (2,081
CPU seconds for 61 rows in 25 builds), plus the two rows that did not complete in that run and
were run again on their own after a fix: ``m31`` (279) and the proof of ``m38`` (252). The rows
of the ``lane`` testbench were not run, because the testbench fails unchanged, so their four
runs on the shared build are missing from the figure. The three proofs took 487 CPU seconds
together (``m12`` 46, ``m38`` 252, ``m72`` 189).

Run time on two cores
---------------------

The estimate divides the total by 1.8, for two cores kept busy 90 % of the time:
11,812 / 1.8 = 6,560 s, or 109 minutes. This is within the 120-minute limit of CI, but not
within the margin of a quarter that CI must keep, which allows 10,800 CPU seconds, and far from
the aim of half an hour (about 3,200 CPU seconds). The target is therefore missed by about
1,000 CPU seconds as measured, and ``doc/known_issues.rst`` lists it.

The ``test`` phase is three quarters of the total. Its harness and unit testbench builds carry
the coverage counters, and each of the 1,768 harness runs writes about 0.55 MB of counters,
972 MB in all, which the report then merges. The measurement could not tell how much of the rise
from the previous figure comes from the heavier load and how much from the programs and unit
testbenches that the merged tree added. A second measurement on a quieter machine would
separate the two.
