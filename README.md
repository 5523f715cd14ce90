# Khoper-INA

Khoper-INA is an in-network all-reduce engine for a 64-port 400G AI back-end switch. It sits beside the
switch core, takes gradient contributions from the children of up to 1,024 reduction groups on eight
1,024-bit AXI4-Stream ports, and sends each reduced chunk to the parent engine or, at the root, back to every
child. Sum, minimum and maximum are computed over FP32, BF16, FP16, FP8 E4M3, FP8 E5M2 and INT32, and every
result is bit-identical whatever order the contributions arrive in.

The interface is specified in [doc/interface.rst](doc/interface.rst), the microarchitecture in
[doc/architecture.rst](doc/architecture.rst) and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Software uses [include/kin_regs.h](include/kin_regs.h).

## Block diagram

```
 8 x AXIS rx ──> kin_ingress (8 ports) ──> kin_chunk_control ──> kin_store
   credits <──    credit FIFOs, checks      admission (2 lanes)    write crossbar
   link-ready     landing registers         chunk tracker          8 banks of 1,024 slots
                        │                   recovery               chains, head tables
                        │                      │    │    ▲                │    ▲
                        │             kin_gct ─┘    │    │ results in place    │
                        │             kin_slot_alloc│    │                │    │
                        └──── landing ───> kin_reduce: scheduler ── sequencer ── unpack ── tree ── pack
                                                                       └── partial combiner ──┘
 8 x AXIS tx <── kin_egress: 8 egress ports <── replicator (one lane per VC) <── result reads
   credits ──>
 AXI4-Lite ──> kin_csr: registers, counters, error log, interrupt
```

## Repository

| Folder | Contents |
| --- | --- |
| rtl/ | SystemVerilog of the engine, one folder per block, with .f file lists (rtl/kin_top.f is the whole design) |
| dv/ | Unit testbenches (dv/unit), top-level testbench (dv/top), bus-functional models (dv/common), reference model (dv/model), vector generator (dv/scripts), test inputs (dv/tests) |
| model/ | rumur models of the chunk protocol and of the admission pipeline |
| formal/ | SymbiYosys proofs (one .sby file per block), their properties as bound concurrent assertions (formal/bind), stand-ins read by the proofs (formal/model), a harness that runs the bypass FIFO properties in Verilator (formal/sim), and the coverage report with its exclusions (formal/coverage) |
| syn/ | OpenROAD flow configuration for ASAP7 |
| scripts/ | Elaboration check and test runner scripts |
| doc/ | Specification, microarchitecture and design review |
| include/ | Register header |

## Running the checks

The test command is:

```
make ci
```

`.ci/run` installs the Debian and Python packages it needs and then runs that command. It needs the tools of
the rtl-flow image: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Yices and Bitwuzla.
`make ci` runs the checks of `make lint elab test formal coverage` and one mutant row of each unit but the
reduction block. The engine's full-size build and the top-level tests start at once, and the other checks
run beside them at a lower priority, the longest first. Each unit testbench is built once, with line
coverage and the bound properties of `make formal`, and its runs give the test results, the coverage figures
and the formal runs together. A test build is kept while its inputs are unchanged since it last passed, so a
second `make test TESTS=top_basic` only runs the test. `make ci-times` lists the largest parts of the last
run by CPU seconds.

