# Serenje-PKA

Serenje-PKA is an RNS modular-exponentiation engine for RSA moduli of 1,024
to 4,096 bits. Residues live in carry-free 32-bit lanes, Montgomery products
use two base extensions with a redundant modulus, and every key context has
an active and a shadow constant bank, so one context's key can be replaced
while the others keep working. It is written in Verilog-2005 for one 96 MHz
clock on IHP SG13G2.

```
 AXI4-Lite ─► host port ─► context manager ─┬─► exponentiation controller ─┐
   (regs, queues, irq)                      └─► key setup ─► key store     │
                                                    │                      │
    service slot 3 ◄────────────────────────────────┘   job slots 0, 1, 2 ◄┘
           └───────────────────► sequencer ◄────────────────────┘
                                     │ one lane operation per cycle
                       ┌─────────────┴──────────────────┐
  forward converter ─► │ lane array: L lanes, tree,     │─► reverse converter
          ▲            │ check units                    │           │
          └────────────┴──────── AXI4 master (64-bit) ◄─────────────┘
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
- KEY_LOAD of a public or a private (CRT) key of any size of the build:
  field checks, residue conversion, Fermat inverses and every key constant
  computed on the lanes, and the bank check of each modulus (N, and p and
  q of a private key), run in the sequencer's service slot beside other
  contexts' jobs.
- RSA_PUBLIC at every size of the build, with a fixed Montgomery ladder
  over the length of e (at most 64 bits), and final reduction into
  `[0, N)`.
- RSA_PRIVATE at every size of the build: the input split into halves and
  mapped modulo p and q, both ladders interleaved over exactly `S/2` bits
  of dp and dq, Garner recombination through the key store, and a verify
  ladder over e whose result is checked in RNS before anything is written
  (VERIFY_FAIL otherwise).
- Channel tables built on chip after every reset, in the lanes, beside
  a clear of the whole working RAM and redundant store and of the job
  slots' script words before READY.
- Working memory cleared after use: every KEY_LOAD overwrites its setup
  vectors, and every RSA_PRIVATE its context's vectors, their redundant
  store entries, its key store scratch and the temporaries and redundant
  script words of the three job slots, with zeros before its completion
  is written, whatever its status.
- The outcome of every pair of requests that can meet in one cycle is
  specified (`doc/interface.rst`, Requests in the same cycle) and checked
  by tests and checker assertions.
- A sequencer with three job slots and a service slot. Dependent phases of
  a product wait on short fences that return at the working-RAM write
  latency, so the other slots fill the lanes in the meantime. Besides the
  Montgomery product it runs the sum of two products (one reduction for
  both) and the verify check of the private operation, with constants
  taken from the N, p or q group of a bank. The lane arbiter picks each
  product grant a cycle ahead from registers only.

The specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the design review.
Software uses `sw/sjp_regs.h` and `sw/sjp_moduli.h`.

## Running

```
make lint      # Verilator -Wall and slang, both builds
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # every self-checking test, both builds, with coverage data
make coverage  # merges the coverage data of make test and checks it
make formal    # SymbiYosys on the context manager
make mutants   # the deliberate faults of dv/mutants.tsv against their tests
make test-long # the long runs of dv/tests_long.list, outside CI
make synth     # synthesis and timing of the whole large build
make synth-unit TOP=sjp_lane   # synthesis and timing of one unit
make pnr       # layout of the units of the plan, and the check of each
make netlist   # the small build's synthesized netlist in Icarus and Verilator
```

Every target uses `JOBS` cores, which is `nproc` unless it is set
(`make test JOBS=2`). CI runs `bash .ci/run`, which checks the generated
tables against their generator and runs `make lint elab test coverage
formal mutants`, with lint and elab beside `make test`. `make test`
hands every model build and test run to one `make -j`. Verilator's
runtime objects are compiled once and copied into every model, and the
runner prints the processor time of the builds and of the runs. The
list puts the longest runs first, but make starts most builds before the
first run, so the order of the runs is not kept. The coverage check
merges the data that `make test` wrote, and the mutant run builds each
mutant from the objects of the `make test` model of its test, so both
come after it. `make synth`, `make pnr`, `make netlist` and `make
test-long` are not part of CI.

A clean-clone `.ci/run` of this tree with an empty HOME and `JOBS=8`
took 1,581 s (26 minutes) on eight cores that nothing else used, and
CI's own run of the previous submission took 2,752 s (46 minutes) on
eight cores. It does not fit two cores (see Known issues).

`make test-long` runs the tests of `dv/tests_long.list`. Each repeats a
case that a CI test already shows, at a cost that CI on two cores
cannot carry. It has not been run on this tree.

| test | cost | the CI test that shows its case |
| --- | --- | --- |
| `top_large_rsa_private_4096` | one RSA_PRIVATE job on the 4,096-bit vector key, over a million cycles | `top_large_private_corner_4096` signs with the 4,096-bit key whose N is at the top of its size and checks the package's signature |
| `top_large_crt_timing` | six 2,048-bit RSA_PRIVATE jobs alone and two beside a stream of 4,096-bit jobs | `top_small_crt_timing` runs the same comparison of dp and dq patterns at 1,024 bits |
| `top_large_private_corner_sizes_*` (six tests) | bases 0, 1 and N-1 with e = 1 and e of 64 ones at 2,560 to 4,096 bits, about 10 minutes of processor time per 4,096-bit job | `top_large_private_corner_sizes` and `top_small_private_corner_sizes_*` run the same cases at 1,024 to 2,048 bits, and `top_large_private_corner_4096` signs with the keys whose N is at the top of each size from 2,560 to 4,096 bits |

## Verification

`dv/tests.list` names every test, and `make test` builds each with
Verilator and runs it with assertions on, from random initial state, on a
fixed seed, and writes its coverage data. The list has 144 tests, and all
of them passed in the clean-clone `.ci/run` of this tree, with lint,
elab, coverage, formal and mutants passing too. `dv/known_failures.list`
is empty. The bound checkers in `dv/checkers/` hold the concurrent assertions of
every unit. The top-level testbench drops `rst_n` at 1 ns rather than
holding it low from time 0, so that the falling edge clears the random
state at once, and `top_small_rsa_public_1024_seed4` runs on a seed whose
reset synchronizer starts released.

- Unit testbenches for the lane array, the sequencer with the lane array,
  key setup with the lanes, sequencer and key store (public and private
  keys), both converters, the exponentiation controller (with a
  performance bench on the real sequencer, lanes, converters and key
  store) and the context manager. Each compares against its own
  wide-integer model.
- The top-level testbench in `dv/tb/` is class-based, with an AXI4-Lite
  host driver, an AXI4 memory model with random backpressure and error
  injection, a job-level reference model on wide integers and a
  scoreboard. It was written from `doc/interface.rst` alone, apart from
  the hierarchical paths that its zeroization check reads. Every
  RSA_PRIVATE result is checked against the model and against the
  signature that the cryptography package made, and `crt_timing` checks
  that a private job takes the same number of cycles for each of the dp
  and dq patterns it tries. The key rotation and abort tests (two
  contexts loading beside signing ones, zeroization after a commit, abort
  with the completion queue full, abort beside busy neighbours, random
  traffic with aborts) are described in `dv/testplan.rst`.
- Requests that meet in one cycle are driven at the exact edge by a timed
  mode of the host driver (`same_cycle_registers`, `same_cycle_ready`,
  `same_cycle_abort`). Where an internal event cannot be placed from the
  ports, a checker assertion covers the case, and `dv/testplan.rst`
  names it. The residue tests (`private_residues`, `reset_residues`,
  `slot_residues`) read the working RAM, the redundant store and the key
  store through backdoor probes after every kind of ending of a private
  load and job, and after reset. `abort_load` shows its load LOADING
  before the abort, and `abort_after_load` covers an abort that arrives
  after the load has finished. A checker assertion in every top-level
  run ties each product's bank, at its grant, at the sequencer's
  acceptance and while it runs, to the bank its job pinned at issue.
- Every state machine that finds itself in an unused encoding, which
  only an upset can cause, ends its work with the error that the
  specification gives (Completion status). Six unit tests force each
  unused encoding for one cycle in the middle of work and check the
  ending, that nothing hangs, and that the next command runs correctly:
  `ctxmgr_small_fault`, `keys_fault_small`, `seq_small_fault`,
  `expctl_fault_small`, `fwdconv_fault` and `revconv_fault`. They run
  with `+FAULT_INJECT`, which switches off only the checker assertions
  that say normal operation never reaches these encodings. An upset from
  one used encoding to another is not detected.
- `scripts/gen_vectors.py` writes the keys, CRT parameters and PKCS#1
  v1.5 signatures in `dv/tests/cases/` with the cryptography package, for
  every size and for corner keys (N at the top of its size, e = 3, e =
  2^64 - 1). That package cannot generate keys from a seed, so the primes
  come from a seeded generator and the key objects are built from them
  with the package.
- `make formal` proves the context manager's bank and order properties
  with SymbiYosys at 2 contexts and three job slots. The task `arb` proves
  the lane arbiter alone without a bound, with product requests that may
  be withdrawn before their grant and job slots that may be held, and
  `banks`, `order` and `states` are bounded at depth 12. The same
  properties run as concurrent assertions in the checkers.
  The task `progress` proves, at depth 56, that a watched command
  completes within 50 cycles of its push at 2 contexts, a bound derived
  from the specification (at most four zeroizations, one other load and
  one completion ahead of it).
- `make coverage` merges the data of every passing test and requires 90%
  of the line points and of the branch points of the RTL, after the
  exclusions in `dv/coverage_exclusions.list`, and every cover point in
  the data and in `dv/testplan.rst` hit. The data of the 144 tests of
  this tree's clean-clone run measured 98.9% of the line points and
  98.8% of the branch points, and hit all 52 cover points.
- `dv/mutants.tsv` lists 30 deliberate one-line faults, which
  `make mutants` applies to copies of the RTL and runs against their
  tests. In the clean-clone run of this tree (389 s on six cores) it
  killed 28 rows and proved rows 2 and 22 equivalent with eqy, 22 on its
  moved line, and no row survived or is waived. Rows whose lines left the
  RTL were dropped over time and new rows drawn in their place with the
  same script (rows 32 to 39, row 39 after row 17's line left the
  reverse converter). Rows 28 to 30, in the host
  port, each ran a list of top-level tests and now run the one test that
  killed them in `make mutants` (`top_large_rsa_public_1024` and
  `top_large_registers`).

  `scripts/mutants.py` draws rows with shuf from a random source fixed by
  its seed and the table's size, over the eligible lines of every unit
  that are not in the table yet, half of them in control logic, and
  picks each fault from its fixed list of operators. A row whose line has
  gone leaves the table and is replaced by a new draw (`python3
  scripts/mutants.py draw --count N`, then, after `make test`, `python3
  scripts/mutants.py run --jobs 2 --record`, which writes the results
  into the table). A row whose text
  moved, within its file or to exactly one other file, is found there
  when it runs, and `python3 scripts/mutants.py locate --relocate`
  writes its new place into the table.

## Measured results

Figures are clock cycles, printed by the tests on lines starting with
`MEASURE` (`make test`, which runs `scripts/run_tests.sh`). The targets are
the block's specified figures.

| figure | build | measured | target | measured by |
| --- | --- | --- | --- | --- |
| RSA-2048 CRT private operation, e = 65537, with conversions, push to completion | large | 389,768 | 450,000 | test `top_large_perf_crt_2048` |
| RSA-2048 CRT private operation, e = 65537, with conversions, push to completion | small | 1,382,016 | 1,600,000 | test `top_small_perf_crt_2048` |
| 2,048-bit Montgomery product, issue to issue, one context running RSA_PUBLIC | large | 315.4 | 340 | test `top_large_perf_product_2048` |
| 2,048-bit Montgomery product, issue to issue, one context running RSA_PUBLIC | small | 1,158.5 | | test `top_small_perf_product_2048` |
| key setup of a 2,048-bit private key with 15 contexts running 4,096-bit jobs, worst of 63 | large | 13,115 | 25,000 | test `top_large_perf_crt_key_setup_loaded` |
| busy context's product rate while another context loads and commits 2,048-bit private keys, share of its unloaded rate | large | 0.65 or more | 0.5 | test `top_large_perf_crt_key_setup_loaded` |
| key setup of a 2,048-bit public key with 15 contexts running 4,096-bit jobs | large | 4,873 | 25,000 | test `top_large_perf_key_setup_loaded` |
| busy context's product rate while another context loads and commits 2,048-bit public keys, share of its unloaded rate | large | 0.74 or more | 0.5 | test `top_large_perf_half_rate` |
| the same, three busy contexts | small | 0.69 or more | 0.5 | test `top_small_perf_half_rate` |
| busy context's job rate while two other contexts load and commit 2,048-bit keys (one public, one private), share of its unloaded rate | large | 0.98 or more | 0.5 | test `top_large_two_loaders` |
| the same | small | 0.98 or more | 0.5 | test `top_small_two_loaders` |
| busy context's product rate while another context's load and job are aborted, share of its unloaded rate | large | 0.99 or more | 0.5 | test `top_large_abort_neighbours` |
| streaming context's product rate while another context runs 1,024-bit private jobs back to back, each clearing the job slots, share of its unloaded rate (worst job interval next to a clear) | large | 0.70 (0.78) | 0.5 | test `top_large_private_neighbour` |
| the same | small | 0.80 (0.60) | 0.5 | test `top_small_private_neighbour` |
| key setup of a 2,048-bit private key while two contexts sign 1,024-bit private jobs back to back, each clearing the job slots, worst | large | 11,940 | 25,000 | test `top_large_clear_beside_load` |
| signing contexts' job rate beside those key loads, share of their rate alone | large | 0.75 | 0.5 | test `top_large_clear_beside_load` |
| the same | small | 0.63 | 0.5 | test `top_small_clear_beside_load` |
| key setup of a 2,048-bit private key, no other traffic | large | 7,867 | | test `keys_private_large` |
| key setup of a 2,048-bit public key, no other traffic | large | 3,696 | | test `keys_large` |
| clear of a private job's vectors and the job slots' temporaries, no other traffic | large | 235 | | test `keys_large` |
| clear of a private job's vectors and the job slots' temporaries, every job slot running products | large | 762 | | test `keys_large` |
| 2,048-bit product, ladder of two dependent products per step | large | 315 | | test `seq_large` |
| 2,048-bit product, dependent chain in one slot | large | 349 | | test `seq_large` |
| 1,024-bit product, four independent streams over three job slots | large | 91 | | test `seq_large` |
| 1,024-bit product (class 4), independent products | small | 325 | | test `seq_small` |
| table build and working memory clear after reset | large | 50,623 | | test `keys_large` |
| table build and working memory clear after reset | small | 59,761 | | test `keys_small` |

## Synthesis

`make synth` synthesizes and times the large build in the OpenROAD flow
scripts for IHP SG13G2. The block is too large for one Yosys run, so each
of the ten units (lane array, context manager, forward converter and so
on) is synthesized in a flow run of its own with the parameters of the
top, and the top in one more run with the units as black boxes.
`NUM_CORES` sets how many of these runs go at a time (three unless it is
set). The netlists are then joined and the whole block is timed flat with
the same SDC (`syn/sjp.sdc`, 10.417 ns, input and output delays on every
port) at the slow and fast corners. High-fanout nets are buffered first,
as the flow does after placement, because unbuffered they dominate the
worst setup paths. Last, the script tables the size of every unit from
the statistics of its own Yosys run (`synth_units.rpt`, next to the
timing report of the top) and fails if their sums differ from the joined
netlist. One unit alone runs with `make synth-unit TOP=<module>`.

The figures below were measured by `make synth` with `NUM_CORES=2` on
commit d15fccd, which took 75 minutes on a shared machine. The unit table
was added to the script while that run was going, so it was written
afterwards by the same code from the run's reports.

| figure | measured by `make synth` |
| --- | --- |
| standard cells | 1,976,587 in 24.42 mm² |
| flip-flops | 149,969 |
| SRAM macros | 293 in 56.77 mm² |
| worst setup slack, slow corner, 96 MHz | +1.667 ns, no failing endpoint |
| worst hold slack, fast corner | -0.316 ns |
| worst hold slack, slow corner | -0.749 ns |
| failing hold endpoints, either corner | 9,868, all at SRAM macro inputs |

| unit | standard cells | flip-flops | cell area (µm²) | SRAM macros | SRAM area (µm²) |
| --- | ---: | ---: | ---: | ---: | ---: |
| `sjp_lane_array` | 1,031,359 | 91,818 | 13,279,592 | 256 | 51,756,797 |
| `sjp_ctxmgr` | 99,833 | 6,239 | 1,255,574 | 0 | 0 |
| `sjp_fwdconv` | 581,170 | 33,833 | 6,747,507 | 0 | 0 |
| `sjp_expctl` | 120,310 | 6,875 | 1,402,040 | 0 | 0 |
| `sjp_keysetup` | 31,756 | 993 | 314,518 | 0 | 0 |
| `sjp_seq` | 34,000 | 3,160 | 426,942 | 1 | 264,167 |
| `sjp_revconv` | 69,186 | 6,169 | 881,834 | 9 | 691,817 |
| `sjp_host` | 2,790 | 496 | 44,010 | 0 | 0 |
| `sjp_axi_master` | 1,869 | 221 | 24,699 | 0 | 0 |
| `sjp_keystore` | 4,310 | 163 | 44,984 | 27 | 4,052,765 |
| `sjp_top` (own logic) | 4 | 2 | 112 | 0 | 0 |
| block | 1,976,587 | 149,969 | 24,421,814 | 293 | 56,765,546 |

Yosys takes the cell areas from the liberty files and OpenROAD from the
LEF files, so the block's cell area in OpenROAD (24,423,691 µm²) is 0.01%
above the sum of the units. The cell and macro counts match exactly.

The worst setup paths run from the constant RAM address in the lane
array's operation register (`array_op_s1`, field `LOP_CA`) to the
address pins of all 128 constant RAM macros of the 32 lanes. The worst
bit is one net of fanout 128 that the buffering above leaves alone, and
its 6.4 ns slew at the slow corner raises the macro's address setup time
to 4.85 ns, so this slack is set by the unplaced net and will move once the
net is buffered after placement. Nothing is placed, so clocks are ideal
and wire loads come from the library's wire-load model. Every hold
failure is at an SRAM macro input. At the fast corner 8,424 endpoints
fail (7,900 in the lane array, 434 in the reverse converter, 56 in the
sequencer and 34 in the key store), and at the slow corner 9,168. They are
left to the hold repair that follows clock-tree synthesis. The worst is
the address of the reverse converter's digit RAM, driven straight from a
flip-flop against the macro's 0.43 ns hold time.

In the previous run the worst setup paths (+0.536 ns) went from a
sequencer slot's state through the lane arbiter's combinational grant into
the exponentiation controller's product request registers. The registered
grant removed them. A `report_checks -through ctx_prod_ready*` on this
run's netlist, after the same buffering, finds the worst path through the
grant starting at the controller's own `prod_valid` register, passing two
gates of the arbiter and ending 57 cells later in a product descriptor
register of the controller, with +3.728 ns of slack. The unit runs that
checked the grant before the block could be timed again are no longer
listed, because the controller and the sequencer have changed since and
the block figure replaces them.

The context manager was restructured so that every context and bank
field is set from its own one-hot selection. `make synth-unit
TOP=sjp_ctxmgr` measured it before and after the change, and it is now mapped with ABC's area script like every other unit (the
script stopped on the old structure). Its size in the current tree is in
the unit table above.

| figure | before | after |
| --- | --- | --- |
| Yosys generic cells (`synth -noabc`) | 187,623 | 66,409 |
| flip-flops | 6,299 | 6,170 |
| mapped cells | 135,659 (speed script) | 103,942 (area script) |
| cell area | 1.68 mm² | 1.29 mm² |
| worst setup slack, slow corner | +0.326 ns | +0.618 ns |
| worst hold slack, fast corner | +0.017 ns | +0.017 ns |

Both worst setup paths are the unit's own port-to-port path from
`job_prg_ready` to `prod_ready`, which the SDC budgets at 30% of the cycle
on each side. The registered grant removes that path in the block.

The netlist that `make netlist` simulates is the small build, synthesized
the same way by `syn/synth.sh sjp_top small` (`make netlist` runs it when
`build/syn` holds no netlist of the small build). On commit d15fccd that run
took 45 minutes on 2 cores, and the netlist measured 669,281 standard
cells in 8.79 mm² and 71 SRAM macros in 13.83 mm², a worst setup slack of
+2.390 ns at the slow corner, and a worst hold slack of -0.292 ns at the
fast corner and -0.652 ns at the slow corner (2,889 failing hold endpoints
before clock-tree synthesis and hold repair).

## Layout

`make pnr` lays the block out unit by unit in the OpenROAD flow scripts,
always at the large build's parameters, with one configuration
(`syn/config.mk`, where settings that differ between units are keyed by
`DESIGN`) and one SDC (`syn/sjp.sdc`, whose input and output delays then
apply to the unit's own ports). Each run goes through the stock flow to its
final report. The flow's macro placer places the SRAM macros with a 20 µm
halo, so two macros keep a 40 µm channel between them, and `syn/pdn.tcl`
joins their VDD!, VDDARRAY! and VSS! pins on Metal4 through sparse Metal5
stripes to the TopMetal1 stripes of the core grid. Hold is repaired after
clock-tree synthesis with a 0.2 ns margin at both corners.

The SDC has one timing exception, a false path from `rst_n` to the two
flip-flops of the reset synchronizer, which take the reset without regard
to the clock. In a unit laid out alone, `rst_n` is an input with the same
delays as the others, so the recovery and removal checks of every
flip-flop with an asynchronous reset are timed from that port at both
corners. The block's own reset distribution, from the synchronizer through
the top level to the units, is timed by no run, because the top level is
not laid out and `make synth` leaves these checks out while the reset net
is still unbuffered.

After each run, `syn/pnr_report.tcl` times the final layout with its
extracted parasitics at the slow and the fast corner and counts unrouted
nets, and `syn/pnr_check.py` reads that report, the flow's final report,
the router's DRC report and the global and detailed routing logs. It fails
on an unrouted net, global routing overflow, a router DRC violation,
negative setup, hold, recovery or removal slack at either corner, a corner
that has no recovery or removal path, a supply net that is not connected,
and on a missing report, a missing section or a line it cannot parse. `make pnr PNR_UNITS=sjp_lane` lays out one unit.

The block has about two million cells, so it is laid out as units. A unit
made of identical parts is covered by one layout of the part and one of
the rest. `PNR_UNITS` in the Makefile lists the runs of the plan, and
`make pnr` runs them in this order, most valuable first.

| Part of the block | Copies | Layout run | Status |
| --- | --- | --- | --- |
| lane (`sjp_lane`, two RAMs of eight SRAM macros) | 32 | `sjp_lane` | routed with the earlier SDC, not checked, see below |
| host port | 1 | `sjp_host` | laid out, see below |
| AXI4 master | 1 | `sjp_axi_master` | laid out, see below |
| key store | 1 | `sjp_keystore` | not run |
| adder tree and check units of the lane array | 1 each | `sjp_lane_tree`, `sjp_lane_check` | `sjp_lane_check` stopped in detailed routing, `sjp_lane_tree` not run |
| job engine of the exponentiation controller | 16 | `sjp_exp_job` | not run |
| sequencer | 1 | `sjp_seq` | not run |
| reverse converter | 1 | `sjp_revconv` | not run |
| key setup | 1 | `sjp_keysetup` | not run |
| channel engine of the forward converter | 32 | `sjp_fwdconv_engine` | not run |
| context manager | 1 | `sjp_ctxmgr` | not run |
| logic around the repeated parts (operand RAM and control of the forward converter, arbiters of the exponentiation controller, pipeline registers of the lane array) and the top level's own logic | 1 each | none | not planned yet |

The units marked "not run" are in the plan but have not been laid out,
because a unit's run takes about an hour (the host port, 2,800 cells) to
more than three hours (the lane) on the two to four shared cores it gets
here, and there was no time left for them. The host port and the AXI4
master were laid out on this tree. The sequencer, the controller's job engine, the reverse
converter, key setup and the context manager changed in this tree, so
their layouts must be run on it. The check unit's first run was stopped
in detailed routing, with 11,214 violations (nearly all Metal2 shorts and
spacing) after its second iteration, although global routing had used
only 37% of Metal2 and Metal3, so its pins are crowded. After global
routing its worst setup slack was
+0.003 ns, on an input path through the pick of the lowest delivering
lane (a chain over 32 lanes), so its RTL may need that pick built as a
tree.
The logic around the repeated parts can only be laid out with the parts as
placed blocks (the flow's hierarchical mode), which is not set up.

### Results

| Module | Parameters | Cells | Core area | Utilization | Worst setup slack, slow | Worst hold slack, slow / fast | Worst recovery slack, slow / fast | Worst removal slack, slow / fast | Router DRC violations | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `sjp_axi_master` | LANES=32 CONTEXTS=16 MAX_BITS=4096 | 2,519 | 0.061 mm² | 56.0% | +2.037 ns | +0.382 / +0.188 ns | +4.361 / +5.998 ns | +0.808 / +0.404 ns | 0 | `make pnr PNR_UNITS=sjp_axi_master` |
| `sjp_host` | LANES=32 CONTEXTS=16 MAX_BITS=4096 | 4,214 | 0.109 mm² | 56.2% | +2.679 ns | +0.379 / +0.184 ns | +4.647 / +6.113 ns | +0.927 / +0.438 ns | 0 | `make pnr PNR_UNITS=sjp_host` |

Cells are the logic cells of the final layout, hold buffers included and
fill and decap cells left out, and utilization is their area (with any
macros) over the core area. Both units also meet setup at the fast
corner (+3.188 ns for the AXI4 master, +5.261 ns for the host port), every
net is routed, and both supply nets are connected. The first run of the
host port, with the earlier settings, stopped in hold repair after
clock-tree synthesis, because the resizer may add hold buffers for only
20 percent of a unit's cells. Every input port reaches its flip-flops with the SDC's 0.2 ns
minimum input delay against a propagated clock, so a small unit needs more
than that, and `syn/repair.tcl` raises the limit to 60 percent.

The lane has no result yet. Its synthesis gives 29,753 cells and eight SRAM
macros (four one-port 1024x32 for the constant RAM, four two-port 1024x32
for the two copies of the working RAM), 2.01 mm² in all. The macro placer
puts the macros along the bottom and left edges. The first flow run failed
in global routing with an overflow of 1,820 (1,456 of it on Metal5),
nearly all of it over and beside the bottom row of macros, and the pin
placer had put most of the lane's pins on the bottom edge, under that row.
Metal2 to Metal4 are blocked over a macro, so those nets could only cross
it on Metal5 or go round it. A second run with sparser Metal5 power
stripes over the macros (50 µm pitch instead of 12 µm) still had overflow
after 18 of the router's 30 extra iterations and was stopped. The third
run also keeps the lane's pins off the two edges that the macros line
(`PLACE_PINS_ARGS` in `syn/config.mk`), and it was in detailed routing
when these figures were taken. They come from the flow's own reports of
that run, which `make pnr PNR_UNITS=sjp_lane` starts, and not from the
check. After clock-tree synthesis, hold repair found 2,694 failing
endpoints, inserted 2,885 hold buffers and left 38,288 cells with a worst
hold slack of +0.20 ns and a worst setup slack of +1.05 ns over both
corners, so the hold failures at the SRAM macro inputs that synthesis shows
with ideal clocks are repaired at that stage. Global routing then finished
with no overflow on any layer, and on its parasitics the worst setup slack
was +0.70 ns and the worst hold slack +0.20 ns. Only the routed and
checked result counts, and `make pnr` has not checked it yet.

A fourth run (`make pnr PNR_UNITS=sjp_lane`, with the same settings, on
commit dc192f8) repaired hold after clock-tree synthesis with 2,928 buffers
for 2,752 failing endpoints, finished global routing with no overflow on
any layer and no setup violation, and repaired the 43 hold endpoints
that failed on the global-routing parasitics with 52 more buffers. It
was stopped in the second iteration of detailed routing. The lane's
sources are the same in this tree, so a fifth run continued it from its
global routing in the same work folder (`make pnr PNR_UNITS=sjp_lane`
on four shared cores). Detailed routing took 17 iterations and about
100 minutes to go from 20,886 violations to none, with 1,827 mm of wire
and 219,995 vias. The flow's antenna check then found 51 violations and
inserted 85 diodes, and the incremental routing that follows reached no
violation again after 27 more iterations (another 90 minutes). A second
antenna check found 6 violations and inserted 7 diodes, and the routing
around those was running when this was written. So the lane still has
no checked result, and no timing after detailed routing. Every lane run
and the check unit's run used an earlier SDC, whose false path from
`rst_n` left out every recovery and removal check, so both units must be
laid out again with this one.

### Netlist simulation

`make netlist` simulates the synthesized netlist of the small build
(LANES=8 CONTEXTS=4 MAX_BITS=2048) with the SRAM macro models in
`dv/netlist/`, first in Icarus with the PDK's standard-cell Verilog models
and then in Verilator. The PDK's own SRAM models do read and write
correctly in both simulators, but we use our own, which also turn unknown
enables, unknown addresses and a read of a word being written through the
other port into unknown data, so that unknowns in the netlist show up at
the macro outputs. The large build's netlist, about three times as large,
was not tried.

The results below are for the netlist of commit d15fccd. The RTL has
changed since (the fault endings and the converter's RAM clear), and
`make netlist` has not been run on this tree.

| Check | Simulator | Result, `make netlist` |
| --- | --- | --- |
| from unknown state, 16 cycles of reset, then 200 cycles with every input idle: irq and every AXI valid and ready output known in every cycle | Icarus | passed |
| top-level test `rsa_public_1024`: 12 completions checked, 10 results compared | Verilator | passed |

With the PDK's cell models, which are built from user-defined primitives
and specify blocks, Verilator was still elaborating the netlist after 40
minutes and 6 GB, and was stopped. `syn/netlist.sh` therefore has Yosys
rewrite the netlist in Yosys's own gates first. Yosys reads the
typical-corner Liberty file, so every cell gets the logic function of its
Liberty description, and the flip-flops get theirs from the `ff` groups,
asynchronous clear included. The cells are replaced inside the design's
modules, which keep their hierarchy, and the SRAM macros stay black boxes
for our models. The rewrite fails if a cell is left without a function, or
if the flip-flops with an asynchronous reset do not number exactly as many
as the flip-flop cells of the netlist (67,602). Verilator turns the 1.36
million gates into some 290 MB of C++, which gcc compiles at -O0, because
at -O1 a single file takes it about two minutes and the whole model more
than two hours. The testbench is compiled from a copy that drops the
backdoor probes of the zeroization tests, which read RAM models and
registers that the netlist does not have.

The figures below are those of one `make netlist` run with 2 cores on a
machine that other builds kept at a load of about 20, so the wall times
are long.

| Step | Wall time | Processor time | Peak memory |
| --- | --- | --- | --- |
| Yosys rewrite in gates | 374 s | 311 s | 5,318 MB |
| Verilator | 693 s | 674 s | 7,151 MB |
| gcc -O0, 2 jobs | 756 s | 1,114 s | 1,389 MB |
| test run, 2 ms of simulated time | 1,316 s | 1,311 s | 44 MB |

## Known issues

Each line names a missed target, a failing test kept in the suite (also
listed in `dv/known_failures.list`), a check that has not been run, or a
feature not yet built.

- Some residues of private keys are not cleared (cases 28 and 39 of
  `doc/design_review.rst`). Reset, every key load and every private job
  clear their working vectors, redundant store entries and key store
  scratch words, a private job also clears the temporaries and redundant
  script words of the three job slots, and the script words of all four
  sequencer slots are cleared before READY. The reverse converter leaves
  its digit, state, value and result RAMs and its output queue zero after
  every conversion (test `revconv_*`). Still kept until overwritten: the
  lanes' per-slot accumulators and constant registers, the forward
  converter's internal state, the reverse converter's pipeline and RAM
  read registers, and the reverse converter's RAMs after a reset in the
  middle of a conversion. No port reads any of them.
- A private job's clear takes the three job slots in a fixed order, each
  after the product it is running, so under load its completion can
  wait for up to three products of other contexts. A held slot's zero
  writes come last among key setup's raw operations and wait while a
  service program runs, so during a key load or a zeroization the slot
  stays empty for that long and the other contexts run on two job slots.
  `keys_large` and `keys_small` measure the clear beside busy job slots
  (762 and 2,391 cycles), `private_neighbour` keeps the streaming
  context at 0.70 (large) and 0.80 (small) of its unloaded rate, and
  `clear_beside_load` measures two signing contexts beside a context that
  loads 2,048-bit private keys over and over (see Measured results), so
  the cost is within the targets but not zero.
- `.ci/run` does not fit two cores: it needs more than CI's 120-minute
  limit there, let alone 90 minutes. A clean-clone run of the previous
  tree with `JOBS=6` (on six cores shared with two layout runs) spent
  4,776 processor-seconds building the 18 models and 9,373 running the
  143 tests, formal took about 670 more and mutants up to 2,300 (389 s on
  six cores), about 17,000 in all, so two cores need about 145 minutes.
  The clean-clone run of this tree with `JOBS=8` on an otherwise idle
  machine spent 2,878 on the builds and 5,265 on the 144 runs, and
  mutants took 139 s on eight cores, so the figure depends much on the
  load, and a 2-core run of this tree has not been made. A 2-core
  run (`taskset -c 6,7`, `JOBS=2`, empty HOME) of a tree from earlier in
  the same work took 57 minutes to build its models (4,358
  processor-seconds, before the runtime objects were shared) and had run
  99 of its 133 tests when it reached 120 minutes. The two top-level
  models take 930 (small) and 1,420 (large) processor-seconds to compile,
  and the private-key tests of both builds 6,400 to run. Sharing
  Verilator's runtime objects between models saved about 400. The next
  levers are an optimization level or coverage flags that make the
  top-level runs faster, and moving more of the long private runs to
  `make test-long` where a CI test shows the same case.
- The private corner cases above 2,048 bits in the large build (bases 0,
  1 and N-1, e = 1 and e of 64 ones, the tests
  `top_large_private_corner_sizes_*` in `dv/tests_long.list`) run only in
  `make test-long`, which has not been run on this tree. In CI they run
  at 1,024 to 2,048 bits in both builds, and N at the top of its size
  runs at every size.
- `make pnr` has passed on two units, the AXI4 master and the host port,
  with recovery and removal timed. The lane's fifth run had routed every
  net with no violation twice, before and after the first antenna repair,
  and was routing around the second repair's 7 diodes when it was last
  seen, and the check unit's first run was stopped in detailed routing.
  Both ran with an earlier SDC that timed no reset release and must run
  again. The other units of the plan have not been laid out (see
  Layout). The reset distribution from the synchronizer to the units is
  not timed by any run. `make synth` has not been run on this tree.
- The top-level test on the synthesized netlist (`make netlist`) takes
  about an hour on a loaded machine. Its Verilator part built in 30
  minutes (2,100 processor-seconds) and ran in 22 minutes, and the
  Icarus reset check before it took about 6 minutes. Only
  `rsa_public_1024` runs on the netlist, and the large build's netlist
  has not been simulated.
- A chain of dependent 2,048-bit products in one job slot, each reading
  the one before, takes 349 cycles issue to issue (`make test`, test
  `seq_large`), above 340. The 340-cycle target is met by the products of
  an RSA_PUBLIC job (315.5 cycles), whose ladder offers two independent
  products per step, and that is the figure listed above.
- A job of a small size class running beside jobs of a large class gets
  its products at the round-robin rate of the lane arbiter, one product
  per slot in turn, so its short products wait behind the long ones and
  it runs several times slower than alone. This follows from the
  specification's arbitration and has not been measured by a test.
- An RSA_PRIVATE job that passes its verify takes about 4,100 cycles more
  (large build, test `top_large_crt_timing`, measured before it moved to
  `make test-long`) than one that fails it, for the final conversion and
  write. This shows only the outcome, which the status reports anyway.
- Review findings not yet folded: `sjp_exp_products.v` (709 lines) is not
  split, the converter front ends of the exponentiation controller are
  not yet one module, and the key setup and controller benches do not
  use the shared sequencer harness of `dv/unit/common`. The scripts are
  still longer than a few short files (`scripts/mutants.py` went from
  1,152 to 716 lines, and `syn/` gained the layout and netlist scripts).
