Layout and gate-level checks
============================

The core is laid out on ASAP7 by the stock OpenROAD-flow-scripts flow, from the netlist that
synthesis writes. The layout is of the paired 2-slot build (``rtl/cor_p2_syn.f``), not of the
large build. The large build synthesizes to about 450,000 cells, twice as many, and misses its
clock in synthesis (``doc/timing.rst``), so a layout of it would take over an hour on the shared
machines and would only confirm that miss. The paired 2-slot build has every unit of the large
build, with the same pipeline, checker, commit gate, self-test and bus interfaces, at two slots,
16 KiB TCMs and eight phase-table entries. Its netlist has 219,316 cells (commit ``c64f12e``,
``make synth-p2`` as run by ``make pnr``). Laying out the large build unit by unit was not
chosen, because the units have no port constraints of their own and each would need a budget of
the paths between units.

The tools that run each step are listed in ``tools/README.rst``.

Running the layout
------------------

You need OpenROAD-flow-scripts with its ASAP7 platform (``$FLOW_HOME``). Every target below
runs outside CI, because the layout takes minutes and the proof against the RTL up to two hours.

========================= =====================================================================
Command                   What it does
========================= =====================================================================
``make pnr``              synthesizes the paired 2-slot build, lays it out and reads the
                          sign-off reports
``make pnr-layout``       lays out the netlist of the last ``make synth-p2`` again
``make pnr-check``        reads the sign-off reports of the last layout again
``make pnr-eqcheck``      proves the routed netlist equal to the RTL
``make gl-reset``         runs the large build's netlist from unknown values through reset
``make gl-test``          runs one program on the large build's netlist
========================= =====================================================================

``make pnr`` works in ``build/pnr/p2/``, with the flow's own ``results``, ``reports`` and
``logs`` folders below it, and writes ``flow.log``, ``run_time.txt`` and ``summary.txt``
there. It uses three threads (``PNR_THREADS``) and runs under ``nice``. It fails if the flow
fails, if a report is missing, if a report line cannot be read, or if a target below is missed.

Settings
--------

The flow reads ``pnr/config.mk``. The synthesized netlist and ``syn/cor_top.sdc`` stand in for
the flow's own synthesis results, so the layout is timed against the same constraints as
synthesis.

======================== ======================================================================
Setting                  Value
======================== ======================================================================
platform                 ``asap7``, RVT cells
corners                  ``WC`` (slow: SS, 0.63 V, 100 C) and ``BC`` (fast: FF, 0.77 V, 25 C)
macros                   ten ``fakeram7_2048x39`` (two ITCM columns, eight DTCM banks), two
                         ``fakeram7_256x256`` (I-cache data) and one ``fakeram7_128x64``
                         (I-cache tags), placed by the flow with a halo of 2 um
core utilization         50 % of the cell area of the netlist, macros included
placement density        0.60
hooks                    ``pnr/time_resets.tcl`` before clock tree synthesis,
                         ``pnr/signoff.tcl`` after the final report
======================== ======================================================================

The macros have one Liberty model each, which both corners read. Every port but the clock and
the three reset inputs has a minimum and a maximum delay (``doc/timing.rst``). The reset inputs
are asynchronous to the clock and pass a synchronizer, so they are not timed.

The asynchronous set and clear pins of the registers are not timed in synthesis, because their
nets are unbuffered until placement. ``pnr/time_resets.tcl`` takes that exception back before
clock tree synthesis, once placement has buffered the reset trees, so recovery and removal are
checked from there to sign-off. Note that the false path stays in ``syn/cor_top.sdc`` and in the
floorplan and placement steps.

Sign-off check
--------------

``pnr/signoff.tcl`` writes ``6_signoff.rpt`` and ``6_signoff.sdc`` into the flow's reports
folder after extraction. ``pnr/check_reports.py`` then reads them, the router's DRC report
``5_route_drc.rpt`` and the routed netlist ``6_final.v``.

============================= =================================================================
Target                        How it is checked
============================= =================================================================
every net routed              signal nets with two or more pins and no wire, counted in the
                              routed database
no router DRC violation       violations listed in ``5_route_drc.rpt``
setup and hold at 400 MHz     worst slack at ``WC`` and ``BC``, setup and hold, from extracted
                              parasitics and the propagated clock
minimum and maximum delays    every port of ``6_final.v`` has a minimum and a maximum delay in
on every port                 the constraints of the sign-off run, or is a clock or a
                              false-path start
============================= =================================================================

Layout results
--------------

The figures below were measured by ``make pnr`` on commit ``c64f12e``, and every target is met.
Synthesis of this build alone misses the clock by 325 ps (``make synth-p2``, run by ``make
pnr``). The setup repair after the clock tree and again after global routing closes that gap.
The layout is made from the RTL, and no ECO script or patch of an earlier layout is used.

