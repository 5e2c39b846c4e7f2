Synthesis and timing
====================

The core must run at 400 MHz (2.5 ns) at the ASAP7 slow corner. ``make synth`` synthesizes the
whole large build (``rtl/cor_large_syn.f``, top ``cor_top``) to ASAP7 standard cells and the
``fakeram7_2048x39`` TCM macros, times the netlist against ``syn/cor_top.sdc`` and prints a
summary. The synthesis tool and its script are described in ``tools/README.rst``.

Running synthesis
-----------------

You need the ASAP7 platform of OpenROAD-flow-scripts. The script finds it through
``$PLATFORM_DIR``, or else through ``$FLOW_HOME/platforms/asap7``, and stops if neither is set.
The run uses at most four threads, a setting of ``tools/synth.mk``.

======================== ===================================================================
Command                  What it does
======================== ===================================================================
``make synth``           synthesizes and times the large build
``make synth-small``     the same for the small build (``synth-p2``, ``synth-p8`` and
                         ``synth-d2`` select the corner builds)
======================== ===================================================================

Each run writes to ``build/synth/<build>/``. It exits non-zero if synthesis fails, if a
constraint is not applied, if a report is missing or cannot be read, or if the register check
below finds a merged copy. A negative slack does not fail the run. It is printed and listed as a
known issue.

=========================== ================================================================
File                        Contents
=========================== ================================================================
``summary.txt``             cells, registers, area, worst and total negative slack, the worst
                            path of each unit, run time and the synthesis layout estimate
``results.rpt``             totals of the netlist
``cells.rpt``               cell usage
``worst_path.rpt``          the worst path, cell by cell
``unit_paths.rpt``          the worst path of each unit, cell by cell
``endpoints.rpt``           every failing endpoint with its startpoint
``endpoint_slack.tsv``      unit, name and setup slack of every timed endpoint
``estimate.rpt``            the paths behind the layout estimate
``icache_f2.rpt``           the four worst paths that start at the I-cache macros, cell by cell
``icache_f2_end.rpt``       every endpoint reached from the I-cache macros, with its slack
``registers.tsv``           the fate of every register bit of the RTL
``tmr.txt``                 the flop count of the triplicated registers
``cor_top.v``               the netlist
=========================== ================================================================

Constraints
-----------

The libraries are the RVT cells of the slow corner (SS, 0.63 V, 100 C, NLDM) and the Liberty
model of ``fakeram7_2048x39``. The cells that the ASAP7 platform bars are barred here too. ASAP7
works in picoseconds and femtofarads, so every time and load below is in those units.

================================ ================================================================
Constraint                       Value
================================ ================================================================
clock ``clk`` on ``clk_i``        period 2500 ps
input delay                      500 ps maximum, 50 ps minimum, on every input but the resets
output delay                     500 ps maximum, 50 ps minimum, on every output
input drive                      ``BUFx2_ASAP7_75t_R``
output load                      4 fF
``rst_ni``, ``bus_rst_ni``,       not timed, because they are asynchronous to ``clk_i`` and pass
``dbg_rst_ni``                   a synchronizer
asynchronous set and clear pins  not timed, because reset trees are only buffered after placement
================================ ================================================================

The design is flattened. Register and macro names keep their instance path, so every timed
endpoint (register data pin, macro input pin, output port) is charged to its unit by that path:
``g_lane[*]`` to the lanes, ``u_lsu`` to the load-store unit, ``u_decode``, ``u_checker``,
``u_gate`` (commit gate), ``u_regfile``, ``u_accfile``, ``u_rr_stage`` (register read),
``u_fetch``, ``u_csr``, ``u_rollback``, and the rest of ``u_core`` to the core pipeline. Keeping
the units as modules of their own cost 2 to 9 % in cells and area in trial builds.

Two slack figures are given. The worst setup slack is measured on the netlist as written, with
an ideal clock and wire loads by fan-out, before layout buffers the high fan-out nets. It is the
figure of record, and every negative slack is a miss. The layout estimate is the synthesis
tool's own forecast of the same netlist after placement, clock tree and buffering. It is shown
for comparison only. Run times depend on the load of the machine. Note that a small change of the RTL can move both figures by some tens of
picoseconds either way.

Pipeline rules
--------------

Five rules keep the paths of the pipeline stages short. Rules 1 to 3 are described below as
they are built, and rules 4 and 5 under "Multiply split" and "Registered writes and the system
units". The bypass, hold and branch behaviour that software sees is that of the specification,
and no latency changed.

Operand selects
~~~~~~~~~~~~~~~

