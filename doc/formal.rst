Formal proofs
=============

The formal proofs cover the units where a fault in ordering or ownership is easy to miss in
simulation: the commit gate with the rollback controller, the store buffer, the DTCM bank
arbiter and both AXI ports. Each unit has a harness under ``formal/`` that instantiates it at
small sizes, drives its inputs with free values constrained by the interface rules, and keeps
shadow models and ghost counters where a property needs history. The harness never constrains
the unit's own state. SymbiYosys runs every proof, with Yosys reading the sources through its
slang front end.

You run every proof with ``make formal``, or one of them with ``make formal-<proof>`` (for
example ``make formal-store_buffer-proof``). Each run leaves its log in ``build/formal/<proof>.log``
and its SymbiYosys folder, with any counterexample trace, in ``build/formal/<proof>/``. The
target fails unless every proof passes, so a failed, undecided or timed-out proof, a missing
tool or a parse error fails it. Each proof stops after 900 seconds of wall-clock time.
``make ci`` runs ``make formal`` and ``make sva-units`` beside lint, test and elab.

Writing a property
------------------

The proof flow takes immediate assertions and a clocked ``assert property`` of one expression
only, without implications or sequences. Every harness property is therefore written as an
immediate assertion in an ``always`` block, with ``$past`` for the properties that span two
cycles. Each one also has a concurrent twin near the end of its unit's RTL, written with the
macros of ``rtl/include/cor_assert.svh``, which the unit testbenches check in Verilator
(``make test-unit-<name>``) and in the simulator (``make sva-unit-<name>``, see
``tools/README.rst``). The harnesses define ``SYNTHESIS``, so the twins and their ghost
counters stay out of the proofs.

A harness may also assert relations between the unit's internal state and its shadow model
(for example that the three copies of the store-buffer pointers agree). These strengthen the
induction and are proved like every other assertion.

Proofs
------

Every proof below is unbounded: a k-induction proof with SymbiYosys's ``smtbmc`` engine or an
``abc pdr`` proof holds for every depth. For k-induction the depth is the induction length in
clock cycles, and the base case checks the same number of cycles from reset. The results are
from ``make formal``.

================== ============================== ==================== ============ ======
Proof              Unit and sizes                 Kind                 Depth        Result
================== ============================== ==================== ============ ======
commit-paired4     commit gate and rollback,      k-induction, yices   2            proved
                   paired scheme, 4 slots (4
                   lanes, 2 pairs, 2 memory
                   slots)
commit-dedicated2  commit gate and rollback,      k-induction, yices   2            proved
                   dedicated scheme, 2 slots (4
                   lanes, 2 pairs)
store_buffer-proof store buffer, 2 ports, 8       k-induction, yices   2            proved
                   entries, 4-bit values
bank_arb-proof     bank arbiter, 2 load ports,    abc pdr              unbounded    proved
                   DMA age limit 16
axi_master-proof   AXI master, 4-bit IDs          k-induction, yices   3            proved
axi_slave-proof    AXI slave, 2-bit IDs, bursts   k-induction, yices   2            proved
                   of up to 4 beats, 2-deep
                   queues, 2 beats in flight,
                   22-bit addresses, 2-bit data
================== ============================== ==================== ============ ======

The store buffer needs at least 8 entries, so its proof runs at that size. The bank arbiter's
proof uses the specification's age limit of 16 steps. For the AXI slave, the invariants list the
IDs owed a B response from the slave's B queue, its beats with a TCM and its queued beats, and
tie the open read burst and the shadow of each TCM port to the R queue and the beats in flight.
They also hold the three copies of each of the slave's triplicated registers equal, and the voted
ID, response and last fields of each queued entry equal to their two spare copies. Without
these, induction starts from states whose copies disagree, which no run from reset reaches.

Reachability
------------

