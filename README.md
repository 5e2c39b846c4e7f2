# Coriander-DSP

Coriander-DSP is a fault-tolerant VLIW DSP core for a satellite payload chip. Its issue lanes
are paired: both lanes of a checked pair execute the same operation, a checker compares
everything the pair would write in the same cycle, and a commit gate withholds every write of a
group that fails. The group is then replayed from the first slot that has not committed. GPRs,
accumulators, TCMs and store-buffer entries carry SECDED codes, and control state that has no
pair carries parity or is triplicated with a voter.

```
              +------------------+   +-----------------+   +-----------+   +------------------------+
 ITCM ------->| F1  F2           |-->| D: decode,      |-->| RR: GPR / |-->| EX1  EX2  lanes 0..N-1 |
 (SECDED)     | BTB, phase table,|   | bundle rules,   |   | acc read, |   |  ALU, DSP, branch,     |
              | MPU fetch check  |   | steering A + B, |   | bypass    |   |  MAC, two dividers,    |
              +------------------+   | re-pairing maps |   +-----------+   |  AGU, MPU data check   |
                     ^               +-----------------+                   +-----------+------------+
                     |                                                                 |
                     |               +------------------+   +-------------------+      |
   AXI slave (DMA) --+-------------->| LSU: DTCM banks, |<->| CK: checker,      |<-----+
   into the TCMs                     | store buffer,    |   | SECDED encode     |
                                     | register window  |   +---------+---------+
                                     +------------------+             |
                     +-----------------------+   +--------------------v------+
                     | rollback, retry and   |<--| WB: commit gate, resume   |---> GPRs, accs, CSRs
                     | replay limits, faulty |   | PC (x3), interrupt entry  |
                     | pairs                 |   +---------------------------+
                     +-----------------------+
   APB configuration: CFG, phase table, interrupt controller (64 sources), safety manager
```

## Builds

| build | slots | scheme | GPRs | ITCM | DTCM | phase entries |
|---|---|---|---|---|---|---|
| large | 8 | paired (lanes 4-7 shadow lanes 0-3) | 64 | 128 KiB | 256 KiB | 64 |
| small | 4 | dedicated (4 extra shadow lanes) | 32 | 32 KiB | 64 KiB | none |

The corners paired 2-slot (16 KiB TCMs, 8 entries), paired 8-slot (512 KiB TCMs, 64 entries)
and dedicated 2-slot are linted and tested as well. Each build has a file list
`rtl/cor_<build>.f` that selects its configuration package.

## Features

- RV32IM, Zicsr, machine and user privilege with U-mode ECALL and CSR privilege checks, and
  slot-precise exceptions with resume inside a bundle.
- DSP operations: saturating add, subtract, negate, absolute value and shift, minimum, maximum,
  clip, count of leading sign bits, Q15 and Q31 multiply, multiply-accumulate and
  multiply-subtract into four 64-bit accumulators, accumulator read with shift, round and
  saturate, and moves across x0 to x63.
- Checking modes off, opportunistic and mandatory, chosen per bundle by a phase table of up to
  64 parity-protected ranges, with split issue of bundles in mandatory mode and the dedicated
  scheme of the small build. Every group carries its mode and required pairs from both
  steering copies, and the gate withholds a group that a required pair did not compare.
- Checker, commit gate with a triplicated resume PC, rollback and replay. Retry and replay
  limits, permanent marking of a faulty pair and re-pairing of its slots onto healthy pairs
  in the large build, from static maps and a collision matrix.
- Two divider engines per multiply lane, with the quotients of a checked pair compared when
  ready and a kept, tagged, SECDED divide result that a replay reuses.
- SECDED GPR and accumulator files with self-scrub, SECDED ITCM and DTCM with the word address
  folded into the DTCM check bits, and atomic TCM corrections. An uncorrectable DTCM read is
  replayed once before it faults, so a read of the wrong row after an address upset costs one
  replay. Triplicated CSRs, privilege,
  interrupt and MPU state.
- Load-store unit with eight DTCM banks, a 16-entry store buffer shared by DTCM and device
  stores, forwarding, same-bundle merge and partial-overlap waits, a load path of its own for
  each lane of a memory pair, and the local register window onto the configuration registers,
  which raises precise access faults where the APB port would answer an error.
- Fetch from the ITCM and, through a 16 KiB two-way I-cache with word parity and 4-beat
  refills, from device memory, with a BTB that predicts branches in both.
