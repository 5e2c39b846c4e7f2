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

Results
-------

The large build's figures were measured by ``make synth`` on this release. The small build's
were measured by ``make synth-small`` on the earlier design, before the phase table,
interrupts, MPU, re-pairing, bus interfaces and safety manager were added, and have not been
measured again.

=========================== ========================== ==========================
Figure                      Large (``make synth``)     Small (``make synth-small``)
=========================== ========================== ==========================
cells                       304,655                    159,738 (earlier design)
registers                   37,901                     19,312 (earlier design)
area                        203,289 um2                62,214 um2 (earlier design)
worst setup slack           -726 ps                    -453 ps (earlier design)
total negative slack        -2,241,321 ps              -54,933 ps (earlier design)
layout estimate             met, 21 ps to spare        met, 22 ps to spare
run time, 4 threads         733 s on a loaded machine  113 s to 116 s
=========================== ========================== ==========================

Paths that miss
---------------

Every unit not listed meets the clock. Slack is the worst setup slack of the unit's endpoints in
the large build (``make synth``). No path has been fixed in the RTL yet.

================ ========= ========= ===================================================================
Unit             Slack     Failing   Worst path
                 (ps)      endpoints
================ ========= ========= ===================================================================
fetch            -726      328       registered CK verdict into the read-row register of an ITCM
                                     column (``ck_fail_q`` to ``u_itcm`` ``rd_row_q``)
lanes            -682      4,527     CK payload of a shadow lane through the bypass into the EX2
                                     record of lane 0 (``ck_payload_q`` to ``ex2_q``)
load-store unit  -545      1,960     CK payload into the held load word (``ex2_cap_q``)
decode           -456      2,366     CK payload into decode's RR register ``rr_q``
register read    -428      2,324     CK payload into the EX1 operand register ``b_q``
core pipeline    -389      553       CK payload into ``mispredict_q`` of the pipeline control
rollback         -348      1         CK payload into the replay-window register
other            -217      201       APB select into the safety manager's counters
CSRs             -79       12        between the triplicated CSR copies
accumulator file -31       33        pending correction into the accumulator words
================ ========= ========= ===================================================================

The decode, register-read, core pipeline and rollback paths have one cause. Each runs from a CK
payload register through the EX1 bypass and the address add into the load-store unit's bank
request, whose missing grant stalls EX1. The EX1 hold that results reaches its driver about
2.37 ns into the cycle and then enables several thousand RR, EX1 and EX2 registers, and its
buffer tree adds 400 to 550 ps. Behind the hold these units add one to four gates, so no change
inside them can meet the clock. The hold must arrive earlier, which means taking the bank grant
of the EX1 load out of it, for example by finding bank conflicts in RR from the low address bits
or by letting a load that misses its grant wait in EX2. That change lies in the load-store unit
and has not been made, so these four paths have had no attempt in the RTL yet.

Second run
----------

A second ``make synth`` of the large build ran after the self-test, the registered events of the
safety manager and a split of the EX1 multiply were added. It gave 353,917 cells, 41,177
registers and 209,950 um2, a worst setup slack of -876 ps and a total negative slack of
-1,981,211 ps (run time 430 s with two threads). The layout estimate met the clock with 1 ps to
spare.

================ ========= ========= ===================================================================
Unit             Slack     Failing   Worst path
                 (ps)      endpoints
================ ========= ========= ===================================================================
fetch            -876      475       self-test marker through the masked WB records into the fetch
                                     redirect and an ITCM read-row register
load-store unit  -762      2,999     EX1 record of register read into the scrub address stack
lanes            -598      4,440     EX1 record through the operand bypass into the split partial
                                     products of lane 0's multiplier (``pp_high_low_q``). The worst
                                     lane endpoint outside the multiplier is at -464 ps.
decode           -515      2,358     EX1 record into decode's RR register
register-read    -418      2,268     EX1 record into the accumulator operand register
core pipeline    -257      8         EX1 record into ``mispredict_q``
CSRs             -77       27        WB record into the triplicated CSR copies
rollback         -49       4         EX1 record into the rollback state
regfile          -17       1         RR record into the pending-correction register
other            75        0         met: the safety manager's counters take registered events
================ ========= ========= ===================================================================

The safety manager now meets the clock, 75 ps to spare, where the first run missed by 217 ps.
The lanes improved from -682 ps to -598 ps, and their worst path moved into the multiplier,
which the split did not shorten enough. This is the first attempt at that path. The fetch path
got worse, because the self-test's marker cleared the valid bits of the WB records that the
redirect logic reads. The RTL was changed after this run so that the marker no longer touches
the WB records, and that change has not been measured.

Triplicated registers
---------------------

The fault-tolerance design rule holds the fetch PC and state, the store-buffer pointers and
valid bits, the commit gate's resume PC and the CSRs in three copies behind a voter. Synthesis
joins registers that it finds equal from reset on, which would leave one flop behind the voter.
Each ``make synth`` therefore reads the register record of the run and counts, for every
triplicated register, the flops of each copy against the RTL's bits. Bits that synthesis
removes from all three copies alike (unused or constant) are counted apart. The run fails if two
copies share a flop or if one copy of a bit is removed and another is not.

In the large build of this release every copy of the 36 triplicated registers (fetch, the
store buffer, the commit gate, and the ``cor_tmr_reg`` instances of the CSRs, the interrupt
controller, the MPU and the safety manager) has flops of its own (``make synth``). The small
build was checked on the earlier design only (``make synth-small``). Synthesis had merged one
deliberate copy, the F2 fault flag of fetch and the copy that its parity is taken from
(``f2_fault_q`` and ``f2_fault_copy_q``). The synthesis script now holds that pair apart, and
the check counts two flops for it.
