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
reduction block. The engine's full-size build and the top-level tests start first, and the other checks run
beside them, the longest first. Each unit testbench is built once, with line coverage and the bound
properties of `make formal`. A build is kept while its inputs are unchanged since it last passed.

| Target | What it runs |
| --- | --- |
| `make ci` | The checks of CI, in the order given in the test plan |
| `make lint`, `make elab` | Verilator `-Wall`, slang and Verible's format on every shipped build; Yosys elaboration without latches, loops or bad nets |
| `make test` | Unit and top-level tests on fixed seeds, with the 20,000-cycle measurement windows; `TESTS="name ..."` runs a subset |
| `make formal` | SymbiYosys proofs of eight blocks, and the same properties in Verilator |
| `make mutants`, `make coverage` | Each row of `dv/mutants/mutants.tsv` against its test; line, branch and cover-point coverage |
| `make measure`, `make model` | The 200,000-cycle windows, and the rumur protocol models, outside CI |
| `make synth SYN_TOP=<block> SYN_NAME=<name>`, `make pnr` | Synthesis and timing of one block, and place and route of `PNR_BLOCKS`, outside CI |

The options of each target are given in the test plan (Khoper-INA Test Plan, section 7).

## Features

* Eight ingress ports with per-VC credit FIFOs, header checks, headers admitted ahead of the FIFO head,
  landing registers, stop and late-error handling.
* Two-lane admission with the chunk protocol: the first admitted contribution charges the whole chunk in
  every bank the group uses, followers take an open charge's outcome, a refused child gets a retry notice,
  never-written slots return at discard and abort, and a non-root engine resends its partial after a notice.
* A slot allocator with reservations, a shared pool with a fair share, a per-bank claim and pool registers.
* A 1,024-group context table with install, read back, retire and abort, and a timeout sweep whose timed-out
  chunks wait in a queue for a discard slot.
* An operand store of eight banks of 1,024 slots of 128 bytes in ASAP7 macros, with a write crossbar.
* A scheduler, a sequencer for 1 to 32 children, a 128-lane datapath with one final rounding in a fixed tree
  order, and a partial combiner for 9 to 32 children.
* A replicator with one lane per virtual channel, multicast rounds, retry notices and eight egress ports.
* AXI4-Lite registers, counters per port and reason, a 16-entry error log and a level interrupt.

## Measured results

