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
``PHASE_ENTRIES``          64                              not built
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
* A branch or jump whose target is not word aligned raises an instruction-address-misaligned
  exception on the branch slot, with ``mtval`` holding the target.
* FENCE and FENCE.I wait until every older store has drained. The core decodes only the
  ``funct3`` field of the MISC-MEM opcode and ignores every other field. ``funct3`` 0 is FENCE,
  1 is FENCE.I, and every other value is an illegal instruction.
* WFI acts as a NOP until the interrupt controller is present.
* ECALL raises environment call from M-mode (cause 11). EBREAK raises breakpoint (cause 3).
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
``imm6 + 1`` bundles that starts at the next bundle. Hardware loops are not yet built: in this
release LPSETUP raises an illegal-instruction exception.

Pipeline
--------

Every bundle passes eight stages in order. A bundle that runs as two issue groups passes them
as two groups, one cycle apart.

======= =========================================================================================
Stage   Work
======= =========================================================================================
F1      Next-PC select, BTB lookup, ITCM access, MPU fetch check, phase-table range compare
F2      ITCM data with check bits, phase-table priority select, NOP and unit-class predecode
D       Per-lane decode and check of every instruction word, bundle-rule check, steering into
        issue groups, interlock
RR      GPR and accumulator read with the SECDED syndrome computed beside it, bypass from CK
        and WB
EX1     ALU, branch resolution, address generation and MPU data check, DTCM bank request,
        multiply stage 1, divider, bypass from EX2 and CK
EX2     Multiply-accumulate stage 2, DTCM data and load alignment, store-buffer forwarding and
        slot-0 merge, store-buffer allocation
CK      Checker compares every checked pair, results are SECDED encoded, verdict registered
WB      Commit gate decides, and every architectural write of the group takes effect
======= =========================================================================================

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

The divider is iterative with a fixed latency of ``DIV_CYCLES`` = 34 cycles that does not
depend on the operands. A divide holds its group in EX1 for that time (33 stall cycles), and
every younger group waits behind it.

CSR accesses and the other system operations serialize. Their bundle waits in D until every
older group has committed and the store buffer is empty, and the bundles after it are
refetched once it has committed.

Branches
~~~~~~~~

The BTB predicts taken branches and jumps in F1, so a correctly predicted taken branch costs
no cycle. Branches resolve in EX1. A mispredicted branch redirects fetch one cycle later
through a register, so a mispredict costs 4 cycles. The BTB is trained when the last group of
the branch's bundle commits.

Bypass
~~~~~~

Results reach a consumer over these paths:

* In EX1, from the EX2 and CK registers, which hold the results of the two next older
  groups.
* In RR, from the results in CK and WB, over the value read from the register file.
* In EX2, the accumulate operand of a multiply-accumulate from the accumulator results in CK
  and WB.

The youngest older writer of a register wins, and inside one group the writer in the higher
slot wins. A shadow lane takes every bypassed operand from the producer's shadow copy when the
producer was checked, and from the main copy otherwise. Main and shadow copies of every result
travel to WB for this purpose, so a flip in either copy makes the consumer pair disagree.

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

The mode of a bundle comes from the default mode register ``CFG_MODE`` (configuration offset
``0x000``, bits 1:0: 0 off, 1 opportunistic, 2 mandatory, 3 reserved and treated as
mandatory), which resets to mandatory. A write to ``CFG_MODE`` applies to bundles decoded after
the APB transfer completes.

Lane roles and the group record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

D turns a bundle into one or two issue groups. A group gives each lane a role (main, shadow or
idle) and the slot it executes. Steering runs in two copies, one feeding the main lanes and one
feeding the shadow lanes. Every lane record carries the group record from its own copy:

* the bundle PC,
* the first and last slot of the group,
* the next resume PC (the address of the slot after the group, or of the next bundle),
* the mode and whether the group is the first or second of a split bundle.

The checker compares the group records of each checked pair, and the commit gate requires
every lane's copy to agree. A flip in one copy of the steering state therefore withholds the
group instead of committing part of a bundle or a slot twice.