Every bypass select is decided one cycle before it is used and registered one-hot beside its
operand, so no stage compares register or slot numbers in front of its arithmetic. D marks
each lane record when its slot is the last writer of its destination register and of its
accumulator in the bundle, so a source stage has at most one candidate on each side. Each lane
computes its selects from its own record, so a flipped select makes the pair disagree, and a
shadow lane selects the shadow copy of a checked producer.

======================= ============ ============================================== =================
Operand                 Decided in   Sources of the AND-OR                          Registers
======================= ============ ============================================== =================
RR GPR and accumulator  D            CK and WB results, the register-file read      ``cor_rr_stage``
EX1 GPR                 RR           EX2 and CK results, the operand register       ``cor_rr_stage``
EX1 accumulator         RR           CK results, the operand register               ``cor_rr_stage``
EX2 accumulate          EX1          CK and WB results, the operand register        ``cor_execute``
======================= ============ ============================================== =================

Each select names the lane whose result will sit in the source stage when its group moves on,
so D compares with the groups in EX2 and CK, RR with those in EX1 and EX2, and EX1 with those
in EX2 and CK. D compares the source registers of every slot on each side before the steering
places the slots, and a lane then takes the selects of its own slot, so the steering drives
only a select in front of the registers. A held group keeps its selects in step with the stages around it.
In RR the CK writer moves to WB and the WB writer into the file, because EX2 is held with RR
and CK empties. In EX1 the EX2 select stays, because the EX2 group is held with it, and the
value taken from CK moves into the operand register. In EX2 the accumulate value of the first
held cycle moves into the operand register, because no newer writer can reach CK or WB behind
the hold.

A writer that the marks leave out, in the first group of a split bundle, is passed over in RR.
Its bundle's marked writer is then in EX1 or EX2, and EX1 takes the operand from it, so the
operand is the one that a pick by slot gives. Every select is asserted to be one-hot, and in
simulation the selected value is compared with a pick by slot over the same sources
(``cor_fwd_pick`` and ``cor_acc_pick``, which synthesis no longer builds). An operand that a
bypass supplies carries no ECC flag, so the flags of a file read are kept only when RR takes the
read and no EX1 or EX2 select replaces it.

Holds and kills
~~~~~~~~~~~~~~~

Every pipeline hold is the EX2 stall of the load-store unit or a divide wait, and it holds D,
RR, EX1 and EX2 together while CK and WB drain. The parts that are known a cycle ahead come from
registers. The divide wait is formed from the divider's own registers (the engine that owns the
EX2 divide, its settled flag after the registered compare of the pair, and the skip of a divide
behind an older slot's exception or window or device load retry, which is decided from the EX1
requests as the group enters EX2). A bank wait is a
register of the load unit, set when a load leaves EX1 without its bank, and a held load word takes
a bank write one cycle late from a register, so the bank grant no longer reaches it. A full store
buffer and a serializing bundle stall D alone, and a register holds D from the issue of a
serializing bundle until the flush after its commit.

The rest of the hold is not known a cycle ahead, because it is found in EX2 from the EX2
address: the store buffer's partial overlap with a load, the wait of a window access for its
older groups, and the wait of a device access. A divide behind a device load that gives way to
an interrupt or a halt, or whose response is an error, is not waited for. The device unit's
cut, formed from the same terms as its stall and response, ends that divide's wait in the first
EX2 cycle of the load's group without a memory wait, and a flop per lane keeps the cut after the
lanes capture their load data. These waits and the divide waits of the eight lanes meet in one
OR, which drives the stage enables as one net. Copies of the hold per stage and per side would
each still be that cone, so none are built. Making these waits a register of their own needs
them found in EX1 or turned into waits of CK, which is a change of the load-store unit's EX2
path that has not been made.

A kill clears valid bits only. The RR and EX1 registers (records, operands, selects and branch
parts), the lane's EX2 record, D's bundle and skid registers, the multiplier's carry-save pair and
the accumulate operand load on the hold alone, and the EX2 capture and the CK payload load
without it. The divider engines still start on a signal that the kill reaches, and so do some
registers of the load-store unit.

Branch resolution
~~~~~~~~~~~~~~~~~

RR computes from each lane record the predicted next PC, a direct branch's target and
whether the target and the fall-through each equal the prediction, and registers them with
the group. EX1 evaluates the condition and, for JALR, the register target. Whether that
target equals the prediction is tested beside the add, without the carry chain, from the
identity that a sum equals a given word exactly when the carry that each bit needs is the
carry that the bit below produces. The mispredict register (``mispredict_q`` of
``cor_pipe_ctrl``) then takes a few gates of these.

Release figures
---------------