A proof holds trivially when the constraints leave nothing to check, so each harness also has
cover points that a cover run must reach from reset (``make formal-<unit>-cover``, with the
commit harness in its paired 4-slot form). The run fails if one of them is not reached within
its depth: 3 cycles for the commit harness, 10 for the store buffer, 20 for the bank arbiter,
8 for the AXI master and 12 for the AXI slave.

============================ ===================================================== =====
Cover point                  Reached                                               Step
============================ ===================================================== =====
``reach_withhold``           a withheld group                                      1
``reach_trap``               a committed group that traps after committing a slot  2
``reach_device_retry``       a committed group that resumes at a device load       2
``reach_commit``             a committed group                                     2
``reach_checked_commit``     a committed group with a pair it needs compared       2
``reach_replay_commit``      a commit after a withhold                             2
``reach_replay_limit``       the fatal fault from the replay limit alone           2
``reach_flush_kept``         a flush that keeps the chosen, committed store        3
``reach_drain``              the drain of the chosen store                         4
``reach_aged_dma``           an aged DMA grant over a waiting load                 17
``reach_load_done``          a device load answered without error                  3
``reach_store_done``         a device store answered without error                 3
``reach_refill_done``        the last beat of a refill answered without error      6
``reach_r_last``             the last R beat of a read burst, ``OKAY``             5
``reach_b``                  a B response, ``OKAY``                                6
============================ ===================================================== =====

Properties
----------

Commit gate and rollback (``formal/cor_commit_fv.sv``):

========================== ============================================== ==========================
Property                   Meaning                                        Concurrent twin
========================== ============================================== ==========================
``withheld_no_write``      A withheld group writes no GPR, accumulator,   ``a_no_write_when_withheld``
                           store, CSR or loop register, traps nothing,
                           trains no branch predictor and counts nothing
``withheld_flushes``       A withhold flushes the store buffer and the    ``a_withhold_kills``
                           pipeline and opens the replay window
``commit_or_withhold``     No group is both committed and withheld        ``a_commit_or_withhold``
``resume_follows``         The resume PC equals the shadow resume PC,     ``a_resume_from_group``,
                           which starts at the boot address and moves     ``a_pc_moves_on_commit``
                           only on a commit: to the trap vector, to the
                           slot of a device load that must wait, to the
                           taken branch or to the group's next resume PC
``commit_in_order``        A group commits only at the shadow resume PC,  ``a_commit_in_order``
                           bundle and first slot, so each group commits
                           once and in program order
``slots_once``             No slot of a committed group commits twice     ``a_slots_once``
``slots_of_group``         Only slots between the group's first and last  ``a_slots_in_group``
                           slot commit
``slot_precise``           A committed group commits exactly the slots    ``a_slot_precise``
                           its main lanes hold below its lowest
                           exception, or all of them
``trap_on_exception``      A committed group traps exactly when one of    ``a_trap_on_exception``
                           its slots raises an exception other than a
                           device load that must wait
``redirect_to_resume``     Every redirect goes to the resume PC           ``a_redirect_to_resume``
``checked_pairs_compared`` A committed group has every pair compared and  ``a_checked_region_compared``,
                           clean that a lane of it occupies (mandatory    ``a_required_pairs_compared``,
                           mode and the dedicated scheme), that its       ``a_checked_pair_compared``
                           steering requires, or that a lane claims as
                           checked
``replay_bounded``         With a nonzero replay limit, the withhold      ``a_replay_bounded``
                           that brings the withholds since the last
                           commit to the limit raises the fatal fault
``replay_counted``         The replay count equals the withholds since    ``a_replay_counted``
                           the last commit, saturated at 15
========================== ============================================== ==========================

A withheld group therefore either commits or raises the fatal fault within ``REPLAY_LIMIT``
withholds (8 after reset, 15 at most). A limit of zero turns the rule off, and the property
then states nothing. The bound is counted in withholds, not in cycles. How long each replay
takes depends on the pipeline and is given in the specification's section "Replay timing".

Store buffer (``formal/cor_store_buffer_fv.sv``). The harness keeps a shadow queue of
allocated, committed and drained entries and follows one store, chosen freely at its
allocation, until it drains or a flush removes it:

