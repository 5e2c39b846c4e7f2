Coriander-DSP interface guide
=============================

This guide lists what you see at the ports and registers of the core. Behaviour behind them
is in the Coriander-DSP specification. Both shipped builds have the same ports with the same
widths. In builds with fewer than four pairs the upper bits of ``fault_pairs_o`` read zero.

Ports
-----

Every port is synchronous to the rising edge of ``clk_i``. The core has no other clock.

Clock, resets and straps
~~~~~~~~~~~~~~~~~~~~~~~~

================== ===== ====== =============================================================
Port               Dir   Width  Description
================== ===== ====== =============================================================
``clk_i``          in    1      Core clock
``bus_rst_ni``     in    1      Bus reset, active low. Resets the AXI and configuration APB
                                boundary logic.
``rst_ni``         in    1      Core reset, active low. Resets the pipeline, register files,
                                store buffer, CSRs and configuration registers.
``dbg_rst_ni``     in    1      Debug reset, active low. Resets the debug port.
``boot_addr_i``    in    32     First PC after the core reset. Sampled when fetch starts.
``fetch_enable_i`` in    1      Fetch starts at the first rising edge with this input high
                                after the core reset. It is ignored afterwards.
``tcm_init_i``     in    1      Sampled at the fourth edge that sees ``rst_ni`` high (see the
                                table of reset edges). When high, both TCMs are written with
                                zero codewords before fetch may start.
================== ===== ====== =============================================================

The reset inputs may come from any source. The specification's section "Resets" gives how they
are synchronized, their minimum length and what each does alone. The VALID outputs of both AXI
ports and the address and write data READY outputs of the AXI slave are low whenever
``bus_rst_ni`` is low, in the same cycle and without a clock edge. You may drop the VALID inputs
of the AXI slave and ``cfg_psel_i`` as soon as the pin falls. The transfer that this cuts has no
effect.

Each reset is sampled at the rising edges of ``clk_i``. Count the edges from the first edge at
which the reset input is seen low (assertion) or high (release). Hold a reset low for at least
four edges.

============================ ========== ===================================================
Event                        Edge       What you see from the cycle after that edge
============================ ========== ===================================================
Domain blocked               2nd low    The domain's ports refuse new transfers (table
                                        below), and its TCM enables are low.
Domain in reset              3rd low    The domain's flops hold their reset values.
Domain live again            3rd high   The block drops, the domain runs.
Core side of the             4th high   A configuration APB transfer whose access phase
configuration APB live                  follows this edge takes effect.
============================ ========== ===================================================

While a domain is blocked or in reset its ports answer as follows. A transfer that starts in
the first cycle after the domain is live again follows the normal handshake. After a bus reset
the AXI slave holds its address READY outputs low until the TCMs have finished the beats they
held, which takes at least one more cycle.

=============================== ================================================================
Port                            While the bus domain (``bus_rst_ni``) or the core domain
                                (``rst_ni``) is blocked or in reset
=============================== ================================================================
APB configuration slave         ``PSLVERR`` with no effect, for either domain
AXI slave                       Bus domain: ``AWREADY``, ``WREADY`` and ``ARREADY`` low, no
                                beat reaches a TCM. Core domain: every beat answers ``SLVERR``
                                with no effect.
AXI master                      Bus domain: requests from the core are refused, and every
                                request the core had handed over completes with an error.
                                Core domain: requests from the core are refused.
APB debug slave                 ``PSLVERR`` with no effect while the debug domain is blocked or
                                in reset
=============================== ================================================================

AXI4 master
~~~~~~~~~~~

The master is 128 bits wide with a 4-bit ID (``M_ID_W``). It carries every AXI4 signal except
region, QoS and user signals.

