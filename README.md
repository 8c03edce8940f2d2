# Serenje-PKA

Serenje-PKA is an RNS modular-exponentiation engine for RSA moduli of 1,024
to 4,096 bits. Residues live in carry-free 32-bit lanes, Montgomery products
use two base extensions with a redundant modulus, and every key context has
an active and a shadow constant bank, so one context's key can be replaced
while the others keep working. It is written in Verilog-2005 for one 96 MHz
clock on IHP SG13G2.

```
 AXI4-Lite ─► host port ─► context manager ─┬─► exponentiation controller
   (regs, queues, irq)                       ├─► key setup ─► key store
                                             │
           job slots 0, 1, 2 ◄───────────┘    service slot 3 ◄─ key setup
                         └──────► sequencer ◄────────┘
                                     │ one lane operation per cycle
                      ┌──────────────┴───────────────┐
  forward converter ─►│ lane array: L lanes, tree,   │─► reverse converter
          ▲           │ check units                  │         │
          └───────────┴──────── AXI4 master (64-bit) ◄─────────┘
```

## Features

- Builds: large (32 lanes, 16 contexts, up to 4,096 bits) and small
  (8 lanes, 4 contexts, up to 2,048 bits) from one parameterized RTL.
- Host port: 32-bit AXI4-Lite registers, 16 outstanding tagged commands,
  a 16-entry completion queue, one level interrupt.
- 64-bit AXI4 master with INCR bursts of up to 16 beats that never cross
  4 KB.
- Key contexts with two bank slots each, a shadow pointer, pins, commit at
  job boundaries, zeroization of retired banks, and per-context abort.
- KEY_LOAD of a public key of any size of the build: field checks, residue
  conversion, Fermat inverses and every key constant computed on the lanes,
  and the bank check, run in the sequencer's service slot beside other
  contexts' jobs.
- RSA_PUBLIC at every size of the build, with a fixed Montgomery ladder
  over the length of e (at most 64 bits), and final reduction into
  `[0, N)`.
- Channel tables built on chip after every reset, in the lanes.
- A sequencer with three job slots and a service slot. Dependent phases of
  a product wait on short fences that return at the working-RAM write
  latency, so the other slots fill the lanes in the meantime. Besides the
  Montgomery product it runs the sum of two products (one reduction for
  both) and the verify check of the private operation, with constants
  taken from the N, p or q group of a bank. These two program kinds are
  tested in the sequencer's own testbench (`seq_large`, `seq_small`) and
  are not used at the top level yet.

The specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the design review.
Software uses `sw/sjp_regs.h` and `sw/sjp_moduli.h`.

## Running

```
make lint      # Verilator -Wall and slang, both builds
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # every self-checking test, both builds
make formal    # SymbiYosys on the context manager
make coverage  # line, branch and cover-point coverage of the tests
make mutants   # the deliberate faults of dv/mutants.tsv against their tests
make synth-unit TOP=sjp_lane   # synthesis and timing of one unit
```

CI runs `bash .ci/run`, which checks the generated tables against their
generator and runs `make lint elab test formal mutants`. The mutant run
takes the unchanged objects of the models that `make test` built, so it
comes last.

## Verification

`dv/tests.list` names every test, and `make test` builds each with
Verilator and runs it with assertions on, from random initial state, on a
fixed seed. The last run passed 72 tests with no known failure, in about
30 minutes on 8 cores shared with other builds. The bound checkers in `dv/checkers/` hold the concurrent
assertions of every unit.

- Unit testbenches for the lane array, the sequencer with the lane array,
  key setup with the lanes, sequencer and key store, both converters, the
  exponentiation controller and the context manager. Each compares against
  its own wide-integer model.
- The top-level testbench in `dv/tb/` is class-based, with an AXI4-Lite
  host driver, an AXI4 memory model with random backpressure and error
  injection, a job-level reference model on wide integers and a
  scoreboard. It was written from `doc/interface.rst` alone, apart from
  the hierarchical paths that its zeroization check reads.
- `scripts/gen_vectors.py` writes the keys and PKCS#1 v1.5 signatures in
  `dv/tests/cases/` with the cryptography package. That package cannot
  generate keys from a seed, so the primes come from a seeded generator
  and the key objects are built from them with the package. RSA_PUBLIC of
  each signature must give the encoded message.
- `make formal` proves the context manager's bank and order properties
  with SymbiYosys at 2 contexts and three job slots. The task `arb` is an unbounded proof, and
  `banks`, `order` and `states` are bounded at depth 12. The same
  properties run as concurrent assertions in the checker. The task
  `progress` proves, at depth 56, that a watched command completes within
  50 cycles of its push at 2 contexts, a bound derived from the
  specification (at most four zeroizations, one other load and one
  completion ahead of it).
