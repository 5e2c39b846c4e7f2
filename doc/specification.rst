Coriander-DSP specification
===========================

Coriander-DSP is a VLIW digital signal processor core whose issue lanes are paired for fault
tolerance. Both lanes of a checked pair execute the same operation, a checker compares
everything the pair would write, and a commit gate withholds every write of a group that fails.
The failing group is then replayed from the first slot that has not committed. The scheme
follows "A Novel Phase-based Low Overhead Fault Tolerance Approach for VLIW Processors"
(Sartor et al., Section II). Its processor, pipeline and figures are not used here.

This document is the reference for software, for integration and for verification. Port and
register details are in the interface guide (``interface.rst``).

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
  address-misaligned exception and has no effect.
* A branch or jump whose target is not word aligned raises an instruction-address-misaligned
  exception on the branch slot, with ``mtval`` holding the target.
* FENCE and FENCE.I wait until every older store has drained. WFI acts as a NOP until the
  interrupt controller is present.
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

The shifts ``>>`` in the table are arithmetic shifts of the exact product, which rounds the
result half up. MULQ15 and MULQ31 are multiply operations and sit only in the multiply slots.
Every other operation of this table runs in any slot.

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

Address map
-----------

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
11    environment call from M-mode       0
24    machine check (uncorrectable GPR   0
      or accumulator error)
===== ================================== =================================================

An uncorrectable ITCM error is an instruction access fault on that slot, and an uncorrectable
DTCM error on a load is a load access fault. A machine check also raises the fatal fault
output.

Control and status registers
----------------------------

========== ============ =========================================================== ========
Address    Name         Contents                                                    Access
========== ============ =========================================================== ========
``0x300``  mstatus      MIE (bit 3), MPIE (bit 7), MPP (bits 12:11, reads 3)        RW
``0x301``  misa         ``0x40801100`` (RV32, I, M, non-standard extensions)       RO
``0x304``  mie          reads 0 until the interrupt controller is present          RW
``0x305``  mtvec        trap base, low bits read as zero to the bundle alignment    RW
``0x340``  mscratch     scratch                                                     RW
``0x341``  mepc         exception PC, bits 1:0 read as zero                         RW
``0x342``  mcause       cause                                                       RW
``0x343``  mtval        trap value                                                  RW
``0x344``  mip          reads 0 until the interrupt controller is present          RO
``0xB00``  mcycle       cycle count, low word                                       RW
``0xB02``  minstret     committed operations, low word                             RW
``0xB80``  mcycleh      cycle count, high word                                      RW
``0xB82``  minstreth    committed operations, high word                            RW
``0xF11``  mvendorid    0                                                           RO
``0xF12``  marchid      0                                                           RO
``0xF13``  mimpid       0                                                           RO
``0xF14``  mhartid      0                                                           RO
========== ============ =========================================================== ========

An access to an address not in the table, or a write to a read-only register, is an illegal
instruction. ``minstret`` counts committed operations. NOP slots and slots that are not
issued are not operations, and a slot that traps does not count.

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
  divided by 4, takes the ``k``-th 7-bit value of weight 2 in ascending order (``0x03``,
  ``0x05``, ``0x06``, ``0x09``, ...), and its column is XORed into the check bits like a
  data bit. A read of the wrong row then shows as an uncorrectable error.

The syndrome is the XOR of the stored and recomputed check bits. A zero syndrome is clean. A
syndrome equal to a data column is a correctable error in that bit, and one equal to a check
column a correctable error in that check bit. Every other syndrome is uncorrectable.

The all-zero word is a valid (39,32) codeword, so GPRs reset to all-zero codewords.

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

Checking modes
--------------

In the paired scheme each bundle runs in one of three checking modes. In off mode slot ``s``
runs on lane ``s`` and nothing is checked. In opportunistic mode every pair whose shadow slot
``p + H`` holds a NOP (or is not issued) runs a copy of slot ``p`` on lane ``p + H`` and is
checked, at no cost in cycles. In mandatory mode every issued slot is checked. A bundle whose
shadow slots all hold NOPs runs as one group, and any other bundle is split into two groups:
slots 0 to ``H - 1`` first and slots ``H`` to ``NUM_SLOTS - 1`` second, each on lanes 0 to
``H - 1`` and shadowed on lanes ``H`` and up. In the dedicated scheme lane ``s + NUM_SLOTS``
always shadows slot ``s`` and every bundle is checked in one group, whatever the mode.

The mode of a bundle comes from the default mode register ``CFG_MODE`` (configuration offset
``0x000``, bits 1:0: 0 off, 1 opportunistic, 2 mandatory, 3 reserved and treated as
mandatory), which resets to mandatory. The phase table, which overrides it by PC range, is not
yet built. A write to ``CFG_MODE`` applies to bundles decoded after the APB transfer
completes.