=================================================== ===== ====== ==============================
Port                                                Dir   Width  Description
=================================================== ===== ====== ==============================
``m_axi_awid_o``, ``m_axi_arid_o``                  out   4      Transaction ID
``m_axi_awaddr_o``, ``m_axi_araddr_o``              out   32     Byte address
``m_axi_awlen_o``, ``m_axi_arlen_o``                out   8      Burst length minus one
``m_axi_awsize_o``, ``m_axi_arsize_o``              out   3      Bytes per beat, log2
``m_axi_awburst_o``, ``m_axi_arburst_o``            out   2      Burst type
``m_axi_awlock_o``, ``m_axi_arlock_o``              out   1      Always 0
``m_axi_awcache_o``, ``m_axi_arcache_o``            out   4      Memory type
``m_axi_awprot_o``, ``m_axi_arprot_o``              out   3      Protection type
``m_axi_awvalid_o``, ``m_axi_arvalid_o``            out   1      Address valid
``m_axi_awready_i``, ``m_axi_arready_i``            in    1      Address ready
``m_axi_wdata_o``                                   out   128    Write data
``m_axi_wstrb_o``                                   out   16     Write strobes
``m_axi_wlast_o``                                   out   1      Last write beat
``m_axi_wvalid_o``                                  out   1      Write valid
``m_axi_wready_i``                                  in    1      Write ready
``m_axi_bid_i``                                     in    4      Response ID
``m_axi_bresp_i``                                   in    2      Write response
``m_axi_bvalid_i``                                  in    1      Response valid
``m_axi_bready_o``                                  out   1      Response ready
``m_axi_rid_i``                                     in    4      Read ID
``m_axi_rdata_i``                                   in    128    Read data
``m_axi_rresp_i``                                   in    2      Read response
``m_axi_rlast_i``                                   in    1      Last read beat
``m_axi_rvalid_i``                                  in    1      Read valid
``m_axi_rready_o``                                  out   1      Read ready
=================================================== ===== ====== ==============================

ID 0 carries I-cache refills, each a 4-beat INCR burst of one 64-byte line, with one refill
outstanding. ID 1 carries device loads and stores as single beats of the access size, with the
data on the byte lanes that the address selects. There is at most one device load and one
device store outstanding. Stores are posted: a device store has left the core once its B
response has returned. A load's error response is a load access fault. A device load goes out
only after every older store has been written or has its write response. Stores leave the core
in program order: a device store goes out only after every older DTCM store has been written,
and a younger DTCM store is written only after the device store has been handed to the master.
``AxCACHE`` is ``0b0000`` for device accesses and
``0b0010`` for refills. ``AxPROT`` bit 0 is set in machine mode and bit 2 for refills.

``RREADY`` and ``BREADY`` are always high. After a bus reset alone, every request that the
core had handed to the master completes toward the core with an error at once. After a core
reset alone, the master drops the responses to requests made before the reset and takes no new
request until all of them have returned. The valid outputs are low while ``bus_rst_ni`` is
low.

A device store's error response (``SLVERR`` or ``DECERR``) is an imprecise bus error. It sets
the bus-error flag, which is interrupt source 63, and records a syndrome with cause 6 whose PC
field holds the byte address of the store. A device store that the bus reset alone completes
ends the same way. Clear the flag by writing 1 to bit 31 of IRQ_PENDING1. An entry does not
clear it.

Device loads and stores from the pipeline reach the master (see the specification's section on
device accesses), and I-cache refills use ID 0.

Code outside the ITCM
~~~~~~~~~~~~~~~~~~~~~

Fetch uses the address map below. Every build fetches through the I-cache the same way, and
the checking mode does not change which addresses are cached.

================================== ===================================================
Fetch address                      Source
================================== ===================================================
``0x0000_0000`` to                 ITCM, one bundle per cycle
``ITCM_BYTES - 1``
rest of the ITCM aperture,         none, instruction access fault with ``mtval``
DTCM aperture ``0x0010_0000``,     holding the PC
local registers ``0x0020_0000``
every other address                I-cache, refilled over AXI ID 0
================================== ===================================================

A refill reads the whole 64-byte line that holds the bundle, from the line's aligned address,
with ``ARLEN`` 3, ``ARSIZE`` 4 and ``ARBURST`` INCR. The memory behind the master must return
the four beats in address order. An error response on any beat makes the bundle that missed
raise a precise instruction access fault, and the line is not kept. The I-cache does not snoop
stores or DMA, so after you change code in external memory you must run FENCE.I before that
code is fetched again.