``make synth`` and ``make synth-small`` were run on commit ``c64f12e``, whose RTL is that of
the release. Both runs used four threads on a shared machine, so their run times say little.
Neither build meets the 400 MHz clock.

=========================== ============================ ============================
Figure                      Large (``make synth``)       Small (``make synth-small``)
=========================== ============================ ============================
cells                       454,190                      353,421
registers                   64,423                       50,412
area                        231,195 um2                  95,347 um2
worst setup slack           -491 ps (fetch)              -490 ps (load-store unit)
total negative slack        -1,886,898 ps                -1,131,146 ps
failing endpoints           9,998                        8,673
layout estimate             met, 13 ps to spare          met, 13 ps to spare
I-cache F2 paths            +360 ps                      +384 ps
triplicated registers       117 and one held-apart       53 and one held-apart
                            pair, each copy on flops of  pair, each copy on flops of
                            its own                      its own
run time                    77 s                         53 s
=========================== ============================ ============================

The failing endpoints are those listed in ``endpoints.rpt``, and their count is the sum of the
unit rows below. The worst slack of each unit's endpoints (ps) and its failing endpoints are
these:

================ ======= ======= ======= ======= ===================================================
Unit             Large   Failing Small   Failing End of the large build's worst path
================ ======= ======= ======= ======= ===================================================
fetch            -491    1,813   -191    3,514   a row register of an ITCM column's read mux
lanes            -488    1,448   -436    1,726   EX2 record of lane 6
load-store unit  -471    3,923   -490    1,466   a row register of a DTCM bank's read mux
core             -456    351     -366    286     the debug access read data (``rdata_q``)
decode           -441    1,152   -275    723     D's bundle register (``d_q``)
CSRs             -359    405     -165    348     the triplicated loop registers
commit gate      -282    96      -227    87      the gate's resume PC
other            -212    103     -78     57      the safety manager's event register
configuration    -120    135     +64     0       the triplicated mode and write queue
register file    -111    561     -159    463     a register word
register read    -29     11      +48     0       a WB select of RR (``rr_a_wb_q``)
accumulator file +63     0       +120    0       none
rollback         +130    0       -352    3       none
checker          +258    0       +404    0       none
================ ======= ======= ======= ======= ===================================================

Of the failing endpoints, 9,861 of the large build's and 8,561 of the small build's have their
worst path from the self-test registers. All of them start at the pattern register but 11 of
the small build, which run from the control register into the self-test's expected capture
(``expected_q``, charged to the core) at up to -230 ps. The pattern register feeds the commit
gate in the WB cycle (the pattern's ``mtvec``, ``mepc`` and loop registers), so these paths run
through the gate's verdict into the kill, the redirect and the commit writes, as under
"Results". Every unit that misses has its worst path from the pattern register, except
register read in the large build, whose worst path starts at the main load path's EX2 address
(``ex2_waddr_q``).

The self-test registers the record fields that come through its pattern's PC adders (the next
PC, the loop count-down flags and the branch target of every lane, 528 flops in both builds) a
cycle before the test group, so the checker's compare starts from flops. The checker meets the
clock in both builds. The flag that tells the gate that a first group's divide commits
(``div_commit_q``) is formed from the core's own CK records in ``u_ck_divide``
(``cor_ck_divide``), which is charged to the core and meets the clock by 642 ps in the large
build and 682 ps in the small one.

The failing routes that start elsewhere are these:

======================================================================== ========== ==========
Start and end                                                            Large (ps) Small (ps)
======================================================================== ========== ==========
between the triplicated CSR copies                                       -142 (27)  -38 (6)
configuration APB enable (``cfg_penable_i``) into the window read data   -117 (12)  -46 (4)
checker's WB record into the gate's resume PC                            -61 (9)    none
checker's WB record into the self-test's observed signature              -44 (1)    none
main load path's EX2 address into decode's RR and late-write registers   -34 (29)   none
main load path's EX2 address into the register file's pending set        -31 (22)   none
main load path's EX2 address into register read's WB selects             -29 (11)   none
main load path's EX2 address into a lane's CK payload                    -7 (1)     none
D's bundle register into decode's RR register                            -18 (14)   none
a divider engine's quotient into its own quotient and remainder          -11 (11)   -87 (33)
a store-buffer entry's metadata (``meta_q``) into lane 1's EX2 record    none       -256 (13)
EX1 operand select for a CK result (``b_ck_q``) into a lane's EX2 record none       -256 (1)
MAC write value into its lane's CK payload and EX2 capture               none       -182 (2)
lane 4's divider quotient into lane 0's divider quotient and divisor     none       -142 (14)
a store-buffer entry's metadata into the register file's pending set     none       -70 (30)
decode's RR register into the register file's pending set                none       -29 (1)
a lane's EX2 record into its own CK payload and EX2 capture              none       -20 (8)
======================================================================== ========== ==========