============================== ===================================================================
Result                         Figure
============================== ===================================================================
setup slack, slow corner       +67.3 ps, total negative slack 0
hold slack, slow corner        +49.8 ps
setup slack, fast corner       +1,005.7 ps
hold slack, fast corner        +17.5 ps
failing endpoints              0 setup, 0 hold
routed nets                    254,809, none unrouted
router DRC violations          0
antenna violations             0 (the router's own check)
port delays                    1,082 port bits, all with both but the clock and three resets
core and die area              142,130 um2 and 143,755 um2
cell area                      74,383 um2, of it 39,817 um2 of macros (52 % of the core)
instances                      634,140
clock skew                     121 ps setup skew, between a write-back record register of the
                               checker (latency 414 ps) and an ITCM macro (latency 287 ps)
hold buffers                   9,860 put in after the clock tree, 4,483 after global routing
run time                       285 s with three threads
============================== ===================================================================

Many of the hold buffers sit in chains that start at an input port. An input's minimum delay of
50 ps is counted from the ideal clock at the port, while the registers that capture it see the
latency of the clock tree, so the router pads each such path by about that latency. The rest
sit on paths between registers and macros. The cells, wires and timing of each step are in the
flow's reports (``3_detailed_place.rpt`` to ``6_finish.rpt``).

Equivalence
-----------

``make pnr-eqcheck`` runs two proofs, and passes only if both end with exit code 0. The first
proves the routed netlist ``6_final.v`` equal to the synthesized netlist, register by register.
The second writes a reference of the RTL of the paired 2-slot build and proves the synthesized
netlist equal to it, with the inner stages of the synthesis run as hints and the three resets
held for eight cycles. The TCM and I-cache macros are compared at their pins. The reference
holds unknown values where the self-test's pattern and expected-value tables are read past their
end, and a value there may be anything in the netlist. Note that only one clock is declared, so
the checker does not sign off clock crossings. A proof that ends at its budget (one hour for the
first, two hours for the second) has no answer and does not pass.

Both proofs were run on the layout above, of commit ``c64f12e``:

======================================= =============================================== ======================
Proof                                   Result                                          Make target
======================================= =============================================== ======================
routed against synthesized netlist      equivalent (exit 0) after 18 s                  ``make pnr-eqcheck``
synthesized netlist against the RTL     no answer (exit 2) after 5,923 s                ``make pnr-eqcheck``
======================================= =============================================== ======================

The second proof used up its two-hour budget's share for the search of a relation between the
registers after 5,921 s and found none. It reported 2,462 registers of the reference without a
partner in the netlist, 39 of them with none found and 217 merged into others, among the ones it
looked at. The routed netlist is therefore not proved equal to the RTL, and no further attempt is
made. It is listed in ``doc/known_issues.rst``.

Gate-level checks
-----------------

``dv/gl/tb_gl.sv`` runs a synthesized netlist in the four-state simulator with the platform's
cell models, without timing. The macros are replaced by the models in ``dv/gl/gl_rams.sv``,
which find their memory, column and row from their instance names. ``make gl-reset`` and
``make gl-test`` take the netlist of ``make synth`` (``GL_BUILD=p2`` takes that of
``make synth-p2``, and ``GL_NETLIST`` names any other netlist of the same build).

``make gl-reset`` starts with every register and memory unknown and every input known, holds
the three resets for eight cycles and releases the bus reset a cycle ahead of the others. For
16 cycles after the release, every control output must be known: the valid and ready outputs
of both AXI ports, ``cfg_pready_o`` and ``dbg_pready_o`` and the three fault outputs. The last
flags and ``cfg_pslverr_o`` and ``dbg_pslverr_o`` must be known whenever their transfer is
valid. The test fails on the first unknown value.

``make gl-test`` runs one program (``GL_PROGRAM``, ``mul_div`` by default) in mandatory mode.
``dv/gl/gl_image.cc`` runs the reference model on the program and writes the ITCM and DTCM
images with their check bits, the model's registers at the exit call and the DTCM contents at
that point. The testbench loads the images once the reset has reached the core, sets the mode
over the configuration port and runs for eight cycles per bundle of the model plus 2,000. It
then halts the core over the debug port and passes if the core stopped in the end loop of the
start-up code, every GPR but ``t5`` and ``t6`` (which the end loop's trap handler rewrites)
equals the model's, the exit code is 0, every DTCM word equals the model's and no fault output
is raised. Every control output is checked on every cycle of the run.

Every run below was made on commit ``c64f12e``.

============================ ======================================== ========================================
Result                       Figure                                   Make target
============================ ======================================== ========================================
reset from unknown values,   18 control outputs known from the first  ``make gl-reset``
large build                  cycle after reset
``mul_div``, large build     passes, halted in the end loop, 65,536   ``make gl-test``
                             DTCM words equal to the model's
five more programs, large    ``alu_rv32i``, ``load_store``,           ``make gl-test GL_PROGRAM=alu_rv32i``
build                        ``dsp_mulq``, ``mac_chain`` and          and so on
                             ``branches`` pass, 65,536 DTCM words
                             equal to the model's in each
reset from unknown values,   18 control outputs known from the first  ``make gl-reset GL_BUILD=p2``
paired 2-slot build          cycle after reset
``mul_div``, paired 2-slot   passes, 16,384 DTCM words equal to the   ``make gl-test GL_BUILD=p2``
build                        model's
reset and ``mul_div``,       both pass, 18 control outputs known      ``make gl-reset`` and ``make gl-test``
routed paired 2-slot netlist after reset, 16,384 DTCM words equal to  with the routed netlist, see below
                             the model's
============================ ======================================== ========================================

The routed netlist runs with ``GL_BUILD=p2
GL_NETLIST=build/pnr/p2/results/asap7/cor_p2/base/6_final.v``, after ``make pnr``.

``s_axi_rlast_o`` stays unknown after reset until the first read burst, because it comes from
the unreset head of the slave's read-response queue. AXI reads it only with ``s_axi_rvalid_o``,
which is known and low, so the test passes. It is listed in ``doc/known_issues.rst``.

What was not run
----------------

The large build was not laid out. The flow's KLayout DRC and LVS were not run, so the design
rules are checked by the router alone. The gate-level runs use no timing, so they show the
function of the netlist and its reset from unknown values, not its delays.