The testbench places its device RAM, which also holds code, at ``0x8000_0000`` to
``0x8000_FFFF`` (64 KiB, the ``.devtext`` section of the programs). It is loaded from the ELF
sections in that range, serves refills on ID 0 and device loads and stores
on ID 1, so a program can rewrite its own external code. Because the rest of the ITCM aperture
faults, code passes between the ITCM and external memory by a jump or a branch, never by
falling through the end of the ITCM.

AXI4 slave
~~~~~~~~~~

The slave is 128 bits wide with a 4-bit ID (``S_ID_W``) and takes DMA transfers into the ITCM
and the DTCM at the addresses of the address map.

=================================================== ===== ====== ==============================
Port                                                Dir   Width  Description
=================================================== ===== ====== ==============================
``s_axi_awid_i``, ``s_axi_arid_i``                  in    4      Transaction ID
``s_axi_awaddr_i``, ``s_axi_araddr_i``              in    32     Byte address
``s_axi_awlen_i``, ``s_axi_arlen_i``                in    8      Burst length minus one
``s_axi_awsize_i``, ``s_axi_arsize_i``              in    3      Bytes per beat, log2
``s_axi_awburst_i``, ``s_axi_arburst_i``            in    2      Burst type
``s_axi_awvalid_i``, ``s_axi_arvalid_i``            in    1      Address valid
``s_axi_awready_o``, ``s_axi_arready_o``            out   1      Address ready
``s_axi_wdata_i``                                   in    128    Write data
``s_axi_wstrb_i``                                   in    16     Write strobes
``s_axi_wlast_i``                                   in    1      Last write beat
``s_axi_wvalid_i``                                  in    1      Write valid
``s_axi_wready_o``                                  out   1      Write ready
``s_axi_bid_o``                                     out   4      Response ID
``s_axi_bresp_o``                                   out   2      Write response
``s_axi_bvalid_o``                                  out   1      Response valid
``s_axi_bready_i``                                  in    1      Response ready
``s_axi_rid_o``                                     out   4      Read ID
``s_axi_rdata_o``                                   out   128    Read data
``s_axi_rresp_o``                                   out   2      Read response
``s_axi_rlast_o``                                   out   1      Last read beat
``s_axi_rvalid_o``                                  out   1      Read valid
``s_axi_rready_i``                                  in    1      Read ready
=================================================== ===== ====== ==============================

The slave takes INCR, WRAP and FIXED bursts of 1 to 256 beats, narrow transfers, unaligned
INCR starts and strobes. Bursts must not cross a 4 KiB boundary, as AXI requires. The write and
read channels work at the same time. A new write burst is accepted once every W beat of the
previous one has been taken, and a new read burst once every R beat of the previous one is
queued, so B responses return in the order of the bursts. The response of a write burst is the
worst response of its beats, and B is sent only after every beat has been written. Read data
is returned on the byte lanes of the addressed bytes, with the rest of the 128-bit beat holding
the neighbouring TCM bytes.

================================================ ==========================================
Case                                             Response
================================================ ==========================================
Address outside the ITCM and the DTCM, also the  ``DECERR`` for every beat, no effect
part of an aperture beyond the TCM size
Burst type ``0b11`` or a beat wider than 128     ``SLVERR`` for every beat, no effect
bits
Read beat with an uncorrectable word             ``SLVERR``, data of that beat undefined
Narrow or partly strobed write to an             ``SLVERR``, the word is not changed
uncorrectable word
Any transfer while the core reset is asserted    ``SLVERR``, no effect
or the TCMs are being zeroed
Remaining beats of a burst that was open when    ``SLVERR``, no effect
the core reset was asserted
================================================ ==========================================

Beats accepted before the core reset and already written stay written. DMA takes a DTCM bank
and the ITCM port as the specification's section "DMA through the AXI slave" gives, with an
age limit, and never in a replay window. Both VALID outputs are low while ``bus_rst_ni`` is
low.

