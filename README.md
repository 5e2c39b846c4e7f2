# Coriander-DSP

Coriander-DSP is a fault-tolerant VLIW DSP core for a satellite payload chip. Its issue lanes
are paired: both lanes of a checked pair execute the same operation, a checker compares
everything the pair would write in the same cycle, and a commit gate withholds every write of a
group that fails. The group is then replayed from the first slot that has not committed. GPRs,
accumulators, TCMs and store-buffer entries carry SECDED codes.

```
            +---------+   +-----------------+   +-----------+   +--------------------------+
 ITCM  ---> | F1  F2  |-->| D: decode,      |-->| RR: GPR / |-->| EX1  EX2   lanes 0..N-1  |
 (SECDED)   | BTB     |   | bundle rules,   |   | acc read, |   |  ALU, DSP, branch,       |
            +---------+   | steering A + B, |   | bypass    |   |  MAC, divider, AGU       |
                 ^        | interlock       |   +-----------+   +------------+-------------+
                 |        +-----------------+                                |
                 |                                     +-----------+   +-----v------------+
                 |                                     | LSU: DTCM |<->| CK: checker,     |
                 |                                     | 8 banks,  |   | SECDED encode    |
                 |                                     | store buf |   +-----+------------+
                 |                                     +-----------+         |
                 |        +-----------------+   +--------------------+      |
                 +--------| rollback,       |<--| WB: commit gate,   |<-----+
                redirect  | replay          |   | resume PC (x3)     |---> GPRs, accs, CSRs
                          +-----------------+   +--------------------+
```

## Builds

| build | slots | scheme | GPRs | ITCM | DTCM |
|---|---|---|---|---|---|
| large | 8 | paired (lanes 4-7 shadow lanes 0-3) | 64 | 128 KiB | 256 KiB |
| small | 4 | dedicated (4 extra shadow lanes) | 32 | 32 KiB | 64 KiB |

The corners paired 2-slot (16 KiB TCMs), paired 8-slot (512 KiB TCMs) and dedicated 2-slot are
linted and tested as well. Each build has a file list `rtl/cor_<build>.f` that selects its
configuration package.

## Features

- RV32IM, Zicsr and machine-mode traps, with slot-precise exceptions and resume inside a bundle.
- DSP operations: saturating add, subtract, negate, absolute value and shift, minimum, maximum,
  clip, count of leading sign bits, Q15 and Q31 multiply, multiply-accumulate and
  multiply-subtract into four 64-bit accumulators, accumulator read with shift, round and
  saturate, and moves across x0 to x63.
- Checking modes off, opportunistic and mandatory, with split issue of bundles in mandatory
  mode, and the dedicated scheme of the small build.
- Checker, commit gate with a triplicated resume PC, rollback and replay.
- SECDED GPR and accumulator files with self-scrub, SECDED ITCM and DTCM (with the word address
  folded into the DTCM check bits), atomic TCM corrections.
- Load-store unit with eight DTCM banks, a 16-entry store buffer, forwarding, same-bundle merge
  and partial-overlap waits.
- Safety manager with triplicated error counters, first and latest syndromes, rollback limits
  and the fault outputs.

Not built yet: the AXI master and slave, the debug port, interrupts, privilege and MPU,
hardware loops, the I-cache, the phase table, re-pairing and the checker self-test. Their ports
exist and are held idle. See `doc/known_issues.rst`.

## Documents

- `doc/specification.rst`: the specification.
- `doc/interface.rst`: ports and registers.
- `doc/design_review.rst`: review findings and their covering tests.
- `doc/known_issues.rst`: what is missing or open.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make test` | unit testbenches, every top-level program on every build in every mode, and the smoke injection campaign |
| `make elab` | synthesis lint of every build |
| `make model` | the two protocol models (outside CI, needs the rumur package) |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its test |
| `make ci` | lint, test, elab and mutants, as CI runs them (`.ci/run`) |

The top-level test needs Debian's `gcc-riscv64-unknown-elf` and `qemu-user`. Spike is not
served here, so programs free of DSP operations and machine CSRs are compared against
`qemu-riscv32` in user mode instead, commit by commit. The team's tools are described in
`tools/README.rst`.

## Measured results

Results are listed with the make target that measured them.

| result | figure | make target |
|---|---|---|
| lint, Verilator `-Wall` and slang, five builds | clean | `make lint` |
| synthesis lint, five builds | no latch, loop, undriven or multiply driven net | `make elab` |
| unit testbenches (SECDED, register files, fetch, decoder, lanes, load-store unit, checker and gate, CSRs and configuration) | 8 of 8 pass | `make test-unit` |
| directed and random programs against the reference model, five builds | 194 of 194 pass in all three modes | `make test-top` |
| programs free of DSP operations against `qemu-riscv32`, commit by commit | every program matches | `make tests-iss-compare` |
| opportunistic mode cycles equal to off mode | on all 194 | `make test-top` |
| mandatory mode cycles equal to off mode plus one per split bundle | on 156 of 194, see known issues | `make test-top` |
| smoke injection campaign, large build, mandatory mode | 140 injections: 106 masked, 34 corrected, no data or flow failure, worst replay 8 cycles | `make fi-smoke` |
| smoke injection campaign, small build | 100 injections: 81 masked, 19 corrected, no failure | `make fi-smoke` |
| 1,000-injection subset, large build | 827 masked, 171 corrected, 2 data failures, worst replay 14 cycles (target missed, see known issues) | `make fi-ci` |
| protocol models | no error: 6,664 and 9,784,289 states | `make model` |
| deliberate RTL faults (mutants) | 44 rows: 34 killed, 2 proved equivalent, 2 waived with reasons, 6 not finished in the last run (m01, m03, m21, m30 to m32, the decoder builds timed out under load) | `make mutants` |