========================== ============================================ ==========================
Property                   Meaning                                      Concurrent twin
========================== ============================================ ==========================
``tail_matches``           The tail matches the shadow queue            ``valid_matches_pointers``
``empty_matches``          The buffer is empty exactly when the shadow  ``valid_matches_pointers``
                           queue is, so no entry is lost or added
``uncommitted_matches``    The buffer holds an uncommitted entry        ``valid_matches_pointers``
                           exactly when the shadow queue does
``drain_committed``        The head is offered to the drain only when   ``head_ready_committed``,
                           it is committed                              ``pop_only_committed``
``kept_in_window``         The chosen store stays between head and      ``valid_matches_pointers``
                           tail until it drains or is flushed
``kept_visible``           A DTCM store stays valid in the forwarding   ``head_kept``
                           view of its entry
``kept_data``              Its data codeword stays unchanged            ``head_kept``
``head_meta_kept``         At the head it shows its own address and     ``head_kept``
                           strobe codeword, so entries drain in order
                           and each once
``head_data_kept``         At the head it shows its own data codeword   ``head_kept``
``head_kind_kept``         At the head it shows its own kind            ``head_kept``
``head_only_committed``    It is offered to the drain only after its    ``head_ready_committed``
                           commit
``flush_leaves_committed`` A flush removes every uncommitted entry and  ``flush_leaves_committed``,
                           keeps every committed one                    ``flush_keeps_committed``
========================== ============================================ ==========================

Bank arbiter (``formal/cor_bank_arb_fv.sv``):

====================== ================================================= ======================
Property               Meaning                                           Concurrent twin
====================== ================================================= ======================
``one_owner``          At most one requester holds the bank in a cycle   ``one_grant``
``grant_asked``        Only a requester that asks is granted             ``grant_asked``
``grant_on_step``      Nothing is granted outside a step                 ``no_grant_off_step``
``dma_aged_first``     A DMA request that has waited 16 steps is         ``dma_aged_first``
                       granted at the first step in which the bank is
                       neither reserved nor held by a read-modify-write,
                       no drain is awaited and no replay window is open
``dma_outside_replay`` No DMA is granted in a replay window or a         ``dma_outside_replay``
                       reserved bank
====================== ================================================= ======================

AXI master (``formal/cor_axi_master_fv.sv``):

======================== =============================================== ==============================
Property                 Meaning                                         Concurrent twin
======================== =============================================== ==============================
``ar_held``              AR stays valid until its handshake, with a      ``ar_held``
                         stable payload
``aw_held``              The same for AW                                 ``aw_held``
``w_held``               The same for W                                  ``w_held``
``read_issued``          A load or refill taken from the core is on AR   ``read_issued``
                         in the next cycle, with its ID
``write_issued``         A store taken from the core is on AW and W in   ``write_issued``
                         the next cycle
``read_issued_once``     AR carries only a request that the core handed  ``read_address_with_request``
                         over and that has not yet been accepted
``write_issued_once``    AW and W carry only a store that the core       ``write_data_with_address``
                         handed over and that has not yet been accepted
``load_answered_once``   The core gets a load response only while it     ``load_answered_once``
                         waits for one, and then stops waiting
``store_answered_once``  The same for stores                             ``store_answered_once``
``refill_answered_once`` The same for refill beats                       ``refill_answered_once``
``load_answered``        The response to a waiting load reaches the      ``load_answered``
                         core in the cycle it arrives
``store_answered``       The same for stores                             ``store_answered``
``refill_answered``      The same for refill beats                       ``refill_answered``
``refill_last_beat``     The last refill beat toward the core is the     ``refill_last_on_fourth``
                         beat with RLAST
``one_read_address``     A load and a refill are never taken in the      ``one_read_address``
                         same cycle
======================== =============================================== ==============================

AXI slave (``formal/cor_axi_slave_fv.sv``):

