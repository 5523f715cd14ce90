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
| syn/ | OpenROAD flow configuration for ASAP7 |
| scripts/ | Elaboration check and test runner scripts |
| doc/ | Specification, microarchitecture and design review |
| include/ | Register header |

## Running the checks

The test command is:

```
make lint elab && make test mutants MUTANT_UNITS="common ingress track store egress csr"
```

`.ci/run` installs the Debian and Python packages it needs and then runs that command. Lint and elaboration
finish first, because the elaboration of the engine peaks near 6 GB. `make elab` reads each of the six kinds
of lane operator once and the rest of the engine flattened, which took 3.5 minutes and 5.7 GB on a loaded
8-core machine (`make elab-kin_top`), against 11 minutes and 9 GB fully flattened. It needs the tools of the rtl-flow image: Verilator 5.052, slang and Yosys with
read_slang. Test builds are compiled at -O1 from generated C++ split into bounded files and functions and
joined into 24 compile units. Each build runs its own compilers outside the jobserver of the calling make,
two for a unit testbench and three for a full-size one (`TEST_BUILD_JOBS`, `LARGE_BUILD_JOBS`), and at most
two full-size builds run at once, mutant copies included. `make test TESTS="name ..."` runs a subset.
`make test` runs the throughput, one-beat rate and skew workloads over 20,000 cycles, and `make measure`
runs them over 200,000 cycles, outside CI.
`make mutants` applies each row of the mutant table to a copy and runs its test against the unmutated result
of the same make. A survivor without a waiver, a build error or a time-out fails it. `make model` runs the
rumur models and `make synth SYN_TOP=<block> SYN_NAME=<block>` synthesizes and times one block, both
outside CI.

`make speed` builds the top-level testbench from scratch without ccache and runs the throughput workload
over 2,000 cycles (`SPEED_TEST`, `SPEED_CYCLES`), also outside CI. It prints the Verilation and compile
times with their CPU seconds, the largest process and the simulation rate in cycles of the 480 MHz
testbench clock, each with the load average of the machine at the time. A failing run still gives its rate,
and the line says that the test failed.

## Features

Every unit of the engine is written and connected in `kin_top`:

* eight ingress ports with per-VC credit FIFOs (32 and 16 beats) that a beat passes when they are empty,
  credit return, link-ready, header checks, headers admitted ahead of the FIFO head, landing registers, stop
  and late-error handling;
* two-lane admission with group lookup, the chunk protocol of the specification (duplicate, stale, overrun,
  count, replay and resend under the half-free rule, acknowledgement, release and retention), slot charges
  and immediate drops, and backpressure that bounds every internal event queue;
* a slot allocator with per-group reservations, a shared pool with a programmable fair share, and an install
  check that refuses a reservation the pool cannot honour;
* a 1,024-group context table with install, read back, retire and abort;
* an operand store of eight banks of 1,024 slots of 128 bytes, built from ASAP7 macros behind RAM wrappers,
  with a write crossbar that grants three streams per bank into 128 beats of RAM staging, chains, quarter
  rotation with fallback, head and descriptor tables, row reads, result read lanes that take one request
  per cycle, a landing engine that writes a parent's result at one beat per cycle, and a free walker;
* a ready scheduler with a two-level round-robin and express issue when no other chunk is ready, and a
  sequencer for groups of 1 to 32 children;
* a reduction datapath of 128 lanes with the fixed tree order, three stages per tree level, binary32
  arithmetic with one final rounding, lane operators built for the types that reach their lane, and a
  partial combiner for groups of 9 to 32 children;
* a replicator with one lane per virtual channel, jobs prepared at issue and started by result beat 0,
  multicast rounds, header rewrite and eight egress ports with per-VC credits;
* AXI4-Lite registers, counters per port and reason, a 16-entry error log that holds every lookup drop, and a
  level interrupt.

## Measured results

