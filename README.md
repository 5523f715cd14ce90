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
the rtl-flow image: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Yices and Bitwuzla. It stops
at once when its build folder has less than 12 GB of disk free, since the builds and their caches take about
9 GB.
`make ci` runs the checks of `make lint elab test formal coverage` and one mutant row of each unit but the
reduction block and the rows of unit top, which are run against top-level tests. The engine's full-size
build and the top-level tests start first, and the other checks run beside them, the longest first. Each unit
testbench is built once, with line coverage and the bound properties of `make formal`. A build is kept
while its inputs are unchanged since it last passed.

| Target | What it runs |
| --- | --- |
| `make ci` | The checks of CI, in the order given in the test plan |
| `make lint`, `make elab` | Verilator `-Wall`, slang and Verible's format on every shipped build; Yosys elaboration without latches, loops or bad nets |
| `make test` | Unit and top-level tests on fixed seeds, with the 20,000-cycle measurement windows; `TESTS="name ..."` runs a subset |
| `make formal` | SymbiYosys proofs of eight blocks, and the same properties in Verilator |
| `make mutants`, `make coverage` | Each row of `dv/mutants/mutants.tsv` against its test; line, branch and cover-point coverage |
| `make measure`, `make model` | The 200,000-cycle windows, and the rumur protocol models, outside CI |
| `make synth` | Synthesis and timing of every block of the full-size engine and of the boundary wrappers (`SYN_BLOCKS`, two at once), outside CI; `SYN_TOP=<block> SYN_NAME=<name>` runs one |
| `make pnr` | Place and route of every entry of `PNR_BLOCKS`, two at once, outside CI |
| `make gate-top` | One top-level test in Verilator with one block as its synthesized netlist (`kin_csr` with `top_registers` by default), outside CI |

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
| Top-level tests against the reference model | 99 of the 109 top-level tests of `make test` pass on the final design, and the 10 that fail are listed with their causes | every test passes | `make test` |
| Stress seeds with refusals, notices and faults on root and non-root groups | 4 of 5 pass on the final design: `top_stress_1` to `top_stress_4`; `top_stress_refuse` stops at a full error log | every seed passes | `make test TESTS="top_stress_1 top_stress_2 top_stress_3 top_stress_4 top_stress_refuse"` |
| Unloaded latency, last contribution beat to first result beat | 47 cycles worst case, eight children sent together on eight ports with 32 beats (46 with 1 beat), at each of 16 offsets of the last beat (`top_latency_phases`); 39 to 40 cycles for a single late child (`top_latency`) | at most 48 cycles | `make test TESTS="top_latency top_latency_phases"` |
| Back-to-back three-beat contributions on one port | 1.00 beats per cycle and no credit-stall cycle, with the children of the 24 groups in a random order (`top_three_beat_stream`, seed 197, final design; seeds 1 to 6 with a random order and with one child of every group in a row, run directly on the design before the read start at four beats) and with each group's children in a row (`top_three_beat`) | one beat per cycle, no credit stall | `make test TESTS="top_three_beat top_three_beat_stream"` |
| Result packet length | B + 1 cycles for 1, 3, 8, 9, 16 and 32 children and 1, 2, 8 and 32 payload beats on an idle engine (`top_result_length`); among sixteen eight-child groups at full rate 2,487 of 2,488 packets, one shorter packet taking B + 2 (`top_result_length_checked`), and at seeds 2001 to 2012 no long packet at 5 seeds and long packets at 7, the worst 1 to 5 cycles above B + 1; every one of 354 packets among four loaded groups of 8, 3, 16 and 32 children (`top_result_length_load`), also at seeds 2001 to 2012; every one of about 1,420 packets among root and non-root groups of 1, 2, 9 and 32 children with send-ups on the same ports, at seeds 199 and 3 (`top_result_length_mix`, `top_result_length_mix_3`), and at seeds 2001 to 2012 1 to 8 long packets at 3 seeds (2006, 2007, 2009), up to 2 cycles above (final design) | B + 1 cycles | `make test TESTS="top_result_length top_result_length_checked top_result_length_load top_result_length_mix top_result_length_mix_3"`; another seed by `top_result_length_checked_SEED=<seed>` and likewise |
| Parent's result 0 to 8 cycles after the partial's last beat | 162 of 162 answers taken, multicast and acknowledged, with 1- and 32-beat partials of three chunks sent back to back (final design) | every answer taken | `make test TESTS=top_result_prompt` |
| Datapath and combiner against softfloat and ml-dtypes vectors | bit-exact, 3,825 datapath cases | bit-exact | `make test TESTS="datapath datapath_combiner"` (unit) |
| Throughput, 64 eight-child groups, acknowledging hosts, 20,000 cycles | 84.22% of beat slots at the CI seed, with 768 refusals for space (final design); 90.92%, 91.74%, 91.33%, 90.70% and 92.37% at seeds 1, 3, 4, 7 and 8 with at most 134 refusals, and 77.29%, 73.94% and 73.50% at seeds 2, 5 and 6 with 8,417 to 9,712 refusals, run directly as `make test TESTS=top_throughput_ci top_throughput_ci_SEED=<seed>` runs them, on the design before the result lanes before beat 0 alternated every cycle, every started chunk answered at each seed (at seed 2 54,955 cycles after the window) | at least 95% | `make test TESTS=top_throughput_ci` |
| Throughput, 16 groups of 32 children, 20,000 cycles, drain after it | 45.34% of beat slots in the window with acknowledging hosts (`top_throughput32_ci`); without acknowledgements 20,924 refusals for space and every one of 117 started chunks answered 81,627 cycles after the window (`top_throughput32_drain_ci`) (final design) | at least 75% | `make test TESTS="top_throughput32_ci top_throughput32_drain_ci"` |
| Skew of 0 to 800 cycles per child, and child 7 of every group 800 cycles late | 23,260 refusals for space and no credit-stalled slot without acknowledgements (`top_skew_drain_ci`); 12,151 refusals and 206 credit-stalled slots with acknowledging hosts (`top_skew_ci`), 12,329 and 2,792 with child 7 late (`top_skew_lag_ci`) (final design); `top_skew_lag_drain_ci` stops at a retry notice the model requires (listed) | no credit stall, no refusal for space | `make test TESTS="top_skew_ci top_skew_drain_ci top_skew_lag_drain_ci top_skew_lag_ci"` |
| Back-to-back one-beat chunks | 0.12 chunks per cycle (final design); 0.16 over 200,000 cycles on the measurement hosts of an earlier design | 0.25 chunks per cycle | `make test TESTS=top_one_beat_rate_ci`, `make measure` |
| Drain after the windows | every started chunk answered (final design): with chunk timeout 0, 964 chunks 30,227 cycles after the eight-child window with acknowledging hosts (`top_throughput_ack_ci`), 502 after 93,516 cycles (`top_throughput_drain_ci`), 561 after 79,259 (`top_throughput_one_port_ci`), 341 after 89,377 (`top_skew_drain_ci`) and 355 after 57,959 with acknowledging hosts (`top_skew_ack_ci`); with a chunk timeout of 8,192 cycles and hosts that never acknowledge, 502 after 111,929 cycles (`top_throughput_timeout_ci`) and 341 after 108,290 (`top_skew_timeout_ci`); `top_skew_lag_drain_ci` misses one retry notice (listed) | every started chunk answered | `make test` (the `_drain_ci`, `_ack_ci` and `_timeout_ci` tests) |
| Store acceptance, eight ports at full rate, random bank per packet | 98.6% of beats | at least 95% | `make test TESTS=store_traffic` (unit) |
| Chunk control and slot allocator unit tests | every `track_*` test and the four allocator tests pass (final design) | every test passes | `make test TESTS="track_* ingress_slot_alloc*"` (unit) |
| Formal proofs | 26 proofs and 14 Verilator runs, 40 of 40 pass (final design) | every proof passes | `make formal` |
| Mutants | CI runs one row per unit; m38 is killed by `track_timeout_wait_late` and no row is waived; the new rows m107 and m108 (owed sweep) are killed by `track_sweep_phase` and `track_sweep_load`, m109 (early landed event) by `store_bank_long`, m110 to m114 (served view, replacing m37, m102 and m106, whose lines are gone) by their track and egress tests, and m115 and m116 (egress channel choice and header room) by `egress_result_hold`, m117 (row reader ranked above begun result lanes) by `top_result_length_load` and m118 (result paced after one beat) by `store_bank_long`, which `top_result_length_load` does not catch; m26 of the reduction block killed, m11, m12 and m27 not run | every row killed | `make mutants`, `scripts/mutants_run.sh m38` |
| Protocol models, two verifier threads | message model in 247 s, pipeline model in 61 s, non-root model 809,169 states in 41 s, no error, liveness holds | no error within 5 minutes each | `make model` |
| Synthesis before placement, slow corner | every block at full size on the final design: ingress (eight ports) +415 ps, GCT +807 ps, chunk control +3 ps, bank +73 ps, scheduler +262 ps, sequencer with combiner +144 ps, datapath (2.4 million cells) +538 ps, egress +162 ps, CSR +615 ps; crossbar -96 ps at 15 endpoints and slot allocator -420 ps at 1,215 endpoints (fail); wrappers: eight ingress ports with a crossbar bank block +168 ps, bank with the replicator and chunk control -341 ps at 7 endpoints (fail); the other five wrappers not run | 480 MHz | `make synth` |
| Place and route at both corners | 18 of the 94 entries of `PNR_BLOCKS` run on the final design: 16 routed with no violation and positive slack, among them FIFOs, arbiters, flop stages, bypass FIFOs, the AXI-Lite slave, the walker, the tracker's free list and a lane operator; `kin_bank_credit` routed clean but misses setup by 260 ps at the slow corner; the egress port stopped above the 9 GB limit in detailed routing; the rest not run | every entry | `make pnr` |
| `.ci/run` on a clean clone | 1,846 s on the final design: the engine build and top-level tests took 1,842 s (a 640 s build, and `top_charge_claim_off` at its 1,200 s limit), and the other checks beside them 1,417 s | within 30 minutes | `bash .ci/run` |

