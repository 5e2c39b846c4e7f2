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
  folded into the DTCM check bits, and atomic TCM corrections. Triplicated CSRs, privilege,
  interrupt and MPU state.
- Load-store unit with eight DTCM banks, a 16-entry store buffer, forwarding, same-bundle merge
  and partial-overlap waits, and the local register window onto the configuration registers.
- Interrupt controller with 64 sources, edge or level triggers, 4-bit priorities, nesting and
  vectored entry at bundle boundaries.
- MPU with 8 regions and lock, checking fetches in F1 and data in EX1.
- AXI4 slave for DMA into both TCMs (bursts, narrow transfers, strobes, SECDED on write and
  check on read), and an AXI4 master tested on its own.
- Safety manager with first and latest syndromes, saturating event counters, the retry limits
  and the fault outputs.

Not built yet: hardware loops, debug run control, the I-cache, device accesses from the
pipeline through the AXI master, the periodic checker self-test, and the synchronized
assertion of each reset. See `doc/known_issues.rst`.

## Documents

- `doc/specification.rst`: the specification.
- `doc/interface.rst`: ports and registers.
- `doc/design_review.rst`: review findings and their covering tests.
- `doc/known_issues.rst`: what is missing, failing or open.
- `doc/timing.rst`: synthesis constraints and timing results.
- `sw/include/cor_regs.h`: the registers that software sees.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make test` | unit testbenches, every top-level program on every build in every mode, stuck-lane fault tests and the smoke and directed injection campaigns |
| `make elab` | synthesis lint of every build |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its test |
| `make ci` | lint, test and elab side by side (`JOBS` targets at a time), then the mutants, as CI runs them (`.ci/run`) |
| `make fi-ci`, `make fi-full` | the 1,000-injection subset and the full injection campaign |
| `make model` | the two protocol models (outside CI, needs the rumur package) |
| `make synth`, `make synth-small` | synthesis and timing of a build at 400 MHz at the ASAP7 slow corner, with the worst paths by unit |

The top-level test needs Debian's `gcc-riscv64-unknown-elf` and `qemu-user`. Spike is not
served here, so programs free of DSP operations and machine CSRs are compared against
`qemu-riscv32` in user mode instead, commit by commit. `ccache` is used when it is installed.
The team's tools are described in `tools/README.rst`.

## Measured results

Results are listed with the make target that measured them. Each was measured on this release
unless the row says otherwise.

| result | figure | make target |
|---|---|---|
| lint, Verilator `-Wall` and slang, five builds | clean | `make lint` |
| synthesis lint, five builds | no latch, loop, undriven or multiply driven net | `make elab` |
| unit testbenches (18, among them two that run the whole core) | 18 of 18 pass | `make test-unit` |
| directed and random programs against the reference model, three modes each | large 65, small 55, paired 2-slot 54, paired 8-slot 66, dedicated 2-slot 54 pass; 9, 7, 11, 8 and 8 listed known failures, see known issues | `make test-top` |
| programs free of DSP operations against `qemu-riscv32`, commit by commit | 120 of 120 match | `make tests-iss-compare` |
| opportunistic mode cycles equal to off mode | on every program that finishes | `make test-top` |
| mandatory mode cycles equal to off mode plus one per split bundle | on every program that finishes but four random programs (one or two cycles off), listed | `make test-top` |
| stuck result bit on a lane of the small build | 2 of 2 runs reach the fatal fault with the pair marked | `make test-faults` |
| stuck result bit on every lane of the large build, re-paired | 0 of 26 runs pass (an assertion fires, listed); 26 of 26 passed before the merge with the divider rule and the phase table, at a cost of 58 to 118 cycles on a 201-cycle program | `make test-faults` |
| smoke injection campaign, large build, mandatory mode | 140 injections: 116 masked, 24 corrected, no data or flow failure, worst replay 8 cycles | `make fi-smoke` |
| smoke injection campaign, small build | 100 injections: 81 masked, 19 corrected, no failure, worst replay 8 cycles | `make fi-smoke` |
| directed upsets of a split divide bundle (CK result of lane 0, every cycle) | 406 injections: 334 masked, 72 corrected, no failure, worst divide replay 7 cycles | `make fi-div-replay` |
| 1,000-injection subset and full campaign | not run on this release, see known issues | `make fi-ci`, `make fi-full` |
| full-width DMA burst into an idle TCM | one beat per cycle (two on the paired 2-slot ITCM); 16-beat write 20 cycles from AW to B, 16-beat read 19 cycles from AR to the last beat | `make test-unit-axi_slave` |
| interrupt latency | 4 cycles from `irq_i` to the request; entry 4 to 5 cycles after the input, first handler commit 8 cycles later | `make test-unit-irq`, `make test-unit-irqcore` |
| synthesis of the large build at 400 MHz, ASAP7 slow corner | 304,655 cells, 203,289 um2, worst setup slack -726 ps (missed, see `doc/timing.rst`) | `make synth` |
| triplicated registers after synthesis | every copy of 36 triplicated registers and one deliberate pair keeps flops of its own | `make synth` |
| protocol models | no error: 6,664 and 9,784,289 states (not run again on this release) | `make model` |
| deliberate RTL faults (mutants) | 44 rows: in the last complete run of each row 35 killed, 2 proved equivalent (m12, m38), 2 waived with reasons (m09, m18); rows m03, m21 and m30 to m32 have not finished a run on this release | `make mutants` | `make mutants` |
| CI run time on 8 cores | not measured in one clean run on this release; lint, test and elab took 23 minutes with the models reused from an interrupted run, and the mutants come on top | `.ci/run` | `.ci/run` |