APB configuration slave
~~~~~~~~~~~~~~~~~~~~~~~

================== ===== ====== =============================================================
Port               Dir   Width  Description
================== ===== ====== =============================================================
``cfg_psel_i``     in    1      APB select
``cfg_penable_i``  in    1      APB enable
``cfg_pwrite_i``   in    1      APB write
``cfg_paddr_i``    in    12     Byte offset of the register
``cfg_pwdata_i``   in    32     Write data
``cfg_pstrb_i``    in    4      Write strobes
``cfg_prdata_o``   out   32     Read data
``cfg_pready_o``   out   1      Ready
``cfg_pslverr_o``  out   1      Error. Set for an unmapped offset, for a write to a read-only
                                register and while the core domain or the bus domain is
                                blocked or in reset (see the table of reset edges). A
                                transfer with an error has no effect and reads zero.
================== ===== ====== =============================================================

Every transfer completes in its access phase, with no wait state. A write changes only the
bytes whose strobe is set. The slave takes a write's address, data and strobes into a register
in the setup phase and decodes the write from that register in the access phase, so the write
still takes effect at the clock edge that ends the transfer.

APB debug slave
~~~~~~~~~~~~~~~

The debug slave has the same signals as the configuration slave, named ``dbg_psel_i``,
``dbg_penable_i``, ``dbg_pwrite_i``, ``dbg_paddr_i`` (12 bits), ``dbg_pwdata_i``,
``dbg_pstrb_i``, ``dbg_prdata_o``, ``dbg_pready_o`` and ``dbg_pslverr_o``. It is reset by the
debug reset alone and answers ``PSLVERR`` with no effect while the debug domain is blocked or in
reset. Every
transfer completes in its access phase, with no wait state, and a write changes only the bytes
whose strobe is set.

Interrupts and faults
~~~~~~~~~~~~~~~~~~~~~

===================== ===== ====== ==========================================================
Port                  Dir   Width  Description
===================== ===== ====== ==========================================================
``irq_i``             in    64     Interrupt sources, synchronous to ``clk_i`` and sampled
                                   at every rising edge. Bit ``n`` is source ``n``.
                                   Source 63 is shared with the bus-error flag.
``fault_corrected_o`` out   1      One-cycle pulse in the cycle after every withheld group,
                                   whatever its cause.
``fault_fatal_o``     out   1      High from the first fatal event until the core reset: a
                                   machine check, an uncorrectable store-buffer entry, a
                                   bundle that reaches ``REPLAY_LIMIT`` or an operation
                                   class left without a healthy pair.
``fault_pairs_o``     out   4      Faulty-pair vector, bit ``p`` for pair ``p``, set when
                                   the pair reaches ``PAIR_FAIL_LIMIT`` and held until the
                                   core reset.
===================== ===== ====== ==========================================================

Configuration registers
-----------------------

The configuration registers are reached through the APB configuration slave and through the
local register window at the same offsets. Every register is 32 bits wide
and reset by the core reset. Bits not listed read zero and ignore writes. An offset that is
not built answers ``PSLVERR``.

Built registers
~~~~~~~~~~~~~~~

========= ============ ====== ================================================================
Offset    Name         Access Contents
========= ============ ====== ================================================================
``0x000`` CFG_MODE     RW     Bits 1:0: default checking mode (0 off, 1 opportunistic,
                              2 mandatory, 3 acts as mandatory). Resets to 2.
``0x004`` CFG_ID       RO     Bits 3:0 ``NUM_SLOTS``, bit 4 scheme (1 dedicated), bits 11:8
                              ``NUM_REGS / 32``, bits 20:16 log2 of ``ITCM_BYTES``, bits
                              28:24 log2 of ``DTCM_BYTES``.
