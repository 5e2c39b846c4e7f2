Coriander-DSP specification
===========================

Coriander-DSP is a VLIW digital signal processor core whose issue lanes are paired for fault
tolerance. Both lanes of a checked pair execute the same operation, a checker compares
everything the pair would write, and a commit gate withholds every write of a group that fails.
The failing group is then replayed from the first slot that has not committed. The scheme
follows "A Novel Phase-based Low Overhead Fault Tolerance Approach for VLIW Processors",
Section II. Its processor, pipeline and figures are not used here.

This document is the reference for software, for integration and for verification. Port and
register details are in the Coriander-DSP interface guide. Where a feature is marked "not yet
built", this document gives its intended behaviour and the current release behaves as the
marked sentence says.

Builds and parameters
---------------------

The core is built from one set of sources with the parameters below. Two builds are shipped.

========================== =============================== =====================================
Parameter                  Large build                     Small build
========================== =============================== =====================================
``NUM_SLOTS``              8                               4
``SCHEME``                 paired                          dedicated
lanes                      8                               8 (4 main, 4 shadow)
``NUM_REGS``               64                              32
``ITCM_BYTES``             128 KiB                         32 KiB
``DTCM_BYTES``             256 KiB                         64 KiB
``PHASE_ENTRIES``          64                              none (dedicated scheme)
========================== =============================== =====================================

``NUM_SLOTS`` is 2, 4 or 8, so a bundle of ``4 * NUM_SLOTS`` bytes is a power of two. The
paired scheme takes 2, 4 or 8 slots and the dedicated scheme 2 or 4. Each TCM is a power of two
from 16 KiB to 512 KiB, and the phase table has 8 to 64 entries. Three corner configurations
are linted and run in CI: paired 2-slot with 16 KiB TCMs and 8 phase entries, paired 8-slot with
512 KiB TCMs and 64 entries, and dedicated 2-slot.

The lane count ``L`` is ``NUM_SLOTS`` in the paired scheme and ``2 * NUM_SLOTS`` in the
dedicated scheme. ``H = L / 2`` is the number of pairs. Pair ``p`` is lane ``p`` (the main lane)
and lane ``p + H`` (the shadow lane).

Every lane has an ALU, a shifter, a branch unit and a saturating DSP unit. The lanes of pairs 0
and 1 also have a two-stage multiply-accumulate unit, an iterative divider and an address unit.
Only main lanes 0 and 1 have DTCM ports. Their shadow lanes have the full address and
store-data path, whose outputs are compared but never reach memory.

Bundles
-------

A bundle is ``NUM_SLOTS`` consecutive 32-bit operation words at an address aligned to the bundle
size. Slot ``s`` is the word at bundle PC + 4s. A slot holds an RV32IM or Zicsr operation, a
system operation, or a Coriander DSP operation in the custom-0 or custom-1 opcode space.

The canonical NOP is ``addi x0, x0, 0`` (``0x00000013``). A slot counts as a NOP only when its
whole codeword, check bits included, equals the NOP codeword. Any other word, including other
encodings with no effect such as ``addi x0, x1, 0``, is an operation and is issued.

The memory slots are slots 0 and 1, except in the paired 2-slot build where slot 0 is the only
memory slot. The multiply slots are the slots whose lanes have a multiply-accumulate unit:
slots 0, 1, ``H`` and ``H + 1`` in the paired scheme (0, 1, 4 and 5 in the large build) and
slots 0 and 1 in the dedicated scheme.

Software must follow five rules. Because of them, executing the slots of a bundle in parallel
gives the same result as executing them one after the other in slot order.

1. No operation reads a register (GPR or accumulator) that another operation of its bundle
   writes. An operation may read its own destination. Writes to ``x0`` are not writes.
2. Two operations may write the same register. The value of the higher slot stands.
3. Branches, jumps and system operations sit only in the last slot. System operations are
   CSR accesses, ECALL, EBREAK, MRET, WFI, FENCE, FENCE.I and LPSETUP.
4. Loads and stores sit only in the memory slots. Slot 0's access takes effect before slot
   1's, so a load in slot 1 sees a store in slot 0.
5. Multiply, divide and accumulator operations sit only in the multiply slots.

The core checks rules 1, 3, 4 and 5 over the slots that issue and raises an
illegal-instruction exception on the lowest slot that breaks one. Under rule 1 the slot that
breaks the rule is the reader. The slots before it commit normally.

For rule 1 a slot counts as a writer whenever it decodes to an operation that writes a
register, even if the slot itself breaks rule 3, 4 or 5. A slot whose word is an illegal
instruction writes nothing. Two MAC, MSU, MACS or MSUS operations into one accumulator in one
bundle break rule 1, because each reads the accumulator that the other writes, so the lower of
the two raises the exception.

A PC that points inside a bundle starts execution at that slot, and the earlier slots are not
issued. Branch targets, MRET targets and trap returns therefore need only be word aligned. This
is also how a bundle resumes after a slot-precise exception.

Registers
---------

The GPR file holds ``NUM_REGS`` 32-bit registers. ``x0`` reads as zero and ignores writes.
RV32IM encodings reach ``x0`` to ``x31``. The DSP encodings have 6-bit register fields and reach
``x0`` to ``x63`` in the large build. A DSP operation that names a register at or above
``NUM_REGS`` is an illegal instruction.

There are four 64-bit accumulators, ``acc0`` to ``acc3``, reset to zero. GPRs reset to zero.

Operations
----------

RV32IM and Zicsr
~~~~~~~~~~~~~~~~

Every RV32I base operation, every M-extension operation and the six Zicsr operations behave as
the RISC-V unprivileged and privileged specifications define them, with these exceptions:

* Loads and stores must be naturally aligned. A misaligned access raises a load or store
  address-misaligned exception and has no effect, also when its address would raise an
  access fault.
* A taken branch or a jump whose target is not word aligned raises an instruction-address-misaligned
  exception on the branch slot, with ``mtval`` holding the target.
* FENCE and FENCE.I wait until every older store has drained, and FENCE.I also invalidates the
  I-cache as it commits. The core decodes only the
  ``funct3`` field of the MISC-MEM opcode and ignores every other field. ``funct3`` 0 is FENCE,
  1 is FENCE.I, and every other value is an illegal instruction.
* WFI acts as a NOP until the interrupt controller is present.
* ECALL raises environment call from M-mode (cause 11). EBREAK raises breakpoint (cause 3), or
  halts the core when EBREAK entry is set (see "Debug").
* Multiply and divide operations are legal only in the multiply slots (rule 5).

DSP operation format
~~~~~~~~~~~~~~~~~~~~

Every DSP operation uses one format with 6-bit register fields.

======== ======== ======= ======= =======
31:25    24:19    18:13   12:7    6:0
======== ======== ======= ======= =======
funct7   rs2      rs1     rd      opcode
======== ======== ======= ======= =======

A field that an operation does not use must be zero, and any other value is an illegal
instruction. Where the rs2 field carries an immediate it is written ``imm6``. Where a field
names an accumulator, its bits 1:0 give the accumulator and its bits 5:2 must be zero. An
unlisted ``funct7`` is an illegal instruction.