The number of failing endpoints on each route is given in parentheses. An entry of none means
that no failing endpoint of that build has its worst path on that route.

Results
-------

``make synth`` was run twice on the timing work's RTL, before its merge with the
fault-tolerance and self-test changes. The first run took the merged tree before the
work on this page's rules 1 and 2, and the second the final RTL with the changes below. Both
ran with two threads on a shared machine, so their run times say little.

=========================== ============================ ============================
Figure                      First run (``make synth``)   Second run (``make synth``)
=========================== ============================ ============================
cells                       444,491                      438,774
registers                   63,418                       63,831
area                        229,715 um2                  229,237 um2
worst setup slack           -498 ps (fetch)              -455 ps (fetch)
total negative slack        -1,115,118 ps                -1,891,230 ps
layout estimate             met, 24 ps to spare          met, 20 ps to spare
run time                    321 s                        2,637 s
=========================== ============================ ============================

The worst slack of each unit's endpoints (ps) and its failing endpoints were these. The last
column is the start of the unit's worst path in the second run.

================ ======= ======= ======= ======= ==================================================
Unit             First   Failing Second  Failing Start of the worst path (second run)
================ ======= ======= ======= ======= ==================================================
fetch            -498    3,532   -455    3,519   self-test pattern register
decode           -284    1,628   -419    1,058   self-test pattern register
lanes            -423    1,612   -397    1,350   self-test pattern register
load-store unit  -279    2,487   -386    3,197   self-test pattern register
core             -289    150     -366    212     self-test pattern register
CSRs             -256    444     -314    585     self-test pattern register
other            -86     69      -232    51      self-test control register
register file    -30     44      -212    155     self-test control register
rollback         +143    0       -173    3       self-test pattern register
checker          -99     4       -154    3       self-test pattern register
commit gate      +52     0       -54     30      self-test pattern register
register read    +172    0       -4      2       self-test pattern register
accumulator file -13     76      +22     0
configuration    -2      6       +5      0
================ ======= ======= ======= ======= ==================================================

In both runs the worst path of most failing endpoints starts at the triplicated pattern or
control register of the checker self-test (8,913 of the 10,052 failing endpoints that the first
run lists, 9,945 of 10,165 in the second). The self-test places its pattern at the inputs of
the checker and the commit gate, behind a voter and a select, so its paths run through the
gate's verdict into the kill, the redirect and the commit writes, which reach most of the
design. Whole units therefore move by some tens to 200 ps between runs on paths that neither
run changed, and the total negative slack follows them.