Each figure below names the make target that measured it. Figures from unit testbenches are marked so.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Unloaded latency, last contribution beat to first result beat, 1 to 8 children | 41 cycles in each of 32 cases | at most 48 | `make test TESTS=top_latency` |
| Datapath against softfloat and ml-dtypes vectors | bit-exact | bit-exact | `make test TESTS=datapath` (unit) |
| Partial combiner against the same vectors | bit-exact | bit-exact | `make test TESTS=datapath_combiner` (unit) |
| Store acceptance, eight ports at full rate, random bank per packet | 97.8% of beats | at least 95% | `make test TESTS=store_traffic` (unit) |
| Store acceptance, eight ports at full rate, bank equal to port | 100.0% of beats | at least 95% | `make test TESTS=store_traffic_port_banks` (unit) |
| Back-to-back one-beat result reads on one lane | 16 beats in 22 cycles | one request per cycle | `make test TESTS=store_bank` (unit) |
| Parent's result of 32 beats landing beside payload traffic | 32 beats in 32 cycles | one beat per cycle | `make test TESTS=store_bank` (unit) |
| Back-to-back eight-child multicasts | one beat per cycle on every port | B + 1 cycles per round | `make test TESTS=egress_unit` (unit) |
| Back-to-back one-beat chunks through the tree | 48 passes in 48 cycles | one per cycle | `make test TESTS=reduce_control` (unit) |
| Throughput, 64 eight-child groups, chunks of 1 to 32 beats, eight ports at full rate, 20,000 cycles | 11.99% of offered beats accepted, then no chunk completes | at least 95% | `make test TESTS=top_throughput_ci` |
| Throughput, 16 groups of 32 children, 20,000 cycles | 11.88% of offered beats accepted | at least 75% | `make test TESTS=top_throughput32_ci` |
| Skew, each child delayed 0 to 800 cycles after every result, 20,000 cycles | 5,960 refused for space, 72 credit stall cycles | none of either | `make test TESTS=top_skew_ci` |
| Back-to-back one-beat chunks, 64 eight-child groups, 20,000 cycles | 0.12 chunks per cycle (1.03 contributions per cycle) | one chunk per cycle | `make test TESTS=top_one_beat_rate_ci` |
| Full-size datapath simulation at -O1, one run each on the shared machine | 3,322 cycles per CPU second with the operator checks per level, 2,371 with checks in every operator | 1,000 for the engine | `make test TESTS=datapath` (unit, 10,310 cycles) |
| Full-size engine build, three compilers, load average near 7 on 8 cores | Verilation 181 s and 2.3 GB, compile 339 s (758 CPU seconds), no process above 2.3 GB | none set | `make speed` |
| Full-size engine simulation, throughput workload with a 2,000-cycle window (10,987 cycles) | 1,338 cycles per second, 1,340 per CPU second | 1,000 cycles per second | `make speed` |
| Full-size build with `top_basic` and `top_throughput_ci`, from an empty build folder, load average near 10 | 24.6 minutes once a build slot was free: build 12.4 (Verilation 3.6, compile 8.3), `top_throughput_ci` 12.3 | `.ci/run` within 30 minutes | `make test TESTS="top_basic top_throughput_ci"` |
| Mutants of the units other than the reduction block, on the 27-row table | 23 of 23 killed in 590 s | every row killed or waived | `make mutants MUTANT_UNITS="common ingress track store egress csr"` |
| Mutants of the store and egress, on the 31-row table | 11 of 11 killed in 544 s | every row killed or waived | `make mutants MUTANT_UNITS="store egress"` |
| Mutants of the chunk control, ingress and register units, with the hand-written chunk control rows | 19 of 19 killed in 828 s | every row killed or waived | `make mutants MUTANT_UNITS="track ingress csr"` |
| Message-level protocol model (root, two children, window 2, no abort) | 2,924,254 states, no error, 283 s on one thread at load 11 | no error within 5 minutes | `make model` |
| Non-root protocol model (one chunk) | 51,031 states, no error, 1 s | no error within 5 minutes | `make model` |
| Admission pipeline model | 596,318 states, no error, 149 s on one thread at load 11 | no error within 5 minutes | `make model` |
| Timeout with every discard slot taken, aimed at the worst case | 34,804 cycles after admission | more than 1,024 and at most 34,832 (T = 1) | `make test TESTS=track_timeout_full` (unit) |