| Target | What it runs |
| --- | --- |
| `make ci` | The checks of CI, in the order and at the priorities given in the test plan |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys reads each shipped build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | Unit and top-level tests on fixed seeds, with the 20,000-cycle measurement windows; `TESTS="name ..."` runs a subset |
| `make formal` | SymbiYosys proofs of eight blocks, and the same properties in Verilator |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` applied to a copy and run against its test; `MUTANT_SAMPLE=N` takes N rows per unit |
| `make coverage` | Line and branch coverage of the unit tests and the cover points of the test plan |
| `make measure` | The 200,000-cycle measurement windows, outside CI |
| `make model` | The rumur models of the chunk protocol and of the admission pipeline, outside CI |
| `make synth SYN_TOP=<block> SYN_NAME=<name>` | Synthesis and timing of one block at the slow and fast corners, outside CI |
| `make pnr` | Place and route of the blocks of `PNR_BLOCKS` at both corners, with gate-level benches, outside CI |
| `make speed` | Build time and simulation rate of the engine, outside CI |

The options of each target and what it checks are given in the test plan (Khoper-INA Test Plan, section 7).

## Features

Every unit of the engine is written and connected in `kin_top`:

* eight ingress ports with per-VC credit FIFOs (32 and 16 beats), header checks, headers admitted ahead of
  the FIFO head, landing registers, stop and late-error handling, and retry notices from a parent;
* two-lane admission with group lookup and the chunk protocol of the specification, and chunk charges: the
  first admitted contribution charges the whole chunk in every bank the group uses, followers take an open
  charge's outcome, a refused child gets a retry notice, never-written slots return at discard and abort,
  and a non-root engine resends its partial a programmable delay after a notice from its parent;
* a slot allocator with per-group reservations, a shared pool with a fair share, a per-bank claim for the
  oldest refused charge, and a bounded wait for its maintenance;
* a 1,024-group context table with install, read back, retire and abort;
* an operand store of eight banks of 1,024 slots of 128 bytes built from ASAP7 macros, with a write crossbar,
  RAM staging, chains, quarter rotation with fallback, result read lanes, a parent's result landing engine
  and a free walker;
* a scheduler, a sequencer for groups of 1 to 32 children, a 128-lane reduction datapath with the fixed tree
  order and one final rounding, and a partial combiner for groups of 9 to 32 children;
* a replicator with one lane per virtual channel, multicast rounds, retry notices and eight egress ports;
* AXI4-Lite registers with pool status per bank, counters per port and reason, a 16-entry error log and a
  level interrupt.

## Measured results

Each figure names the make target that measured it. Unit-test figures are marked so. "Final design" is the
design as it lands, built at full size on an 8-core machine.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Directed top-level tests, self-checking against the reference model | 64 of 66 pass on the final design; the two claim tests stop at a reference model limit | every test passes | `make test` |
| Stress seeds with refusals, notices and faults on root and non-root groups | 4 seeds fail on the final design (the error log overflows during recovery) | every seed passes | `make test TESTS="top_stress_1 top_stress_2 top_stress_3 top_stress_4"` |
| Unloaded latency, last contribution beat to first result beat, 1 to 8 children | 43 cycles (final design) | at most 48 cycles | `make test TESTS=top_latency` |
| Datapath and partial combiner against softfloat and ml-dtypes vectors | bit-exact, 3,825 datapath cases | bit-exact | `make test TESTS="datapath datapath_combiner"` (unit) |
| Throughput, 64 eight-child groups, acknowledging hosts, 20,000 cycles | 89.08% of beat slots (final design) | at least 95% of offered beats | `make test TESTS=top_throughput_ci` |
| Throughput, 16 groups of 32 children, acknowledging hosts, 20,000 cycles | no figure: the window stops at a retry notice the reference model cannot match | at least 75% | `make test TESTS=top_throughput32_ci` |
| Skew of 0 to 800 cycles per child, and child 7 of every group 800 cycles late | no figure for the random skew (the window stops at a retry notice the reference model cannot match); with child 7 late, 41,921 refusals for space and no started chunk completes | no credit stall, no refusal for space | `make test TESTS="top_skew_ci top_skew_lag_ci"` |
| Back-to-back one-beat chunks | 0.11 chunks per cycle (final design) | 0.25 chunks per cycle (two contributions per cycle) | `make test TESTS=top_one_beat_rate_ci` |
| Drain after the windows with chunk timeout 0 | the eight-child window with acknowledging hosts drains in 639 cycles (`top_throughput_ack_ci`); the lagging-child windows do not drain, and the others stop at the reference model | every started chunk answered | `make test` (the `_drain_ci`, `_ack_ci` and `_timeout_ci` tests) |
| The same windows over 200,000 cycles | not run on this design | as above | `make measure` |
| Store acceptance, eight ports at full rate, random bank per packet | 98.6% of beats | at least 95% | `make test TESTS=store_traffic` (unit) |
| Slot allocator against its cycle model of chunk charges, claims and returns | both seeds pass | exact | `make test TESTS="ingress_slot_alloc ingress_slot_alloc_seed2"` (unit) |
| Chunk control unit tests | 28 of 28 pass, with retire after a discard, decisions after a refused charge and the abort's stop bound | every test passes | `make test TESTS="track_*"` (unit) |
| Formal proofs | 26 proofs and 14 Verilator runs with the bound properties, 40 of 40 pass (`.ci/run` on the final design) | every proof passes | `make formal` |
| Mutants of every unit but the reduction block | CI sample of six rows on the final design: five killed, and m76 found its line gone; m91 to m96 replace the rows whose allocator lines moved away (m72 to m76, m78) and all six were killed by `scripts/mutants_run.sh`; every row together not run on the final design | every row killed | `make mutants MUTANT_UNITS="common ingress track store egress csr"` |
| Line and branch coverage, and the test plan's cover points | 99.3% of lines, 98.1% of branches, 35 of 35 cover points (`.ci/run` on the final design) | 90% of lines and branches, every cover point | `make coverage` |
| Message model with chunk charges, a pool of one chunk and notices | 1,737,403 states, no error, liveness holds, 209 s of processor time (367 s wall at load 12 to 27) | no error within 5 minutes | the commands of `make model`, one model at a time |
| Admission pipeline model with chunk charges and followers | 1,732,853 states, no error, 117 s of processor time (311 s wall) | no error within 5 minutes | the commands of `make model`, one model at a time |
| Non-root model with notices | 273,635 states, no error, liveness holds, 5.3 s | no error within 5 minutes | the commands of `make model`, one model at a time |
| Synthesis before placement, slow corner | chunk control meets by 93 ps (790 ps fast), one bank's crossbar block by 94 ps (456 ps fast), the slot allocator fails by 426 ps at 1,545 endpoints; the other blocks are in the microarchitecture, section 11 | 480 MHz | `make synth SYN_TOP=<block> SYN_NAME=<name> SYN_FILELIST=rtl/kin_top.f` |
| Place and route at both corners | FIFO, arbiter and four lane operators routed clean on earlier designs; the egress port reached 60% of the router's first pass and the ingress buffer 70% before they were stopped | every listed block | `make pnr` |
| `.ci/run` on a clean clone | 2,148 s (35.8 minutes) on the idle 8-core machine: engine build and top-level tests 1,455 s, other checks 2,142 s beside them; it failed on the mutant row m76, whose line was gone, and the row has since been replaced | within 30 minutes | `bash .ci/run` |

## Known issues

Each line holds an issue and its reason. Failing tests are also listed in `dv/tests/known_failures.txt`.

* With child 7 of every group 800 cycles late, no started chunk completes (71 of 71 without a result 120,000
  cycles later, banks 0 to 6 held at 72 free slots), so results do not yet always drain. The cause is not traced.
* The eight-child window reaches 89.08% against 95%, lost to credit stalls after blocked heads and to headers
  waiting for their admission decision.
* One-beat chunks reach 0.11 chunks per cycle against 0.25, limited by one admission place per port and VC,
  four landing tags per VC and two lanes shared with internal operations (about 0.175 at most).
* The random-skew, 32-child and other drain windows stop at a packet the reference model cannot match, so
  they have no figure.
* The claim tests stop at a second retry notice for a refused one-child chunk with two copies in flight, which
  the reference model cannot match, so no top-level test shows a claim.
* The stress seeds fail: loss-timeout retransmissions during recovery fill the 16-entry error log faster than
  the testbench reads it, because the hosts have no backed-off timeout. The long seeds are not run.
* The slot allocator fails 480 MHz before placement by 426 ps at 1,545 endpoints after two restructurings, on
  paths from the share register and the event slots into the fairness limit and the claims.
* The allocator and chunk control were not timed together on this design, and the crossbar, a bank with its
  crossbar block, the combiner, the full-width datapath, the store and the engine were not synthesized.
* `make pnr` fails: the egress port's router needs about 7.5 GB and was killed twice when the shared machine
  ran out of memory, and the ingress buffer was stopped at 70% of its first pass with -7 ps of hold estimated.
* The scheduler, sequencer with combiner, chunk control and allocator have no reduced size that routes here,
  and `kin_bank` has no slot-count parameter.
* `.ci/run` takes 35.8 minutes against 30 on this machine, because the unit tests, coverage builds and
  mutants of the second stream need about 2,140 s beside the engine's build.
* CI runs one mutant row of each unit per commit (`MUTANT_SAMPLE=1`), because all 60 rows take about two CPU
  hours even at -O0. `make mutants` runs every row, and the reduction block's four rows run only there.
* The message model needs 209 s of processor time, so `make model` can pass its 300 s wall limit on a loaded
  machine. The abort-with-reinstall and extra-header variants (332 s and 527 s) run only on request.
* A first contribution, or one that follows an open charge, holds a result job place for up to four cycles,
  so heavy first-contribution traffic can hold back replays and notices.
* A chunk that times out while a late error waits for a discard slot is freed only at a later sweep visit,
  up to 32,768 cycles later.
* A multicast round moves only when every port of the round has FIFO room, so one port without credits stalls
  the round on every port.
* The scheduler's group arbiter grants a group that becomes ready in another block a cycle late.
* The allocator's slot properties are proven unbounded at 16 and 32 slots only, and at 1,024 slots for 12
  cycles from reset, because the induction did not finish.
* The ingress port is proven with each virtual channel replaced by a stand-in, because the whole channel left
  the induction undecided after 15 minutes.