Of the endpoints whose worst path starts elsewhere, the second run's worst are in the lanes
(-284 ps, a divider engine's remainder register into its quotient and divisor registers), fetch (-162 ps, the debug reset synchronizer into the I-cache's parity read
registers), the load-store unit (-139 ps, the APB enable into the window's read data), the
CSRs (-109 ps, between the triplicated copies), the register file (-39 ps, RR into the pending
set) and decode (-28 ps). Decode's own path from the steering into the RR register, -284 ps in
the first run, no longer shows, and the lane path through the EX1 adders, -423 ps, neither.

A diagnostic synthesis of the RTL before the last two changes (the divider's negations and
the slot-wise RR selects), with the same script and the self-test and reset synchronizer
registers left out of the path reports, showed what the self-test paths hide:

================ ======= ===================================================================
Unit             Slack   Worst path that starts outside the self-test
                 (ps)
================ ======= ===================================================================
lanes            -372    a decode field of lane 6's EX1 record, whose flop drives 36 loads,
                         through fan-outs of 30 to 50 and a compare chain into the EX2 record
load-store unit  -328    checker's WB record into the write data of a DTCM macro
fetch            -327    commit gate's PC register into an ITCM read-row register
core             -228    checker's WB record into the debug access's read data
register read    -215    D's bundle register through the steering into an RR select, which
                         the slot-wise selects then shortened
decode           -186    a lane's CK payload through the load-store unit's EX2 stall and the
                         hold into D's bundle register
CSRs             -181    commit gate's PC register into the triplicated loop registers
rollback         -168    checker's WB record into the rollback state
commit gate      -158    commit gate's PC register into itself
register file    -25     RR into the pending set
================ ======= ===================================================================

That run is no figure of record and was not repeated on the final RTL.

``make synth-small`` on the timing work's final RTL reported 320,961 cells, 48,121 registers, 91,564 um2, a
worst setup slack of -708 ps (fetch) and a total negative slack of -1,549,202 ps, with the
layout estimate met by 90 ps and every copy of the 49 triplicated registers on flops of its
own. Of its 10,698 listed failing endpoints, 10,447 have their worst path from the self-test
registers, and the worst of the rest start at the debug reset synchronizer (-708 ps into the
hardware-loop counter of fetch, -444 ps into the I-cache's parity read registers). The worst
slack per unit was fetch -708 ps, lanes -520 ps, core -478 ps, load-store unit -454 ps, CSRs
-380 ps, decode -372 ps, rollback -161 ps, register read -158 ps, configuration -157 ps,
register file -143 ps, other units -138 ps, commit gate -128 ps and checker -127 ps, and the
accumulator file met the clock.

Results before the core split
-----------------------------

The large build's figures below were measured by ``make synth`` on an earlier release, after
the timing changes listed below and before the core was split into its front-end, execute,
check-and-commit and system blocks. The small build's were measured by ``make synth-small`` on the earlier
design, before the phase table, interrupts, MPU, re-pairing, bus interfaces and safety manager
were added, and have not been measured again.

=========================== ========================== ============================
Figure                      Large (``make synth``)     Small (``make synth-small``)
=========================== ========================== ============================
cells                       396,948                    159,738 (earlier design)
registers                   51,419                     19,312 (earlier design)
area                        222,107 um2                62,214 um2 (earlier design)
worst setup slack           -466 ps                    -453 ps (earlier design)
total negative slack        -447,479 ps                -54,933 ps (earlier design)
layout estimate             met, 7 ps to spare         met, 22 ps to spare
run time                    209 s, 2 threads           113 s to 116 s, 4 threads
=========================== ========================== ============================

Merged release
--------------

The table above and the paths below were measured on the timing branch before the core split.
``make synth`` on the merged release (core split, self-test split, the store-drain count from
EX2 and the checker's WB store-data codeword included) gives the figures below. The worst
path is now in the lanes.

======================== ========= ========= ===========================================================
Unit                     Slack     Failing   Worst path
                         (ps)      endpoints
======================== ========= ========= ===========================================================
lanes                    -333      1,777     EX2 record of lane 2 through the bypass into a partial
                                             product register of lane 5's multiplier
load-store unit          -323      1,189     EX1 record into the snoop of the held load word
                                             (``ex2_cap_q`` of the shadow load path)
core pipeline            -174      1,456     EX1 record through the branch compare into ``mispredict_q``
decode                   -172      659       shadow steering state (``more_q``) into decode's RR register
accumulator file         -158      72        checker WB record into the accumulator write
register file            -58       69        checker WB record into a GPR write
fetch                    -48       26        checker WB record through the rollback redirect into an ITCM
                                             read-row register
======================== ========= ========= ===========================================================

The run reported 397,033 cells, 51,676 registers, 222,228 um2, a worst setup slack of -333 ps
and a total negative slack of -373,307 ps, and every triplicated copy kept its own flops. The
accumulator and register file paths start at the checker's WB record, which now carries the
store data as a codeword, and are new in this run.

Paths that miss
---------------

Every unit not listed meets the clock. Slack is the worst setup slack of the unit's endpoints in
the large build (``make synth``), measured after the changes below. Each of these path groups
has now had two attempts in the RTL, and the figures are the best of the second attempt.

================ ========= ========= ===================================================================
Unit             Slack     Failing   Worst path
                 (ps)      endpoints
================ ========= ========= ===================================================================
load-store unit  -466      2,045     EX1 record through the address add and the bank grant into the
                                     snoop of the held load word (``ex2_cap_q`` of a load path)
lanes            -415      1,338     EX1 record through the operand bypass and an EX1 adder, which
                                     synthesis builds as a ripple chain, into the EX2 record of lane 7
fetch            -206      41        WB record through the rollback redirect into an ITCM read-row
                                     register (``rd_row_q``)
decode           -185      958       shadow steering state (``more_q``) into decode's RR register
core pipeline    -128      2         EX1 record through the branch compare into ``mispredict_q``
CSRs             -55       9         between the triplicated CSR copies
register file    -35       7         debug reset synchronizer through a read port into the pending
                                     correction set (``pending_q``)
other            -10       3         loop CSR copy into the safety manager's event register
================ ========= ========= ===================================================================

The register read, rollback and the accumulator file now meet the clock. A parallel-prefix
form of the EX1 adders was also tried for the lane path. Its ``make synth`` run gave -473 ps
worst slack and -665,452 ps total negative slack, no better than without it, so it was not kept.

Changes for timing
------------------

A ``make synth`` of the large build before these changes gave a worst setup slack of -676 ps
and a total negative slack of -3,436,441 ps (403,982 cells, 223,261 um2). Its worst paths ran
from the EX1 bypass through the load-store unit's bank grant into the EX1 hold, which enables
several thousand RR, EX1 and EX2 registers. The changes below were made in the RTL. The clock,
the constraints and the macros' timing are unchanged.

=================================== ==========================================================
Change                              Paths it shortens
=================================== ==========================================================
A load that misses its bank moves   the EX1 hold behind the bank grant, which ended the decode,
on and waits in EX2, so the hold    register-read, pipeline-control, rollback and lane paths
comes from a register. A load asks  (see "DTCM banks" in the specification)
for its bank only as its group
leaves EX1.
The divide wait no longer depends   the rollback's kill into the pipeline holds
on the kill of its group.
Every accumulator is checked beside the pending set into the accumulator words
the scrub pick.
Scrub reports are compared with the the bank grant into the scrub stack
stack as it stood before the pop.
A fetch that the MPU denies still   the MPU region compare into the ITCM address and read-row
reads the ITCM.                     registers
=================================== ==========================================================

Earlier runs
------------

The first ``make synth`` of the whole design gave -726 ps. A second one, after the self-test,
the registered events of the safety manager and a split of each EX1 product into two halves,
gave -876 ps. The split was the first attempt at the lane multiplier. The first attempt at the
fetch path took the self-test's marker out of the fetch redirect.

Release with the bus work
-------------------------

``make synth`` on the release that moved device stores into the store buffer, protected the DMA
path and the window queue, and held upper-slot divides behind a held EX2 group gives the
figures below. Timing is worse than on the merged release above, and no path was reworked in
this release.

======================== ========= ========= ===========================================================
Unit                     Slack     Failing   Worst path
                         (ps)      endpoints
======================== ========= ========= ===========================================================
lanes                    -427      1,656     EX2 record of lane 1 into a partial product register of its
                                             multiplier
load-store unit          -361      2,050     EX2 record of lane 1 into the shadow load's ``ex2_cap_q``
decode                   -244      1,451     EX2 record of lane 1 into decode's ``d_q``
CSRs                     -221      807       checker WB record into the triplicated CSR state
core pipeline            -181      575       EX1 record into ``mispredict_q``
fetch                    -142      344       APB enable into a phase-table entry
register file            -41       2         checker WB record into a GPR write
other                    -8        3         checker WB record into the safety manager's event register
======================== ========= ========= ===========================================================

The run reported 408,476 cells, 54,401 registers, 224,131 um2, a worst setup slack of -427 ps
and a total negative slack of -553,554 ps. Every copy of the 49 triplicated registers and the
held-apart pair kept its own flops, and the I-cache F2 paths had +367 ps of slack.

Multiply split
--------------

The multiply-accumulate unit (``cor_mac``) spreads every multiply over EX1 and EX2. EX1 extends
both operands to 33 bits (by their sign, or by zero for MULHU and the unsigned operand of
MULHSU) and recodes the multiplier into 17 radix-4 Booth digits. The 17 partial product rows and
one row of sign-extension constants are reduced by six levels of 3:2 compressors to a 66-bit
sum and carry vector, which is registered. MSU and MSUS negate every digit, so their rows
already sum to the negated product. MULQ15 extends the low half of the multiplicand and clears
the Booth digits above the low half of the multiplier.

EX2 merges the accumulator (MAC, MSU, MACS, MSUS) or the rounding constant (2^14 for MULQ15,
2^30 for MULQ31) into the pair with one row of 3:2 compressors, resolves the carries in a 66-bit
Kogge-Stone adder and saturates. The carry network is written out in the RTL, because synthesis
builds its own adders as ripple chains wherever its layout estimate shows time to spare.

The budget below starts from the figures of the timing rules (a 16x16 multiply in 1.5 ns and a
32-bit add stage in 1.1 ns at the slow corner). A 32x32 product has 17 Booth rows and needs six
compressor levels where a 16x16 product needs four, and its carry-propagate add is 66 bits
wide. In one stage the product alone would take about 2.4 ns, so the stages are split at the
carry-save pair.

===== ======================================================== ==========
Stage Work                                                     Budget
===== ======================================================== ==========
EX1   operand select, Booth recoding and row select, six 3:2   1.6 ns
      levels, the register's load select
EX2   accumulator select, one 3:2 level, 66-bit prefix add,    2.0 ns
      saturation and the result select
===== ======================================================== ==========

Each lane of a pair has its own multiplier, so a flip of the sum, carry or control flops makes
the pair disagree. The stage register holds 132 bits of sum and carry per lane, where the
earlier split held 208 bits of partial products.

Register-file write ports
-------------------------

The GPR and accumulator write ports take their row, their data and their strobe from the
commit gate in WB. Each port carries an armed bit beside its enable, which is the enable
without the gate's commit decision (the lane is kept, writes its register, and is not
overwritten by a higher slot). The files pick the row and data of every write from the armed
bits and take only the row strobe from the OR of the enables, so the commit decision drives one
select in front of each row. The SECDED correction of the write data runs beside the row
decode, and the entry that the scrub picks is written back whether or not it needed a fix, so
neither the syndrome nor the scrub pick waits for the strobe.

Results of the multiply split and the write ports
-------------------------------------------------

``make synth`` was run on the release before these changes and twice with them. The second
run, on the final RTL, gave 400,377 cells, 54,069 registers, 223,274 um2, a worst setup slack
of -394 ps (load-store unit) and a total negative slack of -500,785 ps. Its layout estimate
meets the clock with 13 ps to spare. Every triplicated copy kept its own flops.

=============================== ================== ================== ==================
Endpoints                       Before (ps)        First run (ps)     Second run (ps)
=============================== ================== ================== ==================
multiplier stage registers      -427, 213 of 816   -125, 129 of 500   -175, 164 of 500
accumulator result into CK      -147, 246 of 256   -140               -220, 149 of 256
multiply result into CK         -232               -165               -190
GPR writes                      -41, 2 of 2,457    -281, 1,725        +29, none
accumulator writes              +196               +106               +191
register-file pending set       +58                -207               -35, 2 of 63
=============================== ================== ================== ==================

Each entry gives the worst slack and, where known, the failing endpoints out of all. The
multiplier registers are ``sum_q`` and ``carry_q`` (``pp_*_q`` before). Every failing path
into them starts at the EX1 record and passes the EX1 operand bypass ahead of the Booth
recoding. The accumulator and multiply results into CK start at the WB record or at the EX2
record's accumulator index, and pass the accumulator bypass select ahead of the accumulate.
These three groups still miss the clock and are listed as known issues. The first run's GPR
writes missed because the scrub waited for the syndrome of the picked entry, which the second
run no longer does. The pending set misses on the register read path from D's RR register,
which these changes do not touch.

Registered writes and the system units
--------------------------------------

Timing rule 5 of the design is met as follows. The CSR writes, trap entries, MRETs and
retired-operation counts of WB are taken into a triplicated register and applied to the CSRs and
the MPU regions in the next cycle. Fetch restarts in that cycle, so the MPU's fetch check, the
privilege level it uses and the committed loop registers that fetch reads are taken from the
next-state view of the CSRs. A configuration write over the APB is taken into a triplicated
register in its setup phase, and the phase table, the interrupt controller and the safety
manager decode it from that register, or from the head of the window queue, in the access phase.
Only the commit comes from the bus in that cycle, so no documented order changes. The MPU data
check compares the base register and the offset with every region bound beside the EX1 address
add, instead of after it, starting from a half-adder layer of its own so that the sixteen
compares of a port do not load the lane's operand. The phase-table entries are held in three
copies, which adds about 7,200 registers to the large build.

Two ``make synth`` runs of the large build measured these changes. The first had the CSR and MPU
changes, the second all of them. Slack is the worst setup slack of the unit's endpoints.

============================== ================ ================ ================
Unit (endpoints)               Before           First run        Second run
============================== ================ ================ ================
CSRs (``u_csr``)               -221 ps, 807     -104 ps, 24      -92 ps, 162
MPU regions                    -42 ps, 540      met              met
phase table                    -142 ps, 344     -163 ps, 252     met
configuration port             +179 ps          +215 ps          +151 ps
safety manager event register  -8 ps, 3         +44 ps           -62 ps, 3
I-cache ``side_rdata_q``       +86 ps           +44 ps           +179 ps
I-cache LRU bits               +262 ps          -0.3 ps, 3       +304 ps
I-cache refill control         +50 ps           met              -62 ps, 6
interrupt controller           +245 ps          met              +446 ps
============================== ================ ================ ================

The column "Before" is ``make synth`` of the release before these changes.

The first run reported 414,248 cells, 54,923 registers, 224,485 um2, a worst setup slack of
-519 ps and a total negative slack of -542,812 ps. The second reported 446,162 cells, 62,158
registers, 229,651 um2, a worst setup slack of -497 ps (lanes) and a total negative slack of
-1,138,017 ps, with the layout estimate met by 63 ps. Every copy of the 115 triplicated
registers kept its own flops. Several units outside these changes (accumulator file, register
read, register file, the AXI master) moved by 150 to 350 ps between the two runs, on paths
through the commit gate, the divider and the store buffer.

The paths that still miss in these units, each after two attempts:

* CSRs, -92 ps. The end address of a committed LPSETUP (bundle PC plus the body length) is added
  after the commit gate has picked the lane of the LPSETUP, and it reaches the loop registers
  late. In the second run the 64-bit ``mcycle`` incrementer was also built as a chain of AND
  gates and missed by 67 ps. The first run did not show it.
* MPU data check. The worst path through the compare ends in the shadow load path of the
  load-store unit at -485 ps. The compare now takes about 650 ps from the EX1 operand, as long
  as the address add beside it, but the operand itself arrives at about 1,230 ps through the
  EX1 bypass, so the path depends on the EX1 operand select.
* Safety manager event register, -62 ps, and the I-cache refill control, -62 ps. Neither was
  changed. The first ends at the accumulator file's correction report, the second at the refill
  start from the RR record, and both met the clock in the first run.

``make synth-small`` on the same sources reported 324,641 cells, 46,852 registers,
91,880 um2, a worst setup slack of -487 ps (lanes) and a total negative slack of -307,485 ps,
with the layout estimate met by 29 ps and every copy of the 51 triplicated registers on flops of
its own. In these units the small build misses on the I-cache's F1 side, where the parity read
registers (``side_rdata_q``) miss by 317 ps, the chip enables of the I-cache macros by 218 ps
and the LRU bits by 67 ps, all behind the fetch fire, whose worst path in that build starts at
the debug reset synchronizer. The CSRs miss by 54 ps in the ``mcycle`` incrementer and the
safety manager's event register by 79 ps at the register file's correction report.

I-cache F2 path
---------------

The I-cache's F2 path runs from the tag and data macros through the tag compare, the parity
check of both entries, the way select and the SECDED encoding, then through predecode and the
fetch skid select into D's bundle register. Each ``make synth`` reports the paths that start at
the I-cache macros in ``icache_f2.rpt`` (the four worst, cell by cell) and ``icache_f2_end.rpt``
(every endpoint), and prints their worst slack in the summary.

The path meets the clock in both release runs (see "Release figures"), so F2 is not pipelined.

========================================= ============================ ============================
Figure                                    Large (``make synth``)       Small (``make synth-small``)
========================================= ============================ ============================
arrival at the endpoint                   2,125 ps                     2,077 ps
worst endpoint                            a bit of D's bundle register a bit of D's bundle register
                                          (``d_q`` of decode), from a  (``d_q`` of decode), from a
                                          data macro of way 0          data macro of way 0
endpoints reached from the I-cache macros 3,171, none failing          2,479, none failing
========================================= ============================ ============================

The F1 side of the I-cache misses the clock in the small build, where 126 of the 128 LRU bit
endpoints miss by up to 182 ps, on paths from the self-test's pattern register. In the large
build they meet it with 8 ps to spare. The parity read registers beside the data macros
(``side_rdata_q``) meet the clock by 67 ps in the large build and 289 ps in the small one.

Triplicated registers
---------------------

The fault-tolerance design rule holds the fetch PC and state, the store-buffer pointers and
valid bits, the commit gate's resume PC and flags and the CSRs in three copies behind a voter.
Synthesis joins registers that it finds equal from reset on, which would leave one flop behind
the voter. Each ``make synth`` therefore reads the register record of the run and counts, for
every triplicated register on the list of ``tools/tmr_check.py``, the flops of each copy against
the RTL's bits. Bits that synthesis removes from all three copies alike (unused or constant) are
counted apart. The run fails if two copies share a flop or if one copy of a bit is removed and
another is not.

In both release runs (see "Release figures") every copy of the listed registers has flops of
its own. These are the registers of fetch, the store buffer, the commit gate (resume PC, start,
replay and deferral flags), the checker, the self-test, the configuration port, the debug state
and the ``cor_tmr_reg`` instances of the CSRs, the phase table, the interrupt controller, the
MPU and the safety manager. One deliberate copy, the F2 fault flag of fetch and the copy that
its parity is taken from (``f2_fault_q`` and ``f2_fault_copy_q``), is equal from reset on, so
the synthesis script holds that pair apart and the check counts two flops for it.

The list does not hold every triplicated register of the RTL. The reset synchronizers, the
TCM read rows, the rollback state, the store buffer's entry kinds, the ITCM start-up state and the
``cor_tmr_hold`` registers of the AXI slave, fetch and the load-store unit are triplicated
as well, and no run checks their copies.