Each figure names the make target that measured it. "Final design" is the design as it lands, built at full
size on the 8-core machine and run by `.ci/run` on a clean clone. Unit-test figures are marked so.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Directed top-level tests against the reference model | 71 of 79 pass on the final design; the two claim tests, the three tests of results under backpressure, the acknowledgements up, the result length and the install under traffic fail (listed) | every test passes | `make test` |
| Stress seeds with refusals, notices and faults on root and non-root groups | 4 of 4 fail on the final design | every seed passes | `make test TESTS="top_stress_1 top_stress_2 top_stress_3 top_stress_4"` |
| Unloaded latency, last contribution beat to first result beat | 48 cycles worst case, eight children sent together on eight ports (1 and 32 beats); 40 to 41 cycles for a single late child (final design) | at most 48 cycles | `make test TESTS=top_latency` |
| Back-to-back three-beat contributions on one port | 1.00 beats per cycle, no credit-stall cycle (final design) | one beat per cycle, no credit stall | `make test TESTS=top_three_beat` |
| Result packet length, idle engine | B + 6 cycles with up to 8 children; 127 cycles for 33 beats to 32 children (final design) | B + 1 cycles | `make test TESTS=top_result_length` |
| Datapath and combiner against softfloat and ml-dtypes vectors | bit-exact, 3,825 datapath cases | bit-exact | `make test TESTS="datapath datapath_combiner"` (unit) |
| Throughput, 64 eight-child groups, acknowledging hosts, 20,000 cycles | 89.81% of beat slots (final design), with 161 refusals for space | at least 95% | `make test TESTS=top_throughput_ci` |
| Throughput, 16 groups of 32 children, 20,000 cycles | no figure: the windows stop at a result the reference model did not predict | at least 75% | `make test TESTS="top_throughput32_ci top_throughput32_drain_ci"` |
| Skew of 0 to 800 cycles per child, and child 7 of every group 800 cycles late | 12,549 refusals for space and 536 credit-stalled slots (final design, `top_skew_ci`); the late-child window stops at a retry notice the reference model did not predict | no credit stall, no refusal for space | `make test TESTS="top_skew_ci top_skew_lag_ci"` |
| Back-to-back one-beat chunks | 0.08 chunks per cycle (final design); 0.16 over 200,000 cycles on the measurement hosts of an earlier design | 0.25 chunks per cycle | `make test TESTS=top_one_beat_rate_ci`, `make measure` |
| Drain after the windows, chunk timeout 0 | the eight-child window with acknowledging hosts answers all 1,008 started chunks 29,869 cycles after the window (`top_throughput_ack_ci`, final design); the other drain runs stop at a result the reference model did not predict | every started chunk answered | `make test` (the `_drain_ci`, `_ack_ci` and `_timeout_ci` tests) |
| Store acceptance, eight ports at full rate, random bank per packet | 98.6% of beats | at least 95% | `make test TESTS=store_traffic` (unit) |
| Chunk control and slot allocator unit tests | every `track_*` test and the four allocator tests pass (final design) | every test passes | `make test TESTS="track_* ingress_slot_alloc*"` (unit) |
| Formal proofs | 26 proofs and 14 Verilator runs, 40 of 40 pass (final design) | every proof passes | `make formal` |
| Mutants | CI runs one row per unit; m38 is killed by `track_timeout_wait_late` and no row is waived; m26 of the reduction block killed, m11, m12 and m27 not run | every row killed | `make mutants`, `scripts/mutants_run.sh m38` |
| Protocol models, two verifier threads | message model in 247 s, pipeline model in 61 s, non-root model 809,169 states in 41 s, no error, liveness holds | no error within 5 minutes each | `make model` |
| Synthesis before placement, slow corner | a bank's crossbar block +98 ps with reset timed, the ingress port +426 ps, a bank +99 ps with the read lane's bypasses that the final design leaves out; chunk control +93 ps, eight ingress ports with a crossbar block +279 ps, the slot allocator -426 ps alone and -430 ps with chunk control, on earlier designs with reset untimed | 480 MHz | `make synth SYN_TOP=<block> SYN_NAME=<name>` |
| Place and route at both corners | FIFO, arbiter and four lane operators routed clean on earlier designs; the egress port and the ingress buffer did not route | every listed block | `make pnr` |
| `.ci/run` on a clean clone | 1,954 s on the final design, whose critical path is the engine build and top-level tests (1,948 s, with `top_charge_claim_off` at its 1,200 s limit) | within 30 minutes | `bash .ci/run` |

## Known issues

Failing tests are listed with the kind of their failure, the failure line they must show and their reasons in
`dv/tests/known_failures.txt`. A listed test that fails in any other way fails `make test`.

* The skew drain, timeout and late-child windows, the 32-child windows and most drain runs stop at a result
  or retry notice that the reference model did not predict, not traced to the model or the design, so they
  have no figure.
* The results under transmit backpressure and the single copy per child (`top_result_backpressure`,
  `top_result_backpressure_long`, `top_result_copy_once`) run to their end without a hang, an `UNEXPECTED`
  or an `OVERRUN` drop, and then fail port 0's counters: 576 packets taken where the model counts 555 or 558
  and REPLAY for the rest, and 44 refusals for space where it allows 33. Not traced.
* `top_ack_up_cancel` stops at a partial sent to the parent that the reference model did not predict, before
  the acknowledgements up are counted, and `top_stress_4` stops at such a partial too. Not traced.
* A parent's result that arrives a few cycles after the partial's last beat can be refused as `DUPLICATE`
  while the tracker's own send-up job still waits to be absorbed by the replicator's prepared job. The
  children's retransmissions then bring it again, but a chunk whose children do not retransmit is not
  answered. Read lane bypasses that sent the partial three cycles sooner made `top_port_mix` hang, most
  likely in this way, so they are not in the design.