- Device loads and stores through an AXI4 master: a device load issues only as the oldest
  group with a clean shadow address and operands, and its response is held, tagged and reused
  by a replay. Device stores drain from the store buffer in program order as posted writes, and
  a write error raises the bus-error interrupt (source 63) with a safety record.
- Two nested zero-overhead hardware loops, with the loop state carried by every group and
  compared with the committed copy at the gate.
- Debug run control over APB: halt, resume, single step, halt on reset, four bundle
  breakpoints, EBREAK entry and register commands.
- Interrupt controller with 64 sources, edge or level triggers, 4-bit priorities, nesting and
  vectored entry at bundle boundaries.
- MPU with 8 regions and lock, checking fetches in F1 and data in EX1.
- AXI4 slave for DMA into both TCMs (bursts, narrow transfers, strobes, SECDED on write and
  check on read, with corrected reads written back). Beat addresses and burst state carry
  parity or are triplicated, and a beat that fails its check answers SLVERR without a write.
- Safety manager with first and latest syndromes, saturating event counters, the retry limits,
  a counter of repaired copy disagreements and the fault outputs, and a periodic checker
  self-test that drives every checker and gate input with test groups that never reach
  storage.
- Each reset synchronized on assertion and release by triplicated flops, with the TCM enables
  and the bus ports blocked a cycle before the domain enters reset.

What is missing or misses its target is listed in `doc/known_issues.rst`.

## Documents

- `doc/specification.rst`: the specification.
- `doc/interface.rst`: ports and registers.
- `doc/design_review.rst`: review findings and their covering tests.
- `doc/known_issues.rst`: what is missing, failing or open.
- `doc/timing.rst`: synthesis constraints and timing results.
- `doc/layout.rst`: layout of the paired 2-slot build, equivalence of its routed netlist, and
  the gate-level runs.