Synthesis at the ASAP7 slow corner and 480 MHz, before placement, block by block (`make synth SYN_TOP=<block>
SYN_NAME=<name> SYN_FILELIST=rtl/kin_top.f`), is in the Synthesis section of the microarchitecture. The slot
allocator (by 22 ps), the ingress port, the lane operators, the datapath at a quarter of its width, the
sequencer, the context table, the register block and egress have positive slack. The bank fails by 1,189 ps
and the chunk control block by 269 ps. The other blocks and the whole engine were not synthesized.

## Known issues

Each line holds an issue and its reason. Tests that fail are also listed in `dv/tests/known_failures.txt`,
so that they stay in the suite without failing `make test`.

* Of the 42 directed top-level tests, 40 pass on the current design, each on its seed in `dv/top/tests.mk`
  (`make test`) and also on that seed plus 1,000. The two that fail, `top_retire` and `top_replay_half`, are listed in
  `dv/tests/known_failures.txt`, as are the stress tests and the 20,000-cycle measurement windows with
  their own reasons. `top_bfm_loopback` was not rerun.
* A retire while a result's multicast waits for a stalled port never completes, where the specification
  gives `BUSY` (`top_retire`). A retire refused while a chunk collects now leaves the group installed, as
  the test checks before that step.
* A retransmission while fourteen multicasts wait for two stalled ports still gets a replay, against the
  half-free rule of the job queue (`top_replay_half`). The test assumes that stalled multicasts stay in
  the queue, which the specification does not state.
* The reference model only bounds the replicator's job queues from above. A replay or resend is required
  only while the jobs it knows of, plus a margin of two, leave half of the queue free, and is optional
  otherwise. The outcome of a packet still landing when its chunk is discarded or aborted is given by
  the test, not decided by the model. A packet above its group's reservation is taken as admitted, and
  the model follows a refusal for space only when the test reports it, so under sustained refusals (the
  throughput workloads) its counts of admissions and duplicates are not exact.
* Several directed tests need a replicator job that is still reading its result or partial while its port
  is stalled (`top_ack_replay`, `top_resend_parent`, `top_abort_multicast`, `top_retire`). They use
  32-beat packets for that, because the depth of the egress buffers is not specified. With the 4-beat and
  6-beat packets they used before, three of them failed the way a job that had already finished reading
  would make them fail.
* Latency is measured unloaded only (41 cycles against the target of 48, `top_latency`), with every chunk
  taken by express issue. Latency under load is not measured. The new paths of the latency change (express
  pick to the descriptor RAM, the alignment, egress port and credit FIFO bypasses, and the early exit from
  the FIFO head) have not been synthesized. With the latency path, `top_latency` passes on the present
  testbench as well.
* Throughput and skew miss their targets at the top level, measured on the design just before the latency path.
  Over 20,000 cycles, 64 eight-child groups at full rate get 11.99% of the offered beats accepted against 95%
  (`top_throughput_ci`), 16 groups of 32 children get 11.88% against 75% (`top_throughput32_ci`), and under 0 to
  800 cycles of skew per child 5,960 packets are refused for space and 72 credit stall cycles counted, against
  none of either (`top_skew_ci`). In every run the banks fill with partly collected chunks, after which the
  missing contributions are refused on each retransmission. With no chunk timeout configured, no chunk completes
  after the window and each run ends when no result has come for two retransmission rounds. Admission charges
  each packet on its own, while the groups in flight can hold four chunks of up to 32 beats each in every bank,
  far more than a bank's 1,024 slots. The 200,000-cycle runs of `make measure` were not made, because the
  20,000-cycle windows fail. The store alone accepts 97.8% of beats with a random bank per packet, because a
  saturated bank drains about 0.74 beats per cycle (`store_traffic_hot_banks`).
* Back-to-back one-beat chunks reach 0.12 chunks per cycle against one (`top_one_beat_rate_ci`, 64
  eight-child groups, on the design just before the latency path). The engine admits 1.03 contributions per cycle where the specification gives two,
  and two would still hold eight-child groups to 0.25 chunks per cycle. The result to child c always leaves
  on port c mod 8 and a multicast round takes B + 1 cycles on every port it uses, so no root workload at the
  top level can pass 0.5 chunks per cycle, and only the tree alone shows one chunk per cycle
  (`reduce_control`).