``0x800`` IRQ_ENABLE0  RW     Enable of sources 31:0, bit ``n`` for source ``n``
``0x804`` IRQ_ENABLE1  RW     Enable of sources 63:32, bit ``n`` for source ``32 + n``
``0x808`` IRQ_PENDING0 RW1C   Pending bits of sources 31:0. A level source reads its sampled
                              input. Writing 1 clears an edge source's bit, and a level
                              source ignores the write.
``0x80C`` IRQ_PENDING1 RW1C   Pending bits of sources 63:32, as IRQ_PENDING0. Bit 31 also
                              reads 1 while the bus-error flag is set, and writing 1 to it
                              clears the flag.
``0x810`` IRQ_EDGE0    RW     Trigger of sources 31:0, 1 for rising edge, 0 for level
``0x814`` IRQ_EDGE1    RW     Trigger of sources 63:32
``0x820`` IRQ_PRIO(k)  RW     ``0x820 + 4k`` for ``k`` from 0 to 7. Priorities of sources
                              ``8k`` to ``8k + 7``, 4 bits each, source ``8k + i`` in bits
                              ``4i + 3:4i``. Priority 0 is never taken.
========= ============ ====== ================================================================

Every IRQ_* register resets to 0. Offsets from ``0x800`` to ``0xBFF`` that the table does not
list answer ``PSLVERR``. A write to an IRQ_* register, like a change of ``irq_i``, is seen by
the interrupt request three cycles after the cycle in which it takes effect.

The phase-table registers below exist in the paired scheme for ``n`` below ``PHASE_ENTRIES``.
In the dedicated scheme, for ``n`` from ``PHASE_ENTRIES`` on, and at ``0x40C + 16n``, an
access answers ``PSLVERR`` with no effect. Every field resets to zero.

================ ============ ====== ===========================================================
Offset           Name         Access Contents
================ ============ ====== ===========================================================
``0x400 + 16n``  PH_START(n)  RW     Start of the range of entry ``n``. The bits below the
                                     bundle size (bits 4:0 in an 8-slot build) read zero and
                                     ignore writes.
``0x404 + 16n``  PH_END(n)    RW     End of the range, exclusive, in the same format.
``0x408 + 16n``  PH_CTRL(n)   RW     Bit 0 valid, bits 2:1 mode (0 off, 1 opportunistic,
                                     2 mandatory, 3 acts as mandatory).
================ ============ ====== ===========================================================

A write to a phase-table register takes effect at the clock edge that ends the transfer, for
every bundle fetched after that edge. The specification's section on table writes gives the
order between a write and the bundles already in flight, for writes over this port and for
stores from the core.

The safety registers below are at ``0xC00`` to ``0xC8B``. Every counter is 32 bits wide,
saturates and is cleared by the core reset and by SAFE_CLEAR. A write to a read-only register
and an access to an offset that the table does not list answer ``PSLVERR`` with no effect. The
specification's section "Safety manager and fault outputs" gives what each counter counts and
when a syndrome is recorded.