- `doc/fault_injection.rst`: how to run the injection campaigns, and their results.
- `doc/ci.rst`: how CI runs and what each stage costs.
- `sw/include/cor_regs.h`: the registers that software sees.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make test` | unit testbenches, every top-level program on every build in every mode, the programs with the self-test running, stuck-lane fault tests, the smoke, directed and 1,000-injection campaigns |
| `make elab` | synthesis lint of every build |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its test |
| `make formal` | SymbiYosys proofs of the commit gate and rollback, store buffer, bank arbiter and AXI master and slave (`doc/formal.rst`) |
| `make sva-units` | the concurrent twins of the formal properties in the unit testbenches, run in the simulator of `tools/` |
| `make coverage` | line, branch and cover-point coverage of `make test`, merged (`doc/coverage.rst`) |
| `make ci` | lint, test, elab, formal and the simulator's assertion runs side by side (`JOBS` targets at a time), then the coverage report and the mutants, as CI runs them (`.ci/run`) |
| `make fi-ci` | the 1,000-injection subset (also part of `make test`) |
| `make fi-full` | the full injection campaign (outside CI) |
| `make selftest-top` | programs with the periodic checker self-test running (also part of `make test`) |
| `make selftest-coverage` | stuck-at coverage of the self-test patterns on the synthesized checker and gate (outside CI; installs kyupy into `build/venv` from `dv/unit/selftest/requirements.txt`) |
| `make model` | the two protocol models (outside CI, needs the rumur package) |
| `make synth`, `make synth-small` | synthesis and timing of a build at 400 MHz at the ASAP7 slow corner, with the worst paths by unit |
| `make pnr` | layout of the paired 2-slot build on ASAP7 by the stock OpenROAD flow, with its sign-off check (outside CI) |
| `make pnr-eqcheck` | the routed netlist of `make pnr` against the RTL (outside CI) |
| `make gl-reset`, `make gl-test` | the netlist of `make synth` from unknown values through reset, and one program on it (outside CI) |

The layout is of the paired 2-slot build, which has every unit of the large build at two
slots and 219,316 cells (`make synth-p2` as run by `make pnr`, commit `c64f12e`). The large
build has twice as many cells, would take over an hour to lay out on a shared machine, and
misses its clock in synthesis already. `doc/layout.rst` gives the reasons and the settings.

The top-level test needs Debian's `gcc-riscv64-unknown-elf` and `qemu-user`. Spike is not
served here, so programs free of DSP operations and machine CSRs are compared against
`qemu-riscv32` in user mode instead, commit by commit. `ccache` is used when it is installed.
The team's tools are described in `tools/README.rst`.

## Measured results

Results are listed with the make target that measured them. The test, coverage, formal,
injection and mutant rows come from one clean `.ci/run` (`make ci`) of commit `f51b033`, and the
synthesis, layout, equivalence, gate-level and self-test coverage rows from commit `c64f12e`.
The RTL of both is this release's. A row measured on another commit names it.

| result | figure | make target |
|---|---|---|
| lint, Verilator `-Wall` and slang, five builds | clean | `make lint` |
| synthesis lint, five builds | no latch, loop, undriven or multiply driven net | `make elab` |
| unit testbenches (26, among them two that run the whole core) | 26 of 26 pass | `make test-unit` |
| directed and random programs against the reference model, three modes each | large 209 of 211, small 185 of 185, paired 2-slot 173 of 177, paired 8-slot 199 of 202, dedicated 2-slot 178 of 178 pass; the rest are listed in `dv/tests/known_fail.txt` | `make test-top` |
| line, branch and cover-point coverage of `make test`, merged | 99.1 % of 3,847 lines, 98.0 % of 1,772 branches, 50 of 50 cover points (`doc/coverage.rst`) | `make coverage-report` |
| formal proofs and cover runs, and their assertion twins in the simulator | every proof passes; the four twin runs pass | `make formal`, `make sva-units` |
| programs free of DSP operations against `qemu-riscv32`, commit by commit | 123 of 123 match | `make tests-iss-compare` |
| opportunistic mode cycles equal to off mode | on every program that finishes | `make test-top` |
| mandatory mode cycles equal to off mode plus one per split bundle | on every program held to the rule, except the known failures listed in `doc/known_issues.rst`; 74 programs whose interrupts, DMA, resets, debug commands, self-tests or forced faults meet each mode at a different bundle run without it, each with its reason (`doc/known_issues.rst`) | `make test-top` |
| stuck result bit on every lane of the large build, re-paired | 26 of 26 runs finish with the model's state | `make test-faults` |
| stuck result bit on a lane of the small build | 2 of 2 runs reach the fatal fault with the pair marked | `make test-faults` |
| smoke injection campaign, large build, mandatory mode | 140 injections: 121 masked, 19 corrected, no data or flow failure, worst replay 9 cycles | `make fi-smoke` |
| smoke injection campaign, small build | 100 injections: 81 masked, 19 corrected, no failure, worst replay 8 cycles | `make fi-smoke` |
| directed upsets: a mismatch in a bundle with a taken branch and a store, a second upset during replay, an ECC flag on one read port, a replay behind a sub-word store, the checker's WB store data and strobes, a WB valid bit and a copy of the voted WB group bit around split divides, and a destination flip on a random program whose phase table is set to mandatory mode | no failure; worst replay 7, 14 (two withholds), 7, 9 and 9 cycles, and every WB store-data, strobe and group-bit flip masked, worst replay 8 cycles on the random program (`doc/fault_injection.rst`) | `make fi-directed`, part of `make fi-smoke` |
| directed upsets of split divide bundles: CK result, register-file operands, decode record, EX1 and engine operands, tags and a kept result, every cycle | 2,884 injections, no failure, worst of 431 replays 8 cycles | `make fi-div-replay` |
| 1,000-injection subset, large build, 13 programs with device accesses and I-cache refills among them | 884 masked, 115 corrected, no data or flow failure, one hang (a flip of bit 0 of the AXI master's `ld_out_q`, within the allowance of one failure), 107 replays, worst 9 cycles (`doc/known_issues.rst`) | `make fi-ci` |
| full campaign, large build, mandatory mode, 113 programs | started only: every golden run passes in mandatory mode, and the first batch of 100 injections gave 87 masked and 13 corrected, worst replay 8 cycles (commit `b5613f7`). On a set of 81 programs without the device-bus, I-cache and self-test programs, an earlier release ran 1,729 of 24,000 runs with no data, flow or hang failure, worst replay 9 cycles, and an earlier RTL ran 20,518: no data failure, 37 flow failures from two window-fault programs now left out, and two divide replays over 10 cycles (41, now 9, and 40 after an ITCM flip, still open; see `doc/known_issues.rst`) | `make fi-full` |
| I-cache miss to decode with a memory that never waits | 9 cycles | `make test-unit-icache` |
| full-width DMA burst into an idle TCM | one beat per cycle (two on the paired 2-slot ITCM); 16-beat write 20 cycles from AW to B, 16-beat read 19 cycles from AR to the last beat | `make test-unit-axi_slave` |
| interrupt latency | 4 cycles from `irq_i` to the request; entry 4 to 5 cycles after the input, first handler commit 8 cycles later | `make test-unit-irq`, `make test-unit-irqcore` |
| checker self-test beside 13 programs in three modes, a test every 40 cycles | 39 of 39 runs pass with the model's results; 1.8 to 15.0 cycles per test (`ecc_meet` left out) | `make selftest-top` |
| checker self-test stuck-at coverage of the checker and gate netlist, whole collapsed fault list | 74.35 % (144,210 of 193,958 classes), 80.25 % without the redundant faults, 81.95 % without the reset pins as well (commit `c64f12e`). The target of 95 % is missed. The better of the two attempts at the patterns reached 81.24 % on a tree without the gate's loop write and divide let-through, and no third attempt is made (`doc/selftest_coverage.rst`) | `make selftest-coverage` |
| synthesis of the large build at 400 MHz, ASAP7 slow corner | 454,190 cells, 64,423 registers, 231,195 um2, worst setup slack -491 ps (fetch, from the self-test pattern register into an ITCM read row), total negative slack -1,886,898 ps, 9,998 failing endpoints, 9,861 of them from the self-test registers (missed, commit `c64f12e`; per unit: fetch -491, lanes -488, load-store unit -471, core -456, decode -441, CSRs -359, commit gate -282, other -212, configuration -120, register file -111, register read -29 ps, accumulator file, rollback and checker (+258 ps) met; see `doc/timing.rst`). The two attempts at the pipeline's paths on the timing work's RTL gave -455 ps at best | `make synth` |
| synthesis of the small build, same conditions | 353,421 cells, 50,412 registers, 95,347 um2, worst setup slack -490 ps (load-store unit, from the self-test pattern register), total negative slack -1,131,146 ps, 8,673 failing endpoints, 8,561 of them from the self-test registers (missed, commit `c64f12e`; per unit: load-store unit -490, lanes -436, core -366, rollback -352, decode -275, commit gate -227, fetch -191, CSRs -165, register file -159, other -78 ps, configuration, register read, accumulator file and checker (+404 ps) met) | `make synth-small` |
| layout of the paired 2-slot build at 400 MHz, ASAP7, slow and fast corners | every net routed (254,809), no router DRC violation, worst setup slack +67.3 ps (slow) and +1,005.7 ps (fast), worst hold slack +49.8 ps (slow) and +17.5 ps (fast), 74,383 um2 of cells in a 142,130 um2 core, no ECO script or patch (commit `c64f12e`) | `make pnr` |
| routed netlist of the paired 2-slot build against the RTL | not proved: the routed netlist equals the synthesized one (exit 0, 18 s), and the proof of the synthesized netlist against the RTL ended without an answer (exit 2 after 5,923 s) when its search for a relation between the registers used up its budget, with 2,462 registers left without a partner (RTL of commit `c64f12e`, `doc/layout.rst`) | `make pnr-eqcheck` |
| large build's netlist from unknown values through reset | every control output (18) known from the first cycle after reset (commit `c64f12e`) | `make gl-reset` |
| `mul_div` on the large build's netlist, mandatory mode | passes with the model's registers and DTCM; `alu_rv32i`, `load_store`, `dsp_mulq`, `mac_chain` and `branches` pass too; the synthesized and the routed paired 2-slot netlists each pass `make gl-reset` and `mul_div` (commit `c64f12e`) | `make gl-test` |
| protocol models | no error: 6,664 and 9,784,289 states (not run again on this release) | `make model` |
| deliberate RTL faults (mutants) | 68 rows: 64 killed, 3 proved equivalent (m12, m38, m72), 1 survivor waived (m18), none unrun; 1,351 CPU seconds | `make mutants` |
| CI run time | one clean `.ci/run` of commit `f51b033` (empty home and compiler cache) on the 8-core machine took 1,470 s and 9,082 CPU seconds while an equivalence proof ran beside it on three threads, about 84 minutes on two cores by the estimate of `doc/ci.rst`, within the 120 minutes of CI and the 9,720 CPU seconds that a margin of a quarter allows | `.ci/run` |