* The stress tests now run all their traffic (48 groups, 32 chunks each, about 50,000 cycles) and fail in the
  checks at the end, on the design just before the latency path. `top_stress_1` meets a testbench fault: the
  reference model decides an outcome at a packet's last beat and the engine at its header, so a late duplicate
  whose header passes the chunk's last ACK is replayed where the model expects none. `top_stress_2` reads one
  packet fewer in TX_PACKETS than the monitor saw, and `top_stress_3` counts six more admitted contributions on
  one port than the model and six fewer duplicates and replays. None of them reaches the pool check. A one-child
  group started near the 16-bit sequence wrap loses slots from its 13th chunk on (`+test=stress +groups=1
  +chunks=13`, seed 131, leaves POOL_FREE at 1,002 with every result acknowledged), so the pool check will fail
  once the others pass. The stress feeder used to stall seeds 132 and 133 by holding large chunks of large
  groups back for good, and now draws a new size when a chunk finds no room.
* The throughput workload over 20,000 cycles (seed 122) now runs its window with no assertion and then
  fails as above (`top_throughput_release` and `top_throughput_ci` are the same run).
* A perf profile of the throughput workload, taken by hand on the test binary before the operator checks
  moved into one checker per level, put about 80% of the time in the engine: 36% in the datapath, 15% in the
  store banks, 8% each in the ingress ports and the sequencer, and 5% in the write crossbar. The testbench
  took about 7%, and assertion control with the sampled values of concurrent assertions about 8%. The
  engine then ran at 711 cycles per second (`make speed`). The profile has not been taken again since.
* Multithreaded models do not help on a loaded machine. On the store testbench (`store_traffic`, built by
  hand with the test flags and `--threads`) with a load average near 13, `--threads 2` ran 2.2 times and
  `--threads 4` 35 times slower than one thread, so test builds stay single-threaded. A threaded full-size
  build has not been measured.
* The time of `.ci/run` has not been measured in full. One full-size build with two of its tests took 24.6 of
  its 30 minutes, when a failing `top_throughput_ci` still ran on to a drain limit of 400,000 cycles after its
  window (cycle 427,891 for seed 122). A throughput, one-beat or skew window that does not drain now ends
  61,000 cycles after its last result (two retransmission rounds), which has not been timed under `.ci/run`.
* Hierarchical Verilation does not take effect for the lane operator, pack or unpack with Verilator 5.052.
  Their `hier_block` libraries are built, one per kind, but the final Verilation still inlines every
  instance, as for any hier block with parameters, so test builds stay flat.
* Verilator generates the code of every lane operator per instance, with or without assertions, because it
  writes each instance's port connections into its functions (read in the C++ of the datapath unit build
  before and after the checks moved). The operator checks now sit in one checker per tree or combiner level,
  whose lane loop stays a loop, which cut the datapath unit build from 130 MB to 98 MB of C++ and its
  assertion sites from 7,872 to 30. With this change the engine runs at 1,338 cycles per second against 711
  before (`make speed`). Compiling each kind of lane operator once as a shared class (`no_inline` on
  `kin_lane_op`, built by hand with the test flags) cut the engine's C++ only from 275 MB to 257 MB and ran
  the same workloads up to 50% slower, so test builds keep the operators inlined.
* `track_timeout_full` fails: of four late errors in one cycle, only two start their discards within 2,000
  cycles.
* The parent's-result-final and late-error queues rely on at most one event per granted packet, which no test
  drives to its bound. The result-start queue's spare places rest on how many result starts the reduction
  block can still send after its hold, which is not asserted there.
* The message-level protocol model took 609 s under a load of 13 to 15 against its 300 s limit. The non-root
  model covers one chunk only, and the specification says what it leaves out.
* The message-level protocol model runs without group abort and reinstall, which take it from 2.9 to 4.4
  million states and to 320 s at a load of 10 to 14. With abort enabled it finds no error. The non-root
  model covers one chunk only, and the specification says what both leave out.
* A chunk that times out while a late error waits for a discard slot is timed out at once, but its slots
  are freed only at a later sweep visit with a free slot. With the lanes busy that visit can come 32,768
  cycles later.
* The chunk control block now gives late errors precedence over forced sweeps for discard slots, which adds
  logic to its selection stage. Its timing has not been measured since.