.. list-table::
   :header-rows: 1
   :widths: 18 20 8 54

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0xC00``
     - SAFE_LIMITS
     - RW
     - Bits 3:0 ``PAIR_FAIL_LIMIT`` (resets to 3), bits 11:8 ``REPLAY_LIMIT`` (resets to 8)
   * - ``0xC04``
     - SAFE_FAULTY
     - RO
     - Faulty-pair vector, as on ``fault_pairs_o``. Writes answer ``PSLVERR``.
   * - ``0xC08``
     - SAFE_CLEAR
     - W
     - Writing bit 0 clears both syndromes, writing bit 1 clears every counter. Reads zero.
   * - ``0xC10``, ``0xC18``
     - SAFE_FIRST, SAFE_LAST
     - RO
     - First and latest syndrome: bit 31 valid, bits 27:16 field mask, bits 9:8 pair,
       bits 3:0 cause (1 mismatch, 2 correctable ECC, 3 write controls, 4 resume PC,
       5 uncorrectable ECC, 6 bus write error, 7 self-test failure, 8 phase-table entry,
       9 fetch-flag parity)
   * - ``0xC14``, ``0xC1C``
     - SAFE_FIRST_PC, SAFE_LAST_PC
     - RO
     - Bundle PC of the first and the latest syndrome. For cause 6 it holds the byte address
       of the device store, and for cause 7 the failing pattern.
   * - ``0xC40 + 4p``
     - CNT_MISMATCH(p)
     - RO
     - Mismatches of pair ``p`` (``p`` from 0 to 3)
   * - ``0xC50``
     - CNT_REPLAY
     - RO
     - Replays
   * - ``0xC54``
     - CNT_GPR_CORR
     - RO
     - Corrected GPR errors
   * - ``0xC58``
     - CNT_GPR_UNCORR
     - RO
     - Machine checks for uncorrectable GPR errors
   * - ``0xC5C``
     - CNT_ACC_CORR
     - RO
     - Corrected accumulator errors
   * - ``0xC60``
     - CNT_ACC_UNCORR
     - RO
     - Machine checks for uncorrectable accumulator errors
   * - ``0xC64``, ``0xC68``
     - CNT_ITCM_CORR, CNT_ITCM_UNCORR
     - RO
     - Corrected and uncorrectable ITCM errors
   * - ``0xC6C``, ``0xC70``
     - CNT_DTCM_CORR, CNT_DTCM_UNCORR
     - RO
     - Corrected and uncorrectable DTCM errors
   * - ``0xC74``
     - CNT_ICACHE_PARITY
     - RO
     - I-cache parity errors
   * - ``0xC78``
     - CNT_FAULTY_PAIRS
     - RO
     - Pairs marked faulty
   * - ``0xC7C``
     - CNT_SELFTEST_FAIL
     - RO
     - Self-test failures
   * - ``0xC80``
     - CNT_COPY_FIX
     - RO
     - Cycles in which a copy of a triplicated register differed from the other two, or the
       checker corrected its WB store-data codeword
   * - ``0xC84``
     - CNT_PHASE_PARITY
     - RO
     - Phase-table entries whose three copies disagreed
   * - ``0xC88``
     - CNT_BUS_WRITE
     - RO
     - Bus write errors of device stores

Self-test registers
~~~~~~~~~~~~~~~~~~~

The self-test registers are at ``0xE00`` to ``0xE13`` and are reset by the core reset. A write
to a read-only register and an access to an offset that the table does not list answer
``PSLVERR`` with no effect. The specification's section "Self-test" gives the patterns and
what is compared.

.. list-table::
   :header-rows: 1
   :widths: 18 20 8 54

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0xE00``
     - ST_CTRL
     - RW
     - Bit 0 enables the periodic checker self-test (resets to 0). Clearing it stops the count
       and drops a pending request. A test already placed completes.
   * - ``0xE04``
     - ST_PERIOD
     - RW
     - Cycles from the end of one test to the request of the next (resets to 0, which requests
       the next test at once)
   * - ``0xE08``
     - ST_STATUS
     - RO
     - Bit 0 the last check passed, bit 1 the current sequence is a rerun, bits 5:4 the pair
       under test, bits 15:8 reruns after a failed check (saturating at ``0xFF``), bits 31:16
       completed tests (saturating at ``0xFFFF``)
   * - ``0xE0C``
     - ST_CAPTURE
     - RO
     - Outputs of the gate in the last test group: bits 7:0 GPR write enables, 11:8
       accumulator write enables, 13:12 store commits, 14 CSR write, 17:15 withhold cause,
       18 withhold, 19 commit, 20 trap, 21 machine check, 22 interrupt entry, 23 data check
       passed, 27:24 checker mismatch vector, 28 checker fast verdict
   * - ``0xE10``
     - ST_SIGNATURE
     - RO
     - Signature of the current sequence so far (cleared at the start of every sequence)

Debug registers
~~~~~~~~~~~~~~~

The debug registers are reached through the APB debug slave and reset by the debug reset alone.
Every register is 32 bits wide, bits not listed read zero and ignore writes, and an offset not
in the table answers ``PSLVERR`` with no effect.

