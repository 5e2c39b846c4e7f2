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

The counters are placed in the design and the cover points only. The testbench code under
``dv/tb`` and ``dv/unit`` carries none (``dv/cover/testbench.vlt``), because the report reads
only the RTL's lines and branches and the cover points. This leaves every figure of the report
unchanged. The RTL and cover-point counters of 21 paired 2-slot programs in three modes, and of
the ``commit`` unit testbench, were the same with and without the testbench's counters. It took
the ``commit`` testbench from 30.0 to 27.1 MB of C++ and the ``decoder`` testbench from 29.7 to
25.8 MB. The measured effect is in the table under "CPU time".

Verilator joins the small generated files of the evaluation code into four compiles
(``--output-groups 4``) for the unit testbenches and the harnesses. Each compile first loads the
precompiled header of the whole model, which is about 90 MB for the decoder testbench and takes
about 0.45 CPU seconds, and the decoder testbench had 24 such files of evaluation code. Verilator
leaves files that are already large as they are (the ``commit`` testbench keeps its 15). It
joins the files of the code that runs once in the harnesses but not in the decoder testbench.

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
   return (cor_mutant_pkg::selected == 79) ? ((x | y) | (x & z) | (y & z)) : ((x & y) | (x & z) | (y & z));

A case label that a row changes becomes a conditional expression in the same way. Each row's
new text is compiled as it stands, so a change that the compiler rejects shows up as an error
at its line of the shared copy. The shared copy must pass its test unchanged (``+mutant=0``)
before any row is run on it. If it fails, every row of that test is reported as not run,
because a test that fails without a fault kills nothing.

A row is built alone, as before, when the runner cannot express its change as a run-time
choice, when the shared build reports an error at the row's line, and for every row of a test
whose shared build fails for another reason. A row whose change is in a function that sets a
parameter (``m31``) is one of these, because a run-time choice cannot set a parameter. The
runner finds such a row before the shared build (a function that a ``parameter`` or
``localparam`` calls). The simulator's error names the parameter's line first and the row's
line only in a note, so a change of that message would otherwise send every row of the test to
a build of its own.
A row that changes a returned value (``m79``) shares the build of its test. A row built alone that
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

The figures are CPU seconds (user and system), measured with ``/usr/bin/time`` on the shared
8-core machine at ``nice -n 15`` with ``BUILD_JOBS=1``. Other builds and simulations shared the
machine throughout (load average about 25), and the same harness build measured twice at
different times took 244 and 271 CPU seconds, so a single figure is good to about 10 %. Each
change below was therefore measured on one target with the old and the new version side by
side, with the compiler cache off, unless the table says otherwise.

================================================= =========================== ====== =====
Target (make target)                              Change                      Before After
================================================= =========================== ====== =====
paired 2-slot harness (``tb-build BUILD=p2``)     testbench without counters  311    244
paired 2-slot harness (``tb-build BUILD=p2``)     four compiles               266    241
21 paired 2-slot programs, 63 runs (``tb-modes``) testbench without counters  25.2   20.8
21 paired 2-slot programs, 63 runs (``tb-modes``) four compiles               22.0   18.5
decoder testbench (``test-unit-decoder``)         testbench without counters  174    157
decoder testbench (``test-unit-decoder``)         four compiles               153    137
commit testbench (``test-unit-commit``)           testbench without counters  186    173
commit testbench (``test-unit-commit``)           four compiles               155    157
lane rows (``mutants MUTANTS_UNITS=lane``)        ``m79`` on the shared build 121    144
================================================= =========================== ====== =====

The two harness builds without the testbench's counters ran 20 minutes apart, the first with an
empty compiler cache and the second with the cache off. The unit testbench figures are the
verilation, the compile with one job and one run. The programs ran through
``dv/tb/run_modes.sh`` as ``make tb-modes`` runs them, one at a time. The ``commit`` testbench
keeps its large files with four groups, so that change does nothing for it. For the ``lane``
rows, 121 is ``m79`` when it was built on its own, and 144 is all six rows on one build.

