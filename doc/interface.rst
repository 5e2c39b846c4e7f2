Coriander-DSP interface guide
=============================

This guide lists what you see at the ports and registers of the core. Behaviour behind them
is in the specification (``specification.rst``). Both shipped builds have the same ports. Only
the width of the used part of ``fault_pairs_o`` differs.

Ports
-----

Clock, resets and straps
~~~~~~~~~~~~~~~~~~~~~~~~

================== ===== ====== =============================================================
Port               Dir   Width  Description
================== ===== ====== =============================================================
``clk_i``          in    1      Core clock. Every port is synchronous to its rising edge.
``bus_rst_ni``     in    1      Bus reset, active low. Resets the AXI and APB boundary logic.
``rst_ni``         in    1      Core reset, active low. Resets the pipeline, register files,
                                store buffer, CSRs and configuration registers.
``dbg_rst_ni``     in    1      Debug reset, active low. Resets the debug port.
``boot_addr_i``    in    32     First PC after the core reset. Sampled when fetch starts.
``fetch_enable_i`` in    1      Fetch starts at the first rising edge with this input high
                                after the core reset. It is ignored afterwards.
``tcm_init_i``     in    1      Sampled when the core reset is released. When high, both TCMs
                                are written with zero codewords before fetch may start.
================== ===== ====== =============================================================

Each reset is asserted asynchronously and released synchronously through a two-flop
synchronizer inside the core, so the reset inputs may come from any source.

AXI4 master
~~~~~~~~~~~

The master port (``m_axi_*``) is 128 bits wide with a 4-bit ID (``M_ID_W``). ID 0 is reserved
for I-cache refills and ID 1 for device loads and stores. The port carries every AXI4 signal
except region, QoS and user signals. In this release neither the I-cache nor device accesses
are built, so the master holds every valid output low and every ready output low.

AXI4 slave
~~~~~~~~~~

The slave port (``s_axi_*``) is 128 bits wide with a 4-bit ID (``S_ID_W``) and takes DMA
transfers into the ITCM and the DTCM at the addresses of the address map. In this release the
slave is not built and holds every ready and valid output low, so a master must not start a
transfer on it.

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
``cfg_pslverr_o``  out   1      Error. Set for an unmapped offset and while the core reset is
                                asserted. A transfer with an error has no effect.
================== ===== ====== =============================================================

APB debug slave
~~~~~~~~~~~~~~~

The debug slave (``dbg_p*``) has the same signals as the configuration slave. In this release
run control is not built, and every transfer completes at once with ``dbg_pslverr_o`` set and
no effect.

Interrupts and faults
~~~~~~~~~~~~~~~~~~~~~

===================== ===== ====== ==========================================================
Port                  Dir   Width  Description
===================== ===== ====== ==========================================================
``irq_i``             in    64     Interrupt sources. Not connected in this release.
``fault_corrected_o`` out   1      One-cycle pulse for every group withheld because of a
                                   correctable ECC error.
``fault_fatal_o``     out   1      High while an uncorrectable register-file error has been
                                   seen since the core reset.
``fault_pairs_o``     out   4      Faulty-pair vector, bit ``p`` for pair ``p``. Reads zero in
                                   this release.
===================== ===== ====== ==========================================================

Configuration registers
-----------------------

The configuration registers are reached through the APB configuration slave at the offsets
below. Every register is 32 bits wide and reset by the core reset.

======== ============ ====== ================================================================
Offset   Name         Access Contents
======== ============ ====== ================================================================
``0x000`` CFG_MODE    RW     Bits 1:0: default checking mode (0 off, 1 opportunistic,
                             2 mandatory, 3 acts as mandatory). Resets to 2.
``0x004`` CFG_ID      RO     Bits 3:0 ``NUM_SLOTS``, bit 4 scheme (1 dedicated), bits 11:8
                             ``NUM_REGS / 32``, bits 19:16 log2 of ``ITCM_BYTES``, bits 27:24
                             log2 of ``DTCM_BYTES``.
======== ============ ====== ================================================================

CSRs are listed in the specification. The local register window at ``0x0020_0000`` is not
built in this release, and core accesses to it raise access faults.

Requests that meet
------------------

=================================================== =========================================
Case                                                Outcome
=================================================== =========================================
Two writes of one bundle to one register            The value of the higher slot stands.
Two stores of one bundle to one word                Slot 0's store takes effect first, so
                                                    each byte holds the value of the last
                                                    slot that wrote it.
Slot-0 store with slot-1 load of the same bytes     The load returns the stored bytes.
Scrub against a store-buffer drain to one word      Both complete. A scrub reads, corrects and
                                                    writes the word in one atomic bank
                                                    operation, so it never undoes the drain.
APB write against a core read of CFG_MODE           The write applies to bundles decoded
                                                    after the APB transfer completes.
DMA write against a core store to one word          The order is free and no byte is lost.
                                                    DMA is not built in this release.
=================================================== =========================================