================ ===================================================== =====================
Property         Meaning                                               Concurrent twin
================ ===================================================== =====================
``b_held``,      B and R stay valid until their handshake, with a      ``b_held``, ``r_held``
``r_held``       stable payload
``b_once``       Each write burst gets one B, after its last beat, in  ``b_once``
                 burst order and with its ID
``r_once``       Each read burst gets exactly its number of R beats,   ``r_once``,
                 in order, with its ID and RLAST on the last beat      ``rlast_counts_beats``
``port_bounded`` A TCM port never holds more beats than the slave      ``write_done_expected``,
                 tracks                                                ``read_done_expected``
================ ===================================================== =====================

Input constraints
-----------------

Every constraint is a rule of the interface or of the pipeline that drives the unit, or it
narrows a size. What the constraints leave out is not covered by the proofs.

* Commit gate and rollback: the harness leaves out machine checks, MRET, interrupts, debug
  halts, PC writes and EBREAK halts, and self-test groups, because their targets come from
  other units. At most one main lane carries a taken branch, as decode allows branches in the
  last slot only. Steering numbers every slot inside the bundle, the group mode is one of the
  three defined modes and the trap vector is bundle aligned. The retry limits stay fixed
  between resets. No group sets up a hardware loop or writes a loop register, because a loop
  write at a bundle end moves the resume PC by the loop state after the write, which the
  harness does not model (the ``hwloop`` programs cover it in simulation).
* Store buffer: issue stalls before the buffer overflows, WB commits only allocated stores, a
  flush allocates nothing, and the drain and device sequencers pop only a ready head.
  Allocated codewords are clean with values of 4 bits, and no correction is requested, so the
  in-place corrections of the unit are not covered here (the ``lsu`` unit testbench covers
  them).
* Bank arbiter: no constraint.
* AXI master: the subordinate answers only accepted requests, with one R beat for a device
  read, four for a refill with RLAST on the fourth, and B after both AW and W. One reset
  drives the bus and core sides with no block in between, so resets of one side alone are not
  covered (the ``axi_master`` unit testbench covers them).
* AXI slave: the manager keeps VALID until READY with a stable payload, sends a burst's data
  after its address with WLAST on its last beat, and uses WRAP lengths of 2 or 4. Bursts have
  at most 4 beats. Each TCM port finishes every beat once and in order, reports idle only with
  no beat held, and drops the beats it holds from the cycle after the core side stops being
  live. The bus reset pin and the synchronized reset are one input, with no block.

Run time
--------

``make formal`` took 152 CPU seconds, with one proof at a time, on the shared 8-core machine
under a load average of about 25. The proofs took 90 of them (commit-paired4 38 s,
commit-dedicated2 27 s, axi_slave-proof 15 s, store_buffer-proof 8 s, bank_arb-proof and
axi_master-proof 1 s each), the cover runs 53 (commit 44 s, store_buffer and axi_slave 4 s each,
the others 1 s or less), and the rest went to starting each run. CI allows the target 300 CPU
seconds. ``make sva-units`` took 21 CPU seconds for the four testbenches in the simulator.

Simulation of the twins
-----------------------

The twins of the commit gate and the rollback controller run in the ``commit`` unit testbench,
those of the store buffer and the bank arbiter in the ``lsu`` testbench, and those of the AXI
ports in the ``axi_slave`` and ``axi_master`` testbenches. Each testbench runs with assertions on
in Verilator (``make test-unit-<name>``, part of ``make test``) and in the simulator
(``make sva-unit-<name>``, and ``make sva-units`` for all four, see ``tools/README.rst``). CI runs
both. All four pass in both simulators, including every phase of the ``axi_slave`` testbench up
to and past its upsets in the DMA path. The top-level programs of every build also run with the
twins on in Verilator (``make tb-test``). The top-level harness does not build in the simulator
(``make tb-sva-build``), because the fault-injection support of its C++ harness needs
Verilator's symbol table, so the twins have not run there at the top level.