Phase table
~~~~~~~~~~~

The phase table holds ``PHASE_ENTRIES`` ranges, each with a start, an end and a mode. The mode
of a bundle is that of the lowest-numbered valid entry whose range ``[start, end)`` holds the
bundle PC, and a bundle that matches no entry takes ``CFG_MODE``. An entry with a parity error
is treated as mandatory and reported to the safety manager. The phase table is not yet built,
and every bundle takes ``CFG_MODE``.

Re-pairing
~~~~~~~~~~

A pair that is marked permanently faulty executes nothing. In the large build its slots are
re-paired onto a substitute healthy pair that has the units they need. The slot-to-pair map
(mandatory mode) and the slot-to-lane map (off and opportunistic modes) are static tables,
recomputed over several cycles whenever the faulty-pair vector changes, and issue is held
meanwhile. Groups are then contiguous slot ranges. A group ends before the first slot whose
mapped pair or lane is already used in it, so slots still commit in order. If no healthy pair
can run an operation class, the core raises the fatal fault and halts. In the small build a
faulty pair is a fatal fault. Re-pairing is not yet built, and no pair is ever marked faulty.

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
so a flip in the WB register reaches the register file clean. A consumer that took the flipped
value through the WB bypass mismatches its shadow and replays once, and the replay reads a
clean word. The commit record shows the corrected value.

Commit gate
~~~~~~~~~~~

The commit gate in WB commits a group only when all four conditions hold:

1. Every checked pair had a clean registered verdict.
2. No operand of the group carried a correctable ECC error.
3. The main and shadow copies of the write controls agree in this cycle. The write controls
   are the destination and its write enables, the load and store enables, branch taken and
   target, the CSR write, the exception and the group record. The gate also recomputes the
   registered verdict and requires it to agree.
4. The group's bundle PC and first slot equal the architectural resume PC.

The gate also compares the hardware-loop state each group carries with the triplicated
committed loop state and withholds the group when they differ. Hardware loops are not yet
built, and this comparison is not yet built.

When a condition fails, the gate withholds every write of the group in that cycle and reports
the first failing cause in this order: 1 mismatch, 2 ECC, 3 write controls, 4 resume PC. An
uncorrectable operand error does not withhold the group. It raises a machine check on the
lowest slot that read the operand.

Commit is slot precise. A group whose slot ``j`` raises an exception commits its slots before
``j`` and none from ``j`` on. The architectural resume PC is the address of the next slot to
commit. It is held in three copies with a voter, and it advances only from the agreed next
resume PC: to the next group, the next bundle, a branch target, a loop start or a trap
vector.

Rollback
~~~~~~~~

On a withheld group the rollback controller does all of the following:

* It flushes every younger group in F1 to CK.
* It removes every uncommitted store-buffer entry.
* It lets the register file rewrite, with corrected values, every entry that a read found with
  a correctable error.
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
no DMA transfer is granted and no read-modify-write or scrub starts, other than the rollback's
own corrections, so nothing delays the refetch or the replayed loads. Full-word store-buffer
drains go on, because they take a bank only when no load asks for it. The load-store unit
holds read-modify-writes and scrubs back for the first 8 cycles of a window only. A replayed
bundle that serializes, or whose store finds the buffer full, waits in D until the buffer has
drained, so an unbounded hold on a committed sub-word store would never let it leave D. A
replayed group that leaves EX1 on time is in EX1 well inside those 8 cycles. A second upset
during a replay replays again.

Retry counting
~~~~~~~~~~~~~~

The rollback record holds the resume PC in SECDED form, the cause, a count of consecutive
replays of the same resume PC and a count per pair of consecutive mismatches there. A commit
clears the counts, and a withhold in which a pair does not mismatch clears that pair's count.
The counts saturate at 15.

A pair whose count reaches ``PAIR_FAIL_LIMIT`` (programmable, 3 after reset) is marked
permanently faulty, re-paired and reported. A bundle whose replay count reaches
``REPLAY_LIMIT`` (programmable, 8 after reset) raises the fatal fault. Both limits are not yet
built. The counts are kept, but neither limit acts.