.. list-table::
   :header-rows: 1
   :widths: 18 20 8 54

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x000``
     - DBG_CTRL
     - RW
     - Bit 0 halt request, bit 1 resume request, bit 2 step (written together with bit 1),
       bit 3 halt-on-reset, bit 4 EBREAK enters debug mode. Bits 2:0 act when written as 1
       and read 0. Bits 4:3 hold their value.
   * - ``0x004``
     - DBG_STATUS
     - RO
     - Bit 0 halted, bit 1 register command busy, bit 2 register command error, bits 7:4
       cause of the last halt (1 halt request, 2 step, 3 breakpoint, 4 EBREAK,
       5 halt-on-reset)
   * - ``0x008``
     - DBG_PC
     - RW
     - Resume PC. A read returns the PC of the next slot to commit. A write while halted
       sets the PC at which the core resumes, and a write while running is ignored.
   * - ``0x010 + 4b``
     - DBG_BP(b)
     - RW
     - Breakpoint ``b`` (``b`` from 0 to 3): bits 31:2 bundle PC, bit 0 enable
   * - ``0x020``
     - DBG_CMD
     - RW
     - Register command, started by the write: bits 11:0 index (GPR number, accumulator
       number or CSR address), bits 13:12 space (0 GPR, 1 accumulator, 2 CSR), bit 16 write.
       A read returns the last command written.
   * - ``0x024``
     - DBG_DATA0
     - RW
     - Command data, low word. A read command returns its result here.
   * - ``0x028``
     - DBG_DATA1
     - RW
     - Command data, high word, used by accumulator commands only

Run control
^^^^^^^^^^^

A halt request stops the core before the next bundle that would start at a bundle boundary,
under the same rules as an interrupt. The core then holds every stage empty and the store buffer
drained, sets the halted bit and records the cause. A resume request restarts fetch at DBG_PC
and clears the halted bit. A step runs one bundle from DBG_PC, both groups of a split bundle
included, and halts again before the next one with cause 2. A bundle that traps during a step
counts as the bundle, and the core halts at the trap vector. A hardware loop counts down as
usual, so a step at the loop end halts at the loop start.

A breakpoint halts the core before a bundle whose bundle PC equals the breakpoint address,
when the bundle starts at its first slot. The first bundle after a resume or a step does not
halt at its own breakpoint, so you can resume from a breakpoint without clearing it.

With halt-on-reset set, the core halts with cause 5 before the first bundle after every core
reset. The bit acts on a core reset during which it is set; set later, it acts at the next core
reset. With EBREAK entry set, an EBREAK halts the core with cause 4 before its own slot, and
the slots before it commit. The core then resumes at the EBREAK unless you write DBG_PC.

Register commands
^^^^^^^^^^^^^^^^^

A register command runs only while the core is halted. It sets the busy bit until it completes,
which takes a few cycles. A command while running, a GPR index beyond the build's registers, an
accumulator index above 3 or a CSR that does not exist sets the error bit and has no effect.
Each new command clears the error bit first. A write to DBG_CMD, DBG_DATA0 or DBG_DATA1 while
the busy bit is set is ignored. A read of a GPR or CSR returns the value in
DBG_DATA0, and an accumulator read returns bits 31:0 in DBG_DATA0 and bits 63:32 in DBG_DATA1.
A write takes its value from the same registers. CSR commands follow the machine-mode rules of
the CSR instructions whatever mode the core halted in, so a command reads and writes every CSR
of the build while the core is halted in user mode, and a write to a read-only CSR is an
error. A CSR write has the effect of
a CSRRW at that point of the program.

Debug reset
^^^^^^^^^^^

A debug reset alone clears the debug registers and leaves the core running. A core that was
halted resumes at the PC where it halted. A core reset alone ends a halt and leaves the debug
registers as they are, so halt-on-reset and the breakpoints stay set. A register command in
progress at the core reset ends with the error bit set.

CSRs and local register window
------------------------------