The phases below were measured after the changes in a clean copy of the tree with an empty
compiler cache of its own, ``make -k -j2 JOBS=2 BUILD_JOBS=1 test`` with every recipe line
timed, and ``make mutants MUTANTS_PARALLEL=1 BUILD_JOBS=1`` beside it. The ``test`` run was
stopped after the unit testbenches and the harness builds, when the disk of the machine filled
and the two injection harnesses failed to build, so its other phases were not measured again.
The previous column repeats the last whole measurement of ``make ci`` (load average 25 to 43).

====================================================================== ======== ==========
Phase (make target)                                                    Previous Measured
====================================================================== ======== ==========
lint, five builds (``lint``)                                           184      not run
synthesis lint, five builds (``elab``)                                 13       not run
tests with coverage counters (``test``)                                8,740    in part
26 unit testbenches, builds and runs (``test-unit``)                   in test  3,044
self-test table and vectors (``selftest-table``, ``selftest-vectors``) in test  75
program builds and the reference model (``tests``, ``model-build``)    in test  94
three plain harnesses, p2, d2 and p8 (``tb-harness-<build>``)          in test  994
large and small injection harnesses (``fi-build-<build>``)             in test  over 1,181
formal proofs and cover runs (``formal``)                              152      not run
assertion twins in the simulator (``sva-units``)                       21       not run
coverage report (``coverage-report``)                                  90       not run
mutant rows (``mutants``)                                              2,612    2,948
====================================================================== ======== ==========

The unit testbench figure is 2,642 CPU seconds of builds and 402 of runs. The largest are the
self-test testbench at ``-O1`` (347 to build, 157 to run), the two core testbenches ``irqcore``
and ``privcore``, which compile the whole large build (287 and 272), and ``lane`` (163).

The mutant figure covers all 68 rows in 26 builds: 64 killed, 3 proved equivalent and one
survivor with its waiver, none left unrun. The previous figure had 63 rows and no runs of the
``lane`` rows. The largest items are the shared builds of the self-test testbench (333), the
large harness (310) and the commit testbench (276), ``m31`` built alone (260) and the proofs of
``m38`` (250) and ``m72`` (214).

Run time on two cores
---------------------

The estimate divides the CPU seconds by 1.8, for two cores kept busy 90 % of the time. The
margin of a quarter leaves 90 of the 120 minutes of CI, which allows 90 x 60 x 1.8 = 9,720 CPU
seconds, and the aim of half an hour allows 3,240. The last whole measurement, 11,812 CPU
seconds, gives 6,560 s or 109 minutes.

After the changes the total comes to an estimated 10,400 CPU seconds, or 96 minutes. The unit
testbenches, the program builds, the harness builds and the mutants are the measured figures
above, and the two injection harnesses are taken as 1,300 (their builds had used 1,181 when
they failed). The other phases of ``make test`` (programs in three modes, stuck-at runs,
campaigns, self-test programs and the program checks) were not measured again. They are taken
as what remains of the last ``test`` figure once the measured phases are taken out at their
cost before the changes, worked back from the side-by-side reductions (8,740 - 6,890, about
1,850), less 20 % for the cheaper runs, since the paired 2-slot programs ran 27 % cheaper. The
``lint``, ``elab``, ``formal``, ``sva-units`` and ``coverage-report`` phases keep their last
figures (460 together).

A clean ``.ci/run`` of commit ``f51b033`` (empty home and compiler cache, 8 cores) measured
9,082 CPU seconds in 1,470 s, while an equivalence proof ran beside it on three threads. That
gives 5,046 s or 84 minutes on two cores, within the 120-minute limit of CI and the 9,720 CPU
seconds of the margin, but far from the aim of half an hour. The make ci stages reported 1,351
CPU seconds for the mutants. The largest items
left are the unit testbenches (3,044), the self-test testbench and its mutant
rows in particular (504 and 333), the two core testbenches (about 600), the harness builds and
the proofs of the mutant rows. Every harness run still registers and writes its counters
(about 0.15 CPU seconds a run on the paired 2-slot build, against 0.13 for a whole run without
counters). In the coverage data of the last ``make coverage`` run before the final merges, the
paired 2-slot and dedicated 2-slot harnesses reached no line, branch or cover point that the
other tests missed, and no counter that only they held. Building those two harnesses without
counters (``COVER_SKIP_BUILDS``) would save about 250 CPU seconds, but it was not checked on the
final tree, so both still carry them.