* Result packets take B + 6 cycles on an idle engine against B + 1, and a multicast to more than 8 children is
  sent only as fast as its result is written (127 cycles for 33 beats to 32 children), so `top_result_length`
  and `egress_round_length` fail. Holding a round's header until its first beat met B + 1 for up to 8 children
  but moved the first result beat 2 cycles later, past the 48-cycle latency target, so it is not in the design.
* The unloaded latency has no margin: eight children sent together take 48 cycles, because their headers
  share one tracker lane that decides one header per cycle, and the bound of one forced sweep among them is
  reasoned from the sweep's rules, not covered by a run of every sweep phase.
* The eight-child window reaches 89.81% against 95%, lost to credit stalls behind heads waiting for their
  admission decision and to the credit round trip after a blocked head, and its 161 refusals for space leave
  chunks to the hosts' loss timeout.
* One-beat chunks reach 0.08 chunks per cycle against 0.25. The measurement hosts send one sequence for every
  group in a row, and admission picks the lane by sequence parity, so one lane idles. The two lanes also take
  result starts, releases and sweeps, and the result start's job room is now taken when a chunk issues.
* Skew windows refuse chunks for space from their first cycles, when every group offers four chunks at once
  (12,549 refusals and 536 credit-stalled slots in `top_skew_ci`).
* With claims on, a 128-slot charge was not taken against a stream of small charges (`top_charge_claim`),
  not traced to the claim rule or the allocator, and `top_charge_claim_off` reaches its 1,200 s limit.
* Three stress seeds stop at result data that differs from the model's, not traced to the test or the design.
  The long seeds are not run.
* `top_install_traffic` stops where the reference model refuses an install from its own accounts, which
  overcount while it follows undecided charges. The engine's install check is shown by
  `ingress_slot_alloc_install_busy` (unit).
* The reference model returns OK for a retire of a non-root group whose partial waits for the parent's
  result, where the specification returns `BUSY`, and accepts an acknowledgement to the parent on any port.
  Both were found by reading the model and not run.
* Measurement hosts can hold a first transmission about 2,000 cycles behind refused retransmissions.
* A retry notice is not sent when a replay on the same tracker lane takes the lane's job place in the same
  cycle, so the host's loss timeout covers that refusal.
* Timed-out chunks that find no discard slot wait in a queue of 16 per tracker lane, and a further one is
  freed only at a later sweep visit, up to 32,768 cycles later.
* The slot allocator fails 480 MHz before placement by 426 ps at 1,545 endpoints after two restructurings,
  on paths from the share register and the event slots into the claims and the fairness limit. That figure
  and the chunk control figure predate this design's changes to the install check, the result start and the
  resend rules, and were not run again.
* Every synthesis figure other than the crossbar bank block and the ingress port was measured with reset as
  a false path, which the synthesis timing no longer sets, and was not run again.
* The crossbar, a bank with its crossbar block, the combiner, the full-width datapath, the store and the
  engine were not synthesized, for want of memory and time on the shared machine.
* `make pnr` fails: the egress port's router needs about 7.5 GB and was killed three times when the machine
  ran out of memory, and the ingress buffer misses hold by 9 ps at the fast corner after global routing.
* The scheduler, sequencer with combiner, chunk control and allocator are too large to route here, and
  `kin_bank` has no slot-count parameter.
* CI runs one mutant row of each unit per commit, and the reduction block's rows m11, m12 and m27 were not run.
* `.ci/run` takes 1,954 s against 30 minutes, because `top_charge_claim_off` runs to its 1,200 s limit beside
  the engine build.
* `store_walker_rate` meets one freed slot per cycle for some random sequences only (0.978 with one seed).
* A multicast round moves only when every port of the round has FIFO room, so one port without credits stalls
  the round on every port.
* The scheduler's group arbiter grants a group that becomes ready in another block a cycle late.
* The allocator's slot properties are proven unbounded at 16 and 32 slots only, and at 1,024 slots for 12
  cycles from reset, and the ingress port is proven with each virtual channel replaced by a stand-in.
* The message model's abort variant and the pipeline model's extra-header variant take about 5 and 10
  minutes, so `make model` leaves them out.