- `make coverage` measured 99.2% of line points and 97.8% of branch points
  of the RTL, after the exclusions in `dv/coverage_exclusions.list`, and 43
  of the 44 cover points of `dv/testplan.rst`. That run predates the test
  that aborts a job during its result write, which is the missing point.
- `dv/mutants.tsv` lists 30 deliberate one-line faults, which
  `make mutants` applies to copies of the RTL and runs against their tests.
  In the last full run 27 were killed, rows 2 and 22 are equivalent
  (proved with SymbiYosys), and row 16 is waived as equivalent with its
  reason in the table. Row 24 left the table when its line went with the
  three-slot arbiter, and row 31 was drawn in its place. The run took 26
  minutes on 2 cores of a busy machine after `make test` had built the
  models, which is about 50 core-minutes of work.

## Measured results

Figures are clock cycles, printed by the tests on lines starting with
`MEASURE` (`make test`, which runs `scripts/run_tests.sh`), or reported by
`make synth-unit`. The targets are those of the requirements.

| figure | build | measured | target | measured by |
| --- | --- | --- | --- | --- |
| 2,048-bit Montgomery product, issue to issue, one context running RSA_PUBLIC | large | 315.6 | 340 | test `top_large_perf_product_2048` |
| 2,048-bit Montgomery product, issue to issue, one context running RSA_PUBLIC | small | 1,158.6 | | test `top_small_perf_product_2048` |
| busy context's product rate while another context loads and commits 2,048-bit keys, share of its unloaded rate | large | 0.75 or more | 0.5 | test `top_large_perf_half_rate` |
| the same, three busy contexts | small | 0.70 or more | 0.5 | test `top_small_perf_half_rate` |
| key setup of a 2,048-bit public key with 15 contexts running 4,096-bit jobs | large | 4,442 | 25,000 | test `top_large_perf_key_setup_loaded` |
| 2,048-bit product, ladder of two dependent products per step | large | 315 | | test `seq_large` |
| 2,048-bit product, dependent chain in one slot | large | 349 | | test `seq_large` |
| 1,024-bit product, four independent streams over three job slots | large | 91 | | test `seq_large` |
| 1,024-bit product (class 4), independent products | small | 325 | | test `seq_small` |
| key setup of a 2,048-bit public key, no other traffic | large | 3,511 | | test `keys_large` |
| table build after reset | large | 50,077 | | test `keys_large` |
| table build after reset | small | 59,209 | | test `keys_small` |
| reverse converter alone, worst setup slack at the slow corner, 96 MHz, after synthesis | large | +0.80 ns | 0 | `make synth-unit TOP=sjp_revconv` |
| lane alone, worst setup slack at the slow corner, 96 MHz, after synthesis | large | +1.34 ns | 0 | `make synth-unit TOP=sjp_lane` |

The lane figure of the synthesis rows predates the sequencer's third job
slot.

The RSA-2048 CRT figures are not measured, because RSA_PRIVATE is not
built yet. `doc/architecture.rst` estimates about 394,000 cycles in the
large build and 1,390,000 in the small one from the product figures above.
No layout has been run.

## Known issues

Each line names a missed target, a failing test kept in the suite (also
listed in `dv/known_failures.list`), or a feature not yet built.

- RSA_PRIVATE (CRT with Garner recombination and verify-after-sign) is not
  built. It completes BAD_COMMAND, and KEY_LOAD of a private key completes
  KEY_INVALID. The RSA-2048 CRT cycle targets are therefore not measured.
  `doc/interface.rst` and `doc/architecture.rst` already specify both, and
  the sequencer's part of the private operation is built.
- Neither zeroization nor reset clears the setup and job vectors in
  working RAM, so once private keys are built, residues of a private key
  or job would stay there (case 28 of `doc/design_review.rst`). No port
  reads that RAM.
- `make synth` has not completed on the whole large build. It first
  stopped on the flow's RAM size check, which constant tables tripped; they
  are now mapped to logic before that check (`syn/canonicalize.tcl`). A
  whole-block run then did not finish within an hour on this machine, and
  only the lane, the sequencer and the reverse converter have been timed
  alone. No layout has been run.
- `make coverage` is not part of CI. Coverage was last measured before the
  abort-during-writeback test and the sequencer's third job slot existed.
- Hold slack at the fast corner is negative on the SRAM macro inputs in
  the synthesis-only timing runs (-0.32 ns), because clocks are ideal
  before clock-tree synthesis. Layout with hold repair has not been run.
