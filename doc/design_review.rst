Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They
worked concrete cases through the plan and reported only faults they could show. A second
review of the plan added R17 to R22, the review of the divider, reset and write-port changes
added R23 to R27, the review of the divide reuse, uncorrectable DTCM read, self-test
observation and timing changes added R28 to R32, and the protocol models added the rules listed
in the specification's chapter on them. Each row gives the failing case, its severity,
the fix now in the design (or the reason for none) and the test or run that covers it. A test
named here runs in ``make test`` unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - An FIR loop in mandatory mode has loads in slots 0 and 1 and a MAC in slot 4, so every
       bundle splits. The next MAC reads ``acc0`` before the previous result reaches any
       bypass and accumulates onto a stale value.
     - high
     - The accumulate operand is bypassed in EX2 from the CK and WB results over the value
       read in RR, youngest older writer first.
     - ``mac_chain_split`` and ``mac_chain`` on every build in every mode (``make test``), against the reference model
   * - R2
     - A slot-0 ``sw`` and a slot-1 device ``lw`` share a bundle. The load waits for the
       store to drain, the store waits for its group to commit, and the core hangs.
     - high
     - The gate commits the slots before a device load, drains and acknowledges the store,
       then issues the load. Stores are never forwarded to device loads.
     - ``device_fifo`` (a store then a device load in one bundle, to the device RAM and the
       FIFO) with ``+device_bus=1`` on the large, small, paired 8-slot and dedicated 2-slot
       builds in every mode, held to the cycle rules, and the harness's check that a device
       load's read goes out only after every older device store's response
   * - R3
     - A correctable flip in a device load's base register gives both lanes the same wrong
       address, the read goes out with its side effect, and the replay commits the held
       response. An MPU fault in slot 0 with a device load in slot 1 pops a device FIFO twice.
     - high
     - A device load issues only when no operand of its group has an ECC flag and no older
       slot raises an exception. The held response is tagged with PC, slot and address.
     - ``device_fifo`` (a faulting slot 0 with a FIFO load in slot 1, and the pop count) as for R2, ``device_shadow`` (the shadow lane's address of a FIFO load forced wrong by the testbench: no bus read, a withhold, and one pop after the replay), ``irq_device`` (a FIFO load whose group is withheld after the load has issued, on every third pass, where a bundle has a second memory slot), the harness's check that every committed device load took exactly one bus read, and the device-port testbench (``make test-unit-lsu_device``: one bus read per load across replays, also after a flipped tag bit, no read with a disagreeing shadow address, an operand ECC flag, an older exception or an older store of the same group, and none before older stores have drained). ``device_rf_upset`` covers the register-file case: the testbench flips bit 9 of the FIFO load's stored base register, the group is withheld, and the replay reads the FIFO once from the corrected address.
   * - R4
     - A hardware loop of count 4 has a mispredicted branch in its body. The EX1 redirect
       restores the count from the committed copy while the loop-end bundle is in flight,
       and the body runs five times.
     - high
     - Each group carries its speculative loop state. EX1 redirects restore from the branch
       group's copy and WB redirects from the committed copy.
     - ``hwloop`` (a data-dependent branch in a body of count 9, nested loops, a split loop
       end), ``hwloop_irq`` (interrupts in the body), ``hwloop_mpu``, and ``hwloop_write`` and
       ``hwloop_lastwrite`` (loop CSR writes and LPSETUP in the last bundle of a running body),
       every build and mode,
       ``hwloop_mismatch`` in every mode (the loop-end bundle, and the first bundle of a nested
       body, replayed on every third pass), and the random restores of ``make
       test-unit-hwloop``
   * - R5
     - A slot-0 ``sb`` and a slot-1 ``lw`` of the same word stall forever, or a load waiting
       on an older partial store starves that store's drain or returns the old byte.
     - high
     - The same bundle's store is merged byte by byte. The awaited drain takes the bank ahead
       of loads, and the load reads again after it.
     - ``mem_same_bundle``, ``store_drain_split`` and ``load_behind_wait`` in every mode, the random programs, and the partial-overlap and merge cases of the load-store unit testbench (``dv/unit/lsu``)
   * - R6
     - A data bit flips in the producer's CK-to-WB result register. Both consumer lanes take
       the flipped value through the WB bypass and agree.
     - high
     - Main and shadow copies travel to WB, and shadow lanes bypass from shadow copies. The
       GPR and accumulator write ports correct the codeword they are given, so a WB flip costs
       one replay. The store data kept in WB for the memory slots is a codeword, its strobes
       are held in three copies, and the gate compares the pair's load and store address.
     - the injection campaigns, which list every injected flop (``make fi-smoke`` in CI,
       ``make fi-ci``), the directed upsets ``wb_store_data`` and ``wb_store_strobe`` in every
       cycle of ``load_store`` (``make fi-directed``, part of ``make fi-smoke``), the WB flips
       of the address and size in the commit testbench (``make test-unit-commit``), and the
       write-port correction cases of the register-file testbench (``make test-unit-regfile``),
       which flip every bit of a codeword on a write port and find it stored clean. At the top
       level ``wb_result_flip`` (small build, every mode) flips a data bit of slot 0's WB result
       while its producer is in WB. The reader four bundles later takes the value through the
       WB bypass, and the program requires exactly one replay and the clean word in the file.
       It runs on the small build alone, because only the injection harnesses have public
       flops and off mode of the paired builds checks nothing.
   * - R7
     - A flip in shared group-end state makes the gate commit half a split bundle and skip
       slots, or end a group early and run slots twice.
     - high
     - Steering runs in two copies. Each lane record carries first slot, last slot and next
       resume PC, compared in CK and required equal in WB.
     - steering-copy agreement assertions, the steering cases of the decoder testbench (``dv/unit/decoder``) with every faulty-pair vector of the re-pairing maps, and ``phase_steer_force`` (``make test``), which forces the shadow copy's mode and required pairs and drops a required pair from both copies' lane roles, each withheld and replayed. The directed force of each steering flop is not yet written.
   * - R8
     - A core reset alone during a DMA burst leaves W beats that are taken as data of the
       next burst. A refill in flight at reset fills the I-cache with stale data.
     - high
     - A separate bus reset holds the AXI and APB boundary logic. After a core reset the
       slave absorbs leftover W beats with SLVERR and the master discards old responses.
     - the core-reset and bus-reset cases of the AXI slave testbenches (``make
       test-unit-axi_slave``, ``make test-unit-axi_slave_p2``): a core reset in the middle of
       a write and a read burst, with every W beat taken after the reset checked unwritten, a
       write and a read while the TCMs are zeroed, an access in the first cycle after the core
       reset, a bus reset in the middle of a write and a read burst and an access right after it. The master
       half is covered by its own testbench (``make test-unit-axi_master``: a bus reset and a
       core reset with a device load outstanding, and each reset with a refill, a device load and a
       device store outstanding, the store held on the write address channel at the bus reset,
       followed by a refill, a device load and a device store requested in the first cycle after
       it). At the top level
       ``reset_core_drain`` and ``reset_core_rmw`` pulse the core reset beside DMA and
       configuration traffic, and ``reset_bus_dma`` and ``reset_bus_apb`` the bus reset, each
       with a DMA and a configuration access in the first cycle after the reset. The I-cache
       testbench (``make test-unit-icache``) resets the core alone while a refill is on the bus
       and checks that the old beats are not kept, and resets the bus alone while a refill is on
       the bus and checks that the bundle faults and the next fetch refills. At the top level
       ``reset_core_refill`` and ``reset_bus_refill`` assert each reset 0 to 5 cycles after a
       refill's address is taken, and ``reset_core_narrow`` 0 to 3 cycles after DMA hands over a
       partial-word beat (``make test``).
   * - R9
     - The replay budget is used to the last cycle. An ITCM correction write, a backlog of
       sub-word read-modify-writes or a DMA burst pushes the commit past 10 cycles.
     - high
     - Fetch is redirected from the registered CK verdict. No DMA or scrub starts in the
       replay window. Drains go on, read-modify-writes included, because a load is granted
       over a bank that a read-modify-write holds and loses only its write cycle, while a
       replay that serializes or finds the buffer full waits for the drain.
     - the replay latency of every replay in the injection campaigns, with sub-word store
       traffic (``make fi-ci``), and the directed upset ``serial_after_store`` (``make
       fi-directed``, part of ``make fi-smoke``), a replay that serializes behind a committed
       byte store. ``doc/fault_injection.rst`` gives the worst replays. The injection harness
       runs no DMA traffic, so no test measures a replay while DMA is active or shows that no
       DMA transfer is granted in the replay window.
   * - R10
     - A greedy re-pairing scan over 8 slots takes about 5 ns, and the EX2 load path with
       SECDED correction in series about 2.5 ns.
     - high
     - Static substitute maps and a precomputed collision matrix, reloaded over two cycles
       with issue held. NOP and class predecoded in F2. DTCM ECC checked beside the load path
       and replayed on error.
     - the maps and the group scan against a reference written from the specification in the
       decoder testbench (``dv/unit/decoder``), and a stuck result bit on every lane of the
       large build in every mode (``make test-faults``). Synthesis at the slow corner (``make
       synth``, outside ``make test``) misses the clock, and ``doc/timing.rst`` and the known
       issues give the paths.
   * - R11
     - A flip in lane 0's base operand of a TCM load reads a valid word from the wrong row
       for both lanes. The load address is not compared.
     - high
     - The load address and size are compared in CK, and DTCM check bits cover the word
       address.
     - the field-by-field mismatch cases, memory address included, of the checker and gate
       testbench (``dv/unit/commit``), the wrong-address guarantee of the code testbench
       (``dv/unit/secded``), and the shadow-address flip case of the load-store unit testbench
       (``dv/unit/lsu``), where each lane now has its own EX2 address
   * - R12
     - An ITCM flip turns ``addi x1, x0, 0`` in a shadow slot into the NOP word, so it is
       neither issued nor checked.
     - high
     - A slot is a NOP only when its whole codeword equals the NOP codeword, and every word
       of a bundle is checked.
     - ``near_nop`` in every mode, ``ecc_meet`` (an ITCM upset that turns the data bits of ``addi x1, x0, 0`` in slot 0 into the NOP word, in every mode), and the near-NOP codeword cases of the fetch and decoder testbenches (``dv/unit/fetch``, ``dv/unit/decoder``)
   * - R13
     - In off mode a store's read-modify-write collides with a later load. A split between
       them shifts the load against the drain, and the split costs no cycle.
     - medium
     - The memory back end advances in steps that skip a second group's first EX1 cycle.
       Drain eligibility is counted in steps, and the front end is frozen during the split.
     - cycle comparison of the three modes on every program (``make test``). Opportunistic equals off on every program. Mandatory differs on a few programs and is listed in the known issues.
   * - R14
     - In the paired 2-slot build slot 1 sits on the shadow lane, which has no DTCM port.
     - medium
     - The memory slots are the main slots among 0 and 1, only slot 0 in that build.
     - ``mem_p2_slot`` and every program of the paired 2-slot corner (``make test``)
   * - R15
     - A bundle with a divide replays through the divider again and takes far more than 10
       cycles.
     - medium
     - Each lane keeps the tagged result of its last divide on each of its two engines, and a
       replay whose divide matches a tag reuses it. A divider upset is caught by the quotient
       compare in EX2 and never reaches the replay (see R24).
     - divider reuse cases of the lane testbench (``make test-unit-lane``) and of the divider
       pair testbench (``make test-unit-div``), and ``make fi-div-replay``, which fails any
       replay over 10 cycles (figures in ``doc/fault_injection.rst``)
   * - R16
     - Self-test groups carry no operations, so the commit gate's ECC, resume-PC and slot inputs are
       never driven and its write enables never observed.
     - medium
     - The self-test drives every checker and gate input, the loop registers, privilege and trap
       targets included, and observes every output of both. The enables, the verdict, the trap
       and the interrupt entry are compared with the pattern's outcome, the WB records and
       write data with the pattern, and the trap cause, EPC and value, CSR write, BTB update,
       retired count, next resume PC and the other outputs go into a signature whose expected
       value is a generated table.
     - ``make test-unit-selftest`` (a clean round of every pair passes in every build and mode,
       from two bundle PCs, and stuck values forced on a comparator, the ECC collection, the
       resume-PC match, a control compare, a trap-cause bit, an EPC bit, a CSR-data bit, the
       BTB update and a next-PC bit are each reported after a rerun), ``make selftest-table``
       (the table equals the model's), ``make test-unit-selftest_blocks`` (the pattern,
       expected-value and signature blocks against the model's vectors, three builds),
       ``make selftest-top`` (programs in every mode with the
       self-test running), ``selftest_stuck_compare``, ``selftest_stuck_gate``,
       ``selftest_stuck_cause``, ``selftest_stuck_epc``, ``selftest_stuck_csr`` and
       ``selftest_stuck_btb`` (a net held for the whole run, found by the self-test with a
       count, both syndromes and a held ``fault_fatal_o``), and ``make selftest-coverage``
       (outside CI, figure in the self-test coverage guide)
   * - R17
     - A bundle reads a device FIFO. Its read has been issued when an interrupt arrives, the
       trap discards the response, and after MRET the load pops the FIFO again. One word is
       lost with no upset.
     - high
     - Once a device load's request is issued, interrupts and debug halts wait until its
       bundle commits, and the held response survives a replay in between.
     - ``irq_device`` in every mode, which raises an interrupt every 197 cycles over a loop of
       FIFO loads with ``+device_bus=1``, with one pop per committed load checked by the harness
       and by the FIFO count. The harness's entry bound is widened to 64 cycles there, because
       the hold lasts until the load's bundle commits, so the length of the hold is not
       checked.
   * - R18
     - A correctable DTCM word is read by a load, a committed sub-word store to the same word
       drains, and the rollback then writes back the corrected old word. The store is lost.
       DMA and the ITCM have the same race.
     - high
     - Every TCM correction is an atomic read, correct and write in the bank that uses the
       fresh word and writes only if it still shows a correctable error.
     - scrub racing a committed store in the load-store unit testbench (``dv/unit/lsu``), the
       ITCM correction cases of the fetch testbench (``dv/unit/fetch``), the DMA read
       corrections of both TCMs in the AXI slave testbench (``make test-unit-axi_slave``), and
       the protocol model ``commit_replay`` (``make model``, outside ``make test``)
   * - R19
     - A loop reads one device register with the same PC, slot and address. After one
       committed pass, a register-file flip withholds the next pass before its load issues,
       and the replay takes the previous pass's held response.
     - high
     - The held response is dropped when its load's slot commits.
     - the protocol model ``commit_replay`` (``make model``, outside ``make test``), which
       checks that each device load commits its own response, and ``irq_device``, which repeats
       one FIFO load at the same PC, slot and address with every third pass withheld after its
       load issued, so a held response kept past its commit would leave a committed load
       without a bus read. No program withholds a
       pass before its load issues, as the register-file flip of the case does.
   * - R20
     - A flip in fetch's speculative hardware-loop count ends a loop early. Both steering
       copies agree on the wrong exit and every commit check passes.
     - high
     - The commit gate compares each group's carried loop state with the triplicated
       committed loop state.
     - ``make test-unit-irqcore`` flips a bit of the fetch count in a running loop eight times,
       and checks the number of passes and that the gate withheld a group. ``make
       test-unit-hwloop`` checks the carried count and the WB restore.
   * - R21
     - A core reset alone asserted just before a clock edge changes flops that feed logic
       still running, and the TCM enables, inside their setup window.
     - high
     - Synchronize the assertion of each reset as well, and block crossings and TCM enables
       one cycle before the domain's flops enter reset.
     - reset synchronizer assertions (block ahead of reset) and the ITCM and DTCM assertions
       that no enable is active while blocked, in every top-level run, and the mid-traffic
       reset programs ``reset_core_drain``, ``reset_core_rmw``, ``reset_bus_apb``,
       ``reset_bus_dma``, ``reset_dbg_run`` and ``reset_dbg_halt``, none of them a listed
       failure.
   * - R22
     - In mandatory mode a split bundle's slot-0 load waits for a byte store to drain. Its
       second group is held in EX1, which was not a step, so the drain never runs.
     - high
     - Only the cycle in which a second group leaves EX1 is not a step, so drains go on while
       its first group waits.
     - ``store_drain_split`` in every mode (``make test``), the step-rule case of the
       load-store unit testbench, and the protocol model ``lsu_pipeline`` (``make model``, outside
       ``make test``)
   * - R23
     - A ``mac acc0`` (P), a divide bundle (Q) and a ``mac acc0`` (R). R reads acc0 while P is
       in EX2, waits in EX1 while Q waits for its quotient in EX2, and reaches EX2 after P has
       committed, so it accumulates onto the old value. GPR operands, load data and forwarded
       store data go stale the same way.
     - critical
     - A group held in EX1 or EX2 keeps taking older results from the bypass. A group that waits
       for a quotient in EX2 takes its load data and accumulate in its first EX2 cycle.
     - ``div_pqr`` in every mode on every build (accumulator, GPR, load, forwarded-store and
       drained-store variants), ``hold_pqr`` (the same consumers held behind a bank wait, a load
       waiting for a partial store and a full store buffer, also in second groups), the
       ``randhaz_BUILD_1`` to ``randhaz_BUILD_4`` programs of the generator's dense-hazard mode
       (every producer slot, consumer slot, operand and distance 1 to 4 with divides, bank
       conflicts, partial overlaps and store bursts in between), and the EX2 capture cases of the
       lane testbench (``dv/unit/lane``)
   * - R24
     - A replay of a divide in mandatory mode finds its kept operands overwritten by the next
       bundle's divide and divides again. A split bundle ``{div, rem}`` of the same operands
       replayed from the ``rem`` slot takes the quotient as the remainder.
     - high
     - Each lane keeps the result of its last divide per engine, tagged with slot address,
       operation and operands in SECDED form, until a later divide on that engine replaces it.
       A replay takes a kept result whose operation and operands match, so a ``rem`` never
       takes the quotient of a ``div``. The quotients of a checked pair are compared in EX2,
       and a difference restarts both divides.
     - the split ``{div, rem}`` replays from the ``rem`` slot and the restart and reuse cases of
       the lane testbench (``make test-unit-lane``). ``div_replay`` holds three split bundles,
       each a divide in slot 0 and the remainder of the same operands at the start of the
       second group, and runs on every build in every mode. ``make fi-div-replay`` flips, among
       its upsets, bits 0 and 7 of lane 0's CK result in every cycle of ``div_replay``, so that
       either group is withheld and a withheld second group replays from the ``rem`` slot. It
       checks every run against the model and fails any replay over 10 cycles (figures in
       ``doc/fault_injection.rst``).
   * - R25
     - A divide bundle, then a bundle whose last-slot branch mispredicts. Off mode resolves the
       branch during the divide wait, while mandatory mode resolves it only when the second
       group reaches EX1 after the wait.
     - medium
     - A mispredict redirects in the cycle its group leaves EX1. A second group, which is held
       only behind its own first group, redirects in its first EX1 cycle, and D and RR are
       frozen for the cycle in which it then leaves EX1. Only that cycle is skipped as a memory
       step.
     - ``div_mispredict``, ``branch_bypass`` (branch and JALR operands from the bypass, and a
       mispredict right behind a divide), ``split_hold_divide`` (a divide behind a split bundle
       whose first group waits in EX2) and the cycle comparison of the three modes on every
       program (``make test``)
   * - R26
     - The bus domain alone is reset while a device load or a refill is outstanding. Its
       response never reaches the core, the load's group is the oldest, interrupts and halts
       wait for a boundary, and the core hangs. A core reset alone during a one-beat narrow
       DMA write drops the write of its read-modify-write but answers OKAY.
     - high
     - The core completes every request handed to the master with an error on a bus reset. The
       slave answers B only after the bank write, and a beat that was handed to a TCM but not
       written when the core reset arrives answers SLVERR.
     - the core-reset case of the AXI slave testbenches, whose burst writes partial words so
       that a read-modify-write is cut by the reset, their narrow-write cases, which read
       the macro at the moment B arrives, and a one-byte write in flight at each reset alone,
       where an ``OKAY`` answer must find the byte written and a write follows in the first
       cycle after the bus reset. The master half is covered by the bus-reset cases of
       its own testbench (``make test-unit-axi_master``), where an outstanding refill, device
       load and device store each complete with an error once the synchronized bus block
       reaches the master. The store's error sets the bus-error flag of interrupt source 63
       and records a cause-6 syndrome, which ``make test-unit-irq`` and
       ``make test-unit-safety`` check at the unit level. At the top level ``reset_bus_device``
       and ``reset_bus_refill`` cut device loads and refills with a bus reset, and
       ``reset_bus_narrow`` and ``reset_core_narrow`` assert each reset 0 to 3 cycles after DMA
       hands over a beat that writes part of a word (``make test``). ``reset_bus_store`` resets
       the bus among device stores with the bus-error interrupt enabled, and the harness checks
       the syndromes that the cut stores record.
   * - R27
     - With synchronized assertion the AXI VALID outputs stay high for two or three edges after
       the reset pin falls, and are unknown for those edges at power-on, against the AXI rule
       that they are low throughout reset.
     - medium
     - The VALID outputs of both AXI ports are forced low straight from the bus reset pin at
       the top level.
     - ``axi_valid_low_in_reset`` assertion of the top level in every top-level run, from the
       random start state, the master's ``valids_low_at_pin`` and the slave's
       ``valids_low_at_pin`` and ``nothing_taken_at_pin`` assertions in every run. The AXI
       testbenches (``make test-unit-axi_master``, ``make test-unit-axi_slave``) drive each
       reset through the synchronizer, so the pin leads the domain's reset as at the top
       level. The slave's testbench cuts a waiting W beat, a waiting read address and R beats
       that wait for RREADY with the pin, and checks that no READY is high while the pin is
       low. The TCM
       enables are shown low in the cycle the core domain enters reset by
       ``block_leads_reset`` and ``block_covers_reset`` of the synchronizer with
       ``no_enable_before_reset`` of both TCMs, and the bus-domain block by
       ``nothing_taken_when_blocked`` of the AXI slave and ``a_blocked_refused`` of the
       configuration APB.
   * - R28
     - A stuck-at fault in one lane's divider engine. The pair's quotients differ, both divides
       restart on the same engines and differ again, without end. The group never reaches CK, no
       retry is counted, and interrupts and halts wait forever.
     - critical
     - One restart. If the quotients differ again the group goes on to CK with the pair's
       mismatch flagged, so the fault is replayed, counted and marked like any other.
     - ``make test-faults-divider`` (run by ``make test-faults``): result bit 0 of each engine
       of lanes 0, 1, 4 and 5 held at 1 on ``div_engines``. The large build marks the pair and ends with the model's state in
       every mode, for a stuck second engine too, because the replay of a second group runs its
       divide on the engine of its own kept result. The small build raises the fatal fault.
       Also the stuck-engine and stuck-second-engine cases of the divider pair testbench
       (``make test-unit-div``), where a quotient bit of one engine is held at 1: both lanes
       restart once, the group leaves EX2 after 2 x 33 + 1 cycles, and the two results go to
       CK different. The planted flips of the lane testbench (``make test-unit-lane``).
   * - R29
     - Mandatory mode, ``div`` in slot 0 and ``div`` in slot 4, so the bundle splits onto the
       two engines. One kept result per lane lets the second group replace the first, so an
       upset in the first group replays a divide that matches no tag. A correctable GPR error
       on a divide operand also leaves both lanes' tags on the raw word, so the replay
       recomputes.
     - high
     - One kept result and tag per engine, kept in the compare cycle whether or not the pair
       agreed, and looked up on the lane's own engines and then on its partner's. The divider
       starts from the register-file operands after SECDED correction, so a corrected read
       keeps its tag.
     - ``make fi-div-replay``: upsets in every cycle of ``div_replay`` (split bundles with
       divides in slots 0 and 4) of the CK result, the register-file words of the operands,
       the decode record, the EX1 operand registers, the engines' operand registers, the tags
       and a kept result, in lane 0 and lane 4, each run checked against the model and every
       replay held to 10 cycles (figures in ``doc/fault_injection.rst``). The divider pair
       testbench (``make test-unit-div``) covers the operand correction, the reuse of the
       partner's result and the discard, and keeps one result per engine: a first group's
       divide on the first engine and a second group's remainder on the second, then a
       withhold, after which each replay takes its own kept result in two EX2 cycles. The lane
       testbench (``make test-unit-lane``) has operand-correction and reuse cases.
   * - R30
     - A stuck mismatch bit on pair 2 gets the pair marked faulty and re-paired. The next
       self-test, checked against one constant per build, flags pair 2 and raises the fatal
       fault after every reset.
     - high
     - One test sequence per pair, each with its own signature for every set of healthy pairs.
       The sequences of faulty pairs are skipped and their lanes are idle in the others.
     - the faulty-pair cases of ``make test-unit-selftest`` (pair 1 marked faulty before the
       round and pair 0 during a sequence, in every build with more than one pair, with every
       other sequence passing and no rerun counted), and ``selftest_repair`` on the large and
       paired 8-slot builds in every mode. There bit 0 of lane 6 is held at 1 until pair 2 is
       marked and re-paired, and the self-test then runs every 2 cycles for three sequences. The program requires
       pairs 0, 1 and 3 and never pair 2 under test, the last check passed, no rerun, no count
       in CNT_SELFTEST_FAIL and pair 2 still the only faulty pair.
   * - R31
     - One flip of the signature register, or of an observed output flop during a test group,
       misses the expected signature and raises the fatal fault, where the same flip in
       normal operation costs one replay.
     - high
     - A failed check clears the signature and reruns the sequence once. Only a second failure
       is a self-test failure, and the first is counted in ``ST_STATUS``.
     - the upset cases of ``make test-unit-selftest`` on its paired 8-slot configuration
       (single flips of the self-test's control, pattern, capture, expected-value, observation,
       resume-PC and signature flops at random times, none raising a failure, and one test with
       a wrong trap cause costing exactly one rerun, which ``ST_STATUS`` counts)
   * - R32
     - A DTCM load in slot 0 reads a real double error and a FIFO device load sits in slot 1.
       The uncorrectable read is a withhold, so the device load issues, the replay traps, the
       trap drops the held response and the handler's return pops the FIFO again.
     - medium
     - A device load also waits for no DTCM ECC flag in an older slot of its group. It never
       issues in the pass of an older memory access of its group, so the uncorrectable read is
       withheld, replayed and trapped before the device is read, and the FIFO load runs only
       after the handler.
     - ``dtcm_uncorr_fifo`` (that bundle with ``+device_bus=1``, one pop checked by the harness
       and by the FIFO count) on the large, small, paired 8-slot and dedicated 2-slot builds in
       every mode. ``dtcm_uncorr_replay`` (``+dtcm_replay_first=1``) checks that such a load
       replays before it faults, ``dtcm_row_replay`` that a one-cycle upset of a bank's row
       address replays and commits the right word, and ``dtcm_row_fifo`` the same upset with a
       FIFO load in slot 1, which pops once. ``dtcm_uncorr_once`` (every build and mode) reads
       CNT_REPLAY and CNT_DTCM_UNCORR back: a wrong-row read costs exactly one replay and no
       count, and each of two loads of a double-bit word, the second in a bundle that splits in
       mandatory mode, costs exactly one replay before its fault and one count.
       ``ecc_uncorrectable`` and ``safety_counters`` show that a real double-bit word still
       traps and counts once. The commit testbench (``make
       test-unit-commit``) withholds such reads in a first pass and traps them in a replay, in
       every scheme