Saturating unit, custom-0 (opcode ``0x0B``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the table, ``sat32(v)`` clamps the exact integer ``v`` to ``[-2^31, 2^31 - 1]`` and
``sat16(v)`` to ``[-2^15, 2^15 - 1]``. Operands are signed unless marked unsigned.

========= ======= ============================ ================================================
funct7    name    operands                     result
========= ======= ============================ ================================================
``0x00``  SADD    rd, rs1, rs2                 ``sat32(rs1 + rs2)``
``0x01``  SSUB    rd, rs1, rs2                 ``sat32(rs1 - rs2)``
``0x02``  SNEG    rd, rs1                      ``sat32(-rs1)``
``0x03``  SABS    rd, rs1                      ``sat32(|rs1|)``
``0x04``  SSLL    rd, rs1, rs2                 ``sat32(rs1 * 2^(rs2 & 31))``
``0x05``  SSLLI   rd, rs1, imm6                ``sat32(rs1 * 2^imm6)``, imm6 below 32
``0x06``  MIN     rd, rs1, rs2                 smaller of rs1 and rs2
``0x07``  MAX     rd, rs1, rs2                 larger of rs1 and rs2
``0x08``  MINU    rd, rs1, rs2                 smaller, unsigned
``0x09``  MAXU    rd, rs1, rs2                 larger, unsigned
``0x0A``  CLIP    rd, rs1, imm6                rs1 clamped to ``[-2^imm6, 2^imm6 - 1]``,
                                               imm6 below 32
``0x0B``  CLS     rd, rs1                      number of bits below bit 31 that equal bit 31,
                                               counted from bit 30 down (0 to 31)
``0x0C``  MOV     rd, rs1                      rs1
``0x10``  MULQ15  rd, rs1, rs2                 ``sat16((a * b + 2^14) >> 15)``, sign extended,
                                               with ``a``, ``b`` the low halves of rs1, rs2
``0x11``  MULQ31  rd, rs1, rs2                 ``sat32((rs1 * rs2 + 2^30) >> 31)``
========= ======= ============================ ================================================

An SSLLI or CLIP whose imm6 is 32 or more is an illegal instruction. The shifts ``>>`` in the
table are arithmetic shifts of the exact product, which rounds the result half up. MULQ15 and
MULQ31 are multiply operations and sit only in the multiply slots. Every other operation of
this table runs in any slot.

Accumulator unit, custom-1 (opcode ``0x2B``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``p`` is the exact 64-bit signed product of rs1 and rs2, and ``sat64(v)`` clamps ``v`` to
``[-2^63, 2^63 - 1]``. Operations without saturation wrap modulo ``2^64``. The accumulator is
named by the rd field for operations that write one and by the rs1 field for reads.

========= ======== ========================= =================================================
funct7    name     operands                  effect
========= ======== ========================= =================================================
``0x00``  MAC      acc, rs1, rs2             ``acc = acc + p``
``0x01``  MSU      acc, rs1, rs2             ``acc = acc - p``
``0x02``  MACS     acc, rs1, rs2             ``acc = sat64(acc + p)``
``0x03``  MSUS     acc, rs1, rs2             ``acc = sat64(acc - p)``
``0x08``  ACCRD    rd, acc, imm6             ``rd = sat32(floor((acc + r) / 2^imm6))`` with
                                             ``r = 2^(imm6-1)`` for imm6 above 0, else 0,
                                             computed without overflow
``0x09``  ACCRDL   rd, acc                   ``rd = acc[31:0]``
``0x0A``  ACCRDH   rd, acc                   ``rd = acc[63:32]``
``0x0C``  ACCWR    acc, rs1, rs2             ``acc = {rs2, rs1}`` (rs2 is the high word)
``0x0D``  ACCCLR   acc                       ``acc = 0``
``0x10``  LPSETUP  loop, rs1, imm6           hardware-loop setup (see below)
========= ======== ========================= =================================================

Every operation of this table sits only in the multiply slots, except LPSETUP, which is a
system operation. A MAC, MSU, MACS or MSUS reads the accumulator it writes, which rule 1
allows.

LPSETUP sets up hardware loop ``rd[0]`` with the iteration count in rs1 and a body of
``imm6 + 1`` bundles that starts at the next bundle. An rd field above 1 is an illegal
instruction. LPSETUP is a system operation, so it serializes like a CSR write.

Hardware loops
~~~~~~~~~~~~~~

The core has two zero-overhead hardware loops. Loop ``n`` is held in three CSRs: ``lpstartn``
(the first slot of the body), ``lpendn`` (the bundle PC of the last bundle of the body) and
``lpcountn`` (the passes still to run). An LPSETUP in the bundle at PC ``P`` writes
``lpstart = P + B``, ``lpend = P + B + imm6 * B`` and ``lpcount = rs1``, where ``B`` is the
bundle size in bytes. Software can also write the three CSRs directly.

When every slot of a bundle has committed, the bundle did not trap and no taken branch, jump or
MRET left it, the bundle counts down the loops that end on it:

1. If the bundle PC equals ``lpend0`` and ``lpcount0`` is not 0, ``lpcount0`` is decremented.
   If the decremented count is not 0, execution continues at ``lpstart0`` and step 2 is
   skipped.
2. If the bundle PC equals ``lpend1`` and ``lpcount1`` is not 0, ``lpcount1`` is decremented,
   and if the decremented count is not 0 execution continues at ``lpstart1``.
3. Otherwise execution continues at the next bundle.

Loop 0 is therefore the inner loop when both loops end on the same bundle, and the outer loop
counts one pass each time the inner loop runs out. A count of 0 or 1 runs the body once. A
taken branch in the last bundle of a body leaves the loop with its count unchanged. An
interrupt or a trap inside the body leaves the count as the committed bundles set it, and the
loop carries on after MRET.

Fetch follows the loops without a cycle of delay. It holds its own copy of both counts,
counts them down as it fetches each loop end that the BTB does not redirect, and goes straight
to the loop start. Every group carries the counts it was fetched with and the loops its
bundle counts down. A mispredicted branch restores the counts from its own group's copy, with
that bundle's count-down applied when the branch falls through. Every redirect from WB
(replay, trap, serialization, debug) restores the committed counts. The committed loop CSRs
are held in three copies with a voter. The commit gate withholds a group whose carried counts
differ from the committed counts, and a bundle-end group whose count-down or next PC differs
from what the committed registers give. The replay then fetches with the committed counts,
so a flip in the fetch copy costs one replay and never changes the number of passes.

An LPSETUP or a write to a loop CSR in the last bundle of a body takes effect before that
bundle's count-down, which then follows the steps above with the new registers. A count written
there is counted down at once, so writing ``n`` leaves ``n - 1`` and goes back to ``lpstart``
unless ``n`` is 0 or 1. A new ``lpend`` that no longer names the bundle, and an LPSETUP of the
loop that ends there, leave the bundle without counting that loop. A new ``lpstart`` is where
the loop goes back to. Because the write serializes, the bundles after it are fetched with the
new registers, and the commit gate checks the bundle's carried loop state against the
registers from before the write. When the write sits in the first group of a split bundle, the
second group is refetched after it and counts down with the new registers in the usual way.

Pipeline
--------

Every bundle passes eight stages in order. A bundle that runs as two issue groups passes them
as two groups, one cycle apart.

======= =========================================================================================
Stage   Work
======= =========================================================================================
F1      Next-PC select, BTB lookup, hardware-loop end match, ITCM or I-cache access, MPU fetch
        check, phase-table range compare
F2      ITCM data with check bits, or I-cache tag compare, parity check, way select and encoding,
        phase-table priority select, NOP and unit-class predecode
D       Per-lane decode and check of every instruction word, bundle-rule check, steering into
        issue groups, interlock
RR      GPR and accumulator read with the SECDED syndrome computed beside it, bypass from CK
        and WB
EX1     ALU, branch resolution, address generation and MPU data check, DTCM bank request,
        multiply to a carry-save sum and carry, divide start, bypass from EX2 and CK
EX2     Accumulate or round in carry-save form, carry-propagate add and saturation, DTCM data
        and load alignment, store-buffer forwarding and slot-0 merge, store-buffer allocation,
        wait for the quotient
CK      Checker compares every checked pair, results are SECDED encoded, verdict registered
WB      Commit gate decides, and every architectural write of the group takes effect
======= =========================================================================================

Core blocks
~~~~~~~~~~~

The core (``cor_core``, instance ``u_core`` of ``cor_top``) connects four blocks and the
load-store unit. Each block is a module of its own in ``rtl/core/``, and the buses between them
use the packed structs of ``cor_core_pkg``. You can reach every unit from a testbench by its path
below ``u_core``, for example ``u_core.u_execute.g_lane[0].u_lane`` or
``u_core.u_check_commit.u_gate``.

==================== ================== ============================================================
Block                Instance           Contains
==================== ================== ============================================================
``cor_front``        ``u_front``        fetch with the ITCM, I-cache, BTB, hardware loops and phase
                                        table (``u_fetch``), decode and steering (``u_decode``)
``cor_execute``      ``u_execute``      register files (``u_regfile``, ``u_accfile``), register read
                                        and bypass (``u_rr_stage``), debug register access
                                        (``u_dbg_access``), lanes with their dividers (``g_lane``),
                                        the CSR read port and the memory requests
``cor_lsu``          ``u_lsu``          load-store unit with the DTCM, store buffer and device port
``cor_check_commit`` ``u_check_commit`` checker (``u_checker``), divide commit flag of the CK
                                        group (``u_ck_divide``), periodic self-test
                                        (``u_selftest``), commit gate (``u_gate``), rollback
                                        (``u_rollback``) and pipeline control (``u_pipe_ctrl``)
``cor_system``       ``u_system``       CSRs (``u_csr``), MPU (``u_mpu``), interrupt controller
                                        (``u_irq``), safety events and the trace
==================== ================== ============================================================

Inside the self-test, ``u_test_group`` builds the test records, the gate inputs and the
verdict changes of the current pattern. ``u_expect`` derives the expected value of the directly
compared outputs from the pattern alone, ``u_readback`` captures those outputs and checks the WB
records, and ``u_signature`` compacts the other outputs. The self-test's registers stay in
``u_selftest`` itself.

Latencies
~~~~~~~~~

The core interlocks, so software never sees a latency. The figures below are the cost of a
dependency between consecutive bundles.

=============================================== ===================================== ======
Producer                                        Consumer in the next bundle           Stalls
=============================================== ===================================== ======
ALU, shifter, DSP saturating unit               any reader of the result              0
load                                            any reader of the result              1
MUL, MULH, MULHSU, MULHU, MULQ15, MULQ31        any reader of the result              1
ACCRD, ACCRDL, ACCRDH                           any reader of the result              1
MAC, MSU, MACS, MSUS                            MAC, MSU, MACS, MSUS into the same    0
                                                accumulator
DIV, DIVU, REM, REMU                            any reader of the result              see
                                                                                      below
=============================================== ===================================== ======

A chain of multiply-accumulates into one accumulator runs one per cycle, because the
accumulate operand is bypassed in EX2 from the CK and WB results over the value read in RR.
This holds when the links of the chain sit in different groups of split bundles.

Interlocks are evaluated per bundle. Every result of a split bundle counts as produced by the
bundle's last group, so a consumer waits for the same number of cycles in every mode.

The divider is iterative with a fixed latency of ``DIV_CYCLES`` = 33 cycles that does not
depend on the operands. A divide starts in EX1, and its group then waits in EX2 until the
quotient is ready, 32 cycles after the group entered EX2, and for one more cycle in which the
registered compare of the pair (see "Divider compare") is taken. This cycle is spent in every
mode, checked or not, so that the modes keep one timeline. The next group enters EX1 meanwhile
and waits there, so it can resolve its branch. A reader of the quotient in the next bundle
waits in RR until the divide reaches CK (34 stall cycles), and a bundle that does not read it
leaves EX1 when the divide leaves EX2 (33 stall cycles).

Each multiply lane has two divider engines. A split bundle's first group, and every bundle
that is not split, uses the first engine, and the second group uses the second one. The second
group therefore starts its divides in its first EX1 cycle, one cycle after the first group,
while the first group waits in EX2. A third or fourth group of a re-paired bundle uses the
first engine again and is treated like a bundle that is not split. A divide whose own lane
keeps a reusable result of the same operation and operands (see "Divider reuse") runs on that
result's engine instead. The replay of a second group issues as a group of its own, and this rule sends its
divides to the second engine again, so a permanent fault there is replayed until its pair is
marked. A second group takes the engine that its first group does not hold. A bundle's
divides start only when no divide of an older bundle is in flight, which is the case once the
older divide's group leaves EX2. This holds in every mode, so the engines' timeline in
mandatory mode is that of off mode with the split cycles inserted.

In the paired scheme a divide also waits while the group in EX2 is held for any other reason
(a bank, a drain or a device access), and starts in the cycle that group leaves EX2. Mandatory
mode runs an upper slot in the second group, which waits in RR behind its first group until EX2
moves, and a split bundle's second group holds EX1 while its first group waits in EX2, so the
next bundle's divide cannot start earlier there. Off and opportunistic mode therefore start it
no earlier either. This does not apply to a second group, whose divides start in its first EX1
cycle as described above, or to the dedicated scheme, which has no split bundles. Note that a
divide right behind a device load therefore does not overlap the load's bus access in any mode,
and that off mode loses the cycles in which such a divide would have run during the wait.

A divide in a later slot than an exception or a retried device or window load of its own group
is not waited for, because it will not commit. Its engine is released as the group leaves EX2.
A device load that gives way to a waiting interrupt or halt, or whose response is an error, is
known in its group's first EX2 cycle without a memory wait, and a divide behind it stops waiting
in that cycle. This does not apply to a group that is withheld first, because it has an
operand or fetch ECC flag, a device load whose shadow address disagrees, or a load that reads an
uncorrectable DTCM word or forwarded store-buffer entry. The exception of such a group may come
from the flipped word itself, so its divides run and keep their results for the replay.

CSR accesses and the other system operations serialize. Their bundle waits in D until every
older group has committed and the store buffer and the window queue are empty, and the
bundles after it are refetched once it has committed. D issues no bundle behind it until that
refetch, so no later read enters the pipeline only to be flushed.

Divider compare
~~~~~~~~~~~~~~~

In a checked pair both lanes divide. When both engines of a group have their results, each lane
compares its divide tag and result with the partner lane's, and the verdict is registered. The
tag holds the slot address (bundle PC plus four times the slot), the operation and both
operands, each as a SECDED codeword. The group leaves EX2 in the cycle after the compare.

=================================== ==========================================================
Compare                             Action
=================================== ==========================================================
equal tags, equal results           The group goes on to CK.
equal tags, different results       Both engines restart from the tag's operands, once. This is
                                    an upset inside a divider, which costs ``DIV_CYCLES``
                                    cycles and no replay.
equal tags, different results after The group goes on to CK, where the checker flags the pair's
the restart                         result mismatch. A divider engine with a permanent fault is
                                    therefore replayed, counted and marked like any other fault.
different tags                      Nothing restarts and the group goes on to CK. An operand or
                                    decode upset differs in more than the result, and the
                                    checker withholds the group.
=================================== ==========================================================

A lane whose partner runs no divide on the same engine compares nothing and goes on, because
an upset in the partner's decode must not hold the group. The checker then sees the pair
disagree. In an unchecked group each lane goes on one cycle after its own result is ready.

A divide takes its register-file operands after SECDED correction. The check bits of each
file read travel with the operand from RR to EX1, and a divide in a lane whose operands carry a
correctable error flag starts from the corrected words. The correction lies in series with the
start of the divide, whose latency hides it. The group is withheld as for any correctable read
error, and the tag of the divide is that of the corrected operands, so the replay, which reads
the word that the rollback wrote back, finds the kept result. A bypassed operand has no check
bits of its own. Its word is only corrected in a group that is withheld anyway, so a wrong
correction costs a recomputation on the replay and never a wrong result.

Branches
~~~~~~~~

The BTB predicts taken branches and jumps in F1, so a correctly predicted taken branch costs
no cycle. Branches resolve in EX1. A mispredicted branch redirects fetch one cycle later
through a register, so a mispredict costs 4 cycles. RR computes from each lane record the
predicted next PC, a direct branch's target, and whether the target and the fall-through each
equal the prediction, and registers them with the group. EX1 then only evaluates the condition
and, for JALR, the register target, whose equality with the prediction is tested beside its
add. The redirect is taken in the cycle the
branch's group leaves EX1, so a branch held behind a waiting divide redirects when the divide
is done, in every mode. The second group of a split bundle is held in EX1 only behind its own
first group, so it redirects in its first EX1 cycle and stays there until it can move on. The
mispredict then flushes only the stages behind it. When such a group leaves EX1 after a wait,
D and RR are frozen for that cycle, because the refetched bundle has caught up with it in D
while off mode keeps it one cycle further back. The BTB is trained when the last group of
the branch's bundle commits.

The BTB has 64 entries, indexed by the bundle address bits above the bundle offset and tagged
with the rest of the bundle PC. Its targets are full word addresses, so it predicts branches in
the ITCM and in cached code alike. A bundle that commits with a taken branch allocates its
entry, and one that commits without clears the entry that holds its tag. A flip in the BTB can only cause a mispredict, which EX1
corrects, so its entries have one copy each.

Bypass
~~~~~~

Results reach a consumer over these paths:

* In EX1, from the EX2 and CK registers, which hold the results of the two next older
  groups.
* In RR, from the results in CK and WB, over the value read from the register file.
* In EX2, the accumulate operand of a multiply-accumulate from the accumulator results in CK
  and WB.

A group held in EX1 or EX2 keeps taking the results of older groups from these paths in every
cycle it waits, so a producer that commits meanwhile is not lost. This covers GPR and
accumulator operands. A group in EX2 takes its load data (with forwarded store data and the
slot-0 merge) and its multiply-accumulate results in its first EX2 cycle without a memory
wait, and keeps them while it waits for a quotient.

The youngest older writer of a register wins, and inside one bundle the writer in the highest
slot wins. A shadow lane takes every bypassed operand from the producer's shadow copy when the
producer was checked, and from the main copy otherwise. Main and shadow copies of every result
travel to WB for this purpose, so a flip in either copy makes the consumer pair disagree.

The EX1 bypass is decided one cycle early. D marks in each lane record whether its slot is the
last writer of its destination register and of its accumulator in the bundle, counting only
the issued slots. In RR every lane compares its own source registers with the destinations of
the marked writers in EX1 and EX2, which are the groups that will sit in EX2 and CK when the RR
group enters EX1, and registers the outcome beside the operand as a one-hot select: one bit per
EX2 lane, one per CK lane, and one for the value read in RR. An EX2 writer takes precedence
over a CK writer. EX1 then forms each GPR operand as an AND-OR of the EX2 and CK results and
the operand register, and each accumulator operand from the CK results and the operand
register. While a group is held in EX1, the EX2 group is held with it and keeps its select,
and a value taken from CK is moved into the operand register, because CK empties behind the
hold. The marks change no result, since a register that two slots of a bundle write ends with
the higher slot's value.

The other two bypass paths are decided one cycle early in the same way. D compares the source
registers of every slot with the marked writers in EX2 and CK, which will sit in CK and WB when
the group enters RR, each lane takes the selects of its own slot, and RR then forms each operand
as an AND-OR of the CK and WB results and the register-file read. While a group is held in RR, its CK writer moves to WB and its WB
writer into the file, and the selects follow them. EX1 selects the accumulate operand of EX2
from the marked accumulator writers in EX2 and CK, which will sit in CK and WB. A group held in
EX2 keeps the value it selected in its first cycle of the hold, because no newer writer can
reach CK or WB behind it.

An operand that a bypass supplies, in RR, EX1 or EX2, carries no ECC flag, and the file read it
replaces marks nothing for a rewrite. An uncorrectable error in such a read therefore raises no
machine check.

Checking modes and issue groups
-------------------------------

In the paired scheme each bundle runs in one of three checking modes. In off mode slot ``s``
runs on lane ``s`` and nothing is checked. In opportunistic mode every pair whose shadow slot
``p + H`` holds a NOP (or is not issued) runs a copy of slot ``p`` on lane ``p + H`` and is
checked, at no cost in cycles. In mandatory mode every issued slot is checked. A bundle whose
shadow slots all hold NOPs runs as one group, and any other bundle is split into two groups:
slots 0 to ``H - 1`` first and slots ``H`` to ``NUM_SLOTS - 1`` second, each on lanes 0 to
``H - 1`` and shadowed on lanes ``H`` and up. Only issued slots count here: a bundle entered
at slot ``H`` or later runs as one group, and a bundle splits exactly when it is entered below
slot ``H`` and one of its issued slots from ``H`` on is not a NOP.

In the dedicated scheme lane ``s + NUM_SLOTS`` always shadows slot ``s`` and every bundle is
checked in one group, whatever the mode. The dedicated scheme has no phase table and does not
re-pair.

In the paired scheme the mode of a bundle comes from the phase table (see "Phase table"). A
bundle that no entry holds takes the default mode register ``CFG_MODE`` (configuration offset
``0x000``, bits 1:0: 0 off, 1 opportunistic, 2 mandatory, 3 reserved and treated as
mandatory), which resets to mandatory. A write to ``CFG_MODE`` follows the same rules as a
write to the phase table.

Lane roles and the group record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

D turns a bundle into one or two issue groups. A group gives each lane a role (main, shadow or
idle) and the slot it executes. Steering runs in two copies, one feeding the main lanes and one
feeding the shadow lanes. Every lane record carries the group record from its own copy:

* the bundle PC,
* the first and last slot of the group,
* the next resume PC (the address of the slot after the group, or of the next bundle),
* the mode and whether the group is the first or second of a split bundle,
* the required pairs, one bit per pair, which the mode demands to be checked.

The checker compares the group records of each checked pair, and the commit gate requires
every lane's copy to agree. A flip in one copy of the steering state therefore withholds the
group instead of committing part of a bundle or a slot twice.

Each steering copy computes the required pairs from the mode and the issued slots of the
group alone, apart from the lane roles:

========================= ========================================================================
Mode                      Required pairs
========================= ========================================================================
off                       none
opportunistic             every pair ``p`` whose slot ``p`` is issued and whose slot ``p + H`` is a
                          NOP or not issued
mandatory                 every pair whose slot in the group is issued: slot ``p`` in a first
                          group, slot ``p + H`` in a second group or in a bundle entered at
                          slot ``H`` or later
dedicated scheme          every pair ``p`` whose slot ``p`` is issued
========================= ========================================================================

Phase table
~~~~~~~~~~~

The phase table of the paired scheme holds ``PHASE_ENTRIES`` entries (8 to 64 by build). Each
entry has a start address, an end address, a valid bit and a mode, programmed through the
registers ``PH_START(n)``, ``PH_END(n)`` and ``PH_CTRL(n)`` of the interface guide. Start and
end are bundle aligned. After reset every entry is invalid, so every bundle takes ``CFG_MODE``.

The mode of a bundle is looked up from its bundle PC, the address of its slot 0, so a bundle
entered in its middle takes the same mode as one entered at slot 0. The lowest-numbered valid
entry with ``start <= PC < end`` decides, and an entry whose start is not below its end holds
no PC. A bundle that no valid entry holds takes ``CFG_MODE``. Mode value 3 acts as mandatory,
as in ``CFG_MODE``.

The lookup is split over the two fetch stages. F1 compares every entry's range with the bundle
PC and reduces each group of eight entries to its lowest match, and it samples ``CFG_MODE``. F2
selects the lowest group with a match, or ``CFG_MODE`` when none matches. The F1 results are
registered with a parity bit, and a parity error there gives mandatory mode. The mode then
travels with the bundle, covered by its own parity bit, into both steering copies in D. A bundle whose mode parity
is wrong in D runs in mandatory mode. Both groups of a split bundle run in the mode of the
first group. A bundle that is flushed and fetched again, for a replay or after serialization,
is looked up again.

Every entry is held in three copies behind a bitwise voter, and the lookup and the register
reads see the vote. Each copy is loaded from the vote, or from a write, at every clock edge, so
an upset in one copy changes neither a lookup nor a read, and the next edge rewrites it. An
entry whose copies disagree is reported to the safety manager once, as a phase-table syndrome
(cause 8), in the cycle after the disagreement appears.

Table writes
~~~~~~~~~~~~

A write to ``PH_START(n)``, ``PH_END(n)``, ``PH_CTRL(n)`` or ``CFG_MODE`` takes effect at the
clock edge that ends its transfer. The configuration port takes the write's address, data and
strobes into a register in the setup phase, and the table decodes the write from that register
in the access phase, so the timing of the write is that of the bus transfer. Every bundle that enters F1 after that edge is looked up in
the new table. A bundle fetched before that edge keeps the mode it was looked up with until it
commits, unless it is flushed and fetched again.

An entry changes one register at a time, so between the writes to its start, end and control
it can hold a range that you did not intend. To move a valid entry, clear its valid bit first,
write the range, and write the control register with the valid bit and the mode last.

A store from the core through the local register window writes its register from the window
queue after its bundle commits, so the bundles that follow it are normally fetched before the
table changes.
To make a store apply from a known bundle, place a serializing operation (FENCE, FENCE.I or a
CSR access) in the bundle directly after the store's bundle. The serializing bundle waits in D
until the store buffer and the window queue are empty, and the bundles after it are fetched
again once it commits. The result is exact:

* the store's bundle and the serializing bundle run in the mode they had before the store,
* every bundle after the serializing bundle is looked up in the new table.

When other bundles stand between the store's bundle and the serializing bundle, each of them
takes either the old or the new mode, depending on timing. A serializing operation in the
store's own bundle does not order the write, because its bundle does not wait for its own
store.

Re-pairing
~~~~~~~~~~

A pair that is marked permanently faulty (see "Retry counting") executes nothing. In the paired
scheme its slots are re-paired onto substitute healthy pairs that have the units they need. Two
static tables, the slot-to-pair map for mandatory mode and the slot-to-lane map for off and
opportunistic modes, give the pair or lane of every slot. With no faulty pair both maps are the
identity: slot ``s`` runs on pair ``s mod H`` in mandatory mode and on lane ``s`` otherwise.

A slot whose own pair is healthy keeps it. Any other slot takes a substitute as follows:

* The candidates are the healthy pairs, or the lanes of healthy pairs, that have every unit
  the slot may need. A memory slot needs a main lane with a DTCM port (lanes 0 and 1, lane 0
  alone in the 2-slot build), a multiply slot needs a multiply-accumulate unit (pairs 0 and 1,
  pair 0 in the 2-slot build), and any other slot can run anywhere.
* A slot below ``H`` takes the highest-numbered candidate and a slot from ``H`` on the lowest,
  so that the substitutes of the two halves fall on lanes the other half leaves free.

Groups are then contiguous slot ranges that start at the resume slot. A group ends before the
first live slot whose mapped pair (mandatory mode) or lane (off and opportunistic modes) is
already used by a live slot of the group, and the next group starts at that slot. In mandatory
mode a group that starts below ``H`` also ends before slot ``H`` when any slot from ``H`` on is
live, which is the healthy split described above. With the identity maps this scan gives
exactly the groups of "Checking modes and issue groups", so slots always commit in order and a
bundle that does not split costs no cycle. In opportunistic mode the shadow lane of every pair
whose main lane runs a slot and whose shadow lane is free copies that slot, and the pair is
checked. D finds the end of a group from a collision matrix that is precomputed with the maps,
so the scan has no serial chain.

A re-paired slot can run on a lower lane than an earlier slot of its group, while the register
and accumulator files give the higher write port priority. The commit gate therefore drops
every GPR or accumulator write of a group that a higher slot of the same group overwrites.

Both steering copies hold their own maps and collision matrices and compute every group on
their own. The tables are reloaded from a constant table indexed by the faulty-pair vector,
over two cycles, after a reset, whenever the vector changes and on every withhold (which also
scrubs a flipped table bit). D issues nothing while either copy is reloading. Because a pair
is only marked in a withhold, which flushes D, no bundle is ever steered with two different
maps.

The table below gives the number of groups of a bundle whose eight slots are all live, in the
large build with one faulty pair.

============ ======================== ========================= ======================
Faulty pair  Slot-to-pair substitutes Slot-to-lane substitutes  Groups (mand, off/opp)
============ ======================== ========================= ======================
none         identity                 identity                  2, 1
0            0 to 1, 4 to 1           0 to 1, 4 to 1            4, 3
1            1 to 0, 5 to 0           1 to 0, 5 to 0            4, 3
2            2 to 3, 6 to 0           2 to 7, 6 to 0            4, 2
3            3 to 2, 7 to 0           3 to 6, 7 to 0            4, 2
============ ======================== ========================= ======================

When no healthy pair can run an operation class, which is when pairs 0 and 1 are both faulty
(pair 0 in the 2-slot build), the core raises the fatal fault and halts: D issues nothing more.
The dedicated scheme does not re-pair, and a faulty pair there raises the fatal fault and halts
the core at once.

Checker, commit gate and replay
-------------------------------

Checker
~~~~~~~

Each lane delivers a record to CK. The checker compares the two records of every checked pair
and registers one mismatch bit and a field mask per pair. The mask has one bit per field.

==== =========== ===============================================================================
Bit  Field       Compared contents
==== =========== ===============================================================================
0    valid       valid, role and operation
1    slot        slot number
2    group       group record (bundle PC, first and last slot, next resume PC, mode, split)
3    result      result
4    dest        destination register and GPR write enable
5    acc         accumulator result, index and write enable
6    mem_en      load and store enables
7    mem_addr    load or store address and size
8    st_data     store data and byte strobes
9    branch      branch taken and target
10   csr         CSR write enable, address and data
11   exc         exception valid, cause and value
==== =========== ===============================================================================

A pair is compared when either lane claims it is checked or when the two lanes form a
main-shadow pair, so a flip of one role or checked bit shows as a mismatch of field 0 instead
of turning the check off. Results bound for the GPRs, the accumulators and the store buffer
are SECDED encoded in CK, so a flip between CK and the storage becomes a correctable error.
The GPR and accumulator write ports correct the codeword they are given before it is stored,
so a flip in the WB register reaches the register file clean. Each write port carries an
armed bit beside its enable. Armed is the enable without the group's commit decision, and a
committing group enables exactly its armed ports. The files pick the row and the data of a
write from the armed bits and take only the row strobe from the enables. A consumer that took the flipped
value through the WB bypass mismatches its shadow and replays once, and the replay reads a
clean word. The commit record shows the corrected value.

Only the main lane's store data and strobes are kept in WB, because the store buffer already
holds its own SECDED copy from EX2. The store data is held as a SECDED codeword and corrected
on its way out of the checker, and the strobes are held in three copies with a voter, so a
flip in WB reaches neither a window store nor the commit record.

The WB register also holds the group's valid bit in three copies with a voter, beside each
lane's own valid bit. A lane's valid bit counts, for the gate and for the WB bypass, only while
the voted bit is set. One flip therefore cannot make a group out of an empty WB stage, and a
lane whose bit drops out of a real group still makes the gate withhold it (cause 3).

The CK stage's group valid bit is held the same way, in three copies with a voter, and is
set when EX2 moves a group with any valid lane into CK. For the checker, the gate and the
self-test, a lane's CK valid bit counts only while the voted bit is set. A flip of one lane's
CK valid bit in an empty CK stage therefore withholds nothing and leaves a divide waiting in
EX2 alone. The lanes' CK bypass and the RR interlocks still read the lanes' own bits, so such
a flip can hand a stale CK result to one lane of a younger group. Its partner lane does not
take it, the pair disagrees, and that group is withheld when it reaches WB.

Commit gate
~~~~~~~~~~~

The commit gate in WB commits a group only when all five conditions hold:

1. Every checked pair had a clean registered verdict.
2. No operand of the group carried a correctable ECC error, and no load read an uncorrectable
   DTCM word. The second part does not apply to the replay of a withheld group (see "DTCM
   banks").
3. The main and shadow copies of the write controls agree in this cycle. The write controls
   are the destination and its write enables, the load and store enables, the load or store
   address and size, branch taken and target, the CSR write, the exception, the
   uncorrectable-operand flag and the group record.
   The gate also recomputes the registered verdict and requires it to agree.
4. The group's bundle PC and first slot equal the architectural resume PC.
5. Every required pair of the group was compared, and both steering copies give the same mode
   and the same required pairs.

The gate also compares the hardware-loop state each group carries with the triplicated
committed loop state and withholds the group when they differ (see "Hardware loops"). The
cause reported is 3, as for the write controls.

When a condition fails, the gate withholds every write of the group in that cycle and reports
the first failing cause in this order: 1 mismatch, 2 ECC, 3 write controls (conditions 3 and
5), 4 resume PC. An uncorrectable operand error that both lanes of a checked pair report does
not withhold the group. It raises a machine check on the lowest slot that read the operand.
When only one lane of a checked pair reports it, the flag is taken for an upset and the group
is withheld (cause 3), so one flip of the flag never raises the fatal fault.

An idle lane carries slot 0 and no operation, and no pair compares it. In a mandatory group
(and in every group of the dedicated scheme) the gate therefore also withholds the group, with
cause 3, when a lane that is not idle sits outside the required pairs. In every mode it does so
when a main lane's slot lies outside the group's slots, when two main lanes hold the same slot,
and when a main lane carries no operation (``OP_NONE``) without an exception. Only an illegal
operation reaches WB as ``OP_NONE``, and it always carries its exception. A flip of an idle
lane's role between D and WB thus cannot commit a slot twice, outside its group or as an empty
slot that counts in ``minstret``.

Commit is slot precise. A group whose slot ``j`` raises an exception commits its slots before
``j`` and none from ``j`` on. The architectural resume PC is the address of the next slot to
commit. It is held in three copies with a voter, and it advances only from the agreed next
resume PC: to the next group, the next bundle, a branch target, a loop start or a trap
vector. A device load that could not issue in its pass stops the group in the same way, but
the resume PC moves to the load's slot and fetch restarts there instead of at a trap vector
(see "Device accesses").

Rollback
~~~~~~~~

On a withheld group the rollback controller does all of the following:

* It flushes every younger group in F1 to CK.
* It removes every uncommitted store-buffer entry.
* It lets the register file rewrite, with corrected values, every entry that a read found with
  a correctable error. The file marks an entry when the flagged operand enters EX1, so the
  rewrite is done before the replay reads it. A read that is killed or held in RR marks
  nothing, because the read that finally takes the operand into EX1 must still find the error
  and carry its flag to the gate.
* It lets the TCMs correct every word that a load or fetch found with a correctable error
  (see "Memory corrections").
* It redirects fetch to the resume PC. When the cause is a mismatch or an ECC error, the
  registered CK verdict redirects fetch in the cycle the group reaches WB. Every other cause
  redirects one cycle later.

The replayed bundle issues only the slots from the resume PC on. Exceptions, interrupts,
serialization and debug entry use the same flush and redirect path. A branch mispredict uses
its own redirect from EX1 and flushes only the stages behind the branch's group.

Replay timing
~~~~~~~~~~~~~

When the checker registers a mismatch in CK in cycle ``t``, the replayed bundle is in F1 in
cycle ``t + 1`` and its first group commits in cycle ``t + 8``. A withhold that only WB sees
(write controls or resume PC) redirects one cycle later and commits in cycle ``t + 9``. Both
meet the target of at most 10 cycles from mismatch to commit for ITCM code.

The replay window lasts from the withhold until the replayed group leaves EX1. In the window
no DMA transfer is granted and no scrub starts, other than the rollback's own corrections, so
nothing delays the refetch or the replayed loads. Store-buffer drains go on in the window,
read-modify-writes included. A load is granted over a bank that a read-modify-write holds, and
only the write cycle of that read-modify-write takes the bank from it, so a drain delays a
replayed load by one cycle at most. A replayed bundle that serializes, or whose store finds the
buffer full, waits in D until the buffer has drained, so a hold on the drain would only
lengthen that wait. A second upset during a replay replays again.

Retry counting
~~~~~~~~~~~~~~

The rollback record holds the resume PC in SECDED form, the cause, a count of consecutive
replays of the same resume PC and a count per pair of consecutive mismatches there. A commit
clears the counts, and a withhold in which a pair does not mismatch clears that pair's count.
The counts saturate at 15. The cause, the counts, the faulty-pair vector and the fatal flag are
held in three copies with a voter.

Two limits act on the counts. Both are four bits wide, and a limit of zero turns its rule off.

=================== ===== ==============================================================
Limit               Reset Rule
=================== ===== ==============================================================
``PAIR_FAIL_LIMIT`` 3     A pair whose count reaches the limit in a withhold is marked
                          permanently faulty by that withhold, and re-paired.
``REPLAY_LIMIT``    8     A withhold that brings the replay count to the limit raises
                          the fatal fault.
=================== ===== ==============================================================

A marked pair stays faulty until the core reset and is reported on ``fault_pairs_o``. The
fatal fault is also raised by a machine check, an uncorrectable store-buffer entry and an
operation class left without a healthy pair, and it holds until the core reset. Only the last
of these halts the core. Both limits are programmed in ``SAFE_LIMITS`` of the safety manager.

Divider reuse
~~~~~~~~~~~~~

Each engine of a multiply lane keeps the result of its last compared divide with its tag, in
SECDED form, whether or not the pair agreed. The result is kept in the cycle of the compare, so
an upset of the engine after the compare reaches only the CK record. Only a later divide on the
same engine replaces the kept result, which cannot happen before the bundle has committed, been
withheld or been replaced by an interrupt entry or a halt. A withhold marks every kept result as
reusable, and a result kept in the cycle of a withhold is reusable at once. An interrupt entry or
a halt marks the kept results of each lane as reusable by that lane alone, also a result kept in
the cycle of the entry, because each lane of a checked pair must bring its own result to the
compare. Marking a pair faulty discards the kept results of both its lanes.

A divide whose operation and operands equal those of a reusable kept result takes that result
instead of dividing. The bundle PC and slot of the tag take no part in the look-up, because the
quotient does not depend on them, so a replay after an upset of the slot address that reached
both lanes alike still finds the result. The operation is read from the corrected slot
codeword of the kept tag. The lane looks at its own two engines first and then at the two
engines of its partner lane. Its group stays two cycles in EX2, one for the kept result and one
for the compare.
Under a single upset the partner's kept result is the one computed from the correct operands,
so a divide replayed after an operand, decode or steering upset in one lane takes it from the
partner and never recomputes. The tag compare uses codewords, so a flip in a kept tag only
makes the lane take the partner's result or recompute, and the kept result is corrected when
it is used. The look-up uses the operands as they reach EX1, uncorrected, so a replay that reads
a word with a correctable error again divides again. Because the look-up holds the operation,
a bundle ``{div, rem}`` of the same operands replayed from the ``rem`` slot divides again
instead of taking the quotient.

Exceptions and traps
--------------------

Exceptions are slot precise. When slot ``j`` of a group raises an exception, the slots of the
group before ``j`` commit and ``j`` and every later slot do not. The core then traps:

* ``mepc`` receives the address of slot ``j`` (bundle PC + 4j).
* ``mcause`` receives the cause, ``mtval`` the value from the table below.
* ``mstatus.MPIE`` receives ``mstatus.MIE`` and ``mstatus.MIE`` is cleared.
* ``mstatus.MPP`` receives the privilege level of the trapping code (0 user, 3 machine), and
  the core enters machine mode.
* Execution continues at ``mtvec`` with the low bits cleared to the bundle alignment.

MRET continues at ``mepc``, sets ``mstatus.MIE`` from ``mstatus.MPIE``, sets ``MPIE``, enters
the privilege level held in ``mstatus.MPP`` and then sets ``MPP`` to 0 (user). MRET in user mode
is an illegal instruction.
Because ``mepc`` may point inside a bundle, a handler that returns to ``mepc`` re-executes the
faulting slot and the rest of its bundle, and a handler that returns to ``mepc + 4`` skips it.

===== ================================== =================================================
Cause Exception                          mtval
===== ================================== =================================================
0     instruction address misaligned     branch or jump target
1     instruction access fault           address of the slot
2     illegal instruction                the instruction word
3     breakpoint (EBREAK)                0
4     load address misaligned            the address
5     load access fault                  the address
6     store address misaligned           the address
7     store access fault                 the address
8     environment call from U-mode       0
11    environment call from M-mode       0
24    machine check (uncorrectable GPR   0
      or accumulator error)
===== ================================== =================================================

An uncorrectable ITCM error is an instruction access fault on that slot, and a DTCM word that a
load reads uncorrectable again in the replay of its group is a load access fault. A window access to an offset that no register
decodes, or a window store to a read-only register, is a load or store access fault (see
"Window access faults"). A machine check also raises the fatal fault
output. ECALL raises cause 8 in user mode and cause 11 in machine mode. An illegal MRET has
the MRET word (``0x30200073``) as ``mtval``.

Interrupts
~~~~~~~~~~

The interrupt controller has 64 sources (``irq_i``). Each source has an enable, a pending bit,
a trigger type (level or rising edge) and a 4-bit priority, all in the configuration registers
IRQ_* of the interface guide. The inputs are sampled at every rising edge of ``clk_i``. A level
source is pending while its sampled input is high. An edge source becomes pending when its input
is sampled high after it was sampled low, and it stays pending until its interrupt is entered or
software writes 1 to its bit of IRQ_PENDING. A rising edge in the cycle of such a clear sets the
bit again. A level-triggered source holds no edge pending bit, so a source that is switched to
edge triggering starts not pending.

Among the sources that are enabled and pending and have a priority above 0, the one with the
highest priority wins, and on a tie the lowest source number wins. The winner is requested when
its priority is above the current interrupt level (``mintlevel`` bits 3:0), and ``mip.MEIP``
shows the request. A request is entered when ``mstatus.MIE`` and ``mie.MEIE`` are both set.
Priority 0 is therefore never taken.

The selection is pipelined in three registered steps: the winner of each group of eight
sources, the winner of the eight groups, and the compare with the level. A change of an input,
a register or the level is seen by the request three cycles later. Each entry empties the
three steps, so no request is made in the three cycles after an entry. The register state is
held in three copies with a voter, and the selection runs twice on separate flops. A request is
made only when both selections agree, so a flip in one of them delays the request by a cycle
instead of entering the wrong source.

An interrupt is entered only at a bundle boundary, that is when the resume PC is the first slot
of a bundle and the group in WB is that bundle's first group and would commit. Unless the divide
rule below lets it through, that group does not commit, and the interrupt is entered in its
place. An interrupt is therefore never entered between the groups of a split bundle, and after a
resume inside a bundle (a branch target, MRET target or trap return that is not bundle aligned)
it waits until that bundle has ended. After a withheld group no interrupt is entered until a
group has committed, so the replay commits first.

A first group that holds a divide which commits with it is not replaced by a waiting entry
while the commit gate's let-through flag is clear. Such a group commits with the rest of its
bundle, and the gate sets the flag as it lets the group through. While the flag is set, the
entry takes the place of the first group at the next bundle boundary, whatever that group holds.
The divide that an entry waited for therefore commits, whatever the handler runs, and the
let-through delays an entry by one bundle at most. A replay or a device-load hold before it can
delay the entry by one more bundle, as for any other group.

The divide commits when no slot of its group up to its own raises an exception, holds a retried
device or window load, reads an uncorrectable operand or holds an MRET in user mode. A device
load that gives way to the waiting entry is retried, so a divide behind it does not commit and
its group is replaced. The load gives way only while it waits to issue, so whether the entry
replaces such a group does not depend on how long its divide takes.

The flag is cleared by an interrupt entry, and by a group that commits at a bundle boundary
while no request is made or ``mstatus.MIE`` or ``mie.MEIE`` is clear. A halt, a replay or a
device-load hold leaves the flag as it is. A self-test group is never let through and leaves the
flag as it is too. The flag is held in three copies with a voter.

On entry the core does all of the following:

* ``mepc`` receives the resume PC, which is the bundle PC of the group that did not commit.
* ``mcause`` receives ``0x8000_0000 + 16 + source`` and ``mtval`` receives 0.
* ``mstatus`` and the privilege level change as for an exception.
* The current interrupt level is copied into the saved level (``mintlevel`` bits 7:4) and then
  set to the source's priority.
* Execution continues at the ``mtvec`` base plus the source number times the bundle size, so
  source 0 enters at the exception entry and its handler tells the two apart by ``mcause``
  bit 31.

An exception entry also copies the current level into the saved level and leaves the current
level unchanged. MRET copies the saved level into the current level. A handler that sets
``mstatus.MIE`` again to let a higher priority interrupt nest must first save ``mepc``,
``mstatus`` and ``mintlevel``, because the nested entry overwrites them, and restore them before
its MRET.

The interrupt latency is counted from the cycle in which a source's input is first high. When a
bundle's first group reaches WB at a bundle boundary in every cycle, the entry happens 4 cycles
later, and the first bundle of the handler commits 8 cycles after the entry, for ITCM code. The
entry waits for the next bundle boundary while a group is held (a divide, a load behind a
partial store), while a split bundle completes, while a serializing operation refills the
pipeline, and while a replay completes. A first group that goes ahead of the entry with its
divide adds one bundle. The controller's part of this latency is measured by
``make test-unit-irq`` (4 cycles to the request) and the whole path by
``make test-unit-irqcore``, which raises an edge source 60 times at random points of a loop of
split and single-group bundles in mandatory mode and measured 4 to 5 cycles to the entry and 8
cycles from the entry to the commit of the handler's first bundle.

Source 63 is shared by ``irq_i[63]`` and the core's bus-error flag. The flag is set at the end
of the cycle in which a device store completes with an error response, or is completed with an
error by a bus reset alone (see "Device accesses"). While the flag is set, source 63 reads
pending in IRQ_PENDING1 bit 31 and competes with its own enable and priority, whatever its
trigger type. An entry does not clear the flag. Software clears it by writing 1 to bit 31 of
IRQ_PENDING1, which also clears a pending edge of ``irq_i[63]``. A bus error in the cycle of the
clear sets the flag again. The flag is held in three copies with a voter and is reset by the
core reset. A handler tells a bus error from an ``irq_i[63]`` event by the syndrome that the
safety manager recorded.

Once the request of a device load has been issued on the bus, interrupts and debug halts are
held off until the load's slot has committed, and the held response is kept through any replay
in between (see "Device accesses"). A waiting interrupt wins over a device load that has not yet
been issued: the load stays off the bus and the interrupt is entered in place of its bundle, so
the load reads the device only when the bundle runs again after MRET. When the load's group is a
first group that goes ahead of the entry because of a divide in an earlier slot, the slots before
the load commit, and the load issues when the rest of its bundle is fetched again, ahead of the
entry.

WFI acts as a NOP.

Debug
~~~~~

The debug port is an APB slave in its own reset domain. It offers these functions:

* halt, which stops the core at the next bundle boundary,
* resume,
* single step, which runs one bundle and halts again,
* halt-on-reset, which halts the core before the first bundle after a core reset,
* four breakpoints, each matching one bundle PC and halting before that bundle,
* register commands, which read and write GPRs, accumulators, CSRs and the PC while halted,
* EBREAK entry, which makes EBREAK halt the core instead of raising a breakpoint exception.

A halt is taken at a bundle boundary and takes priority over an interrupt. The group that would
start the bundle is not committed, every younger group is flushed, and decode issues nothing
until the core resumes. While halted the pipeline is empty, and the store buffer drains
its committed stores. A resume flushes fetch and refetches from the resume PC, so a PC, CSR or
register written while halted is seen by the first bundle. The debug registers, the halt and
step flags and the command registers are held in three copies with a voter, in the debug reset
domain. The interface guide gives the register map and the command rules.

A halt request, the halt at the end of a single step and a breakpoint all reach the commit gate
as one halt request, so each follows the boundary rules of an interrupt, with one difference. A
halt also replaces a first group whose divide commits with it, so a step runs exactly one bundle
and a breakpoint halts before its own bundle. The other rules apply as follows:

* Between the two groups of a split bundle, the halt waits until the second group has
  committed. A step counts the whole bundle.
* A group that the commit gate withholds is replayed before any halt. A halt request or the
  halt of a step is then taken at the bundle boundary after the replayed bundle, so a step
  whose halt meets a withheld group also runs that group's bundle. A breakpoint
  on the bundle of a withheld group does not halt there, because the replay commits that bundle
  and the resume PC has passed the breakpoint by the time the halt could be taken.
* Once a device load's request has been issued, the halt waits until the load's bundle has
  committed. A halt wins over a device load that has not yet been issued, so a step halts
  before the next bundle with that bundle's device load still off the bus.

Register commands are not bound by the mode in which the core halted. A CSR command follows the
machine-mode rules of the CSR instructions also when the core halted in user mode, so it reads
and writes every CSR that exists, and only a write to a read-only CSR or an access to a CSR
that does not exist is an error.

With EBREAK entry set, an EBREAK that would raise a breakpoint exception halts the core
instead. The slots before it commit, and the EBREAK and the slots after it do not. No trap is
taken, so ``mepc``, ``mcause``, ``mtval``, ``mstatus`` and the mode are left as they were, and
``minstret`` counts the committed slots only. The halt shows halted with cause 4, and the
resume PC (DBG_PC) is the address of the EBREAK's own slot. A resume that does not write DBG_PC
runs the EBREAK again, which halts again while EBREAK entry is set. An EBREAK in the second
group of a split bundle halts after the first group has committed, at a resume PC inside the
bundle, and the resume enters the bundle at the EBREAK's slot. An EBREAK reached during a single
step halts with cause 4. A group that holds an EBREAK and is withheld is replayed first, and the
replay halts.

Privilege and memory protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core has machine and user modes and leaves reset in machine mode. MRET enters the mode held
in ``mstatus.MPP``, and a trap always enters machine mode (see "Exceptions and traps"). In user
mode every CSR access is an illegal instruction, and so is MRET. LPSETUP is legal in user mode.
The privilege level is held in
three copies with a voter, like the CSRs.

The MPU has 8 regions, each with a base, an inclusive limit and read, write, execute, user and
lock fields (CSRs ``mpubase``, ``mpulimit`` and ``mpucfg``). Regions hold whole bundles on
every build, so a region of the 8-slot builds covers 32-byte steps, the 4-slot build 16-byte
steps and the 2-slot builds 8-byte steps. The base and the limit are both held as bundle
addresses with the bits below the bundle size read as 0, and a region holds every bundle from
the base bundle to the limit bundle, the limit bundle included. A region whose limit is below
its base holds nothing. The lowest-numbered region that holds the address decides:

* In user mode an access is allowed only when a region holds the address, its user field is
  set and it grants the access (execute for a fetch, read for a load, write for a store).
* In machine mode an access is allowed unless the deciding region is locked and does not grant
  the access.

Once its lock bit is set, a region ignores every write to its base, limit and fields, the lock
bit included, until the core reset. The other regions of the same ``mpucfg`` word can still be
written. After reset every base, limit and field is 0, so each region holds the first bundle
of the address space without a field. Machine mode may then access every address and user mode
none.

A fetch is checked in F1 at the fetch address, which is the address of the first slot that
issues from the bundle. Because a region holds whole bundles, that check decides for every slot
that issues from the bundle. A denied fetch is an instruction access fault on that slot
(``mtval`` is the slot address), and fetch stops until it is redirected, as for a fetch from an
address that holds no code. A denied fetch never starts a refill. A denied fetch from the ITCM
still reads the bundle, so the MPU check stays out of the ITCM address path, and the word it
reads is dropped. A load or store is checked in EX1 at its address in the main and in the
shadow lane, each with its own check, and a denied access is a load or store access fault on
that slot with the address in ``mtval``. The data check compares the base register and the
offset with each region's base and with the last byte of its limit bundle, beside the address
add, and the carry of the add tells whether the address wrapped. A fetch is compared at its
bundle address. The regions are held in three copies with a voter, like the CSRs. A write to
the MPU CSRs serializes, so the bundles after it are fetched and checked with the new regions.

Control and status registers
----------------------------

========== ============ =========================================================== ========
Address    Name         Contents                                                    Access
========== ============ =========================================================== ========
``0x300``  mstatus      MIE (bit 3), MPIE (bit 7), MPP (bits 12:11)                 RW
``0x301``  misa         ``0x40801100`` (RV32, I, M, non-standard extensions)        RO
``0x304``  mie          MEIE (bit 11), external interrupt enable                    RW
``0x305``  mtvec        trap base, low bits read as zero to the bundle alignment    RW
``0x340``  mscratch     scratch                                                     RW
``0x341``  mepc         exception PC, bits 1:0 read as zero                         RW
``0x342``  mcause       cause, every bit writable                                   RW
``0x343``  mtval        trap value                                                  RW
``0x344``  mip          MEIP (bit 11), an interrupt is requested above the level     RO
``0xB00``  mcycle       cycle count, low word                                       RW
``0xB02``  minstret     committed operations, low word                              RW
``0xB80``  mcycleh      cycle count, high word                                      RW
``0xB82``  minstreth    committed operations, high word                             RW
``0xF11``  mvendorid    0                                                           RO
``0xF12``  marchid      0                                                           RO
``0xF13``  mimpid       0                                                           RO
``0xF14``  mhartid      0                                                           RO
========== ============ =========================================================== ========

An access to an address not in the table, or a write to a read-only register, is an illegal
instruction, and so is every CSR access in user mode. Every writable field resets to 0, except
``mstatus.MPP``, which resets to 3. ``MPP`` holds only 0 and 3: a write of 3 stores 3 and any
other value stores 0. Read-only registers (``misa`` and the identity registers) hold their
fixed values.

A CSRRS or CSRRC whose rs1 is ``x0``, and a CSRRSI or CSRRCI whose immediate is 0, does not
write, so it is legal on a read-only register. A CSRRW or CSRRWI always writes, so on a
read-only register it is an illegal instruction even with rd ``x0``.

``minstret`` counts committed operations. NOP slots and slots that are not issued are not
operations, and a slot that traps does not count. A read of ``minstret`` or ``minstreth``
returns that word of the operations committed before it in program order, so the earlier slots
of its own bundle are counted, carry included, as if the slots ran one after the other. A write
to ``minstret`` or ``minstreth`` replaces that word of the count, and the writing bundle's own
operations are not added.
``mcycle`` counts every clock cycle after the core reset, and a write to one of its words sets
that word in the cycle after the bundle commits, so the first cycle after the commit still
counts the old value up.

Every writable CSR field, the counters included, is held in three copies. A read returns the
bitwise majority of the copies, and every copy is loaded with the next value computed from the
majority in every cycle. A flip in one copy is therefore never seen by software or by the trap
logic, and it is overwritten at the next clock edge.

The CSR writes, trap entries, MRETs and retired-operation counts of WB are taken into a
triplicated register and applied to the CSRs in the next cycle. No bundle can see the delay,
because CSR accesses, traps and MRET all flush the bundles behind them, and a read of
``minstret`` or ``minstreth`` includes the count still held in that register. Fetch restarts in
that next cycle, so the MPU's fetch check takes the regions and the privilege level as that
cycle's update leaves them, and fetch sees a written ``lpstart``, ``lpend`` or ``lpcount`` at
once.

The CSRs below belong to the interrupt controller, the MPU and the hardware loops.

================ =============== ==============================================================
Address          Name            Contents
================ =============== ==============================================================
``0x7C0``        mintlevel       current interrupt level (bits 3:0), saved level (bits 7:4),
                                 see "Interrupts"
``0x7C4``        lpstart0, 1     hardware-loop start (``0x7C4`` and ``0x7C5``), bits 1:0 read 0
``0x7C6``        lpend0, 1       hardware-loop end (``0x7C6`` and ``0x7C7``), bits 1:0 read 0
``0x7C8``        lpcount0, 1     hardware-loop count (``0x7C8`` and ``0x7C9``)
``0x7D0``        mpubase0 to 7   MPU region base (``0x7D0`` to ``0x7D7``). The bits below the
                                 bundle size read 0 (bits 4:0 on the 8-slot builds, 3:0 on the
                                 4-slot build, 2:0 on the 2-slot builds).
``0x7D8``        mpulimit0 to 7  MPU region limit, the last bundle held (``0x7D8`` to ``0x7DF``).
                                 The bits below the bundle size read 0, as for the base.
``0x7E0``        mpucfg0, 1      MPU fields, 8 bits per region, regions 0 to 3 in
                                 ``mpucfg0``: read (bit 0), write (1), execute (2),
                                 user (3), lock (7). Regions 4 to 7 are in ``mpucfg1``
                                 (``0x7E1``). Bits 6:4 of each byte read 0.
================ =============== ==============================================================

Memory system
-------------

Address map
~~~~~~~~~~~

================== ======================= ============================================
Region             Base                    Size
================== ======================= ============================================
ITCM               ``0x0000_0000``         ``ITCM_BYTES`` in a 1 MiB aperture
DTCM               ``0x0010_0000``         ``DTCM_BYTES`` in a 1 MiB aperture
Local registers    ``0x0020_0000``         64 KiB window onto the configuration registers
Device             every other address     AXI master
================== ======================= ============================================

Instructions are fetched from the ITCM and, through the I-cache, from device addresses. A fetch
from the rest of the ITCM aperture, from the DTCM aperture or from the local register window
raises an instruction access fault with ``mtval`` holding the PC. Loads and stores reach the
DTCM, the local register window and device addresses. A load or store to the ITCM or to the
part of an aperture beyond the TCM size raises a load or store access fault.

Local register window
~~~~~~~~~~~~~~~~~~~~~

The window maps its offsets ``0x000`` to ``0xFFF`` onto the configuration registers at the
same offsets, with the same effects as an APB access, the registers of the other units
included. Only aligned word loads and stores reach them. A narrower access, or an access to the
rest of the 64 KiB window, raises a load or store access fault.

A group with a window access waits in EX2 until every older group has committed and every
earlier window store has written its register. It then waits one more cycle, because the
safety manager takes a write to SAFE_CLEAR one cycle after the write, so a window load always
sees the stores before it in program order and their effects. In mandatory mode the queue
stays busy after its last write for one step (see "Cycle-count rules") per step skipped from the
cycle before a window store commits until that write, and for one more step when the store sits
in the first group of a split bundle, because off mode commits it with the whole bundle. A window
access or a serializing bundle behind the store therefore waits as long as in off mode. Each
window access of the group
then uses the register port for one cycle. A load reads its register, and a store looks up its
register's decode without writing it. When both memory slots hold window accesses, slot 0 goes
first and slot 1 one cycle later. The word of a load reaches both lanes of the pair as a
codeword, like DTCM data.

A window load in slot 1 behind a window store in slot 0 of the same group does not read. It
leaves EX2 with the internal retry cause of a device load (see "Device accesses"), the commit
gate commits slot 0, and fetch resumes at the load's slot, so the load reads after the store
has written its register.

A window store never enters the store buffer. It writes its register when its slot commits,
through a two-entry queue that gives way to APB transfers, and a store in slot 1 writes after
the store in slot 0. Configuration registers have no read side effects, so a window load that
is replayed simply reads again.

Window access faults
^^^^^^^^^^^^^^^^^^^^

A window access that an APB transfer of the same direction would answer with ``PSLVERR``
raises an exception, with ``mtval`` holding the address:

* a load of an offset that no register decodes is a load access fault (cause 5),
* a store to an offset that no register decodes, or to a read-only register, is a store
  access fault (cause 7).

The decode is looked up in EX2, before the slot reaches the commit gate, so a faulting store
writes nothing and is never queued. The slots before it commit and the fault is taken at its
slot like any other exception. The offsets that no register decodes include the registers a
build leaves out, for example the phase table in the dedicated scheme. SAFE_CLEAR is write-only
and reads zero, so a load of it does not fault.

ITCM
~~~~

The ITCM is ``NUM_SLOTS`` word columns of 2048 x 39 macros, as many rows deep as its size
needs, so one access returns a whole bundle with its check bits. Instruction words keep their
check bits until D, where every word of the bundle is checked and decoded as fetched, NOPs
included, and each lane takes the check and the decode of its slot. A correctable error
withholds the group, so its corrected form is never decoded, and the word is corrected in the
ITCM in the cycle after D detects it.

The fetch fault flag of a bundle travels from F2 to D with an even parity bit that F2 takes
from a second copy of the flag. D checks the flag against it. A bundle whose flag fails the
check decodes as fetched, and every lane of its groups carries a correctable fetch error, so
the gate withholds the group and the bundle is fetched again. One flip of the flag in F2, in
the skid entries of fetch or D, or in D's bundle register therefore costs a replay and never
raises a false instruction access fault. The withhold records a syndrome with cause 9 (see
"Syndromes") rather than the correctable-ECC cause, and no ITCM word is corrected for it.

I-cache
~~~~~~~

The I-cache holds code from device addresses. It has 16 KiB in two ways of 128 sets, with
64-byte lines and one even parity bit per word. Each way stores its lines in a 256 x 256 macro
as two 32-byte entries, with the eight parity bits of each entry in flops beside the macro. The
tags of both ways share one 128 x 64 macro, each with its own even parity bit. The valid bits
are flops.

======================== =====================================================================
Address bits             Use
======================== =====================================================================
[31:13]                  tag
[12:6]                   set
[5]                      entry within the line
[4:2]                    word within the entry
======================== =====================================================================

F1 reads the tags of both ways and the addressed entry of both ways. F2 compares the tags with
the bundle's PC, checks the parity of both tags and of both entries, encodes the words of the
bundle in SECDED form and selects the way that hits. A hit therefore delivers one bundle per
cycle with the timing of the ITCM, and from D on a cached bundle is handled exactly as an
ITCM bundle. The MPU fetch check and the phase-table lookup take the fetch address in F1 in
the same way for both, and so does the BTB (see "Branches").

A way hits when it is valid, its tag has good parity and matches, and its entry has good
parity. A valid way whose tag fails parity, or whose tag matches while its entry fails parity,
is invalidated in that cycle. A check that invalidates a way counts once in
``CNT_ICACHE_PARITY``, and the bundle goes on as a miss unless the other way hits. On a hit and
on every kept refill the way is marked as the most recently used of its set.

On a miss the bundle is held back, the bundle fetched behind it is dropped, and fetch waits at
the missed PC. The refill goes to an invalid way (way 0 first), or else to the least recently
used way. It is released only when every bundle ahead of the missed one has left D, no branch
is left in RR or EX1, and no group that traps or serializes is left between RR and WB. D
counts as left from the cycle after its last bundle issued, when that bundle's groups are in
RR. A group that traps or serializes is one with a system operation or with an exception
raised by D, and it is recognized as it enters RR. It redirects fetch from WB, and the redirect drops the miss, so the refill never
reads a line off the program's path on its account. If an older branch flushes such a group
instead, the refill waits until the pipeline and the store buffer are empty. The missed bundle
is then the next one that D would take, and no older group can still send fetch elsewhere,
except through an exception raised in EX1 (a load or store access fault or a misaligned
access), an interrupt, a halt or a replay. Because the release follows D and the branches,
it falls at the same point of the bundle stream in every checking mode (see "Cycle-count
rules"). A redirect or FENCE.I before the release drops the miss and leaves the cache as it
was. A
released refill invalidates its way as its request goes out and reads the whole line as one
4-beat INCR burst on AXI ID 0. One refill is outstanding at a time, and no lookup is made from
the miss until the refill ends, so a redirect to cached code waits for it while ITCM code runs
on. Each beat's parity is taken as it arrives, and each entry is written after its second
beat. The last write sets the tag and the valid bit, and the missed PC is then fetched again.

==================================================== =========================================
Event                                                Cycle
==================================================== =========================================
F2 finds the miss                                    ``t``
refill released                                      ``s``, at least ``t``
refill request taken by the AXI master               ``s + 1``
``ARVALID`` high                                     ``s + 2`` at the earliest
first R beat                                         ``r``, at least ``s + 3``
bundle offered to D, beats back to back              ``r + 6``
==================================================== =========================================

With nothing ahead of the miss (``s = t``) and a memory that accepts the address at once and
returns the four beats back to back from the next cycle, the missed bundle reaches D 9 cycles
after the miss (``MISS_CYCLES`` in ``make test-unit-icache``). A beat gap, or a release
``n`` cycles after the miss, delays it by the same number of cycles.

An error response on any beat, or a burst that ends before its fourth beat, keeps the line
invalid and records its address. The missed bundle then reaches D as a precise instruction
access fault with ``mtval`` holding the PC, and fetch stops until it is redirected. The record
is cleared when it is used, by the next miss and by FENCE.I, so a later fetch of that line
tries the bus again. The I-cache does not see stores or DMA writes, so you must run FENCE.I
after you change code in external memory. FENCE.I clears every valid bit as it commits, and a
refill in flight at that moment completes on the bus but is not kept.

The refill state (line address, way, beat count, error and cancel flags), the error record and
the valid bits are held in three copies with a voter, because a flip in any of them could
place one line's words under another line's tag with good parity, or hide a fault. A single
flip in a stored tag, entry or parity bit fails parity, so it ends in a refetch and never in a
wrong bundle. F2 compares the tag with the PC that labels the bundle, so a flip of that PC also
moves the compare, and the commit gate's resume-PC check sees it. The LRU bits have one copy
each, because a flip in them only changes which way is refilled.

DTCM banks
~~~~~~~~~~

The DTCM has 8 banks interleaved on word address bits [4:2]. Each bank is a column of 2048 x 39
single-port macros. The check bits cover the word address as well as the data (see
"Error-correcting codes"), so a read of the wrong row shows as an uncorrectable error. The
macros have no write mask.

The bank word reaches both lanes of a pair as a codeword. Each lane of a memory pair has its
own load path behind the bank: its own EX1 and EX2 address, size and held-word registers, its
own store-buffer forwarding lookup and its own merge of the same bundle's slot-0 store, fed by
its own lane's address and store data. A flip in one of them therefore makes the pair
mismatch. When the shadow lane of slot 0 runs another slot (off and opportunistic mode), the
shadow load path takes slot 0's store from the main lane. Slot 0's store is unchecked in that
case anyway. Each lane checks its copy of the bank word against its own address beside its use,
as for register reads. A correctable error withholds the group and the rollback corrects the
word, so the replay reads it clean.

An uncorrectable word also withholds the group first, because an upset in the address path
(a bank's row address, its request or a lane's address register) reads another row, which the
address fold shows as an uncorrectable word. The lane raises its ECC flag together with an
internal exception cause for the read. The gate withholds a group with that flag like any
correctable error, and nothing is written back. In the replay of that group the gate takes the
same flag as a load access fault on the lowest slot that holds one, with the load's address in
``mtval``. A word that really holds two flipped bits therefore traps on its second read, and a
wrong-row read costs one replay. A load whose operand or store-buffer forwarding also carries
an error flag keeps the plain load access cause, so its group is withheld on every pass until
the flagged value is corrected.

A load asks for its bank in the cycle its group leaves EX1 and reads it once. A load that is
not granted then (another load of the group in the same bank, a bank held by a read-modify-write
or an awaited drain, an aged DMA request, or a skipped step) moves on with its group and waits
in EX2. It asks again on every step, and its word arrives in the cycle after the grant. A bank
conflict therefore costs one cycle per refused request, as a hold in EX1 would, but the pipeline
hold comes from a register and never from the bank grant. A load whose group is held in EX1
asks for its bank only when the group moves on.

While a load waits in EX2 after its read, every later write to that word (a drain, the write of
a read-modify-write or a scrub) is copied into the held load word, so the load returns the word
as it stands when its group leaves EX2. No write can then come between the value a load returns
and its use.

Store buffer
~~~~~~~~~~~~

Every store except a window store goes through a store buffer of at least 8 entries (16 as
built). A DTCM entry holds the word address with the byte strobes, and the data, each as a
(39,32) codeword. A device entry holds the byte address and the data as the same two
codewords. The pointers, the valid and committed bits, and each entry's kind (device or DTCM,
access size and privilege) are triplicated. Entries are handled as follows:

* They are allocated in program order in EX2. A full buffer stalls issue.
* The commit gate marks the entries of committed slots in WB.
* Committed entries leave in order. A DTCM entry becomes eligible to drain on the fourth step
  (see "Cycle-count rules") counted from the cycle its group leaves EX2, that cycle included
  when it is a step. For a group that does not wait in EX2 this is the fourth step after it
  left EX1. A device entry is eligible as soon as it is committed and goes to the AXI master
  (see "Device accesses").
* A rollback removes every entry that is not committed. Committed entries stay and drain.

An entry whose address codeword has a correctable error is corrected in place, and the head
leaves only with a clean address.

A load forwards from the youngest older DTCM entry that writes one of its bytes, when that
entry covers every byte the load reads. When that entry covers only part of them, the load
waits in EX2. The drains up to and including the awaited entry take the bank ahead of the
core's loads. Each drained word is copied into the waiting load's word as it is written, and
after the awaited drain the load forwards and merges as in its first cycle. Device entries are
never forwarded.

A load in slot 1 merges the same bundle's slot-0 store over the bank or forwarded data byte by
byte, with no stall.

Bank arbiter
~~~~~~~~~~~~

Each bank serves one request per cycle, in this order:

1. the remaining cycles of a read-modify-write or scrub in progress, which holds the bank for
   three cycles (read, merge or check, write) against every other write,
2. a drain that a waiting load awaits,
3. a DMA request that has waited 16 steps,
4. the core's loads, slot 0 before slot 1,
5. scrub writes,
6. store-buffer drains,
7. other DMA requests.

Sub-word stores and narrow DMA writes are atomic read-modify-writes in the bank. The bank is
reserved from the read to the write, the merged word is held as a codeword, and no other write
to the bank starts in between.

The state, bank and word address of the drain and scrub sequencers, the DTCM zeroing state and
the row of the last read in each RAM wrapper are each held in three copies with a voter, and
every copy is rewritten from the vote in each cycle it is not loaded. The merged and corrected
words they write are codewords with the address folded in.

Memory corrections
~~~~~~~~~~~~~~~~~~

Every TCM correction, the DTCM scrub as well as the ITCM fix, is an atomic read, correct and
write in the macro. It reads the word afresh and writes the corrected word only if the fresh
word still shows a correctable error, so a correction never undoes a newer write.

Device accesses
~~~~~~~~~~~~~~~

Every address outside the ITCM, the DTCM and the local register window is a device address on
the AXI master. Device loads and stores use ID 1 and are single beats of the access size. A
device load issues when all of these hold:

* its group is the oldest uncommitted group (no group in CK or WB),
* its shadow address and size equal the main lane's, where the slot is checked,
* no operand of the group carries an ECC flag,
* no older slot of the group raises an exception or holds a load or store,
* the store buffer is empty and every device store has its write response,
* where the group starts a bundle and is not the replay of a withheld group, no interrupt or
  debug halt is waiting.

Younger groups cannot have allocated entries while the load's group is in EX2, so the empty
buffer holds only older stores. The load waits in EX2 until the conditions hold and its response
returns. No store is ever forwarded to a device load.

A load that cannot issue in its pass leaves EX2 without a bus access, marked with an internal
cause that the checker compares like an exception. When an operand flag or a disagreeing
shadow address is the reason, the commit gate withholds the group and it replays. When an older
slot faults, the trap is taken at that slot. When an interrupt or halt waits, it is taken in
place of the group in WB, and the load issues when the bundle runs again. If the request has
gone by the time the group reaches WB, the group is treated like a retried load behind an older
access, described next. When an older slot of the group holds a store or
another load, the gate commits the slots before the load and fetches again from the load's slot,
where the load is now the first slot of its group. A slot-0 store followed by a slot-1 device load
therefore commits the store, drains it, and then issues the load. In the same way a device load
never issues in the pass of an older DTCM load of its group, so a DTCM ECC flag in an older slot
withholds or traps the group before the device is read. A FIFO load in the slot after a load
of a DTCM word with two flipped bits therefore pops the FIFO once, when it runs after the trap.

The response is held as a codeword, tagged with the load's slot address (bundle PC and slot) and
its address, and given to both lanes of the pair with each lane's own address folded into the
check bits, as for a DTCM word. A replay of the same uncommitted load reuses it when its group
is the oldest uncommitted group, both tags match and the two lanes' addresses agree. The next
pass of a loop over the load can reach EX2 with the same tags while the pass that read the bus
is still in CK or WB. It waits there until that pass has committed and then reads the bus
itself, so every committed device load is one bus read. A correctable error in the held word is corrected in
place, because every replay reads the same word. The two tags are held together in one (72,64)
codeword. A correctable error in it is corrected in place while the load waits one cycle in
EX2, so a flipped tag never sends the load to the bus a second time. The held response is
dropped when its slot commits, when a trap is taken and when its tag has an uncorrectable error.
An error response is a precise load access fault on the load's slot.

From the cycle the request is handed to the master until the held response is dropped,
interrupts and debug halts are held off (the commit gate's hold input), so an interrupt cannot
make the load's side effect happen twice.

Device stores are allocated in the store buffer in program order with the DTCM stores, marked
committed by the commit gate and removed by a rollback like them (see "Store buffer"). When a
committed device store reaches the head of the buffer and its fourth step, as a drain does, it
is corrected and handed to the master as a posted write in a step (see "Cycle-count rules"). Its
entry is freed in the cycle the master takes it. At most one device store is outstanding on the
bus, so a device store at the head waits for the write response of the one before it. Stores
therefore leave the core in program order, whether they go to the DTCM or to the bus. A DTCM
store younger than a device store may be written before that device store's write response
returns.

A device store's write response is imprecise. An error response (``SLVERR`` or ``DECERR``) sets
the bus-error flag of interrupt source 63 (see "Interrupts") and records a syndrome with
cause 6 in the safety manager, whose PC field holds the byte address of the store (see
"Syndromes"). A device store that has been handed to the master and has no response when the
bus reset is asserted alone is completed the same way. The address of the store on the bus is
kept as a (39,32) codeword for this record. A device entry whose address or data codeword is
uncorrectable is dropped without a bus access and is a fatal fault.

DMA through the AXI slave
~~~~~~~~~~~~~~~~~~~~~~~~~

The AXI slave turns every beat of a burst into one access of up to four words in one TCM. Its
write data is SECDED encoded as the beat is taken, and the words keep those check bits all the
way into the macros. For the DTCM the slave folds the word address of the burst into the check
bits at the same time, so a flip of a data bit on the way shows as an ECC error when the word
is read. A word whose strobes are all set is written at once. Any other word with a strobe set
is a read-modify-write, which reserves its bank (or holds the ITCM port) from the read to the
write. A word without strobes is not touched.

A DTCM beat covers four consecutive words, which sit in four different banks, and each word
takes its bank in the order of "Bank arbiter" with the age limit of 16 steps. An ITCM beat
covers one row of the ITCM (two rows in the paired 2-slot build, one after the other). The ITCM
port serves zeroing, ITCM corrections and fetch ahead of DMA. A DMA request that has waited 16
cycles goes ahead of fetch. In a replay window no DMA access is granted on either TCM. Only the
write of a read-modify-write that has already read its word goes on, ahead of fetch, so the
pair stays atomic and no correction starts between its read and its write.

A read beat returns the corrected words. A beat with an uncorrectable word answers ``SLVERR``.
A read-modify-write whose old word is uncorrectable leaves that word unchanged and answers
``SLVERR``.

A correctable error found by a DMA read is also corrected in the TCM. In the DTCM the read
hands the word address to the scrub sequencer, which corrects it as it does for a load (see
"Memory corrections"), but never inside a replay window. The report is dropped while the scrub
holds a load's word that has not started yet, and the next read of the word reports it again.
In the ITCM the beat queue runs a read-modify-write without strobes over the corrected words
between two beats, which reads them afresh under the port lock and writes them back corrected.
One read beat asks for one correction at a time, so the lowest corrected DTCM word of a beat is
reported, and an ITCM correction that is still waiting makes a later read skip its own.

Every field of the DMA path that selects a TCM word, a byte, a response ID or a last flag is
protected, so that a single upset in it never writes a good codeword to the wrong word, drops a
strobed byte, gives a wrong ``BID`` or ``RID``, moves ``RLAST`` or a write response, or leaves a
burst open:

=============================== ==================== =========================================
State                           Protection           Effect of an error
=============================== ==================== =========================================
Burst address, length, size,    three copies, voted  none
type, count, TCM, ID and
response of each open burst
Open-burst flags, flush flag    three copies, voted  none
Beat in the slave's queue (ID   three copies, voted  none
and last flag)
Beat in the slave's queue (TCM  parity               the beat answers ``SLVERR`` and writes
select, response)                                    nothing, with its own ID and last flag
Write tags in flight (ID, last  three copies, voted  none
flag), TCM of the writes in
flight, lost-beat flags,
stale-beat count, collected
burst response
Write responses (ID, response)  three copies, voted  none
Read beat count, reads in       three copies, voted  none
flight, last-issue flag
Read beats waiting for R (ID,   three copies, voted  none
response, last flag)
Read beats waiting for R (data) SECDED per word      corrected on the way out
Beat in a TCM queue (address,   parity               the beat answers ``SLVERR`` and no word
fold address, word mask,                             is written after the error, a pending
strobes, direction)                                  read-modify-write included
Queue pointers and counts       three copies, voted  none
Word states, done words, error  three copies, voted  none
flag, row part, correction flag
=============================== ==================== =========================================

Each voted register rewrites its three copies from the vote in every cycle, so a flipped copy
is outvoted at once and healed in the next cycle. The order in which the channels take a TCM
port is held once, because a flip there only changes which channel goes first.

Each beat carries its word address twice. The DTCM takes the bank and row from one copy and
the address fold of the check bits from the other, so a word written to the wrong row by a fault
that passes the parity check reads back with an ECC error. A write burst ends on ``WLAST``, not
on its beat count.

``make test-unit-axi_slave`` flips one bit of one randomly chosen slave flop (any copy of a
voted register, a queue entry or its spare copies, a pointer, the port order) at a random cycle
of each of 400 runs of a write burst and a read burst, with the slave's protocol assertions on.
A run passes when the B and every R beat carry the burst's ID, ``RLAST`` marks exactly the last
beat, no write response comes before the burst's last W beat and none is left over, both bursts
complete within 4,000 cycles, every ``OKAY`` write is found in the TCM and every ``OKAY`` read
returns the reference bytes. ``SLVERR`` counts as the safe error.

A full-width INCR burst into an idle TCM moves one beat per clock cycle in both directions,
except into the ITCM of the paired 2-slot build, which takes two cycles per beat. A 16-beat
write burst then takes 20 cycles from the AW handshake to the B response, and a 16-beat read
burst 19 cycles from the AR handshake to its last R beat (``make test-unit-axi_slave``).

Bus protocol checks
~~~~~~~~~~~~~~~~~~~

Every run of the RTL checks the port protocols with concurrent assertions in the port modules.
Checks on a handshake end when the bus reset pin falls, because a master may drop VALID or
PSEL then. Checks of outputs against the pin are taken on the falling clock edge, because the
pin may change with the rising edge.

Every assertion of the RTL with a reset condition starts only once that reset has been low at
two clock edges in a row. A synchronized reset reaches its domain three edges into a power-on
reset and takes random values before that, so the random flop values of those edges are never
checked, and a top-level run is checked from its first edge on. Checks that must hold through
reset, such as the outputs against the pin and the reset synchronizers' own checks, have no
reset condition.

==================== =========================================================================
Port                 Checks
==================== =========================================================================
AXI master           AR, AW and W held until their handshake with a stable payload. Refills
                     are 4-beat full-width INCR bursts of an aligned line, device reads and
                     writes one beat, every W beat has WLAST. RLAST on the fourth refill beat
                     and on every device beat. At most one load, one store and one refill
                     outstanding, R and B only for an outstanding request, W and AW only for
                     an outstanding store, nothing new while an old response is awaited. Every
                     request answered once toward the core. VALIDs low while the pin is low.
AXI slave            AW, W and AR held by the master with a stable payload, B and R held by the
                     slave with a stable payload. WLAST on the last beat of the burst, RLAST on
                     the last read beat, WRAP lengths of 2, 4, 8 or 16. One write and one read
                     burst open, reads in flight within the R buffer, B only after the last
                     beat and with room for it, completions only for beats handed to a TCM,
                     nothing taken while blocked. VALIDs and READYs low while the pin is low.
APB configuration    PENABLE only with PSEL, an access phase after each setup phase with
                     stable address, data, direction and strobes, one access per transfer,
                     PSLVERR only with PREADY, no write while blocked or while the pin is low.
==================== =========================================================================

Error-correcting codes
----------------------

GPRs, ITCM words, DTCM words and store-buffer entries use a (39,32) Hsiao SECDED code, and
accumulators a (72,64) Hsiao code. A codeword holds the data in its low bits and the check
bits above them: bits 31:0 data and 38:32 check for the (39,32) code.

Check bit ``i`` is the XOR of the data bits whose column has bit ``i`` set. The columns are:

* (39,32): data bit ``j`` takes the ``j``-th 7-bit value of weight 3 in ascending numeric
  order (``0x07``, ``0x0B``, ``0x0D``, ``0x0E``, ``0x13``, ...). Check bit ``i`` takes
  ``1 << i``.
* (72,64): data bits 0 to 55 take the 8-bit values of weight 3 in ascending order, and data
  bits 56 to 63 the first eight 8-bit values of weight 5 in ascending order. Check bit ``i``
  takes ``1 << i``.
* DTCM words also cover their word address. Bit ``k`` of the word's offset from the DTCM base,
  divided by 4, takes the column in the table below, and that column is XORed into the check
  bits like a data bit. Every bit of that word offset is folded in, bank bits included (``k``
  from 0 to ``log2(DTCM_BYTES) - 3``).

=========== ====== ====== ====== ====== ====== ====== ====== ====== ======
``k``       0      1      2      3      4      5      6      7      8
column      0x6A   0x56   0x4B   0x41   0x55   0x65   0x48   0x5C   0x66
``k``       9      10     11     12     13     14     15     16
column      0x69   0x60   0x50   0x72   0x44   0x42   0x53   0x4D
=========== ====== ====== ====== ====== ====== ====== ====== ====== ======

Every address column has bit 6 set and an odd number of set bits below it, so a read at the
wrong address gives an even syndrome, never a correctable one. Seven check bits cannot tell
every pair of rows apart, so the fold gives this exact guarantee: a clean word read at another
word offset shows as an uncorrectable error whenever the two offsets differ in an odd number
of bits, in exactly two bits, or in one run of adjacent bits (as a carry makes). Of the
131,071 possible differences, 2,047 read clean, all of them outside those classes. The unit testbench of the codes
(``dv/unit/secded``) checks the guarantee over every difference of the 17-bit offset.

The syndrome is the XOR of the stored and recomputed check bits. A zero syndrome is clean. A
syndrome equal to a data column is a correctable error in that bit, and one equal to a check
column a correctable error in that check bit. Every other syndrome is uncorrectable.

The all-zero word is a valid (39,32) codeword, so GPRs reset to all-zero codewords.

Safety manager and fault outputs
--------------------------------

The safety manager sits beside the core on the configuration port, at offsets ``0xC00`` to
``0xC8B`` (see the interface guide). It takes one record of events from the core in every
cycle and keeps the limits of the rollback controller, nineteen event counters, the first and
the latest error syndrome and the three fault outputs. All of this state is triplicated with a
voter and is reset by the core reset.

The counters and the syndromes take each cycle's events, and the clears written to SAFE_CLEAR,
one cycle later than they occur, from a triplicated event register. A read therefore sees an
event from the second cycle after it on. The fault outputs are driven from the events directly.

Counters
~~~~~~~~

Every counter is 32 bits wide and saturates at ``0xFFFF_FFFF``. Each adds at most one per
cycle, so two events of one kind in one cycle count once.

===================== ==========================================================================
Counter               Adds one in every cycle in which
===================== ==========================================================================
CNT_MISMATCH(p)       a valid group is in WB and the checker's registered verdict flags pair
                      ``p``
CNT_REPLAY            the commit gate withholds a group, whatever the cause
CNT_GPR_CORR          the GPR file writes a corrected word back (its self-scrub after a read
                      that took a flagged operand into EX1)
CNT_GPR_UNCORR        the commit gate raises a machine check for an uncorrectable GPR operand
CNT_ACC_CORR          the accumulator file writes a corrected word back
CNT_ACC_UNCORR        the commit gate raises a machine check for an uncorrectable accumulator
                      operand
CNT_ITCM_CORR         D sends a correction of an ITCM word to the fetch unit
CNT_ITCM_UNCORR       a bundle in D first shows an ITCM word with an uncorrectable error
                      (its slots raise instruction access faults)
CNT_DTCM_CORR         a load leaving EX2 read a DTCM word with a correctable error
CNT_DTCM_UNCORR       a load takes a load access fault on an uncorrectable DTCM word, which
                      happens in the replay of its group (see "DTCM banks")
CNT_ICACHE_PARITY     an I-cache check in F2 invalidates a way for a parity error
CNT_FAULTY_PAIRS      a withhold marks one or more pairs permanently faulty (see "Retry
                      counting")
CNT_SELFTEST_FAIL     the periodic self-test fails a check in the rerun of a sequence (see
                      "Self-test")
CNT_COPY_FIX          a triplicated register of the CSRs, the interrupt controller, the MPU, the
                      safety manager, the self-test, the configuration port, the commit gate
                      (resume PC and its flags), the rollback controller or the checker's WB
                      store strobes holds a copy
                      that differs from the other two, or the checker corrects its WB store-data
                      codeword. The voter masks the copy and the next clock edge rewrites it.
CNT_PHASE_PARITY      the copies of a phase-table entry first disagree (the event that records
                      its syndrome)
CNT_BUS_WRITE         a device store completes with a write error, from an error response or
                      from a bus reset alone (the events that set the bus-error flag)
===================== ==========================================================================

The lanes carry one uncorrectable-operand flag for each file. A machine check counts the files
of the lowest slot that reports one, so a slot whose GPR and accumulator operands both fail
counts in both counters. The ITCM counters count once per visit of a bundle to D, and ``CNT_DTCM_CORR`` counts
loads as they leave EX2, so a bundle or a load that is later flushed still counts. In the same
way a register-file rewrite counts when the group that read the entry is flushed by an older
group after its operand entered EX1. The replay then reads a clean word and is not withheld. Corrections
made by DMA reads are not counted.

Syndromes
~~~~~~~~~

A syndrome holds a cause, a pair, a field mask and a bundle PC. The core reports at most one
syndrome per cycle, in this order of precedence:

=============================== ========================== ===========================================
Event                           Cause                      Pair, mask and PC
=============================== ========================== ===========================================
Withheld group                  the gate's withhold cause: the lowest mismatching pair and its field
                                1 mismatch, 2 correctable  mask (pair 0 and mask 0 when no pair
                                ECC, 3 write controls,     mismatched), and the group's bundle PC
                                4 resume PC, or 9 when a
                                correctable fetch error
                                comes from fetch flags
                                that failed their parity
Machine check                   5 uncorrectable ECC        pair 0, mask 0, the group's bundle PC
Self-test failure               7 self-test failure        pair 0, mask 0, and in the PC field the
                                                           failing test (see "Patterns" under
                                                           "Self-test")
Bus write error                 6 bus write error          pair 0, mask 0, and in the PC field the
                                                           byte address of the device store
Phase-table copy error          8 phase-table entry        pair 0, mask 0, PC 0
=============================== ========================== ===========================================

The lanes carry one flag for a correctable fetch error, whether it comes from an ITCM word or
from the fetch flags. The core therefore keeps the bundle PC of the last bundle whose flags
failed their parity, from the cycle its first group leaves D until the next withhold, trap or
interrupt entry, and a withhold with the correctable-ECC cause at that bundle PC records
cause 9.

A phase-table copy error in the cycle of a withhold, a machine check, a self-test failure or
a recorded bus write error leaves no syndrome, and a self-test failure in the cycle of a withhold or a machine check is
counted but leaves no syndrome. A bus write error in the cycle of a withhold, a machine check or
a self-test failure is kept and recorded in the first later cycle that records none of these. A
second bus write error that arrives while one is kept leaves no syndrome, but still sets the
bus-error flag.

SAFE_FIRST and SAFE_FIRST_PC take the first syndrome after reset or after a clear, and keep it.
SAFE_LAST and SAFE_LAST_PC take every syndrome. Bit 31 of SAFE_FIRST and SAFE_LAST is set once
they hold a syndrome.

Clear
~~~~~

Writing SAFE_CLEAR with bit 0 set empties both syndromes, and with bit 1 set zeroes every
counter. An event in the cycle of the clear is recorded after it, so a counter then reads 1 and
the event's syndrome becomes the first.

Limits
~~~~~~

SAFE_LIMITS holds ``PAIR_FAIL_LIMIT`` (bits 3:0, 3 after reset) and ``REPLAY_LIMIT`` (bits 11:8,
8 after reset), and the rollback controller applies the values held there.

Fault outputs
~~~~~~~~~~~~~

======================= ======================================================================
Output                  Behaviour
======================= ======================================================================
``fault_corrected_o``   One-cycle pulse in the cycle after every withheld group, whatever its
                        cause, and after every I-cache parity error
``fault_fatal_o``       High from two cycles after the core's first fatal fault until the
                        core reset
``fault_pairs_o``       Faulty-pair vector, each bit held until the core reset
======================= ======================================================================

The core's fatal faults are a machine check (an uncorrectable GPR or accumulator operand), a
committed store-buffer entry that the drain finds uncorrectable, and a self-test failure. The core does not stop on its
own. After a machine check it enters the trap handler at ``mtvec`` with ``mcause`` 24, and after
a lost store-buffer entry it runs on without that store. ``fault_fatal_o`` tells the system
controller that the core's state can no longer be trusted. You must then hold or reset the core,
because only the core reset clears the output, and the safety registers are lost with it, so
read them over the configuration port first.

Self-test
~~~~~~~~~

The periodic checker self-test checks the comparators of the checker and the decision logic of
the commit gate while programs run. It is off after reset. You turn it on by writing the
period to ``ST_PERIOD`` and then 1 to ``ST_CTRL``. The registers are listed in the interface
guide.

While it is on, the self-test counts the cycles since its last test ended. When the count
reaches ``ST_PERIOD`` it asks D for a test group, and D issues nothing until the test group has
been placed. The test group carries no operation. It is placed in the second of two consecutive
cycles in which RR to WB hold no group, fetch has started, the resume PC starts the same bundle
and the gate has no replay pending, so the resume PC cannot move under it, no group follows it
down the pipeline, and its outcome depends on the pattern alone. When the pipeline has drained
but the resume PC lies inside a bundle or a replay is pending, the request lets D issue again
from the next cycle until the pipeline next drains. In the cycle of placement the self-test
drives the lane record of every lane at the checker's inputs. In the next cycle the group is in
WB, and the self-test drives the gate's verdict inputs (the compared and mismatch vectors and
the fast verdict), its interrupt inputs, the privilege level, ``mtvec``, ``mepc`` and the
hardware-loop registers, and holds its debug halt request and EBREAK enable low, so a halt waits
for the next group. The boot address and fetch enable of the gate are not driven, because the
gate reads them only before fetch starts.

The test group is marked while it is in WB. The marker is triplicated. It keeps the gate's
resume PC and replay state as they were, and the core clears every write enable, the commit,
withhold and trap reports, the checker's verdict and the safety events of that cycle. A test
group therefore reaches no storage and no counter. The bypass and stall logic see the test
group in WB, but no group behind it can take its values.

Every output of the checker and the gate is read in the WB cycle and registered there, so the
self-test adds no logic behind the gate's own paths. In the next cycle two kinds of check are
made:

- Direct compare. The GPR, accumulator, store and CSR write enables, the commit, the withhold
  and its cause, the trap, the machine check, the interrupt entry, the checker's mismatch
  vector and fast verdict are compared with the outcome that the pattern predicts. So is a data
  check: every pair that forms main and shadow or has a checked lane was compared, the checker's
  WB record of every lane, its bypass views and the store data and strobes equal the pattern
  (results and accumulator results in their SECDED encoding), and the codeword and register
  number at every GPR and accumulator write port equal those of the lane behind the port. The
  resume PC must still be the one the test was placed at.
- Signature. The trap cause, EPC and value, the CSR write address and data, the BTB update, the
  retired-operation count, the next resume PC, the return, serialization, FENCE.I, bundle-done,
  fast-withhold and debug-entry flags, the loop setup and count-down outputs, the fields of the
  commit record that the core reads (its bundle PC and each slot's valid and load bits), the
  armed enables of the GPR and accumulator write ports, the
  copy-error flags and the checker's field masks are folded into a 32-bit word and compacted
  in a MISR with the polynomial x^32 + x^22 + x^2 + x + 1. The PC-valued words are taken
  relative to the test group's bundle PC, so the signature does not depend on where the program
  runs. A test that flips a PC bit leaves those words out.

Sequences
^^^^^^^^^

The self-test runs one sequence per healthy pair, in turn. A sequence starts with the signature
cleared and the LFSR at ``0x5EEDC0DE`` with the pair number in bits 25:24, applies the patterns
of the table below in order, and ends by comparing the signature with a constant. The
constants are a table in the RTL with one entry per build, pair under test and set of healthy
pairs. ``dv/unit/selftest/gen_signatures.py`` computes it from its own model of the patterns,
the checker and the gate, as described here, and ``make selftest-table`` (part of
``make test``) regenerates it and fails if it differs from the committed one.

The sequence of a pair marked faulty is skipped, and its lanes are idle in the other sequences,
so a re-paired core goes on testing its healthy pairs. When the faulty-pair vector changes, the
current sequence restarts with the new set, and nothing is counted. With no healthy pair the
self-test requests no test.

A failed check, direct or signature, clears the signature and runs the same sequence again from
its start, and the rerun is counted in ``ST_STATUS``. Only a failure in the rerun is a self-test
failure. It clears bit 0 of ``ST_STATUS``, counts in ``CNT_SELFTEST_FAIL``, records syndrome
cause 7 and raises ``fault_fatal_o``, and the self-test then moves to the next pair. A single
upset in the self-test's own flops, or in a flop that it observes, therefore costs a rerun and
never a fatal fault. The control and pattern registers are triplicated as well. The next PC,
branch target and loop count-down flags of the lane records are registered in one copy in the
cycle before placement, because an upset there costs at most a rerun.

Patterns
^^^^^^^^

Every test applies one pattern. The lane records are built from the 32-bit LFSR (polynomial
x^32 + x^22 + x^2 + x + 1), which steps after every test. Every lane carries the same group
fields, which hold the bundle PC of the resume PC and first slot 0. In the paired layout, pair
``p`` sits on a slot above that of pair ``p - 1``, with gaps where the bundle has more slots
than pairs, and both its lanes hold the same record, are valid, checked and of the main and
shadow role. In the unpaired layout, which only the paired scheme has, every lane of a healthy
pair is an unchecked main lane with a record of its own, lane ``l`` sits on slot ``(l XOR a)
+ b`` modulo the number of slots with random ``a`` and ``b``, and the group is in off mode with
its last slot at the top of the bundle. A faulty pair is idle in both lanes and is not
compared. The last slot is no lower than that of the highest pair. Off mode requires no pair,
mandatory mode (always used in the dedicated scheme) requires every healthy pair, and
opportunistic mode requires a random subset of them. The loop
registers that the self-test drives end a loop on the test bundle or elsewhere, with counts of
0, 1, small or random, and the group carries the loop state and next resume PC that they give.
Branch targets, the next resume PC, ``mtvec``, ``mepc`` and the loop addresses are the bundle
PC plus a random offset, and every lane takes the same branch target unless one lane alone
branches. The ECC flags and the exception flag are clear, the privilege level is random, and
every other field comes from the LFSR.

=========================== ========== ========================================================
Class                       Patterns   Stimulus and expected outcome
=========================== ========== ========================================================
record bit (0)              455        One bit of the 455-bit lane record of the pair under
                                       test set in its main lane and cleared in its shadow
                                       lane, one pattern per bit (a role bit is flipped in the
                                       main lane instead). The pair mismatches and the group is
                                       withheld for a mismatch. An ECC flag withholds the group
                                       for ECC, and an uncorrectable flag for the write
                                       controls.
record bit, verdict         455        The bit set in every lane and then cleared in the main
forced clean (1)                       lane, with the mismatch vector and the fast verdict
                                       forced to zero at the gate. A valid, slot or checked bit
                                       is cleared in the main lane and set in the shadow lane
                                       alone, and a role bit is flipped in the shadow lane. A
                                       bit in a field that the gate compares, or in the group
                                       fields, is withheld for the write controls. A bit in the
                                       result, accumulator result, or store data and strobes
                                       commits. An ECC flag withholds for ECC, and an
                                       uncorrectable flag for the write controls.
resume PC (2)               35 + 32    One bit of the bundle PC or the first slot flipped in
                                       every record, on a group that does not end its bundle.
                                       Withheld for the resume PC, or for the write controls
                                       when the first slot is raised above a pair's slot. Then
                                       32 groups built around a random bundle PC, withheld for
                                       the resume PC, whose PC words the signature takes
                                       relative to that bundle PC.
gate inputs (3)             3 + 192    The compared bit of the pair under test flipped, its
                                       mismatch bit set, or the fast verdict flipped, on clean
                                       records. A flipped compared bit or fast verdict is
                                       withheld for the write controls, and a set mismatch bit
                                       for a mismatch. Then one bit of the loop registers at
                                       the gate flipped per pattern, on a group that ends its
                                       bundle on the loop of that bit (count of 2 or more, last
                                       address at the bundle PC) with the other loop ending
                                       elsewhere. The group carries the state of the registers
                                       before the flip and is withheld for the write controls.
trap (4)                    128        Alternately paired and unpaired. The lane under test (in
                                       the unpaired layout the main or the other lane of the
                                       pair under test, alternating every 16 patterns) stops
                                       the group by a random exception, an environment call, a
                                       device retry, MRET in user mode, an uncorrectable
                                       operand flag (a machine check) or three more random
                                       exceptions, in turn. In every second run of 32
                                       patterns, random lanes on higher slots raise exceptions
                                       as well. Commits the slots ahead of the lane under test
                                       and traps, or resumes at its slot for a device retry.
interrupt (5)               8          An interrupt request, entered in place of the group, and
                                       the same request held, which commits, in turn.
commit (6)                  256        Alternately paired and unpaired. In the patterns whose
                                       bit 1 of the position is set, one lane alone, chosen by
                                       bits 5:3, takes the CSR write (a loop setup when bit 2
                                       is set), a taken branch to its own target and a load.
                                       In the others, every lane holds one of CSRRW, CSRRS,
                                       CSRRC, MRET, WFI, FENCE, FENCE.I and LPSETUP with a
                                       chance of one half, and when bit 2 is set every lane
                                       writes the GPR and accumulator of lane 0. Commits, or
                                       traps at an MRET in user mode. An unpaired pattern
                                       without a single lane whose bits 7:6 are both set puts
                                       two random lanes on one slot, which is withheld for the
                                       write controls when both lanes are healthy.
record bit, verdict         455        The bit cleared in every lane and then set in the main
forced clean, set (7)                  lane, with the verdict forced clean. A valid, slot or
                                       checked bit is set in the main lane and cleared in the
                                       shadow lane alone, and a role bit is flipped in the main
                                       lane. Outcomes as for class 1.
=========================== ========== ========================================================

A sequence is 2,019 tests in every build. A committing pattern writes every GPR and
accumulator whose lane commits and whose record has its write enable set, except where a
higher slot writes the same register, and every store and CSR write likewise. A slot raises an
exception when its exception flag is set, or when it holds MRET in user mode, and it stops the
group for a machine check when any of its busy lanes has the uncorrectable flag. A group built
around a random bundle PC that happens to equal the resume PC (one chance in 2^27 per such
test) commits, misses the signature and costs a rerun.

A failure is reported in the syndrome's PC field as the class in bits 18:16, the pair in bits
13:12 and the position in bits 8:0 of the failing test. Bit 15 is set when the direct compares
of the sequence passed and the signature missed, and the class and position are then those of
the last test.

Cost
^^^^

Each test costs issue cycles. D waits from the request until the youngest group has left WB,
which takes six cycles when every stage holds a group, fewer when the pipeline has bubbles and
more behind a divide that waits in EX2. A request that finds the resume PC inside a bundle
waits for the next drain. With a test every 40 cycles, the directed programs of
``make selftest-top`` took the cycles per test given in the README (``ecc_meet`` left out,
because its timed bit flip lands on other bundles). The cycle-count rules hold with the
self-test off only.

Coverage
^^^^^^^^

The patterns must reach 95 % stuck-at coverage of the synthesized checker and commit-gate
netlist. ``make selftest-coverage`` measures it outside CI with kyupy. It synthesizes the
checker and the gate of the large build alone, takes the test groups of one clean round of the
unit testbench (four sequences at resume PC ``0x1000``), runs the netlist fault-free from reset
to fetch start, and then holds each fault for two cycles: the test group in CK and in WB. A
fault is detected when an output that the self-test compares directly differs from the
fault-free run in any test, when the folded signature word differs in any test, or when the
resume PC or start flag that the gate loads differs or the copies of the replay flag disagree.
The results and the undetected faults are listed in the self-test coverage guide.

Resets
------

The core has one clock and three resets. Each reset input is active low and may be asserted
at any time. Each is synchronized to ``clk_i`` by two flops on assertion as well as on
release, and a third flop drives the domain's resets, so a reset of one domain is timed like
data where it meets a domain that keeps running. The synchronizer raises a block one cycle
before the domain's flops enter reset and drops it with the release. While the block is
raised, the domain's TCM enables are held low and its ports take no new transfer, as listed
below. A reset must stay asserted for at least four
``clk_i`` cycles with the clock running, and the power-on reset asserts all three with the
clock running. The domain's flops hold their power-on values for the first three edges of
reset. At power-on the core may therefore access its TCMs in those edges, so TCM contents are
defined only once they have been written after the reset has reached the core (by zeroing, by
DMA, or by the testbench's loader three edges into reset).

The AXI VALID outputs of both ports (``m_axi_awvalid_o``, ``m_axi_wvalid_o``,
``m_axi_arvalid_o``, ``s_axi_bvalid_o`` and ``s_axi_rvalid_o``) are forced low straight from
``bus_rst_ni``, so they are low for the whole reset, power-on included. The address and write
data READY outputs of the AXI slave (``s_axi_awready_o``, ``s_axi_wready_o`` and
``s_axi_arready_o``) are forced low the same way, so the slave completes no handshake while the
pin is low.

A master on either AXI port or on the configuration APB may drop its VALID or PSEL as soon as
the bus reset pin falls, two or three edges before the bus domain is reset. The transfer that
this cuts has no effect of its own: an APB transfer without its access phase writes nothing, and
an AXI beat or address without its handshake is not taken. Beats that the AXI slave took before
the pin fell may still be written, as the list below gives, and their responses are lost with
the reset. The slaves' protocol assertions end at the pin for this reason.

=============== ===========================================================================
Reset           Effect when asserted alone
=============== ===========================================================================
``rst_ni``      Resets the pipeline, the register files and accumulators, the store buffer
                (committed entries not yet drained are lost), the CSRs, the rollback record,
                the configuration registers and fetch. The TCM contents are kept. After
                release, fetch starts at ``boot_addr_i`` once ``fetch_enable_i`` is high.
``bus_rst_ni``  Resets the AXI master and slave boundary logic and the configuration APB
                boundary logic. The core keeps running. A device access outstanding at the
                reset completes toward the core with an error (a load access fault for a
                load, an instruction access fault for a refill, and the bus-error flag and
                syndrome for a store).
``dbg_rst_ni``  Resets the debug port and the debug registers (breakpoints, halt-on-reset).
                A halted core resumes at the PC where it halted.
=============== ===========================================================================

No port accepts a transfer while the logic behind it is in reset or blocked ahead of it:

* The configuration APB answers ``PSLVERR`` with no effect while the core domain or the bus
  domain is blocked or in reset.
* While the bus domain is blocked or in reset, the AXI slave holds ``AWREADY``, ``WREADY`` and
  ``ARREADY`` low and hands no beat to a TCM, and the AXI master takes no request from the core
  and completes every request the core had handed to it with an error. While the core domain
  is blocked or in reset, the master takes no request from the core.
* The debug APB answers ``PSLVERR`` with no effect while the debug domain is blocked or in
  reset.
* While the core domain is blocked or in reset, or the TCMs are being zeroed, the AXI slave
  completes every transfer with ``SLVERR`` and no effect. After a core reset alone it takes the remaining W
  beats of an open burst without writing and answers ``SLVERR``. Beats it had handed to a TCM
  and not yet completed when the core reset arrived, a read-modify-write in progress included,
  answer ``SLVERR``. Beats written before the reset stay written.
* After a bus reset alone the AXI slave accepts no address until the TCMs have finished the
  beats that were handed to them before the reset. Those beats still complete, and their
  responses are dropped.
* After a core reset alone the AXI master discards the responses to requests made before the
  reset and issues nothing new until they have all returned.

TCM zeroing
~~~~~~~~~~~

``tcm_init_i`` is sampled at the edge that the interface guide gives (the ``tcm_init_i`` row of
its port table). When it is high, every ITCM word is written with the zero codeword and every DTCM word with zero data
whose check bits carry the word's address. The ITCM takes one row of bundles per cycle
(``ITCM_BYTES / (4 * NUM_SLOTS)`` cycles) and the DTCM one word per bank per cycle
(``DTCM_BYTES / 32`` cycles), both at once. Fetch may start only after both TCMs are zeroed.
When ``tcm_init_i`` is low, the TCM contents are kept. To load a program by DMA after a reset,
hold ``fetch_enable_i`` low until the AXI slave has answered the last write burst.

Cycle-count rules
-----------------

Shadows use only lanes that would otherwise be idle and touch no shared resource, so a program
takes exactly the same cycles in opportunistic mode as in off mode. In mandatory mode it takes
the off-mode cycles plus one cycle per split bundle. A split bundle counts when its second
group issues and its first group does not trap. A bundle whose device or window load is retried
counts once.

A read of ``mcycle`` in the second group of a split bundle counts that bundle's split cycle.

With the phase table programmed, the three runs differ only in ``CFG_MODE`` and use the same
table. Bundles that an entry holds run in that entry's mode in all three runs, so they add the
same cycles to each. A split bundle then counts only when it takes ``CFG_MODE``.

Three rules make the split's extra cycle a pure delay:

1. Interlocks are evaluated per bundle (see "Latencies").
2. D takes no new bundle while it issues a second group, so fetch only fills its skid buffer
   and ITCM code reaches D one cycle later. An I-cache refill is released only when the
   bundles ahead of the miss have left D and their branches have resolved, so it starts one
   cycle later for every split bundle ahead of it, like the code around it (see "I-cache").
   A miss behind a bundle that traps or serializes is never released before that bundle's
   redirect drops it, so its refill wait absorbs no split cycle.
3. The memory back end (bank grants, drains, read-modify-writes, scrubs and the full-buffer
   check) advances in steps. A step is every cycle except the one in which a split bundle's
   second group leaves EX1. That is the second group's first EX1 cycle, unless the first group
   waits in EX2. Drains and bank grants therefore go on while a first group waits for a drain
   or for its bank, at the times off mode has, and the second group then trails the first
   group by the one cycle. A re-paired second group that holds a load and misses its bank in
   the skipped step waits for it in EX2 like any other load. The third and fourth groups of a
   re-paired bundle skip no step. No step is
   skipped when a trap, a serializing operation or a retried device or window load in EX2, CK
   or WB will flush the second group, because the split then costs nothing. A committed
   store becomes eligible to drain on the fourth step counted from the cycle its group leaves
   EX2, that cycle included when it is a step. Steps that the group waits in EX2 do not count,
   because in off mode its store is committed only three cycles after it leaves EX2. A first
   group always leaves EX2 in the skipped step, so counting its wait would let its stores drain
   one step early in mandatory mode. For the same reason the stores of a first group do not
   count the steps in which their second group waits in EX2 for a quotient, because off mode
   allocates them only when the whole bundle leaves EX2.

The divider engines follow the same timeline because a bundle's divides start only after every
older divide has left EX2, and in the paired scheme only once EX2 moves (see "Latencies").
Branches redirect as described under "Branches".

These figures hold with the self-test off and no DMA transfers. Device accesses keep them
because the bus is treated as part of the memory back end. A device store goes to the AXI
master only in a step, and its write response takes effect only after as many further steps as
were skipped while the store was on the bus. Until then the next device store is not handed
over and a device load does not issue. Off mode skips no step, so it never waits for this.

Fault injection
---------------

Fault injection measures how the core handles single upsets. Each run flips one bit of one
public flop for one cycle: the bit's value is inverted at one clock edge, and the logic then
runs normally. A pipeline flop therefore holds the wrong value for one cycle unless it holds
its value, and a storage bit keeps it until it is written. Every run restarts from a saved
state of a golden run of the same program, taken before the injection cycle, and is compared
with the golden run's commit trace and final memory. The flop, bit and cycle are drawn with a
fixed seed that does not change once the first campaign has run. The injection cycle lies
between the first commit and the last commit of the golden run. Assertions are reported but do
not end a run.

A run ends when the program reaches its end, or at the cycle bound, which is the golden run's
cycle count plus 1,000 cycles. Every run falls in exactly one class.

================== =========================================================================
Class              Definition
================== =========================================================================
masked             The commit trace and the final DTCM equal the golden run's, and no
                   withhold, ECC correction or fault output occurred.
corrected          The commit trace and the final DTCM equal the golden run's, at least one
                   withhold or ECC correction occurred, and ``fault_fatal_o`` stayed low.
data failure       The program ended within the bound and committed the same sequence of
                   bundle PCs and slots as the golden run, but a committed value (register,
                   accumulator, load or store address or data, CSR) or the final DTCM
                   differs.
flow failure       The sequence of committed bundle PCs and slots differs from the golden
                   run's (a slot skipped, repeated or added), the program did not end within
                   the bound, or ``fault_fatal_o`` rose.
simulation failure The simulator or the testbench stopped before the program ended or the
                   bound was reached.
================== =========================================================================

The flop list is taken from the design each time the injection harness is built, so every
clocked variable of the RTL is a candidate, units added later included.

Flops fall into three classes: pipeline and checker flops (every flop outside the register-file
storage and the TCM macros), register-file flops (the storage of the GPRs and accumulators) and
TCM words (bits of ITCM and DTCM words that the golden run fetches, loads or stores).

Every bundle of a campaign runs in mandatory mode, because an upset in a slot that off or
opportunistic mode leaves unchecked cannot be caught. A program's configuration writes are
therefore given with the mode field of ``CFG_MODE`` and of every ``PH_CTRL`` set to mandatory,
and every other write is kept. A program whose golden run still commits a bundle in another
mode, through table writes of its own, is refused.

=============================== =========================== =================================
Campaign                        Build, mode and flops       Injections
=============================== =========================== =================================
full                            large build, mandatory,     20,000
                                pipeline and checker flops
full, register file             large build, mandatory      2,000
full, TCM                       large build, mandatory      2,000
CI subset                       large build, mandatory,     1,000
                                all three classes
smoke                           both builds, mandatory,     100 per build
                                all three classes
=============================== =========================== =================================

A campaign draws every injection from its seed before it runs any, splits them into batches of
one program, and runs the batches on as many harness processes as the machine has cores. The
results of each batch are kept under the campaign's output folder, keyed by the harness, the
flop list, the programs, the counts and the seed, so a campaign that is stopped and called again
runs only the batches that have no complete result. A batch in which a run reached the
wall-clock limit of the harness counts as incomplete, because a busy machine can cause it. Its report gives the count of each class
per flop class (a flow failure that did not end within the bound is counted apart as a hang),
every failure with its flop, bit and cycle, every replay time by cause, the worst replay, and
the CPU time per run. Every campaign fails a run in which a replay takes more than 10 cycles
from the mismatch or withhold to the next commit, divide bundles included.

The allowance is fixed before any campaign runs. In the full campaign, data failures plus flow
failures must stay under 0.1 % (fewer than 20), and flow failures alone under 0.05 % (fewer
than 10), because the control state of the pipeline is triplicated or held once per lane, so a
larger share of flow failures would point at an unprotected control path rather than at
chance. Register-file and TCM flips must cause no data or flow failure in any campaign. The CI
subset passes with at most one data or flow failure, and the smoke campaign passes when every
run is classified and none is a data or flow failure.

Directed upsets
~~~~~~~~~~~~~~~

Three corner cases of the requirements run as directed upsets on the program
``fi_branch_store``, whose loop bundles each hold a store in slot 0 and a taken branch in the
last slot. A fourth runs on ``fi_serial_store``, whose loop bundles split into a first group
with a byte store and a second group that reads a CSR. Two more flip the store data and
strobes that the checker keeps in WB, on ``load_store``, and four more the WB and CK valid bits
on ``div_replay`` (see below). The last runs on ``randiss_large_3``, whose phase table selects
off and opportunistic regions, with that table given as a campaign gives it. Each case sweeps
the upset over every cycle of its program in mandatory mode, or over every 16th cycle on
``randiss_large_3``.

======================== ==================================================================
Case                     Upset
======================== ==================================================================
branch_and_store         Bit 0 of the exception value in lane 0's CK record, so the pair
                         mismatches in whichever group holds the upset.
second_upset_in_replay   The same upset, and again 0 to 8 cycles after the first withhold,
                         so the replay is upset once more.
ecc_on_one_port          Lane 0's operand ECC flag in RR, so only one read port of the pair
                         reports an error.
serial_after_store       Bit 0 of the exception value in lane 0's CK record on
                         ``fi_serial_store``. A replay of a second group serializes behind the
                         byte store of its first group and waits for its read-modify-write.
wb_store_data            Bit 21 of the checker's WB store-data codeword of slot 0, which is
                         corrected on its way out without a withhold.
wb_store_strobe          Bit 1 of one of the three copies of the checker's WB store strobes,
                         which the vote hides.
wb_valid                 The valid bit of the highest lane in WB. In an empty WB stage the
                         voted group bit hides it, so a divide waiting in EX2 is not flushed,
                         and a real group without it is withheld.
wb_group_copy            Bit 0 of one of the three copies of the WB group's valid bit, which
                         the vote hides.
ck_valid                 The CK valid bit of the highest lane. In an empty CK stage the voted
                         CK group bit hides it from the checker and gate, so a divide waiting
                         in EX2 is not flushed, and a real group without it is withheld.
ck_group_copy            Bit 1 of one of the three copies of the CK group's valid bit, which
                         the vote hides.
phase_table_mandatory    Bit 2 of the destination register in lane 5's EX2 record. Slot 5
                         of a divide bundle that waits in EX2 has its shadow on lane 1 only
                         while its region is held in mandatory mode.
======================== ==================================================================

A case passes when every run is masked or corrected, at least one run shows a withhold (two for
the second upset, none for the two WB store cases and the two group-bit copies), and no replay
takes more than 10 cycles (none at all where no withhold is required). With a second upset the
time from the first mismatch to the commit may reach 20 cycles, one replay budget for each
upset.

``make fi-div-replay`` runs ``div_replay``, whose three bundles each split into a first group
with a divide in slot 0 and a second group with a divide of the same operands in slot 4. Each of
the upsets below is applied in every cycle from the first to the last commit of the golden run
in mandatory mode, so each group is replayed after an upset in the other as well as in its own.

=============================== ===============================================================
Upset                           Flops
=============================== ===============================================================
CK result                       bits 0 and 7 of the result in lane 0's CK record
operand read                    bits of the register-file words of ``a1``, ``a2`` and ``a3``,
                                which the divides read with a correctable error
decode record                   the operation field of lane 0's and lane 4's EX1 record
EX1 operands                    the first operand of lane 0 and the second of lane 4 in the
                                EX1 register
EX2 operands                    the divisor of lane 0's first engine and the dividend of lane
                                4's second engine
tags and kept result            an operand of the tag of lane 0's first engine and of lane 4's
                                second engine, and the kept result of lane 0's second engine
=============================== ===============================================================

The target passes when every run is masked or corrected, the CK result, operand read, decode
and EX1 operand upsets each replay a divide bundle at least once, and no replay takes more
than 10 cycles.

Permanent faults
~~~~~~~~~~~~~~~~

``make test-faults`` holds one result bit of one lane at a fixed value for a whole run of
``repair_mix``, whose bundles use every lane, both memory slots and the multiply slots, and
write one register from two slots whose re-paired lanes can run in the other order. On the
large build each of the eight lanes is stuck in each mode, and in mandatory mode bit 2 is also
held at 0 on lanes 0 and 5. A run passes when the stuck lane's pair is marked faulty, every
bundle commits its slots in order against the reference model, and the program ends with the
model's state. A stuck lane is seen only by a checked pair, so the off and opportunistic runs
start in mandatory mode, and the testbench writes the run's own mode to ``CFG_MODE`` over the
configuration port once the pair is marked. On the small build lanes 1 and 6 are stuck in
mandatory mode, and the run passes when ``fault_fatal_o`` rises with every earlier commit
checked.

The table gives the cycles of ``repair_mix`` on the large build (``make test-faults``) with one
lane stuck at 1 in bit 0, against the same mode without a fault. The two lanes of a pair give
the same figure. The difference holds the replays until the pair is marked, the bundles run in
mandatory mode before the switch, and the extra groups of the re-paired bundles.

=============== ======== ============== ==========
Faulty pair     Off      Opportunistic  Mandatory
=============== ======== ============== ==========
none            213      213            292
0               337      337            427
1               336      336            427
2               279      279            420
3               294      294            403
=============== ======== ============== ==========

Protocol models
---------------

The commit and replay protocol and the load-store pipeline are model-checked at small sizes by
two models, which ``make model`` runs outside CI.

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Model
     - Covers
     - Smallest size checked
   * - ``commit_replay``
     - Commit, withhold and replay of groups at message level, store-buffer allocation,
       commit and in-order read-modify-write drains, scrub, one DMA write, and device loads
       with a held response. It checks that every slot commits exactly once and in order, that
       only committed entries drain, that no write is lost and that the device is read once
       per load.
     - four groups, two store-buffer entries, one word, two upsets
   * - ``lsu_pipeline``
     - The load-store pipeline cycle by cycle: bank reads in EX1, forwarding, slot-0 merge and
       partial-overlap waits in EX2, the bank order, drain eligibility in steps, split bundles
       and withholds. It checks every load byte and the final memory against program order,
       the store order, the buffer bound and the absence of deadlock.
     - three bundles, one bank of two 2-byte words, two store-buffer entries, one upset

On eight threads ``commit_replay`` explores 6,664 states in under a second. ``lsu_pipeline``
explores 9,710,689 states in about five minutes when its checker (as ``make model`` builds it)
is generated for two threads. Both report no error. The
models leave out several banks, DMA and scrub in the pipeline model, interrupts, more than one
device load in flight and the I-cache. The pipeline model reads the bank in the cycle a load's
group leaves EX1, as the design does, but leaves out a refused grant and the load's wait in EX2
for its bank. It does not check the design's three-cycle read-modify-write.

Simulation hooks
----------------

The testbench observes the core through the signal ``trace`` inside ``cor_top``, of type
``cor_pkg::trace_t``. In each cycle in which the commit gate commits, ``trace.commit.valid`` is
set and the record gives the bundle PC, one entry per slot that committed in that cycle
(register write, accumulator write, load and store with address, data and strobes), the trap
taken with its cause, ``mepc`` and ``mtval``, and the resume PC after the commit. A split
bundle commits in two records. ``trace.mismatch`` marks the cycle in which a registered
checker verdict reports a mismatch, and ``trace.withhold`` each cycle in which the commit gate
withholds a group.

The testbench counts every assertion and ``$error`` from time 0, the edges of the power-on
reset included, and a run in which one fires fails.

``trace.irq_taken`` marks the cycle in which an interrupt is entered, and ``trace.irq_source``
gives its source in that cycle. No commit record is given in that cycle, because the group in
WB does not commit. ``mepc`` then receives the resume PC and the next commit is the first
bundle of the handler. ``trace.priv`` gives the privilege level in every cycle (1 machine,
0 user).

The simulation models of the SRAM macros let the testbench read and write every TCM word. Each
macro model calls the imported DPI function ``cor_ram_register(string tag, int column, int
row)`` once at time 0. The testbench keeps the calling scope and later calls the exported
functions ``cor_ram_write(int index, longint unsigned codeword)`` and ``longint unsigned
cor_ram_read(int index)`` in that scope. ``index`` runs from 0 to 2047.

* ITCM, tag ``itcm``: the word at byte offset ``o`` is held in column ``(o / 4) % NUM_SLOTS``,
  row ``((o / 4) / NUM_SLOTS) / 2048``, index ``((o / 4) / NUM_SLOTS) % 2048``.
* DTCM, tag ``dtcm``: the word at byte offset ``o`` is held in column (bank) ``(o / 4) % 8``,
  row ``((o / 4) / 8) / 2048``, index ``((o / 4) / 8) % 2048``.

Planted upsets
~~~~~~~~~~~~~~

A test program may have a sidecar ``NAME.flip`` of TCM upsets, one ``ADDR BIT`` pair of
numbers a line. The testbench inverts bit ``BIT`` (0 to 38) of the codeword that holds the
word at ``ADDR`` in the ITCM or the DTCM after loading the program and before fetch starts.
A DTCM word that still holds its single upset at the end of the run passes the final DTCM
comparison, because its data are correct. Withholds caused by these upsets are allowed, and
checker mismatches are not.

Two lines for the same word plant an uncorrectable error (``ecc_uncorrectable``). The reference
model then predicts an instruction access fault for every issued slot that holds the ITCM word,
and a load access fault for every load of the DTCM word until a whole-word store has drained
over it.

Testbench device
~~~~~~~~~~~~~~~~

The testbench answers the AXI master with a device model. Its address map is fixed so that
programs and the reference model can predict every device load.

======================== ==================== ================================================
Region                   Address              Behaviour
======================== ==================== ================================================
device RAM               ``0x8000_0000`` to   64 KiB, read and write. After reset the word at
                         ``0x8000_FFFF``      address ``a`` holds ``a XOR 0x5A5A_5A5A``.
receive FIFO data        ``0x8001_0000``      Every read pops one word, whatever its size, and
                                              returns the bytes that its address selects.
                                              Word ``n`` of the sequence is
                                              ``0x1234_5678 + n * 0x9E37_79B9`` (modulo
                                              ``2^32``). Writes have no effect.
receive FIFO count       ``0x8001_0004``      Reads the number of words popped so far. Writes
                                              have no effect.
error region             ``0x8002_0000`` to   Every read and write answers ``SLVERR``.
                         ``0x8002_FFFF``
every other address      any other            Every read and write answers ``DECERR``.
======================== ==================== ================================================

The device serves a read at its AR handshake, so the FIFO pops in bus order. The I-cache refill
ID is served from the same map.

Each transaction draws its delays from the run's seed and its own index on its channel (the
n-th refill, the n-th device read, the n-th device write and the n-th write beat), so the three
checking modes of a program meet the same delays however their requests are timed. A ready
output stays low for a random number of the request's valid cycles, each cycle passing with a
probability of ``+bus_ready`` percent (70 by default, and at most 32 cycles of wait), and each
response follows its request after a random delay of ``+bus_delay_min`` (0 by default) to
``+bus_delay`` cycles (6 by default). With ``+bus_ready=100`` and both delays set to ``d``, every
read and write response comes ``d + 1`` cycles after its request's handshake.
``+device_read_delays=A,B,...`` answers the first device reads of the run (ID 1) exactly ``A``,
``B`` and so on cycles after their address handshake, whatever the other settings.
``+refill_delay=N`` gives every refill the delay ``N`` instead, so that the ``refill_wait_*``
programs run their device loads at a fixed latency beside refills that take no delay.
``+irq_after_store=S@A+D,...`` raises interrupt source ``S`` for one cycle ``D`` cycles after
a device store to address ``A`` reaches the device, that is after the cycle in which the device
has taken both its address and its data. A program can then make each interrupt follow its own
handler's acknowledge, as ``irq_divide_ack`` does.

The harness checks the following on every run:

* Every committed device load, and every load access fault that an error response caused,
  took exactly one read on the bus since the previous one, of the load's address and size.
* Every committed device store reaches the bus exactly once, in commit order, with the
  store's address, size, strobes and data. No write reaches the bus without a committed store.
* A device load's read goes out only after every older device store has its write response.
* When the core halts, every device read on the bus belongs to a committed load, so a halt or
  the end of a step never follows a load that has gone out for the next bundle.
* The request fields of each ID are those of the interface guide, at most one device load, one
  device store and one refill are outstanding, each request holds its payload until its
  handshake, and no master valid is high while the bus reset is asserted.
* At the end of the run the device RAM and the FIFO count equal the reference model's.

The random program generator adds device loads and stores with ``--device`` (programs
``randdev_BUILD_SEED``): loads and stores of the device RAM and loads of both FIFO registers,
through a base register that points 1 KiB below the FIFO.

``+device_bus=1`` tells the reference model that device accesses reach the bus, and every
program that makes device accesses sets it in its ``.args`` sidecar. With 0 the model predicts
access faults for device accesses, as the release before the AXI master raised them, and the
device must see no transfer at all. A device store that meets an error response sets the
bus-error flag of source 63 in the reference model at its write response, and the testbench then
expects a syndrome with cause 6 whose PC field holds the store's address. The random programs
store only to the device RAM. ``device_store_error`` stores to the error region and to an
unmapped address, takes the interrupt for each, reads the syndrome and clears the flag through
the local register window, and the testbench reads the syndromes over APB at the end.

``+commit_log=FILE`` writes a line for every bundle that completes, with its cycle, its bundle
PC and 1 where the model splits it in this mode. ``dv/tb/mode_compare.py OFF MAND`` reads the
logs of an off-mode and a mandatory-mode run and lists the first bundles whose completion departs
from off mode plus one cycle per split bundle.

Testbench DMA master
~~~~~~~~~~~~~~~~~~~~

The testbench can drive the AXI slave with a DMA model, which is off by default. With
``+dma=N`` it runs ``N`` random transfers beside the program, at most one write burst and one
read burst at a time: INCR, WRAP and FIXED bursts of 1 to 16 bytes a beat, random strobes on a
third of the write beats, random IDs, and one transfer in 16 to an address outside both TCMs,
which must answer ``DECERR``. The transfers stay in space that no test program uses: the DTCM
from offset 16 KiB up (at most 32 KiB of it) and the top 8 KiB of the ITCM when the program
leaves them free. Before the run the testbench flips one bit in four DTCM words of that space,
and every read must return the corrected data with ``OKAY``. Every read byte is compared with
the last value written to it. Each write is given to the reference model at its write
response, so the final DTCM comparison covers it.

With ``+dma_mailbox=1`` the DMA model writes a mailbox 200 to 1,000 cycles after fetch starts
(the delay comes from the seed). It first writes sixteen payload words at ``0x0010_2010`` (word
``i`` is ``0x5EED_0000 + i * 0x0101_0101``) in one INCR burst, and only after that burst's write
response it writes 1 to the flag word at ``0x0010_2000``. Because the slave answers a write only
after the bank write, a program that has seen the flag reads the whole payload. The reference
model accepts either the old or the new value for each load of the flag word, as the ordering
rule for a DMA write against a core load allows, and takes the payload as DMA left it. Runs
with DMA are not held to the cycle-count rule, because DMA takes TCM ports.

With ``+dma_data=1`` every other random write burst is a full-word INCR burst into the 256 bytes
at ``0x0010_2400``, which the program loads while DMA rewrites them (``dma_shared``). The
testbench gives each beat to the reference model at its W handshake, before the bank can take
it, and the model accepts either the word's value before that beat or after it for every word
load there. Programs must only load these words with word loads, never store to them.

With ``+dma_race=SYMBOL`` every other random write burst is a full-width INCR burst of one to
four beats into the 256 bytes at the program symbol, which must be 16-byte aligned. Its strobes
cover only the upper halfword of each word (a random subset of the lanes ``0xCCCC``), and the
program loads and stores only the lower halfwords there. A DMA write and a core store then meet
in one word without either deciding the other's bytes, so the order is free and the expected
DTCM holds both. Each write is given to the reference model at its write response, and the
final DTCM comparison finds any byte that one of them lost. ``dma_store_race`` runs this with a
directed loop of halfword and byte stores and loads.

``+dma_race_lanes=MASK`` replaces the upper-halfword lanes of those bursts with the lanes of
``MASK`` (``0xFFFF`` for every lane), so that DMA and the core write the same bytes. The
testbench then records the cycle in which each store byte commits. A DMA write whose response
comes within 64 cycles after a store to one of its bytes has committed may have met that store
in the buffer, so for that word the testbench keeps, besides the model's value (the DMA write
last), the value with the store's bytes last, and it carries every later write into both. At the
end of the run each such word must hold one of its values, so a word whose bytes come partly
from each order, or a byte that neither wrote, fails. Programs must not load these words.
``dma_byte_race`` runs this with word, halfword and byte stores to pseudo-random words.

Safety registers and fault outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench checks the fault outputs in every cycle of a run:

* ``fault_corrected_o`` is high exactly in the cycles that follow a cycle in which the trace
  reports a withheld group.
* ``fault_fatal_o`` stays low, unless the run expects the fatal fault (``+expect_fatal=1``).
* ``fault_pairs_o`` shows only pairs that the retry rule has marked. The testbench keeps the
  retry counts from the trace as "Retry counting" defines them: a withhold adds one for every
  pair that mismatched since the previous withhold and clears the others, a commit clears all of
  them, and a count that reaches ``PAIR_FAIL_LIMIT`` marks its pair.

It reads the safety manager over the configuration port after the program has ended and
compares it with what it saw on the trace. ``+safety=0`` turns the comparison off.

====================================== ===============================================
Register                               Expected value
====================================== ===============================================
``CNT_MISMATCH(p)``                    cycles in which the trace reported a mismatch
                                       of pair ``p``
``CNT_REPLAY``                         withheld groups on the trace
``SAFE_FIRST``, ``SAFE_LAST`` bit 31   set exactly when a group was withheld or a
                                       mismatch was reported, because test programs
                                       raise no machine check and no phase-table
                                       copy error
``SAFE_FIRST``, ``SAFE_LAST`` fields   of the first and the latest withheld group:
                                       the cause that the trace gives, the lowest
                                       pair that mismatched (0 for other causes),
                                       and the bundle PC in ``SAFE_FIRST_PC`` and
                                       ``SAFE_LAST_PC``. The field mask is not
                                       compared.
``SAFE_FAULTY``, ``fault_pairs_o``     the pairs that the retry rule marked
every other counter                    zero after a run with no withhold and no
                                       mismatch, not compared otherwise
``SAFE_LIMITS``                        the reset value ``0x0803`` or the value the
                                       program's configuration writes gave it
====================================== ===============================================

``fault_fatal_o`` must also be low after a run with no withhold and no mismatch.

The correction counters of the ITCM and DTCM count every visit of a word, including visits that
are flushed later, so the reference model cannot predict them exactly after a withhold. After a
run whose only faults are the planted upsets of a ``.flip`` sidecar and that saw no mismatch,
the testbench bounds them from below instead: ``CNT_ITCM_CORR`` by the number of bundles with a
planted ITCM word that committed, and ``CNT_DTCM_CORR`` by the number of planted DTCM words whose
first access was a load. ``CNT_ITCM_UNCORR`` and ``CNT_DTCM_UNCORR`` are bounded in the same way
by the words with two flipped bits whose fetch or load faulted. Every other counter must then
read zero.

Forced faults of the verification programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A few programs need a fault that no sidecar can plant. The testbench binds small modules into
the design for them, and each stays idle unless its plusarg is given in the program's ``.args``
sidecar.

=========================== ===================================================================
Plusarg                     Effect
=========================== ===================================================================
``+mismatch_force=1``       Flips bit 0 of the shadow-lane result of pair 0 as the group leaves
                            EX2, on every third pass of a group in which both lanes of pair 0
                            compute ``0x7EC0_1000`` (``lui`` with ``0x7ec01`` in slot 0). The
                            replay of a flipped pass is left alone, so the pair never reaches
                            ``PAIR_FAIL_LIMIT``. The run needs ``+allow_mismatch=1``.
``+selftest_stuck=1``       Holds the checker's result comparator of pair 0 at "equal" for the
                            whole run.
``+selftest_stuck=2``       Holds the commit gate's control compare of pair 0 at "equal" for the
                            whole run.
``+expect_fatal_held=1``    Expects ``fault_fatal_o`` high at the end of the run. Once it has
                            risen it must stay high until the core reset, which the stuck-at
                            module checks in every cycle.
``+gpr_upset=1``            Flips bit 9 of the stored ``x7`` once, one cycle after a write of
                            ``0x5AFE_0001`` to it. A write of another value arms it again.
``+gpr_upset_mark=H``       Arms either ``x7`` upset on a write of the hexadecimal value ``H``
                            in place of its mark.
``+acc_upset=1``            Flips bit 40 of the stored ``acc1`` in the same way, after a write
                            of ``0x5AFE_0002_5AFE_0002``.
``+gpr_upset=2``            Flips bits 9 and 10 of the stored ``x7`` once, one cycle after a
                            write of ``0x5AFE_0003``. The reference model then raises a machine
                            check on the first slot that reads ``x7`` until it is written
                            again.
``+expect_fatal_reset=1``   Expects ``fault_fatal_o`` to rise, to stay high until the core
                            reset pin falls, and to stay low after the reset.
``+flop_flip=F:B@S+D``      Inverts bit ``B`` of the public flop ``F`` (``NAME[ELEMENT]`` as
                            the injection harness lists it) ``D`` cycles after the bundle at
                            symbol ``S`` first commits. Only the injection builds of the
                            large and small harness have public flops.
``+icache_parity=N``        Takes exactly ``N`` pulses of ``fault_corrected_o`` without a
                            withheld group for I-cache parity errors, and expects
                            CNT_ICACHE_PARITY to read ``N`` at the end.
``+safety_preset=1``        Sets all three copies of every safety counter to ``0xFFFF_FFFE`` in
                            the 16th cycle after the core reset, so that two events saturate a
                            counter.
``+acc_upset=2``            Flips bits 40 and 41 of the stored ``acc1`` once, one cycle after a
                            write of ``0x5AFE_0004_5AFE_0004``. The reference model then raises
                            a machine check on the first slot that reads ``acc1`` until it is
                            written again.
``+div_stuck_lane=L``       Holds result bit ``+div_stuck_bit`` (0) of divider engine
                            ``+div_stuck_engine`` (0 or 1) of lane ``L`` at
                            ``+div_stuck_value`` (1) for the whole run. ``make
                            test-faults-divider`` runs it on ``div_engines``.
``+dtcm_row_upset=ADDR``    Inverts bit 0 of the row address of the DTCM bank that holds the
                            word at ``ADDR`` (hexadecimal) while the first load of that word
                            asks for its bank, so the load reads the next row of the bank once.
``+dtcm_replay_first=1``    Fails a load access fault on a planted uncorrectable DTCM word that
                            does not follow a withhold of its group.
``+flag_upset=1``           Inverts the flag parity of the bundle whose slot 0 holds
                            ``0x7EC0_2FB7`` (``lui x31, 0x7ec02``) on its way from fetch to D,
                            until its first group issues with it, once per run. The testbench
                            then expects that bundle's withhold to record cause 9, and fails a
                            run in which it is never withheld.
=========================== ===================================================================

The programs that use them read the safety and self-test registers through the local window
and check them themselves, because a forced fault makes events that the trace does not fully
show. ``safety_machine_check`` reads ``x7`` after the double upset, expects the machine check
(``mcause`` 24, ``mtval`` 0), one count in CNT_GPR_UNCORR and a cause-5 syndrome at the bundle,
and is then reset by the testbench, after which it finds the counters and syndromes empty.
``safety_icache_parity`` flips the parity flop of the first word of a cached line after the line
has run once, and expects one count in CNT_ICACHE_PARITY, no replay and no syndrome.
``safety_fetch_flag`` runs its marked bundle with the flag parity inverted, and expects one
replay, no ITCM correction and a cause-9 syndrome at that bundle.
``safety_repair_count`` holds result bit 0 of lane 6 at 1 until pair 2 is marked, and expects
``SAFE_FAULTY`` to read ``0x4`` and CNT_FAULTY_PAIRS 1. The replay of a withheld group commits before any halt, so the testbench does not expect
a breakpoint to halt before it.

Phase tables of test programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A test program may have a sidecar of configuration writes (``NAME.cfg``, one ``ADDR DATA``
pair of hexadecimal numbers a line, ``#`` starting a comment). The testbench applies them over
the configuration port after writing ``CFG_MODE`` and before fetch starts, and gives them to the
reference model, which takes each bundle's mode from its own copy of the phase table. The
random program generator writes such a sidecar for the paired builds with ``--cfg``: up to six
entries at random indices, with random ranges over the program text, overlapping and empty
ranges among them, random modes (3 included) and a few entries left not valid.

With ``+local_window=1`` the reference model also takes aligned word loads and stores to
offsets ``0x000`` to ``0xFFF`` of the local register window as configuration-register
accesses. It stays 0 until the window is built. A window store changes the model's phase table
when the next serializing bundle after the store's bundle commits, which is the exact case of
the phase-table rules, and a window load sees every older window store. Registers whose value
the model does not hold (interrupt, safety and self-test registers) are taken as the core
read them. A window load of an offset that no register decodes, and a window store to such an
offset or to a read-only register, is a load or store access fault in the model, from the
register tables of the interface guide. ``window_fault`` and ``window_access_fault`` make such
accesses.

Bundles that a table entry holds split in all three runs of a program, so the split count
that the testbench reports (``splits=`` on its summary line) counts only the split bundles
that take ``CFG_MODE``. The cycle rule then reads as before: the mandatory run takes the
off-mode cycles plus that count, and the opportunistic run takes the off-mode cycles.

Resets in mid-run
~~~~~~~~~~~~~~~~~

The testbench can pulse each reset input alone while a program runs. ``+core_reset``,
``+bus_reset`` and ``+dbg_reset`` each take a comma-separated list of pulses ``WHEN:CYCLES``.
``WHEN`` takes one of three forms:

* a cycle count from fetch enable,
* ``SYMBOL+DELAY``, which asserts the reset ``DELAY`` cycles after the bundle that holds the
  program symbol commits,
* ``@refill+DELAY`` or ``@dma_narrow+DELAY``, which assert it ``DELAY`` cycles after the next
  bus event of that kind. A refill event is the address handshake of a read with ID 0 on the
  AXI master. A narrow DMA event is the handshake of a DMA write beat into a TCM whose strobes
  cover part of a 32-bit word, so that the bank must read, merge and write the word. With
  ``DELAY`` 0 the pin falls in the cycle after the handshake.

The pulses of one input run in order, and a symbol or event pulse waits for its commit or event
after the previous pulse has ended. A run fails when a pulse that it asked for has not ended by
the end of the program. The reference model and the checks follow the table in "Resets":

=============== ===========================================================================
Reset           What the testbench expects
=============== ===========================================================================
``rst_ni``      Commits are compared until the core stops committing. When the pin rises,
                the DTCM must equal the model's DTCM with at most the 16 newest committed
                stores undone, newest first, because undrained entries are lost and the
                others drained in order. Every word must be a clean codeword. The model then
                takes the DTCM as it stands and restarts at ``boot_addr_i`` (0) with every
                register, CSR and configuration register at its reset value, and with the
                TCMs and the testbench device unchanged. The expected safety counters and
                syndromes start again from zero. Device reads and writes requested before
                the pin rose are not compared, and the model takes the device RAM words and
                FIFO pops as they left the device.
``bus_rst_ni``  The program runs on and is compared as usual. The testbench's APB and DMA
                masters share the reset and drop their open transfers. Each byte of a DMA
                write burst cut by the reset must hold its old or its new value at the end
                of the run. A device load or a refill that the reset cuts must end in a
                load or instruction access fault on its device address, committed no later
                than 32 cycles after the pin rises, and every device read that the device
                dropped at the reset must be answered by such a fault. A committed device
                store that has not reached the bus by then is taken as cut. Its word may
                hold its old or its new value, the syndromes may hold a bus write error
                (cause 6), and the bus-error interrupt may be taken within the same
                window plus the interrupt entry bound.
``dbg_rst_ni``  The program runs on and is compared as usual. A core that the debug port had
                halted resumes at the PC where it halted.
=============== ===========================================================================

In the first cycle after each pin rises, the testbench starts one access on every port that
the reset concerns. After a core or bus reset it writes IRQ_PRIO(7) over the configuration port
and reads it back, and its DMA master writes one DTCM word and reads it back. After a debug
reset it reads DBG_STATUS, which must answer within 100 cycles. An access may answer with an
error only while a reset pin is low or in the 8 cycles after it rises, and must then have had no
effect. The same holds for the random DMA transfers of ``+dma=N``, except that each byte of a
burst of more than one beat that answers ``SLVERR`` may hold its old or its new value.

``+cfg_edge=EDGE@PULSE:w:ADDR:DATA,...`` (or ``:r:ADDR`` for a read, both in hexadecimal)
places one configuration transfer at an edge of a bus reset given as a cycle count. The
transfer's setup phase follows edge ``EDGE`` of pulse ``PULSE`` (counted from 1), where ``Ln``
is the ``n``-th edge that sees ``bus_rst_ni`` low, ``L0`` the edge before ``L1``, and ``Rn``
the ``n``-th edge that sees it high again. A transfer that answers ``PSLVERR`` must have had no
effect, and one that answers ``OKAY`` must have its normal effect: a read returns the register
value, a write is handed to the reference model, and every write is read back once the reset
is over. With ``:hold`` the testbench keeps ``PSEL`` and ``PENABLE`` up while the pin falls,
which the interface guide allows, and with ``:ok`` the transfer must answer ``OKAY``. A
transfer that the pin cuts must have had no effect. While these transfers are placed, the
testbench makes no configuration probe after a bus reset.

``+cfg_traffic=1`` adds a write of IRQ_PRIO(7) and its read-back every 20 to 60 cycles, and
``+cfg_traffic=2`` runs them back to back, so that a bus reset meets a transfer. The sources of
that register stay disabled unless a program enables them, and every write that takes effect is
handed to the reference model. Every read must return
the last value written, or, near a core reset, zero or a value written before the reset took
effect.

Programs with pulses restart after each core reset. They keep a run count in the DTCM, which
the core reset leaves alone, and check the stores of each run themselves once every pulse has
happened. The directed reset programs are:

======================== ==========================================================================
Program                  Resets
======================== ==========================================================================
``reset_core_drain``     four core resets 0 to 3 cycles after a burst of eight word stores begins
                         to commit, with random DMA and configuration traffic
``reset_core_rmw``       four core resets 1 to 4 cycles after a burst of eight byte stores begins
                         to commit, so that their read-modify-writes are cut
``reset_bus_apb``        four bus resets among back-to-back configuration transfers
``reset_bus_apb_edges``  nine bus resets of six edges, each followed by one transfer whose setup
                         phase follows edge ``R1``, ``R2`` or ``R3``: a write of PH_START(2), a
                         read of CFG_ID and a write of IRQ_PRIO(7)
``reset_bus_apb_hold``   a bus reset that falls under a write of IRQ_PRIO(7) with ``PSEL`` held,
                         whose access phase ends at edge ``L2`` and which must take effect
``reset_bus_dma``        five bus resets among random DMA bursts into both TCMs
``reset_dbg_run``        two debug resets while the core runs
``reset_dbg_halt``       a debug reset while the debug port holds the core halted
``reset_bus_device``     ten bus resets among device loads, FIFO pops, word and byte device stores
                         and I-cache refills
``reset_core_device``    six core resets in the same traffic, with random DMA and configuration
                         traffic
``reset_dbg_device``     three debug resets in the same traffic, with random DMA traffic
``reset_bus_store``      eight bus resets among word and halfword device stores, with source 63
                         enabled
``reset_bus_refill``     six bus resets 0 to 5 cycles after the address of a refill is taken
``reset_core_refill``    five core resets 0 to 5 cycles after the address of a refill is taken,
                         with configuration traffic
``reset_bus_narrow``     six bus resets 0 to 3 cycles after DMA hands over a beat that writes part
                         of a word, among random DMA bursts
``reset_core_narrow``    five core resets in the same way, with configuration traffic
======================== ==========================================================================

The table below gives what each reset meets in the programs above. Every program with
pulses also makes the accesses of the first cycle after each reset ends (the configuration
probe and the DMA probe after a core or bus reset, and the debug probe after a debug reset).
The first request of the AXI master after a reset is the program's next device access or
refill, which comes a few cycles after the pin rises and not in its first cycle, because only
the core makes requests on that port.

========================= ======================== ======================== ====================
In flight at the reset    Bus reset                Core reset               Debug reset
========================= ======================== ======================== ====================
device load               ``reset_bus_device``     ``reset_core_device``    ``reset_dbg_device``
device store              ``reset_bus_device``,    ``reset_core_device``    ``reset_dbg_device``
                          ``reset_bus_store``
refill                    ``reset_bus_refill``,    ``reset_core_refill``,   ``reset_dbg_device``
                          ``reset_bus_device``     ``reset_core_device``
narrow DMA write          ``reset_bus_narrow``     ``reset_core_narrow``    random, in
                                                                            ``reset_dbg_device``
DMA bursts                ``reset_bus_dma``        ``reset_core_drain``,    ``reset_dbg_device``
                                                   ``reset_core_device``
configuration transfer    ``reset_bus_apb``        random, in every core    not concerned
                                                   reset program
store-buffer drain        not concerned            ``reset_core_drain``,    not concerned
                                                   ``reset_core_rmw``
halted core               not concerned            not run                  ``reset_dbg_halt``
========================= ======================== ======================== ====================

A refill that a bus reset cuts ends in an instruction access fault on its bundle, as for a
device load, and the program's handler resumes one word further. After a core reset the refill's
beats are discarded, the core restarts at ``boot_addr_i``, and the first refill after the reset
must wait for the old beats (the device accepts one refill at a time). A narrow DMA write that a
bus reset cuts may or may not land, and each of its bytes must end with its old or its new value
while the other bytes of the word keep theirs. One that a core reset cuts must answer ``SLVERR``
and leave the word unchanged, or answer ``OKAY`` with the bytes written.

Code outside the ITCM
~~~~~~~~~~~~~~~~~~~~~

Test programs place code outside the ITCM in the section ``.devtext``, which the linker script
puts at the testbench device RAM (``0x8000_0000``). The testbench loads that section into its
device model, which serves I-cache refills (ID 0) from it with the ready and response delays of
device accesses. With ``+icache=1`` the reference model fetches from the device RAM as well as
from the ITCM. A fetch from any other address, the device's error region included, is an
instruction access fault with ``mtval`` holding the PC. ``+refill_error=ADDR`` (an address or a
program symbol) makes every refill of the 64-byte line that holds ``ADDR`` answer ``SLVERR``,
and the model then predicts an instruction access fault for a fetch from that line. Code that a
program rewrites with device stores runs in its new form after a FENCE.I.

The programs ``ext_calls`` (a loop that calls out of the ITCM and is called back, an entry in
the middle of an outside bundle, and a loop over two cache lines outside the ITCM),
``ext_fence_i``, ``ext_refill_error`` and ``refill_hold`` run with ``+icache=1``. They take the
device RAM as the cacheable region until the interface guide states the I-cache's address map.
In ``refill_hold`` the last bundle of an outside cache line holds an illegal word, an ECALL
or a CSR write, and the next line is not cached. After the two traps the handler returns
behind the call, so the next line is off the program's path, and split bundles run before the
program calls into another uncached line. A refill of the off-path line that went out ahead of
the redirect would make that call's refill wait for it, which hides the split cycles from the
cycle rule. The refills are slow (``+bus_delay=100``), so that the wait outlasts the split
bundles.

Random programs with DMA
~~~~~~~~~~~~~~~~~~~~~~~~

The random programs ``rand_BUILD_SEED`` run with random interrupts (``+irq_random=16``), and
those of seed 9 (``rand_large_9``, ``rand_small_9``, ``rand_p2_9`` and ``rand_d2_9``) also with
32 random DMA transfers beside the program (``+dma=32`` in their ``.args`` sidecars). The device programs ``device_fifo`` and
``randdev_*`` run with ``+device_bus=1``. The programs ``randdma_BUILD_SEED`` come from the
generator's ``--dma-window`` option, which keeps every load and store of the program's data
window on the lower halfword of its word (a word access becomes a halfword access). They run
with 48 random DMA transfers, half of them into the upper halfwords of that window
(``+dma_race=rand_window``), and with random interrupts.

The programs ``randhaz_BUILD_SEED`` come from the generator's ``--hazard`` option. Each pairs a
producer and a consumer of one register at every producer slot, consumer slot, operand (rs1,
rs2 or accumulator) and distance of 1 to 4 bundles, several at once, with two writers of one
register in one bundle, and places divides, same-bank loads, loads behind partial stores and
sub-word store bursts between them. Consumers are ALU, multiply and MAC operations, branches,
JALR, store data and load and store addresses. Seeds 1 to 4 each take a quarter of the
combinations, and the body runs twice so that its branches also meet a trained BTB. They run
without interrupts and are held to the cycle-count rules.

The programs ``randpipe_BUILD_SEED`` come from the generator's ``--pipeline`` option. Their body
overlaps short motifs: two to four writers of one register in one bundle (sometimes entered
between the writers) read 1 to 4 bundles later, producers and readers with a divide, a bank
conflict, a drain or a window load between them, accumulator chains across the halves of the
bundle with the saturation edges as operands, JALR whose target comes from AUIPC, a table, a
multiply or a divide and changes with the pass (misaligned targets included), branches behind
held groups, CSR writes read back in the next bundle, window stores read back at once, divides
in both halves of a bundle, and the marks that arm ``+gpr_upset`` and ``+acc_upset``. The body
runs three times. Seeds 3 and 4 run with both upsets armed, and seed 5 runs with the checker
self-test every 40 cycles and is not held to the cycle-count rules (their ``.args`` and
``.cfg`` sidecars). ``--motifs`` narrows a program to some of the motifs. They run without
interrupts, and seeds 1 to 4 are held to the cycle-count rules.

Known deviations and limits
---------------------------

* The count of steps skipped while a device store is on the bus saturates at 255. A store that
  stays on the bus for more than about 510 cycles can therefore let mandatory mode gain cycles
  on the rule.
* The count of steps that the window queue stays busy after its last write saturates at 7,
  which APB transfers that hold the queue for many cycles can reach.
* A divide whose two engines' quotients still differ after one restart is passed to the
  checker, which withholds it. Both lanes keep their own results, so the replay finds the
  results different again and restarts once, which takes more than the replay target. Two
  upsets in one divide are needed for this.