The CSRs are listed in the specification's section "Control and status registers". Core loads
and stores of aligned words at ``0x0020_0000`` plus the offset reach the configuration
registers, as the specification's section "Local register window" gives. A window access
that the APB would answer with ``PSLVERR`` raises an exception instead and has no effect: a
load of an offset that no register decodes is a load access fault, and a store to such an
offset or to a read-only register is a store access fault. The C header
``sw/include/cor_regs.h`` lists every configuration register with its offset and its address
in the window.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two writes of one bundle to one GPR or accumulator
     - The value of the higher slot stands, in every mode and when the two writes sit in
       different groups of a split bundle.
   * - Two stores of one bundle to one word
     - Slot 0's store takes effect first, so each byte holds the value of the last slot that
       wrote it.
   * - Slot-0 store with slot-1 load of the same bytes
     - The load returns the stored bytes.
   * - Slot-0 store with slot-1 load that overlaps it in part
     - The load returns the stored bytes where they overlap and the memory bytes elsewhere,
       with no stall.
   * - Slot-0 store with slot-1 device load
     - Slot 0 commits, its store drains and is acknowledged, and then the load is issued.
   * - Load of a word with an older partial store still in the buffer
     - The load waits until that entry has drained, then reads the word again.
   * - Scrub against a store-buffer drain to one word
     - Both complete. A scrub reads, corrects and writes the word in one atomic bank
       operation, and writes only if the fresh word still shows the error, so it never undoes
       the drain.
   * - DMA write against a core store to one word
     - The order is free. Both are atomic in the bank, a partial word as a read-modify-write
       that reserves its bank, so one takes effect wholly before the other. Every byte that
       both write ends holding the later write's value, and a byte that only one of them
       writes ends holding that write's value, so neither loses a byte of the other. Where
       both write the same bytes, either value may remain, but every such byte of one word
       ends holding the value of the same write.
   * - DMA write against a core load of one word
     - The order is free. The load returns the word either wholly before or wholly after the
       DMA write.
   * - APB write against a core read of CFG_MODE
     - The write applies to bundles decoded after the APB transfer completes.
   * - APB write against a core store to one configuration register in one cycle
     - The APB write takes effect first, in its access phase, and the core store, which
       waits in the window queue while the APB uses the registers, takes effect after it. The
       register ends holding the core's value.
   * - APB read against a core store to one configuration register
     - The APB read returns the value the register held in its setup phase.
   * - APB read of a configuration register in the transfer after an APB write to it
     - The read returns the written value, because the write takes effect at the end of its
       own access phase. SAFE_CLEAR is the exception: the safety manager applies a clear one
       cycle after the write, so a read whose setup phase directly follows the clear's access
       phase returns the counters and syndromes as they were before the clear, and a read one
       cycle later returns them cleared.
   * - Slot-0 window store with slot-1 window load
     - Slot 0 commits and its store writes its register, and then the load reads. The load
       sees the store and its effects, a clear of SAFE_CLEAR included.
   * - Window store followed by a window load in a later bundle
     - The load reads after the store has written its register and the write's effects have
       settled, so it sees both.
   * - Core window load against an APB write to one register
     - The order is free. The load returns the register either wholly before or wholly after
       the write.
   * - Interrupt or debug halt against a mismatch in one cycle
     - The replay commits first, then the interrupt or halt is taken at the next bundle
       boundary.
   * - Interrupt or debug halt between the groups of a split bundle
     - It waits until the second group has committed.
   * - Interrupt or debug halt after a device load's request was issued
     - It waits until the load's bundle has committed.
   * - Interrupt or debug halt at the bundle boundary of a device load not yet issued
     - It is taken before that bundle, and the load's request goes out when the bundle runs
       again after the return or resume.
   * - Write of 1 to an IRQ_PENDING bit in the cycle of a rising edge of that source
     - The bit stays set.
   * - Interrupt entry against a rising edge of the entered source in the same cycle
     - The bit stays set, and the source is requested again.
   * - Write to an IRQ_* register, ``mie`` or ``mintlevel`` against a pending request
     - An entry in the three cycles after the write can still follow the old setting. A CSR
       write serializes, so the bundles after it see the new setting.