## Known issues

Failing tests are listed with the kind of their failure, the failure line they must show and their reasons in
`dv/tests/known_failures.txt`. A listed test that fails in any other way fails `make test`.

* The 32-child window with acknowledging hosts (`top_throughput32_ci`) reaches 45.34% against 75%. At other
  seeds it stopped at a result to child 26 of group 9 chunk 10 that the reference model did not predict, not
  traced.
* The reference model follows the claims of charge refusals that it held uncertain until a retry notice
  showed them, but where two groups were refused within 8 cycles of each other by header exit it keeps both
  claims as possible and reads other groups' uncertain charges as possibly free. Charges near such refusals are
  then uncertain in the model and checked only against the choices that give what the engine shows (group 34
  chunk 1 of `top_skew_drain_ci` at cycle 7580, which the engine grants through its own claim). The 8-cycle
  margin is the model's, not the specification's.
* A chunk can be refused by the fair share for as long as its group's own results are kept for hosts that never
  acknowledge, and interface 6.3 names only later chunks as holding a group for good. On an earlier design
  `top_skew_timeout_ci` left group 62 chunk 5 unanswered at its drain limit this way: refused for about 110,000
  cycles in bank 1, then waiting for a child whose refusal got no retry notice under the half-free rule. The
  test passes on the final design. The testbench's report of an unanswered chunk calls it refused by no bank
  even when it holds its charge, and the charge trace prints wrong free, use and limit columns.