* The bounds of the parent's-result-final and late-error queues rest on the ports keeping a packet's landing
  register until its event is raised, and the result start bound on the reduction holding at most 48 chunks
  past issue. Both are asserted at the chunk control block's inputs, and neither has run at the top level.
  A discard's stop broadcast can free a late packet's landing register while its late event is still in the
  port's event path (up to three registers), so in that case up to three events more than the bound of 10
  could reach the late queue. The queue holds 16, but `a_late_bound` would fire.
* A result free of an entry could reach its bank after the entry's next result had started, which freed the
  new result and leaked the old one (seen as a slot leak from the twelfth chunk of a one-child group). A chunk
  is now held back while a result free of its entry is pending (`track_free_reuse`). The top-level stress
  and throughput tests have not been rerun with it.
* Chunk s is issued after the release of chunk s - 4 has entered the lane only because the release normally
  waits less than the chunk takes to complete. A release needs a place in the result free queue, so while
  that queue stays full the next chunk's contributions can arrive first and are dropped as `OVERRUN` until
  their children retransmit. `track_release_order` fails on this, and nothing enforces the order yet.
* The coverage, formal and pnr targets are not built and fail with "not built yet".
* Synthesis: the bank fails by 1,189 ps at 5,049 endpoints, from the write beat header through the write,
  allocation and landing logic, and the chunk control block by 269 ps at 44 endpoints, its ingress ready
  outputs. The slot allocator meets 480 MHz by 22 ps before placement. The slot allocator's charge answer leaves after its
  decisions and enters the chunk control block's write stage, a path across the two blocks that was not timed
  and that an estimate from the two block runs puts several hundred picoseconds over the cycle. The ingress
  port (`i_landed_tag` to `o_final_entry`) and egress (`i_rbeat_valid` to `o_rbeat_ready`) have paths with no
  register. The eight ingress ports, the store as a whole, the crossbar, the scheduler, the combiner apart
  from the sequencer's partial combiner, the full-width datapath and the whole engine have not been synthesized, so timing at 480 MHz is
  not shown.
* The datapath is about 2.54 million Yosys cells at full size, estimated from the operator kinds of the
  quarter-width run (`make synth SYN_TOP=kin_datapath SYN_NAME=kin_datapath_256 SYN_FILELIST=rtl/kin_top.f
  SYN_FLAGS=-GBEAT_W=256`). Its 1,088 operators are 2,316,992 cells, 11 percent fewer than the 2,393 cells
  each before every lane was built for its types. Layout at a reduced size has not been tried.
* The staging of the store uses 96 register-file macros per bank (768 in all, 78,447 um2 from the macro LEFs),
  which no area budget holds yet (RV-7). A deeper, narrower staging of two columns of 64 beats would save 19%,
  but its two grants per bank accept 88.8% of beats (`make test TESTS=store_traffic_two_columns`, unit).
* The mutant table holds 36 rows. Rows m08, m23 and m25 left it because the store and datapath changes
  removed their lines. Rows m31 to m34 were drawn, one line each, from the crossbar's grant logic, the
  staging, the landing engine and the result read lanes (`scripts/mutants_draw.py --seed 1 --files`). Rows
  m35 to m39 were written by hand for the chunk control block's release queue bound, half-free rule, refusal
  of a parent's result under an upward job and discard slot sharing. The whole table has not been run since,
  only the store and egress rows and the chunk control, ingress and register rows.
* The four mutants of the reduction block (m11, m12, m26, m27) each rebuild the full-size datapath, so CI
  leaves them out and they run under `make mutants` only. m12 and m27 have not been run to an outcome.
* A multicast round moves only when every port of the round has FIFO room, so one port without credits
  stalls the round on every port.
* Release of an entry that is not final (possible only when a child breaks the window rule) is logged and
  the entry is not released.
* A late error on a parent's result and reset in mid-traffic of the chunk control block, the crossbar and
  the datapath are not tested at unit level. A bank is reset with packets in flight by `store_bank`.
* The slot allocator's release and account check wait, per bank, for a cycle without a returned slot, so a
  bank returning slots every cycle delays an abort or retire without bound.