Divider reuse
~~~~~~~~~~~~~

Each divider keeps its last operands and result. In the replay window a divide with the same
operands reuses the kept result and takes one cycle in EX1, unless the pair's field mask showed
a result mismatch, in which case the divider discards its result and divides again. A replay
of a divide whose own result mismatched therefore cannot meet the replay target (see "Known
deviations and limits").

Exceptions and traps
--------------------

Exceptions are slot precise. When slot ``j`` of a group raises an exception, the slots of the
group before ``j`` commit and ``j`` and every later slot do not. The core then traps:

* ``mepc`` receives the address of slot ``j`` (bundle PC + 4j).
* ``mcause`` receives the cause, ``mtval`` the value from the table below.
* ``mstatus.MPIE`` receives ``mstatus.MIE``, ``mstatus.MIE`` is cleared and ``mstatus.MPP``
  reads 3.
* Execution continues at ``mtvec`` with the low bits cleared to the bundle alignment.

MRET continues at ``mepc``, sets ``mstatus.MIE`` from ``mstatus.MPIE`` and sets ``MPIE``.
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

An uncorrectable ITCM error is an instruction access fault on that slot, and an uncorrectable
DTCM error on a load is a load access fault. A machine check also raises the fatal fault
output. Cause 8 is raised only once user mode is built.

Interrupts
~~~~~~~~~~

The interrupt controller has 64 sources (``irq_i``). Each source has an enable, a pending bit,
a trigger type (level or rising edge) and a 4-bit priority, all in the configuration
registers. A level source is pending while its input is high. An edge source becomes pending
on a rising edge of its input and stays pending until its interrupt is taken or software
clears it.

Among the pending and enabled sources, the one with the highest priority wins, and on a tie
the lowest source number wins. The winner is taken when its priority is above the current
interrupt level, ``mstatus.MIE`` is set and ``mie`` bit 11 (MEIE) is set. Priority 0 is
therefore never taken.

An interrupt is taken only at a bundle boundary, never between the groups of one bundle. When
it meets a withheld group, the replay commits first. On entry ``mepc`` receives the resume PC,
``mcause`` receives ``0x8000_0000 + 16 + source``, ``mtval`` receives 0, the ``mstatus`` bits
change as for an exception, the previous interrupt level is saved and the level is set to the
source's priority. The vector is the ``mtvec`` base plus the source number times the bundle
size, so source 0 enters at the exception entry and its handler tells the two apart by
``mcause`` bit 31. MRET restores the saved level, which allows nesting once the handler sets
``mstatus.MIE`` again.

Once the request of a device load has been issued on the bus, interrupts and debug halts are
held off until the load's bundle has committed, and the held response is kept through any
replay in between. An interrupt cannot therefore make the load's side effect happen twice.

The interrupt controller is not yet built. ``irq_i`` is ignored, ``mie`` accepts writes and
reads 0, ``mip`` reads 0 and WFI acts as a NOP.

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

A halt follows the same boundary rules as an interrupt. While halted the pipeline is empty and
the store buffer has drained. Debug run control is not yet built, and every debug transfer ends
with an error response and no effect.

Privilege and memory protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core has machine and user modes. MRET enters the mode held in ``mstatus.MPP``, and a trap
always enters machine mode. The MPU has 8 regions, each with a base, a limit and read, write,
execute, user and lock fields. The lowest-numbered region that holds the address decides. User
mode may access only addresses of a region with the user field set and the needed permission.
Machine mode may access every address except where a locked region denies it. A locked region
cannot be changed until the core reset. Fetches are checked in F1 and data accesses in EX1, and
a violation is a precise instruction, load or store access fault.

User mode and the MPU are not yet built. The core always runs in machine mode, and
``mstatus.MPP`` reads 3.

Control and status registers
----------------------------

========== ============ =========================================================== ========
Address    Name         Contents                                                    Access
========== ============ =========================================================== ========
``0x300``  mstatus      MIE (bit 3), MPIE (bit 7), MPP (bits 12:11, reads 3)        RW
``0x301``  misa         ``0x40801100`` (RV32, I, M, non-standard extensions)        RO
``0x304``  mie          reads 0 until the interrupt controller is present           RW
``0x305``  mtvec        trap base, low bits read as zero to the bundle alignment    RW
``0x340``  mscratch     scratch                                                     RW
``0x341``  mepc         exception PC, bits 1:0 read as zero                         RW
``0x342``  mcause       cause, every bit writable                                   RW
``0x343``  mtval        trap value                                                  RW
``0x344``  mip          reads 0 until the interrupt controller is present           RO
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
instruction. Every writable field
resets to 0. Read-only fields and registers (``misa``, ``mstatus.MPP`` and the identity
registers) hold their fixed values.

A CSRRS or CSRRC whose rs1 is ``x0``, and a CSRRSI or CSRRCI whose immediate is 0, does not
write, so it is legal on a read-only register. A CSRRW or CSRRWI always writes, so on a
read-only register it is an illegal instruction even with rd ``x0``.

``minstret`` counts committed operations. NOP slots and slots that are not issued are not
operations, and a slot that traps does not count. A read of ``minstret`` returns the operations
committed before it in program order, so the earlier slots of its own bundle are counted, as if
the slots ran one after the other. A read of ``minstreth`` does not see a carry out of those
earlier slots. A write to ``minstret`` or ``minstreth``
replaces that word of the count when the bundle commits, and the writing bundle's own
operations are not added. ``mcycle`` counts every clock cycle after the core reset, and a write
to one of its words sets that word when the bundle commits.

The CSRs below are planned with the units that use them. They are not yet built, and an access
to them is an illegal instruction in this release.

================ =============== ==============================================================
Address          Name            Contents
================ =============== ==============================================================
``0x7C0``        mintlevel       current interrupt level (bits 3:0), saved level (bits 7:4)
``0x7C4``        lpstart0, 1     hardware-loop start (``0x7C4`` and ``0x7C5``)
``0x7C6``        lpend0, 1       hardware-loop end (``0x7C6`` and ``0x7C7``)
``0x7C8``        lpcount0, 1     hardware-loop count (``0x7C8`` and ``0x7C9``)
``0x7D0``        mpubase0 to 7   MPU region base (``0x7D0`` to ``0x7D7``)
``0x7D8``        mpulimit0 to 7  MPU region limit, inclusive (``0x7D8`` to ``0x7DF``)
``0x7E0``        mpucfg0, 1      MPU fields, 8 bits per region, regions 0 to 3 in
                                 ``mpucfg0``: read (bit 0), write (1), execute (2),
                                 user (3), lock (7)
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

Instructions are fetched from the ITCM only. A fetch from any other address raises an
instruction access fault with ``mtval`` holding the PC. Loads and stores reach the DTCM. A load
or store to the ITCM, to the part of an aperture beyond the TCM size, to the local register
window or to a device address raises a load or store access fault in this release, because the
local register port and the AXI master are not built yet.

The local register window, once built, maps its offsets ``0x000`` to ``0xFFF`` onto the
configuration registers at the same offsets. Only aligned word loads and stores reach them. A
narrower access, or an access to the rest of the window, raises an access fault. A window load
is issued like a device load, without a bus transfer, and a window store drains through the
store buffer.

ITCM
~~~~

The ITCM is ``NUM_SLOTS`` word columns of 2048 x 39 macros, as many rows deep as its size
needs, so one access returns a whole bundle with its check bits. Instruction words keep their
check bits until D, where each lane checks its own copy and every word of the bundle is
checked, NOPs included. A correctable error withholds the group, and the word is corrected in
the ITCM in the cycle after D detects it.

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
mismatch. Each lane checks its copy of the bank word against its own address beside its use,
as for register reads. The bank is read again if either lane has not yet taken the word. A correctable error withholds the group and the rollback corrects the
word, so the replay reads it clean. An uncorrectable error is a load access fault.

A load reads its bank once in EX1. While its group is held in EX1, every later write to that
word (a drain, the write of a read-modify-write or a scrub) is copied into the held load word,
so the load returns the word as it stands in the cycle its group leaves EX1. No write can then
come between the value a load returns and its use.

Store buffer
~~~~~~~~~~~~

Stores reach the DTCM through a store buffer of at least 8 entries (16 as built). An entry
holds the word address, byte strobes and data in SECDED form, and its pointers and valid bits
are triplicated. Entries are handled as follows:

* They are allocated in program order in EX2. A full buffer stalls issue.
* The commit gate marks the entries of committed slots in WB.
* Committed entries drain in order. An entry becomes eligible to drain on the fourth step (see
  "Cycle-count rules") after its bundle left EX1.
* A rollback removes every entry that is not committed. Committed entries stay and drain.

A load forwards from the youngest older entry that writes one of its bytes, when that entry
covers every byte the load reads. When that entry covers only part of them, the load waits in
EX2. The drains up to and including the awaited entry take the bank ahead of the core's loads.
Each drained word is copied into the waiting load's word as it is written, and after the awaited
drain the load forwards and merges as in its first cycle.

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
the AXI master. A device load issues when all of these hold:

* its group is the oldest uncommitted group,
* its shadow address has been compared clean,
* no operand of the group carries an ECC flag,
* no older slot of the group raises an exception,
* every committed store-buffer entry has drained and been acknowledged.

Younger groups may already hold uncommitted entries, so a device load never waits for an empty
buffer. When an older store sits in an earlier slot of the load's own group, the gate first
commits the slots before the load, the store drains, and then the load issues. No store is
forwarded to a device load.

The response is held in SECDED form, tagged with the bundle PC, slot and address, and given to
both lanes. A replay of the same uncommitted load reuses it only when all three tags match. The
held response is invalidated when its load's slot commits, and a trap discards it. Device
stores drain through the store buffer like any store. A write error response is imprecise and
is reported as a bus-error interrupt and a safety record.

Device accesses are not yet built. A device load or store raises an access fault.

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
of bits, in exactly two bits, or in one run of adjacent bits (as a carry makes). Any other
difference reads clean for 1 in 64 of the possible differences. The unit testbench of the codes
(``dv/unit/secded``) checks the guarantee over every difference of the 17-bit offset.

The syndrome is the XOR of the stored and recomputed check bits. A zero syndrome is clean. A
syndrome equal to a data column is a correctable error in that bit, and one equal to a check
column a correctable error in that check bit. Every other syndrome is uncorrectable.

The all-zero word is a valid (39,32) codeword, so GPRs reset to all-zero codewords.

Safety manager and fault outputs
--------------------------------

The safety manager keeps the first and the latest error syndrome (cause, pair, field mask and
bundle PC) and saturating counters of mismatches per pair, replays, corrected and uncorrected
errors of the GPRs, the accumulators, the ITCM and the DTCM, I-cache parity errors, faulty
pairs and self-test failures. Its outputs are the fault outputs below.

The periodic checker self-test is off after reset and runs with a programmable period. It asks
D for test groups that carry no operations. During a test group it drives every input of the
checker and the commit gate, ECC flags, resume PC and slot inputs included, and reads the
gate's write enables back through a capture register. It checks that every forced mismatch is
flagged and withheld and that every unforced pair passes. The test group's own marker keeps
the enables from reaching any storage. The patterns must reach 95 % stuck-at coverage of the
synthesized checker and commit-gate netlist, and a self-test failure is a fatal fault.

The safety manager and the self-test are not yet built. The fault outputs behave as follows in
this release.

======================= ===================================================================
Output                  Behaviour in this release
======================= ===================================================================
``fault_corrected_o``   One-cycle pulse for every group withheld because of a correctable
                        ECC error
``fault_fatal_o``       High from the first machine check until the core reset
``fault_pairs_o``       Zero
======================= ===================================================================

Resets
------

The core has one clock and three resets. Each reset input is active low and may be asserted
at any time. Each is synchronized to ``clk_i`` by two flops on assertion as well as on
release, and a third flop drives the domain's resets, so a reset of one domain is timed like
data where it meets a domain that keeps running. The synchronizer raises a block one cycle
before the domain's flops enter reset and drops it with the release. While the block is
raised, the domain's TCM enables are held low. A reset must stay asserted for at least four
``clk_i`` cycles with the clock running, and the power-on reset asserts all three with the
clock running. The domain's flops hold their power-on values for the first three edges of
reset. At power-on the core may therefore access its TCMs in those edges, so TCM contents are
defined only once they have been written after the reset has reached the core (by zeroing, by
DMA, or by the testbench's loader three edges into reset).

The AXI VALID outputs of both ports (``m_axi_awvalid_o``, ``m_axi_wvalid_o``,
``m_axi_arvalid_o``, ``s_axi_bvalid_o`` and ``s_axi_rvalid_o``) are forced low straight from
``bus_rst_ni``, so they are low for the whole reset, power-on included.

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
                load, a bus-error record for a store).
``dbg_rst_ni``  Resets the debug port and the debug registers (breakpoints, halt-on-reset).
                A halted core resumes at the PC where it halted.
=============== ===========================================================================

No port accepts a transfer while the logic behind it is in reset:

* The configuration APB answers ``PSLVERR`` with no effect while the core reset or the bus
  reset is asserted.
* The debug APB answers ``PSLVERR`` with no effect while the debug reset is asserted.
* While the core reset is asserted or the TCMs are being zeroed, the AXI slave completes every
  transfer with ``SLVERR`` and no effect. After a core reset alone it takes the remaining W
  beats of an open burst without writing and answers ``SLVERR``.
* After a core reset alone the AXI master discards the responses to requests made before the
  reset and issues nothing new until they have all returned.

TCM zeroing
~~~~~~~~~~~

``tcm_init_i`` is sampled in the first cycle after the core reset is released. When it is
high, every ITCM word is written with the zero codeword and every DTCM word with zero data
whose check bits carry the word's address. The ITCM takes one row of bundles per cycle
(``ITCM_BYTES / (4 * NUM_SLOTS)`` cycles) and the DTCM one word per bank per cycle
(``DTCM_BYTES / 32`` cycles), both at once. Fetch may start only after both TCMs are zeroed.
When ``tcm_init_i`` is low, the TCM contents are kept.

Cycle-count rules
-----------------

Shadows use only lanes that would otherwise be idle and touch no shared resource, so a program
takes exactly the same cycles in opportunistic mode as in off mode. In mandatory mode it takes
the off-mode cycles plus one cycle per split bundle. A split bundle counts when its second
group issues and its first group does not trap.

Three rules make the split's extra cycle a pure delay:

1. Interlocks are evaluated per bundle (see "Latencies").
2. The front end, I-cache miss requests included, is frozen while D issues a second group.
3. The memory back end (bank grants, drains, read-modify-writes, scrubs and the full-buffer
   check) advances in steps. A step is every cycle except the first cycle in which a split
   bundle's second group is in EX1. A second group that waits in EX1 for longer therefore
   still lets drains proceed in its later cycles. Drain eligibility is counted in steps.

These figures hold with the self-test off and the bus idle. A split cycle that falls inside a
wait for an AXI response is absorbed by the wait (see "Known deviations and limits").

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
last slot. Each case sweeps the upset over every cycle of the program in mandatory mode.

======================== ==================================================================
Case                     Upset
======================== ==================================================================
branch_and_store         Bit 0 of the exception value in lane 0's CK record, so the pair
                         mismatches in whichever group holds the upset.
second_upset_in_replay   The same upset, and again 0 to 8 cycles after the first withhold,
                         so the replay is upset once more.
ecc_on_one_port          Lane 0's operand ECC flag in RR, so only one read port of the pair
                         reports an error.
======================== ==================================================================

A case passes when every run is masked or corrected, at least one run shows a withhold (two for
the second upset), and no replay takes more than 10 cycles. With a second upset the time from
the first mismatch to the commit may reach 20 cycles, one replay budget for each upset.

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

On eight threads ``commit_replay`` explores 6,664 states in under a second, and
``lsu_pipeline`` explores 9,784,289 states in about four minutes. Both report no error. The
models leave out several banks, DMA and scrub in the pipeline model, interrupts, more than one
device load in flight and the I-cache. The pipeline model reads the bank in the cycle a load's
group leaves EX1, where the design reads once and copies later writes into the held word. Both
return the same data, and the model does not check the design's three-cycle read-modify-write.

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

The device serves a read at its AR handshake, so the FIFO pops in bus order. Its ready
outputs are high on a random share of cycles (``+bus_ready``, 70 percent by default) and each
response follows its request after a random delay of 0 to ``+bus_delay`` cycles (6 by
default), both drawn from the run's seed. The I-cache refill ID is served from the same map.

The harness checks the following on every run:

* Every committed device load, and every load access fault that an error response caused,
  took exactly one read on the bus since the previous one, of the load's address and size.
* Every committed device store reaches the bus exactly once, in commit order, with the
  store's address, size, strobes and data. No write reaches the bus without a committed store.
* A device load's read goes out only after every older device store has its write response.
* The request fields of each ID are those of the interface guide, at most one device load, one
  device store and one refill are outstanding, each request holds its payload until its
  handshake, and no master valid is high while the bus reset is asserted.
* At the end of the run the device RAM and the FIFO count equal the reference model's.

The random program generator adds device loads and stores with ``--device`` (programs
``randdev_BUILD_SEED``): loads and stores of the device RAM and loads of both FIFO registers,
through a base register that points 1 KiB below the FIFO.

``+device_bus=1`` tells the reference model that device accesses reach the bus. It stays 0
until the AXI master is built. With 0 the model predicts access faults for device accesses, as
this release raises them, and the device must see no transfer at all. A device store that
meets an error response is an imprecise bus error, which the model does not predict, so the
test programs store only to the device RAM.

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

Safety registers at the end of a run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+safety=1`` the testbench reads the safety manager over the configuration port after the
program has ended and compares it with what it saw on the trace. It stays 0 until the safety
manager is built, because its registers answer ``PSLVERR`` before that.

====================================== ===============================================
Register                               Expected value
====================================== ===============================================
``CNT_MISMATCH(p)``                    cycles in which the trace reported a mismatch
                                       of pair ``p``
``CNT_REPLAY``                         withheld groups on the trace
``SAFE_FIRST``, ``SAFE_LAST`` bit 31   set exactly when a group was withheld or a
                                       mismatch was reported
every other counter, ``SAFE_FAULTY``   zero after a run with no withhold and no
                                       mismatch, not compared otherwise
``SAFE_LIMITS``                        the reset value ``0x0803`` or the value the
                                       program's configuration writes gave it
====================================== ===============================================

``fault_fatal_o`` must also be low after a run with no withhold and no mismatch.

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
read them.

Bundles that a table entry holds split in all three runs of a program, so the split count
that the testbench reports (``splits=`` on its summary line) counts only the split bundles
that take ``CFG_MODE``. The cycle rule then reads as before: the mandatory run takes the
off-mode cycles plus that count, and the opportunistic run takes the off-mode cycles.

Known deviations and limits
---------------------------

* A split cycle that falls inside a wait for an AXI response is absorbed by the wait, so in
  mandatory mode code that waits on the bus may take up to one cycle less per such split than
  off mode plus one cycle per split bundle.
* A split bundle with a divide in each of its groups runs the two divides one after the other,
  because both groups use the divide lanes of pairs 0 and 1. In mandatory mode such a bundle
  takes ``DIV_CYCLES - 1`` cycles more than off mode plus its one split cycle.
* A replayed divide whose own result mismatched divides again and takes ``DIV_CYCLES`` more
  cycles, so it cannot meet the 10-cycle replay target.