* `top_skew_lag_drain_ci` stops at a retry notice to child 3 of group 25 chunk 1 that the model requires and
  the engine leaves out under the half-free rule, as the specification allows. The model counts the result jobs
  of headers at their last beat, while the engine decides them at their header, so its count of the job
  queue's taken places is too low. The child repairs the refusal by its loss timeout. A model change that made
  such notices optional while the model cannot know the engine's count passed this test in one CI run, and was
  taken back because it leaves many notices unchecked under load.
* A chunk that fits by room and fair share can be refused while the claims of charges that do not fit stand,
  because each retakes its claim at every refusal, and the specification does not bound how long a claim may
  starve another charge. It was seen in a timeout drain of an earlier design (seed 122, group 49), where the
  chunks of a bank full of results retained for hosts that never acknowledge were refused for room.
* Under transmit backpressure the tracker's job queue never has half its places free, so no retry notice or
  replay is queued, as the half-free rule allows. Every refusal for space is then repaired only by the hosts'
  loss timeout. In `top_result_copy_once` port 0 carries every result at the rate its 2 credits allow (2
  beats in 11 cycles with the testbench's 8-cycle credit return), and results reach the children 5,000 to
  13,000 cycles after their first copy, past the hosts' 8,000-cycle loss timeout.
* An acknowledgement up still waiting in the tracker's job queue holds back the result free of its non-root
  entry, although it reads no result slot. It cannot take the spared mark of multicasts and send-ups, because
  the replicator would then drop it. Found by reading, not run.
* The stress test never clears its mark of a parent's result that failed its length check, so a later good
  answer can take the logged duplicate of another (traced on `top_stress_3` on an earlier design, where it
  stopped at a result data mismatch). The seed passes on the final design. The long seeds are not run.
* The four CI stress seeds refuse no chunk charge, because the test opens chunks only while their bank 0
  charges stay within 256 slots, well below the shared slots. `top_stress_refuse` runs the same traffic with
  a budget of 1,024 slots, and it stops when an error entry is lost to the full log, so the refusal, notice
  and follower paths of the stress scoreboard are not yet run to an end.
* A result packet can still take more than B + 1 cycles in four cases the bank cannot foresee, listed in
  Khoper-INA Microarchitecture, section 7.4: a paced write delayed three times after its read began, a slot
  taken from another quarter's pool, a held payload write on its fourth cycle, and the row of a one-child
  chunk starved in its result's own bank by the requesters ranked above the row reader. None is asserted.
  `top_result_length_checked` shows one packet of 2,488 taking B + 2 at its CI seed, traced to the first case,
  and long packets in whole eight-child rounds at 7 of the seeds 2001 to 2012 (up to 5 cycles above B + 1).
  `top_result_length_mix` shows 1 to 8 long packets at 3 of those seeds, up to 2 cycles above, one of them a
  one-child round with two contribution beats inside the packet on its port. The seeds other than the CI seeds
  were not traced. Raising the pace threshold from four beats to five removes the CI seed's long packet but
  makes `top_latency_phases` reach 49 cycles against 48.
* The stress scoreboard orders a sent packet that nothing expects yet 40 cycles after its first beat. Once
  the model expects it, it goes back to its first-beat place, but a packet that is never expected can still
  put an acknowledgement it caused behind a later packet of the same receive FIFO. The reference model gives
  the old entry's outcome as an alternative to a contribution of chunk s - 4 decided before its release
  reaches the lane, but not to an acknowledgement, result or notice of that chunk, which it predicts as
  certainly stale. Both were found by reading and not seen failing.
* A requester of the bank's quarter grant that is refused by one above it still keeps its quarter from those
  below, so the landing or the walker can be refused a quarter that no one takes (found by reading, a loss of
  store throughput only).
* The bank unit tests never hold a payload write for more than one cycle, never refuse a begun or resuming
  lane and never fail a rotation guess (counted with a probe copy of the bank), so `a_urgent_written`, the
  four-cycle case of `a_stall_bounded` and the exceptions of `a_begun_granted` are not reached at unit level.
  The top-level tests were not probed for them, and the bound of five cycles on a held write rests on its
  assertion. `a_begun_granted` is written on the bank's own urgent and resume terms.
* The result read lane's bypasses take the macro's read data into the replicator's output register, and the
  bank's landed event into the crossbar and on into the ingress port's admission request, in the same cycle.
  The wrapper of the bank with the replicator and chunk control fails 480 MHz by 341 ps at 7 endpoints, and
  the wrapper of the ingress ports, chunk control and the scheduler was not run.
* A port streams three-beat contributions without a gap while a decision and the landing of the packet eight
  places earlier take at most 22 cycles together. A decision of more than 18 cycles on an idle bank leaves the
  head without a beat for a cycle, and `top_stress_2` saw decisions of up to 44 cycles under its faults.
* The owed forced sweep's hold of lane 0 for lane 1's expire is bounded by its assertion only. No test makes
  lane 1's expire yield to lane 1's headers while lane 0's sweep is urgent, and a mutant that removes the bound
  survives every track test. While lane 0's owed sweep yields to headers it still counts as wanting a discard
  slot, so under full load on lane 0 lane 1's sweeps cannot take the last free slot.
* The reference model offers `DUPLICATE` for a stored child's retransmission only where another child's later
  copy may have been the first admitted one. Where every first copy was stored but result beat 0 waits past a
  loss timeout, the specification also allows `DUPLICATE`, and the model offers only a replay. A copy chained
  by the model's replay rule can still take two alternatives in the counter search.
* The eight-child window reaches 84.22% against 95% at its CI seed, where 768 packets are refused for space
  and their retry notices and retransmissions follow (`top_throughput_ci`). The window swings with the seed
  once the banks' free slots run short. The store serves result reads whose packet has begun ahead of the row
  reader, and reads a result that lost its pace only once it is written again at one beat per cycle, so a
  chunk's rows and results hold their slots for longer under load. The rest is lost to credit stalls behind
  heads waiting for their admission decision and to the credit round trip after a blocked head.
* One-beat chunks reach 0.12 chunks per cycle against 0.25. The measurement hosts send one sequence for every
  group in a row, and admission picks the lane by sequence parity, so one lane idles. The two lanes also take
  result starts, releases and sweeps, and the result start's job room is taken when a chunk issues.
* Skew windows refuse chunks for space from their first cycles, when every group offers four chunks at once
  (12,151 refusals and 206 credit-stalled slots in `top_skew_ci`).
* With claims on, a 128-slot charge was not taken against a stream of small charges (`top_charge_claim`),
  not traced to the claim rule or the allocator, and `top_charge_claim_off` reaches its 1,200 s limit.
* Measurement hosts can hold a first transmission about 2,000 cycles behind refused retransmissions.
* A retry notice is not sent when a replay on the same tracker lane takes the lane's job place in the same
  cycle, so the host's loss timeout covers that refusal.
* Timed-out chunks that find no discard slot wait in a queue of 16 per tracker lane, and a further one is
  freed only at a later sweep visit, up to 32,768 cycles later.
* `make synth` fails. The slot allocator misses 480 MHz before placement by 420 ps at 1,215 endpoints, on
  paths from the share register into the claims. A first attempt that formed the share products a stage ahead
  made it -980 ps at 3,147 endpoints and was not taken. The crossbar misses by 96 ps at 15 endpoints, on the
  path from a beat's bank field to a port's write ready, which takes both port budgets. The same path from the
  ingress port's registers has 168 ps of slack in the wrapper of the eight ports with a crossbar bank block.
  The wrappers of the allocator with chunk control (-461 ps on an earlier design), of a bank with its crossbar
  block, of the ingress ports with chunk control and the scheduler, of the scheduler with the sequencer and of
  the sequencer with a bank were not run on the final design.
* The whole engine in one run (`make synth SYN_TOP=kin_top`) stopped at its 5,400 s limit inside Yosys's
  memory passes on the previous design, and was not run again. `make synth` therefore times the engine block
  by block, and each of its blocks but the crossbar and the allocator meets 480 MHz against the port budgets.
* `make pnr` fails. The egress port's detailed router passes the 9 GB limit in its first pass: at 30 percent
  utilization with a site of padding per cell it reached 70 percent of the pass with 2,531 violations, and
  with the core sized for its 3,659 pins at 10 percent it reached 10 percent with no violation and 6.8 GB.
  `kin_bank_credit` misses setup by 260 ps at the slow corner (436 ps before placement), on a path from a
  valid input to a ready output, which takes both port budgets. Sub-units with such paths, such as chunk
  control's admission (-353 ps before placement, from the free count input to an operation output), fail
  the same way when laid out alone, although the block that contains them meets 480 MHz.
  76 of the 94 entries were not run, for want of time.
* `make pnr` lays out every unit of the engine under 40,000 cells whole, and a larger unit by its sub-units
  and, where a parameter allows, at a reduced size (microarchitecture, section 11.6). The own logic of the
  slot allocator, tracker, bank, register block, sequencer's partial stage and smaller joining logic is past
  40,000 cells or has no sub-unit, and is not laid out.
* The reset benches of `kin_rr_arb2`, the three lane operator kinds, `kin_bank_credit`, `kin_unpack` and
  `kin_pack` also pass with reset never asserted, because their control outputs come from registers loaded
  from the idle inputs. Each fails with its valid or request input unknown (copies outside the repository).
* `make synth` of a unit without registers (`kin_xbar_select`, `kin_sched_pair`) stops in its timing step at
  the register-to-register report (STA-0511), after writing the netlist.
* CI runs one mutant row of each unit per commit, and the reduction block's rows m11, m12 and m27 were not run.
* `.ci/run` takes 1,846 s against 30 minutes on an idle machine, and took 2,726 s on the final design while
  a synthesis and test builds of another branch shared the 8 cores for its first half hour.
  `top_charge_claim_off` runs to its 1,200 s limit after the 640 s engine build, and the unit tests, formal
  proofs, coverage and mutants beside them took 1,417 s on the idle machine.
* `store_walker_rate` meets one freed slot per cycle for some random sequences only (0.978 with one seed).
* A multicast round moves only when every port of the round has FIFO room, so one port without credits stalls
  the round on every port.
* The scheduler's group arbiter grants a group that becomes ready in another block a cycle late.
* The allocator's slot properties are proven unbounded at 16 and 32 slots only, and at 1,024 slots for 12
  cycles from reset, and the ingress port is proven with each virtual channel replaced by a stand-in.
* The message model's abort variant and the pipeline model's extra-header variant take about 5 and 10
  minutes, so `make model` leaves them out.
