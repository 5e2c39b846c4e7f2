Continuous integration
======================

CI runs ``.ci/run`` on a clean clone. The script installs the Debian packages that the flow
needs, checks that the tools of the machine image are present and calls ``make ci``. That
target deletes old coverage data, runs ``make lint``, ``make test`` and ``make elab`` side by
side, ``JOBS`` targets at a time (``nproc`` by default), then ``make coverage-report`` on the
data that the tests left, and then ``make mutants``. CI fails if any of them fails. At the end
the script prints the wall-clock time of the run and the CPU time of its children.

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

The figures are CPU seconds (user and system), measured phase by phase with ``/usr/bin/time`` on
the shared 8-core machine with ``JOBS=3``, each side in a clean clone with an empty compiler
cache of its own. The machine was busy with other builds throughout, which moves the figures, as
the notes below the table show. The before column is the release. The after column is this
change merged with the RTL of the same day. The mutants ran in a clone of their own, so they
took nothing from the cache of the harness builds. The unit testbenches were not measured again
as a whole: the after figure repeats the before figure of each testbench except ``regfile`` and
``secded``, whose build changed and which were measured again. The before figure of the mutants
is the runner's total in the clean CI run of the release, and lint and synthesis lint were
measured once.

============================================================== ======== ========
Phase (make target)                                            Before   After
============================================================== ======== ========
lint, five builds (``lint``)                                   122      122
program builds and checks (``tests``, ``tests-iss-compare``)   99       78
harness builds (``tb-harness-<build>``, five builds)           2,231    1,437
programs in three modes (``tb-test-<build>``, five builds)     607      949
stuck-at lane runs (``test-faults``)                           6        10
smoke campaign (``fi-smoke``)                                  206      239
divide replay (``fi-div-replay``)                              39       45
1,000-injection campaign (``fi-ci``)                           221      278
self-test programs (``selftest-top``)                          28       39
synthesis lint (``elab``, five builds)                         7        7
24 unit testbenches (``test-unit-<name>``)                     1,557    1,525
mutant rows (``mutants``)                                      4,007    2,217
total                                                          9,130    6,946
============================================================== ======== ========

The runner's own total for the mutants fell from 4,007 to 2,201 CPU seconds. Its 54 rows took
19 shared builds, three builds of a single row (``m31``, and ``m41`` and ``m45``, each the only
row of its test that ran) and the two proofs. The three top-level rows took 474 CPU
seconds in all, against 1,385 before, and the decoder rows 205 against about 420. Three rows
(``m04``, ``m34`` and ``m48``) did not run because their lines are gone from the merged RTL, so
``make mutants`` fails until the table is brought up to date. They would add little to the
figure, because each would run on a shared build that is already counted.

The harness builds fell by 36 %. Part of that is ``-O1`` and the shared model objects, and part
may be the load of the machine, which differed between the two runs. The phases that only run
the harnesses (programs, stuck-at runs, campaigns and self-test) went up by 10 % to 55 %,
because the merged RTL has about 10 % more programs and because the machine was more loaded
during the after run (a load average of 25 against 15 on 8 cores), which makes each thread
slower. Run side by side under the same load, the large injection harness of the after column
ran 27 program runs (nine programs in three modes) in 16.8 CPU seconds, and that of the before
column in 21.7.

Run time on two cores
---------------------

The estimate divides the total by 1.8, for two cores kept busy 90 % of the time. The after
column gives about 6,946 / 1.8 = 3,860 s (64 minutes), against 9,130 / 1.8 = 5,070 s (85
minutes) before. This is within the 120-minute limit of CI, with more margin than before, but it
does not reach the 6,000 CPU seconds (56 minutes on two cores) that were aimed at, and the
harness-run phases were measured under a heavier load than the before column. The README gives the time of a clean run.

What remains is mostly model compiles. Verilator inlines a function at every call, and the
unit testbenches of ``lsu``, ``icache``, ``icache_small``, ``fetch``, ``lane`` and ``commit``
call reference functions that read tables held in module variables (``ref_check_bits``,
``encode``, ``reference``). Such a function cannot carry ``no_inline_task``, because Verilator
refuses a function kept out of line that reads a module variable. Passing the table in, or
computing it in a constant function, would let each of them shrink as the decoder testbench
did. Marking the SECDED correction functions of ``cor_secded_pkg`` the same way shrank the
C++ of the paired 8-slot harness from 55 to 44 MB, but it did not make the build faster, and
``secded39_parity`` cannot be marked because a parameter is computed from it. The
``irqcore`` and ``privcore`` testbenches each compile the whole large build at ``-O0`` (173
and 142 CPU seconds).
