=======================================
Khoper-INA Microarchitecture
=======================================

1. Organisation
===============

The engine is built from eight blocks under ``kin_top``. Each block holds one or more units of the plan, and
every block boundary is a set of valid/ready streams or fixed-latency lookups whose types are defined in
``kin_pkg``. The blocks are listed below in the order a contribution meets them.

==================  ======================================  =========================================================
Block               Units                                   Contents
==================  ======================================  =========================================================
kin_ingress         ingress port (x8)                       Credit FIFOs per VC, credit return, link-ready, header
                                                            checks, payload steering, late errors, landing registers
kin_gct             group context table                     1,024 contexts, lookups for admission and the
                                                            replicator, group command sequencing
kin_slot_alloc      slot allocator                          Chunk charges over the banks, reservations, fairness,
                                                            claims, never-written returns
kin_chunk_control   admission, chunk tracker, recovery      Two-lane header pipeline, 8,192 tracker entries,
                                                            release, acknowledgement, timeouts, discard, abort
kin_store           write crossbar, bank (x8)               Staging, quarters of macros, free maps, chains, head and
                                                            descriptor tables, read engines, free walker
kin_reduce          ready scheduler, multi-pass sequencer,  Ready masks and two-level round-robin, row reads and
                    reduction datapath                      stream alignment, unpack, tree, combiner, pack
kin_egress          replicator, egress port (x8)            Job queues per VC, result reads, header rewrite,
                                                            multicast rounds, transmit FIFOs and credits
kin_csr             control and status                      AXI4-Lite slave, registers, counters, error log,
                                                            interrupt
==================  ======================================  =========================================================

RAMs are built by two wrappers, ``kin_ram_1rw`` with one port and ``kin_ram_1r1w`` with one read and one write
port, from ASAP7 macros above 4,096 bits and from flops up to that size.
``kin_ram_1rw`` and ``kin_ram_1r1w`` return read data in the cycle after the read and undefined data in any other
cycle. In ``kin_ram_1r1w`` a set bit of ``i_wmask`` writes its bit, and a read and a write of one address in one
cycle return undefined read data.

2. Identifiers
==============

A tracker entry is named by the group and the low three bits of the chunk sequence, ``{group, seq[2:0]}``,
13 bits in all. Bank heads, chunk descriptors, landing registers and replicator jobs all carry this entry
number, so no block converts between sequence and entry except admission.

Contributions of child ``c`` are written to bank ``c mod 8``. The result of chunk ``s`` of group ``g`` is
written over the contribution of the result child ``((s + g) mod 8) mod min(n, 8)``. The modulo by the child
count is a constant table of 8 x 8 entries, because the RTL has no divide.

3. Flow of a chunk
==================

A header beat is parsed on the wire as its port takes it, so the admission decision is normally asked for
before the header reaches the FIFO head. Admission looks up the group context, classifies the contribution
against the tracker entry, and the first contribution of a chunk to be admitted charges the whole chunk to
the group's accounts in every bank that the group uses.
The decision returns to the port, which steers the payload beats through the write crossbar into the bank or
discards them. Each admitted packet holds a landing register in its port from the decision until the bank
reports its last beat written. A decision that writes nothing is counted in ``PORT_COUNT`` by admission. A
packet that writes is counted by its port when it ends: as accepted when its last beat is written, or under
``LENGTH``, ``POISON`` or ``DISCARD`` when it fails or is stopped.

When the last child of a chunk is admitted, the tracker sends the chunk to the scheduler as a candidate. The
scheduler holds it until no landing register names the entry, and then marks it ready. Ready chunks are issued
one per cycle in round-robin order over groups. The sequencer reads one row beat from every bank that holds a
child, aligns the eight streams and passes them through the tree. Each result beat is written in place over
the result child's slot, and the other children's slots are freed as they are read.

When result beat 0 is written, the tracker queues the replicator job. The replicator reads the result beat
by beat, never ahead of the bank's written-beat count, and hands each beat to the egress ports of the round's
children together. The result stays in the store until the entry is released or every child has acknowledged
it.

4. Ingress ports
================

Each port has two credit FIFOs, one per virtual channel, each a one-read one-write RAM of 32 rows of 1,155
bits (data, keep, last, a header flag and poison). The result FIFO uses 16 of its 32 rows, because a 16-row
RAM of that width does not map onto a register-file macro. A beat taken in cycle t is registered at t+1 and
written into its FIFO. Its header is checked on the wire in cycle t and registered, and the request to
admission can leave at t+1 when no older request is queued (t+2 otherwise). The FIFO reads one beat ahead
into a two-entry output register, so the head moves one beat per cycle per virtual channel. A beat that finds
the RAM empty and an output register free is written straight into that register instead of the RAM, so it
is at the head at t+2 rather than t+4. When a read returns in the same cycle, its beat is older and takes the first free
register, and the new beat takes the one behind it. The head is therefore shown in every cycle in which the
FIFO holds a beat, and a reader that pops in every cycle sees no gap.

The port counts the credits the switch core holds per virtual channel: the allotment when link-ready rises,
less one per beat received, plus one per pulse returned. A beat that arrives while that count is zero is not
written and is counted as ``NO_CREDIT``. Link-ready rises when enable is set and both channels are idle, which
after reset is the first cycle after reset ends when enable is already set.

Every request of a packet with payload takes a landing tag of its channel in rotation and waits until that
tag is free. The tag's landing register is valid from the cycle after an admitting decision until the cycle in
which the bank reports the packet's last beat or stop beat written. The register is shown clear in that cycle,
and a request waiting for its tag takes it in that cycle. Otherwise it is freed at the next edge. A late packet
keeps it until the stop broadcast, and a parent's result keeps it one cycle longer, for its final event, which
leaves the port from a register. The landed event therefore reaches the admission request (``i_landed_valid``
to ``o_adm_valid``) through a tag compare and a few gates, which take 340 ps in the port's synthesis (section
11.2). The event leaves the crossbar from a register. The path from that register through the port into
chunk control has not been timed as one.

A header whose request has been taken leaves the FIFO head before its decision and waits in the head's
registers, so the first payload beat is at the head when the decision arrives. That beat leaves for the store
in the decision's cycle, with the entry, bank and overwrite flag taken from the decision, which is registered
in the landing register only at the next edge. A stop broadcast in that cycle is not seen by the packet, as
for a header that leaves the head together with its decision. A header decided before it reaches the head
leaves in a cycle of its own, and the payload follows.

A port has ten landing registers, eight for the contribution channel and two for the result channel. They are
exported as the five per channel that chunk control and the scheduler read, as listed below. Both compare every
register with an entry and never take the channel from its place in the array. The landing tags and the
landed events carry three bits.

===============================  ====================================
Exported place (channel, index)  Landing register
===============================  ====================================
0, 0 to 4                        Contribution channel, tags 0 to 4
1, 0 to 2                        Contribution channel, tags 5 to 7
1, 3 and 4                       Result channel, tags 0 and 1
===============================  ====================================

A request holds its tag through its decision, its wait in the FIFO and the landing of its last beat. With
the engine idle a three-beat packet holds it for 14 cycles: 8 to the decision, 2 for its payload beats to
leave and 4 until the bank reports the last beat written. On a busy engine the decision takes 7 to 16 cycles.
In a stream of three-beat packets a tag passes to the packet eight places later, whose first payload beat is
due at the head 24 cycles after that of the packet before it. Its request leaves in the cycle of the landed
event, so the decision and the landing of the packet eight places earlier share that budget. With landed
events 6 cycles after the last beat a decision is in time when it takes at most 16 cycles, and with the 4
cycles of an idle bank at most 18. A longer decision, or a landing slower by as much, leaves the head without
a beat for a cycle.

``make test TESTS=ingress_port_stream`` (unit) times lone packets and then streams three-beat contributions on
one channel, first 300 with decisions 8 cycles after the request and then 1,200 with decisions drawn from 7 to
16 cycles, both with landed events 6 cycles after the last beat. Each lone request left one cycle after its
header was on the wire and each first payload beat one cycle after its decision. The 900 beats of the first
stream were taken in 900 cycles, and the 3,300 beats after the first 100 packets of the second in 3,300
cycles. The result channel carries a parent's result only at a non-root engine, where its FIFO of 16 beats rarely holds more than
one packet behind the one landing.

An acknowledgement and a retry notice are header-only packets and share one path. The header check takes kind 2
only on the contribution channel and kind 3 only on the result channel, each with ``tlast`` on the header beat,
and leaves their count unchecked. Such a header goes to admission like any other, and its decision never
writes, so it takes no landing tag and leaves the FIFO head in the cycle its decision arrives or later. A
header-only request therefore never waits for an older packet to land, which matters because acknowledging
hosts send about one acknowledgement per contribution on each port. Decisions come back in request order, and
a FIFO of one bit per request in flight marks the header-only ones, so that their decisions skip the landing
registers and only count the header-only packets whose decision is back. It is counted as
accepted by the tracker at its decision, and the port counts only its drops. The port asserts that a header-only
packet never lands (``a_header_only_never_writes``). ``ingress_port`` and its two seeds send notices among the
results with counts of 0 and 8,191, notices on the contribution channel and notices with payload beats, and
check that only the clean notices reach admission and that the others are counted as ``MALFORMED``.

5. Group context table and slot allocator
=========================================

The context table holds four copies of a 1,024 x 264-bit RAM, one for each admission lane, one for the
replicator and one for commands, all written together. A lookup in cycle t is answered in t+2. A 1,024-bit
flop array marks the groups written since reset, so reset writes no RAM word and commands are accepted from
the first cycle after reset. Commands run one at a time. An abort writes the context as closing with the
epoch incremented before the group operation is offered to the chunk control block.

The slot allocator charges each chunk as a whole in every bank its group uses (section 6.7 of the
specification). It keeps four counters per group and bank in RAM, one for each writer: the charges of lane 0,
the charges of lane 1, the bank's slot credits and the never-written returns. A group's account is their sum
modulo 2,048. Four groups share a RAM row, and every counter has a read copy for each lane, one for the
credit slot and one for the maintenance slot of each bank, so 128 RAMs of 256 x 44 bits hold the accounts.
The reservations are in a second set of RAMs, 1,024 x 32 bits per bank with a copy for each event slot. The
available slots, the unfilled reservations and the free shared slots of each bank are kept in flops.

A charge is answered exactly three cycles after it is presented. Its stages are listed below.

=====  ========================================================================================
Cycle  Work
=====  ========================================================================================
t      The group's counter rows are read in all eight banks, and the part ``m(b) x B`` of every
       bank is formed
t+1    Each bank's account less the reservation and the shared part of the charge are formed for
       the four outcomes of the two decisions of this cycle
t+2    Every bank decides both lanes, the lanes take the AND over the banks, and the writes, the
       claims and the free count and fairness limit of the next cycle are selected
t+3    The answer leaves from a register
=====  ========================================================================================

Lane 1 is decided in every bank twice, once after lane 0's charge and once after its refusal, and lane 0's
answer selects one. Each bank holds at most one claim, with its group, its slots and its age. The fairness
limit ``FAIR_NUM/16`` of the free shared slots is registered per bank for the next cycle, formed from the four
free counts that the decisions can leave, so no multiplier lies between a decision and the next one.

Each bank has two event slots. The credit slot takes the bank's slot credit of every cycle. The maintenance
slot takes reservation releases, account checks and never-written returns, one operation at a time and in
every bank at once. Within a cycle the credit slot comes first, the maintenance slot second and the two
lanes last, and the lanes decide against the free count left by the decisions of the cycles before. Because
the maintenance slot has its own ports, slot credits never delay it. An account check that finds no other
operation running ends six cycles after it is requested, a release ends five cycles after it is taken, and
a return holds the slot for three cycles. A return taken before a check is requested is applied first.

After reset the counter RAMs are swept for 256 cycles, during which reservation claims, releases, checks and
returns wait and every charge is refused. No group can be installed before the sweep ends. Reservation words
are written by install and are not swept.

6. Chunk control
================

Admission and the chunk tracker form two lanes. Lane k takes every operation whose entry has ``entry[0] = k``,
and each lane holds its half of the tracker (4,096 entries) in one RAM of 4,096 x 119 bits. An entry word holds
the sequence, state, seen and stored bitmaps (the stored bitmap becomes the acknowledgement bitmap once the
result is final), the chunk's count, whose valid bit also marks the chunk as charged, the captured epoch, a
coarse start time (the time of the last resend while a partial is up) and the mark of a partial waiting for a
delayed resend. Internal operations (completion,
release, parent's result final, discard, sweep, expire, install, abort scan, resend) run through the same lane pipeline
as headers, so there is one read-modify-write path per entry.

Each stream (port and virtual channel) has one header place in front of selection, and the ready to the stream
is the register that marks its place empty, so no ready depends on selection in the same cycle. A header taken
under that ready goes to its lane at once when selection picks it in the same cycle, and waits in the place
otherwise. One place per stream, 16 in all, therefore holds every header that a registered ready lets through,
and ``a_place_taken`` and ``a_place_kept`` check that a header taken and not selected waits there unchanged
until it is selected. A stream whose header waits is not ready, so a stream moves one header per cycle only
while selection picks each header as it arrives.

The lane pipeline has nine stages, listed below. A header selected in cycle t is answered in t+8, with no
stall, so decisions leave in request order.

=====  =====================================================================
Stage  Work
=====  =====================================================================
s0     Select: urgent sweep, owed sweep, internal operations, headers round-robin
s1     Tracker RAM read and context lookup
s2     Tracker word
s3     Context checks
s4     Classification and chunk charge
s5     Wait for the charge answer
s6     Wait for the charge answer
s7     Charge answer and tracker RAM write
s8     Decision, candidate, jobs, frees and counters, registered
=====  =====================================================================

Every stage from s1 to s6 forwards the write made to the same entry in that cycle, and s4 takes the
decisions of the three older operations on the same entry still in flight. A contribution decided while a
charge for the same entry and child is still unanswered is a duplicate even if that charge fails.

A contribution in a collecting entry with no count charges the chunk at s4 (group, child count and
reservation from the context, beats from the header) and fixes the count and start time in its decided word,
so the younger operations on the entry see the chunk as charged. A contribution that finds the count set while
an operation of its entry in s5 to s7 still holds a charge is a follower. Only one charge of an entry can be
open at a time, because every operation decided after it sees its count. The lane carries a follower flag and
a refusal flag to s7. When a charge is refused at s7, the younger decided words of its entry lose their stored
bitmap and count, and every follower of the entry still in s4 to s6 is marked refused. The write stage then
drops a refused charge and its followers as ``NO_SPACE`` and leaves the entry collecting with nothing stored
and no count. ``a_charge_once`` checks that a charge never meets a written count, and ``a_stored_charged``
that a contribution is stored only into a charged chunk. ``track_charge`` sends two first headers of one
entry in one cycle and in consecutive cycles, refuses a charge with two followers, and changes the count after
the charge.

A charger or follower that is refused at s7 takes a place on the result channel there under the half-free
rule, and the place becomes a retry notice job (kind ``JOB_RETRY``, the refused child, the group's epoch, no
payload) in the next cycle. The reservation is held for that one cycle only, after which the queue count
holds the job. A lane gives admission one take per job queue and cycle, so a replay decided at s4 in the
same cycle keeps the take and the notice is not sent. A notice is never queued while the group is being
aborted. ``track_notice`` checks the notice and its absence with twelve of the sixteen multicast places
taken.

The place was once taken at s4 for every charger and follower and given back at s7 when the charge held,
so heavy first-contribution traffic kept up to four places of each lane reserved and held back replays,
notices, result starts and parents' results. ``track_charge_places`` holds eight multicasts in the
replicator, which leaves exactly half the places free, sends 640 first contributions on lane 0, and asks for a
replay of a retained result on lane 0 twelve times, 50 cycles apart, while the charges flow. Every ask must
be replayed. With the place taken at s4 one of the twelve was, and with the place taken at s7 all twelve
were (``make test TESTS=track_charge_places``). ``a_notice_place_used`` checks that a notice's place becomes
its job in the next cycle.

A discard that starts (late error or timeout) carries the never-written slots of a charged chunk in its
discard request: the children below n not stored and the chunk's beats. The return waits in the discard slot,
and the slot does not end until the return has left for the slot allocator, so at most four discard returns
wait. An abort or retire reads its group's eight entries once more after the drain (``G_SCAN``), and each
charged chunk still collecting or timed out leaves a return in one of eight places. The abort's returns go
out first. The account check waits until no return waits or is on the output, so every return is applied
before the check reads the accounts. ``track_timeout``, ``track_late``, ``track_late_result`` and
``track_abort`` check the amounts, and every test matches each return against the model.

A retire first probes its group's eight entries. An entry holds the retire back while it is collecting with a
charge, or while it is in any state but collecting, final and done. A chunk left empty by a discard or a
refused charge keeps its seen bitmap, so that its release is not raised twice, but it holds no charge and
does not hold back the retire, which ``track_retire_empty`` checks.

An abort drains for 13 cycles so that the decisions in flight settle, scans its eight entries, waits until
every never-written return of the scan has been handed to the slot allocator, cancels its jobs and then
broadcasts the stop for entries 0 to 7 over 8 cycles. The stop leaves at most 75 cycles after chunk control
takes the abort when eight charged chunks collect and the allocator takes a return only every sixth cycle
(``track_abort_stop``), and every abort in the unit tests is checked against 91 cycles, which with the 5
cycles of the register block and the context table gives the 96 cycles of the specification.

A notice from the parent is checked like a parent's result and taken only by an entry with its partial sent
up. It sets the entry's mark and is queued with its time in ``kin_resend_delay``, one queue of 16 per lane,
with places taken at s4 so that both lanes together never hold more than 16. When ``RESEND_DELAY`` x 16
cycles have passed, the head is offered to its lane as a resend operation, which shares the recovery
operations' place in selection and comes after them. The operation clears the mark and queues a resend under
the half-free rule only if the entry still serves the chunk with its partial sent up and the group is active.
While an abort (or a retire past its checks) runs, every queued mark of its group is flagged dead from the
next cycle on, and a dead head leaves the queue without being offered. A mark decided before the abort
reaches the queue while the abort still runs, so no mark of an earlier installation survives it.
``track_parent_notice`` checks the duplicate notice, the delay, and that no resend follows once the parent's
result has landed, and ``track_resend_abort`` that no mark acts after an abort and a reinstall.

A parent's result is checked at s3 against the upward job queue (queued and running jobs) and, in s4,
against the upward jobs of the four older operations still in flight, so a result never lands while an
upward job of its entry can read the partial. A send-up that the replicator shows as served (section 9.3)
no longer counts, in the queue or in the lane's later stages, because it reads nothing more. The tracker's job can wait behind stalled ports long after
its prepared job sent the partial, and a parent's result refused in that time was not brought again unless
the children retransmitted (``top_ack_up_cancel``, ``track_served_result``, ``track_served_handover``,
``track_served_start``).
A retransmission queues a resend only when the same check
finds no upward job and the time count has advanced by 2 since the start time of the entry, which the
resend then sets to the current count. The result start of a partial sets the start time 2 behind the
count, so the first resend is not held back. Resends therefore leave gaps of at least 1,025 cycles in which
the parent's answer to the last copy finds no upward job (``track_resend_spacing``).

Each job queue keeps two counts. The queue count (16 entries) is what completions and parents' results
reserve at selection, so they never wait for the replicator. The place count adds the jobs handed to the
replicator until it reports them done, and only the half-free rule of replays and resends reads it. Places
were once reserved for every job, and a non-root chunk's result start then waited hundreds of cycles behind
multicasts that the replicator held for stalled ports. Its send-up had already left from the job prepared at
issue, so the parent's result arrived while the entry was still issued and was dropped as ``UNEXPECTED``, and
the group stalled (``top_stress_1``, groups 698 and 893). ``a_places_held`` in the chunk control block checks
that the place count equals the queued jobs plus the jobs handed over and not yet reported done, counted from
the handshakes and done pulses at the block's boundary. ``track_jobs_held`` holds the dones of 16 multicasts
and checks that a replay is refused while a send-up and an acknowledgement up still leave at once, and every
unit test checks at its end that all places have returned.

A send-up that the replicator shows as served (section 9.2) gives its place back when it is marked, while it
keeps its queue entry until it is absorbed. Its prepared job has read every beat by then, and the tracker's
job reads nothing. The mark is taken at the push, in the queue or in the record of jobs handed over, and it
follows the job from the queue into that record, so neither the cancelled pop nor the done of a marked job
returns the place again. Up to four send-ups can be marked in one cycle, one for each prepared slot. A done
of the entry that clears a marked record in place of another job's keeps that job's place a little longer,
never less. On the upward queue
``a_places_held`` therefore allows the place count to fall below the queued and handed-over jobs, and the
queue's own ``a_places`` subtracts the marked jobs exactly. ``track_served_place`` holds the upward lane with
two send-ups in it, reports the second served, and requires one place taken within 8 cycles and every place
returned at the end. Before the change both places stayed taken until the lane ran again.

A chunk takes its result start's queue entry in both job queues when the scheduler issues it, which admission
sees from the prepared job. The result start carries the entry into its lane and never waits for the job
queues, so its entry is final or partial a few cycles after result beat 0 whatever the replicator holds,
and an acknowledgement or release of a result that the prepared job has sent finds the state it needs.
Admission holds the reduction while fewer than
6 entries of a queue are left for new takes (``ISSUE_FREE``). The scheduler can still issue 4 chunks that it
picked before the hold reached it (``ISSUE_LEAD``), so the other takes leave 4 entries free while the hold
has been open in the last 5 cycles. Replays and resends also leave room for both lanes' takes at selection.
``track_start_bound`` blocks the job queues and holds result starts 300 cycles past issue, and checks that
the chunks past issue never exceed the queue and that no result start waits more than 8 cycles.
``track_start_blocked`` sends both acknowledgements of a root result 12 cycles after its result start
while the multicast queue is held full, and fails when one is dropped as ``UNEXPECTED``.

Recovery keeps a coarse time in units of 1,024 cycles. Every interval of 8 cycles owes each lane one forced
sweep, and every sweep that the lane takes pays the oldest one owed, so an idle sweep in the last cycle of an
interval serves the next one. An owed sweep is taken ahead of internal operations while no header waits in
its lane. While headers wait, it yields to them until the next interval begins, and once two are owed the
oldest is urgent and is taken ahead of everything. The headers of one chunk that arrive together are
therefore decided in consecutive cycles, and under full load one forced sweep per interval still runs, so the
header rate of a lane does not change. Lane 1 pays an urgent sweep within 2 cycles and lane 0 within 4 (see
the expire queues below), so an owed sweep is paid at most 11 cycles after its interval begins and each entry
is visited at least once every 32,768 + 11 cycles. ``a_sweep_due_taken`` checks the 11 cycles, and
``a_sweep_owed_bound`` that no more than two sweeps are owed. The urgent flag is the upper bit of the owed
count, so the selection reads it straight from a register.

A forced sweep takes a discard slot when one of the four is free and no late error waits for one. Otherwise
it still times the chunk out: the entry goes to a timed-out state that refuses contributions as
``DISCARD``, the timeout is counted, and the entry joins its lane's expire queue of 16 entries in
``kin_recovery``. Late errors come first because the forced sweeps of both lanes arrive every 8 cycles and
hold their slot for 8, so with two slots free they would keep a late error waiting for ever. An idle sweep
runs only while two discard slots are free (three in lane 1) and takes one, so it leaves one for a forced
sweep. Lane 1 needs two free slots for any discard, because lane 0 may take one in the same cycle, except
when lane 0 has no late error waiting, no sweep owed and no idle sweep, in which case it takes the last slot.
An owed sweep of lane 0 that yields to headers still counts, because it can be taken in any of those cycles.

The head of an expire queue is offered to its lane as an expire operation. While a discard slot is free, it
takes the lane's forced sweep slot, where the slot rules of the forced sweep apply, and the forced sweep
follows one cycle later. This is the cycle in which a forced sweep would otherwise take the slot that the
previous one has just given back. The head yields to headers as the forced sweep does. Lane 0 holds its
forced sweep back while the head of lane 1 has the forced slot and lane 0 has no head of its own, or lane 0
would keep the last free slot from lane 1. An urgent sweep of lane 0 is held for one cycle at most unless
lane 1 is urgent too, which gives the 4 cycles above. Between forced slots the head stands in for the idle
sweeps. An expire operation that finds the entry timed out starts its discard with a slot and goes back to
the tail of the queue without one, and on any other entry it does nothing. An entry that finds its queue full
waits for a sweep visit with a slot, as every timed-out entry did before the queues were added.
``track_timeout_wait`` frees the four slots held by late errors just after a chunk has timed out on lane 0
and requires its discard within 400 cycles, where the sweep's next visit is thousands of cycles away.
``track_timeout_wait_late`` does the same on lane 1 with a late error waiting, which must take a slot
first. Without the queues both tests failed at the 400-cycle bound, and with them the discards started 25
and 30 cycles after the packets ended (``make test TESTS="track_timeout_wait track_timeout_wait_late"``).

The sweep was once taken ahead of waiting headers as soon as it was owed. ``track_sweep_phase`` sends the
eight headers of a chunk at 16 offsets from the start of an interval and fails unless the eight decisions
leave in eight consecutive cycles. ``track_sweep_load`` keeps headers waiting on lane 0 for several hundred
cycles and fails unless the longest run of waiting headers takes one forced sweep per interval, within one.
The results of both rules are listed below (``make test TESTS="track_sweep_phase track_sweep_load"``).

==============================================================  ==========================  ==========================
Result                                                          Sweep ahead of headers      Sweep with grace
==============================================================  ==========================  ==========================
Cycles for eight decisions of one chunk, 16 offsets             9 at every offset           8 at every offset
Forced sweeps in the longest run of waiting headers on lane 0   95 in 757 cycles            95 in 766 cycles
==============================================================  ==========================  ==========================

A result is freed by entry and bank, and the bank keeps the slots of a result in the entry's head word from
result beat 0. A chunk is therefore not issued while a result free of its entry is queued or sent to its
bank and not yet reported done. Its candidate waits in a hold beside the result free queue,
leaves on its lane's candidate port in a cycle with no new candidate, and is dropped by a withdraw of its
entry or group. ``track_free_reuse`` runs one-child groups with slow result frees and checks that no result
starts while a free of its entry is pending.

A release takes a place in the result free queue, so it can wait in the release queue while that queue is full.
The chunk that raised it must not be issued before it, or its result could reach the children first and their
next chunk would find its entry still serving the released chunk. Each lane's release queue
(``kin_release_queue``) answers a query for an entry: whether a release of that entry is queued or arrives in
the cycle. A release is raised by a header of its own lane and keeps the entry's lowest bit, so a lane's
candidate asks only its own lane's queue (``a_release_lane``). The candidate of chunk s waits in the same hold
while the release of chunk s - 4 is queued, and a held candidate leaves in the cycle after that release has
been selected into its lane, which the tracker sees from the lane's operation input. Held candidates have
distinct entries, and each waits for a free of its own entry (at most 8 queued and 8 sent) or for a release
queued or selected in the last cycle (at most 17 per lane).
Lane 1 always writes the second empty place, so the hold has 51 places and never fills. ``track_release_order``
fills the result free queue with results of other groups while a two-child group runs twelve chunks, and fails
on any contribution within the window that is dropped as ``OVERRUN``.

The internal event queues of admission and their bounds are listed below. No event is dropped. Each queue
keeps its overflow assertion and an assertion on its bound, and the test named in the table drives the
queue to that bound.

==========================  =====  =====  ============================  ==============================================
Queue                       Depth  Bound  Assertion                     Test
==========================  =====  =====  ============================  ==============================================
Release, per lane           16     16     ``a_release_bound``           ``track_queues`` (result frees blocked)
Result start, per lane      64     64     ``a_res_start_after_hold``    none, see below
Parent's result, per port   16     6      ``a_final_bound``             ``track_event_bound`` (multicast queue full)
Late error, per port        16     13     ``a_late_bound``              ``track_event_bound`` (discard slots taken)
==========================  =====  =====  ============================  ==============================================

The release bound counts queued releases plus headers in the lane. A release comes only from a header, in
the cycle of its decision, and headers wait while the sum reaches 14, so the sum never exceeds 16.

The result start queue raises the hold at 16. The reduction sends at most 48 result starts once the hold is
up, because it holds fewer than 48 chunks between issue and result beat 0 (4 in the issue queue and at most
20 with a write-back place, plus the sequencer's setup stages). The assertion counts the starts after the
hold rises and checks this promise at the block's input. Result starts wait only for selection, so no unit
test fills the queue, and ``track_queues`` checks that it stays near empty with the job queues blocked.

The final and late bounds rest on the ports. A port raises at most one event per packet it was granted, and
the packet keeps its landing register until the event is raised. A port's headers wait while its final or
late queue holds 2, and the flag is registered, so the last header is taken with one event queued and one
more on its way. After that only the packets holding the port's landing registers can add an event: 2 on the
result channel, within the final bound of 2 + 5, and 10 on both channels. A stop can also free the landing register of a late
packet whose event is still in the port's event path, which holds one event per virtual channel and one in the
port's output register. New headers can take those registers, so up to three more late events can follow
(late bound 2 + 10 + 3). The unit testbench acts as the ports under the same rule and releases a landing
register as soon as its event is raised, which is the earliest that the rule allows. In ``track_event_bound``
it also frees the registers of three late packets at their decisions and holds their events until the port's
headers wait, which drives the late queue to 15.

The timing of the block was checked with ``make synth SYN_TOP=kin_chunk_control SYN_NAME=chunk_control`` at
the full size, at the slow corner before placement (1,331 s), with the results below.

===============================  ======  ==========  ================  ===================
Build                            Cells   Area (um2)  Worst slack (ps)  Total negative (ps)
===============================  ======  ==========  ================  ===================
Before the event queue changes   76,205  45,102      -40.7             -1,273
===============================  ======  ==========  ================  ===================

The failing paths run from the slot allocator's charge answer (``i_charge_ok``, with 625 ps of input delay)
through the write stage's completion check into the stored bitmap, whose bit net drives 37 loads with no
buffering before placement. The answer now leaves the slot allocator from a register about 100 ps after the
clock (section 11.3), so the input delay of this run overstates its arrival by about 500 ps. The block was not
synthesized again after that change.

7. Operand store
================

7.1 Banks and quarters
----------------------

A slot is named by ``{quarter, index}``. Each quarter is a 256 x 1,024-bit data RAM (four 256x256 macros) and
a 256 x 32-bit link RAM (one 256x32 macro), so a bank has 20 data and link macros and the store 160. The link
word holds the next slot of the chain, and also the entry and beat, which only assertions read. A quarter does
one access per cycle, data and link together.

Quarter accesses are granted in this order: reserved accesses, payload writes, and last a result write made in
the cycle it arrives. To follow a chain at one access per cycle, the quarter of the next beat is reserved one
cycle ahead from the known slot or from the rotation guess, so the link RAM output only drives the reserved
quarter's address. A guess that proves wrong costs one cycle, and a lane whose guess for its last beat fails
still ranks as begun. The reservations are granted in the order below, and each requester takes its quarter
only when no requester above it wants the same one, so a requester refused by one above still keeps its
quarter from those below.

========  ==========================================  ====================================================
Priority  Requester                                   Note
========  ==========================================  ====================================================
1         Payload write on its fourth cycle held      Its quarter is kept from every requester below
2         Result read lane whose packet has begun     Beat 0 read and beats left, unless it resumes with
                                                      beats in hand. A lane that read in this cycle goes
                                                      ahead of one that did not, otherwise the two lanes
                                                      alternate
3         Buffered result write
4         Begun lane that resumes with beats in hand  Not reading in this cycle, three beats in its
                                                      output FIFO
5         Payload write held back by a reservation    Its quarter again in the next cycle
6         Row reader
7         Result read lane before its beat 0          The two lanes alternate every cycle. Also kept out
                                                      of the quarter just before a held write's quarter
8         Landing of a parent's result
9         Free walker
========  ==========================================  ====================================================

A result packet is sent at one beat per cycle from the cycle its beat 0 leaves the bank, because the replicator
pushes the header with beat 0 (section 9). A beat read one cycle late is therefore an idle cycle inside the
packet on every port of the round, so a begun lane ranks above every other reader. Beat k of a chain lies in
quarter (a + k) mod 4 while the payload writes keep the rotation, so a lane that reads every cycle steps
through the quarters. The second begun lane had its beat 0 granted in a quarter the first was not taking, and
from then on the two stay one or more quarters apart.

A lane that stopped with a full output FIFO while its ports were not ready resumes one beat at a time as beats
leave. While it is not reading and holds three beats, it goes after the other begun lane and after the
buffered result write. It can lose at most two cycles in a row that way, one to the buffered write and one to
the other lane, which has stepped on by the next cycle, and the three beats cover both. The
bank asserts that a begun lane is refused only by the other begun lane, by the buffered write while it resumes,
or by a held write on its fourth cycle, and that a lane that resumes refuses the other only while both resume
(``a_begun_granted``).

The row reader steps back to the first chain of the entry at every row, so it meets a lane in step with it
about once per row and waits one cycle at each meeting. ``make test TESTS=store_bank`` reads a row of four
chains of 32 beats beside two begun lanes of 32 beats, and the row reader takes 1,629 cycles for 1,536 beats
over its 12 rounds, 94% of one beat per cycle.

A payload write is decided one cycle before it reaches its quarter, from registered state only, and is then
made from the write register of its lane. A write that finds its quarter reserved waits, and claims the quarter
for the next cycle below the begun lanes and the buffered result write. These step through the quarters, and a
lane before its beat 0 keeps out of the quarter just before the held one, so that its beat 1 cannot land there.
A lane's later packet or a new buffered beat can still start one or two quarters before the held write, so the
write is not bounded by the stepping alone. On its fourth cycle of waiting it therefore keeps every requester
out of its quarter, and it is written in the next cycle (``a_stall_bounded``, ``a_urgent_written``). A held write
is thus made at most five cycles after its decision. The packet reports landed no earlier than the cycle after
the decision, a row request reaches the bank three or more cycles after the report (section 7.3), and its first
beat is read about six cycles after the request is accepted (section 7.4), so the write leads the first row
read of its chunk by about four cycles. The payload decision keeps out of the quarter that the buffered result
write asks for, which is known from registers, so that a payload write held there does not take the quarter
from the result's next beat.

7.2 Write crossbar and staging
------------------------------

The crossbar takes one beat per port and virtual channel per cycle (16 streams). Every contribution beat and
every stop beat of a contribution goes to the payload staging of its bank, and every beat of a parent's
result goes to the result staging of its bank. A stream's beats therefore always enter one staging in order,
and the port keeps one landing register per packet whatever the order in which banks finish.

Each bank grants up to three payload streams per cycle. The requests are ranked by a prefix count kept as a
thermometer code, in a priority order that rotates by one stream every cycle, so every prefix step is one
AND-OR level and the room check is a mask. A stream is granted when its rank is below both three and the free
room. The streams at or above the priority pointer are counted first and those below
it after them, each half in place under a registered mask, so no rotation lies on the path to the grant. The
room is counted before this cycle's pops, so the staging never overflows. A stream that waits holds its beat.
It is ranked first once in every 16 cycles, so it is granted within 16 cycles whenever the staging then has
room. No request is raised while the crossbar is in reset, so no stream is taken then. The granted beats are placed in their columns by one 16-input AND-OR multiplexer per column.

The payload staging of a bank holds 128 beats: a body of four columns of 32 beats, each a one-read one-write
RAM (24 fakeregfile_32x46 macros per column, 96 per bank), and a head of 8 beats in flops. The beat at FIFO
position p is kept in column p mod 4 and head entry p mod 8, so the three beats pushed and the two beats read
in one cycle always use different columns, and each head entry is fed from one column only. Pushes are
written straight into the head while the body is empty, nothing is in flight and the head has room.
Otherwise they go into the body, which moves up to two beats per cycle into the head, never past eight
beats held or in flight. The bank takes up to two beats per cycle from the head, oldest first.

The result staging of a bank holds 3 beats in flops and grants one result stream per cycle, in round-robin
order.

7.3 Payload writes
------------------

The bank takes up to two beats per cycle from the head of its payload staging into four held registers. The
take depends only on the count held at the start of the cycle, and four places keep two beats per cycle
moving. The two oldest held beats are decoded and written in order. A beat with index 0 opens its packet,
because a stream's packets close in order. A first beat takes a slot and the next beat's slot from the
quarters' candidate pools, which a 256-bit find-first-set per quarter refills from the free map each cycle, so
the search is off the allocation path. The quarter write follows one cycle after the decision (section 7.1).

The decision runs from the held beats through the allocation, the quarter grant and the slot take to the
bank's free count in one cycle, so its fields are selected apart from the beat data. The fields that steer the
decision (stream, beat index, stop and last) are selected by a one-hot copy of the read place. Each held beat
also keeps its stream as a one-hot code, which picks the stream's next quarter for the allocation from a
register per stream. The write lanes give their take conditions without the grants, and the bank adds the
grants, so that a grant reaches the allocator through two gates.

A parent's result lands over the retained partial through its own landing engine, at one beat per cycle. It
takes result beats into three held registers, so that the beat after the head is known a cycle ahead. It
looks up the kept head slot, then writes beat b into the chain while reading the link word of that slot, and
reserves the quarter of beat b + 1 one cycle ahead, like a reader. The landing never uses the payload lanes or
the payload staging, so contributions to other streams of the bank go on beside it. A stop beat on a result
stream ends the landing, which frees nothing because the chain stays retained. A landing's commit waits one
cycle in its own register and then goes ahead of the payload commits, so that neither waits on the other's
decision.

The held registers add one cycle to every contribution, so its last beat is reported written one cycle later
than without them, and the chunk becomes ready one cycle later. A parent's result is reported landed two
cycles later, one cycle in the held registers and one in the commit register. Row reads, in-place result
writes and result reads keep their latency.

A closed packet enters the commit queue (4 records) in the cycle of its last write decision. The head of the
queue asks the head table to add its chain to the entry's head word, and the chain's descriptor is written
with the table's response in the next cycle. A packet that returns no credit reports landed in the cycle its
record leaves the queue, one cycle before its head word is written. This is safe because a row read can reach
the bank no earlier than three cycles after the report (section 8). A stopped packet reports landed together
with the credit of its unwritten beats after the response, and the queue head waits while it does, so a
bank's landed events keep the order of its commits. An event passes to the crossbar in the cycle it is raised
unless an older one waits in the bank's queue of two, and the crossbar registers it for the port.

7.4 Tables and read engines
---------------------------

The head table holds 8,192 words of 24 bits, four to a row of a 2,048 x 96-bit RAM with a bit mask. The
descriptor table holds 1,024 words of 21 bits (previous head, child, slots allocated), two to a row. A row
request reaches its first beat about 6 cycles after it is accepted, plus 2 cycles for each further chain of
the entry in that bank.

The free walker looks up the head word of a request and the descriptor of each chain, and queues the chains
(two places) for its chain walk. The walk reads the link word of each slot but the last in a quarter reserved
one cycle ahead, like a chain reader, and frees the slot from registers in the next cycle. The last slot of a
chain is freed in the cycle after its link word is read, while the first read of the next chain is made, so
the walk frees one slot per cycle across chains. Each chain's credit then waits in a queue of two, so that no
free waits for the credit arbiter, and the done of a request leaves after its last credit. The lookups take
three cycles per chain, so chains of one slot are freed at about one every three cycles. Two requests can be in
flight, the one walked and the next one looked up. A request for an entry already in flight is not taken until
its done, because dones are matched by entry, and a walk waits while a result beat of its entry is buffered.

An in-place result beat is written in the cycle it arrives when nothing is buffered and its quarter is free.
Otherwise it enters a buffer of two beats, whose head reserves its quarter one cycle ahead and is then written.
The bank takes a beat while the buffer has room or its head is written, so a result streams at one beat per
cycle beside full payload traffic. The write-back queue of the sequencer sends its head to one bank at a time,
so a result beat that waits also holds results for the other banks.

Each result read lane takes one request per cycle. Requests enter a queue of 4, their head lookups are issued
back to back, and the looked-up requests wait in a second queue of 4 until the chain reader can load them. The
reader loads the next chain in the cycle of the last read of the current one, so back-to-back one-beat results
are read at one beat per cycle. A result read moves one beat per cycle and never passes the written-beat count.

Each stage of the read lane is passed in the cycle a request reaches it when nothing waits there. A request
that finds the first queue empty asks for its head lookup in the cycle it arrives, an answer that finds the
second queue empty loads the chain reader at once, and a beat read into an empty output FIFO is offered in the
cycle it leaves its quarter. With the head table and the quarter free, beat 0 is therefore offered in the third
cycle after the request is taken. The row reader keeps its output FIFO in the path.

A result can be read while it is written, so the bank keeps a written-beat count for each result being
written, together with a run of beats written in consecutive cycles. A cycle without a write of the result
after its beat 0 clears the run, and the result is paced once the run reaches four beats (``RESULT_START``).
The run is then no longer kept. The read of a paced result begins once it is paced, so a write that gave way
early is read as soon as it has again kept one beat per cycle for four beats. The read of a result that is
never paced, which includes every result shorter than four beats, begins after its last beat is written. A
read never passes the count. A result whose chunk has two chains in one bank is written at no more than one
beat in two cycles, so it is read whole and its round still takes B + 1 cycles.

A paced write that keeps one beat per cycle leads the read by at least five beats. A read planned in one cycle reads in
the next, and it may count the written beats of the plan cycle together with a buffered beat written in that
cycle, because the buffer writes from registers. A read therefore needs a lead of two beats behind a write made
in the cycle its beat arrives, and one behind a buffered write. A beat written in the cycle it arrives gives
way to every reservation and payload write, and a buffered beat only to the begun lanes that are reading and
to a held write on its fourth cycle. The first beat that gives way after the read has begun is written two
cycles late from the buffer, and the write goes on from the buffer at one beat per cycle with a lead of three,
out of the read's quarter. The other lane can meet the buffered write once, since a packet that begins later
cannot take the buffered write's quarter for its beat 0, and a lane that resumes with beats in hand goes after
the buffered write. ``make test TESTS=top_result_length_load`` counts the packets above B + 1 at the top level.

The bank cannot foresee every delay of a write or a read, and the cases below can still leave idle cycles
inside a result packet on every port of its round, one in the first and third cases, two in the second, and
in the last one for every cycle that its write falls behind beyond the read's lead. Each needs load in the bank
or at the write-back queue, and none is asserted.

==========================================  ==========================================================================
Case                                        How the read catches up or misses
==========================================  ==========================================================================
Write delayed three times during its read   The write-back queue holds the direct result while its head waits for
                                            another bank, a row of the chunk loses its quarter in another bank, or a
                                            combined beat comes between two direct beats. A first such delay leaves a
                                            lead of four, where the next beat meets the read lane's own quarter, or a
                                            quarter the row reader holds, and is buffered, leaving a lead of two. A
                                            second delay leaves a lead of one, which a buffered write still meets,
                                            and a third leaves the read one beat short. Delays of the same kinds
                                            before the result is paced only put off the start of its read
Slot from another quarter's pool            The allocator took the slot of a later beat from another quarter because
                                            the preferred pool was empty. The read's rotation guess fails and costs a
                                            cycle. With two pools empty the lane also shifts phase, can meet the other
                                            begun lane, and goes second there because it did not read in this cycle
Payload write on its fourth cycle held      The held write takes its quarter from a begun lane (section 7.1)
Row of the chunk in the result's own bank   A chunk of one child has its row and its direct result in one bank. The
                                            row reader ranks below both begun lanes, the buffered result write and a
                                            held write. The three that step through the quarters can pass the
                                            quarter it waits for in successive cycles, so it can lose three or four
                                            cycles in a row, and the result reaches the bank as many cycles late
==========================================  ==========================================================================

The count is opened when beat 0 is taken, with no beat written, so that a read that arrives
while beat 0 is still buffered waits for it. Results of one path reach the queue in chunk order, so one
direct and one combined result can be taken and unfinished at a time, and the buffer can still hold the last
beat of one more. The bank therefore keeps three counts, a beat 0 waits for a free one, and the bank asserts
the order of the beats of each result (``a_result_order``).

A request with the whole flag, which the replicator sets for a result of more than eight children, is loaded
as usual, but its chain reader plans no read while the bank holds a written-beat count for its entry, so the
read starts only after the last beat is written. Each lane gives the replicator the signals below.

==================  ======================================================================================
Signal              Meaning
==================  ======================================================================================
``o_rbeat_valid``   A beat of the lane is offered, from the output FIFO or straight from its quarter
``o_rbeat``         The offered beat, with its index and last flag
``o_rbeat_soon``    A beat is offered in the next cycle unless one is taken in this cycle, asserted while a
                    beat is offered or a read of the lane is issued
==================  ======================================================================================

7.5 Measured figures
--------------------

The staging figures below were measured by ``make test TESTS=store_traffic`` and
``make test TESTS=store_traffic_port_banks``, with eight ports at full rate and chunk sizes uniform from 1 to 32
beats, over 20,000 cycles after a warm-up of 2,000. Each test fails below 95% of offered beats accepted. The
staging mean is the range over the eight banks.

===================================  ===============  ============  =============  ============================
Bank choice                          Beats accepted   Staging peak  Staging mean   Quarter accesses per bank
===================================  ===============  ============  =============  ============================
Bank equal to port                   100.0%           1             0.94           1.89 per cycle
Random bank per packet               98.6%            128           7.95 to 13.28  1.85 per cycle
===================================  ===============  ============  =============  ============================

The staging figures leave out the four beats a bank holds. The occupancy per quarter is the mean number of
staged or held beats that are written in that quarter. It is found from the wait of every beat between its
grant and the decision of its write, divided by the window, and is given below as the range over the eight
banks for the same two runs.

===================================  ============  ============  ============  ============
Bank choice                          Quarter 0     Quarter 1     Quarter 2     Quarter 3
===================================  ============  ============  ============  ============
Bank equal to port                   0.49          0.49 to 0.50  0.49          0.49
Random bank per packet               2.35 to 3.73  2.32 to 3.73  2.35 to 3.74  2.35 to 3.73
===================================  ============  ============  ============  ============

With a random bank per packet, the second payload lane stands idle on a quarter conflict in about a fifth of
all cycles, which is the main limit on the bank's drain. ``make test TESTS=store_traffic_hot_banks`` sends every
packet to one of two banks. It has no acceptance floor and checks data, order and slot counts with the
staging full, where a bank drains about 0.67 beats per cycle beside its row reads.

The result read and landing figures below come from ``make test TESTS=store_bank``, with the reader always
ready.

=================================================  ================================
Case                                               Measured
=================================================  ================================
16 one-beat results, back to back on one lane      16 beats in 19 cycles
16 one- and two-beat results on one lane           25 beats in 28 cycles
32-beat parent's result beside payload traffic     32 beats landed in 32 cycles
24 results of 32 beats on both lanes beside a      32 cycles from beat 0 in every
row reader of four chains                          packet
24 results of 32 beats read behind a write of one  32 cycles from beat 0 in every
beat per cycle, beside the same row reader         packet, all begun before the
                                                   write ended
12 results of 32 beats read behind a write of one  32 cycles from beat 0 in every
beat in two or three cycles, beside the row        packet, all read whole
reader
=================================================  ================================

The rates that the top level needs beside payload traffic are measured by ``make test
TESTS=store_rwrite_rate`` and ``make test TESTS=store_walker_rate``. In both, every stream with beats is
offered to the staging, so the bank is offered two payload beats in every cycle of the window, and the
payload slots are random. The result write-back test offers six results of 32 beats back to back, one beat per
cycle, as the write-back queue does, and counts the cycles from the first beat taken to the last. Its target
is one beat per cycle. The walker test frees four results of 32 beats and one entry of four chains, with the
requests taken as soon as the walker is ready, and counts the cycles from the first slot freed to the last.
Its target is one slot per cycle, the rate at which the tree reads operands from one bank. Each test fails
below its target. The figures before were measured with the same tests on the design before the result
write buffer and the walk of section 7.4.

=====================================  ======================  ======================  ===============
Case                                   Before                  Measured                Payload written
=====================================  ======================  ======================  ===============
Result write-back beside payload       192 beats, 291 cycles   192 beats, 192 cycles   1.16 per cycle
Result write-back, no payload          192 beats, 192 cycles   192 beats, 192 cycles   none
Walker beside payload                  144 slots, 383 cycles   144 slots, 144 cycles   1.28 per cycle
Walker, no payload                     168 slots, 364 cycles   168 slots, 168 cycles   none
=====================================  ======================  ======================  ===============

From the first request to the last done, the walk takes 153 cycles beside payload and 177 without (393 and
373 before). The result writes and the walk take a quarter in every cycle of their windows, so the payload lanes
wrote 1.16 and 1.28 beats per cycle there, against 1.44 and 1.57 before. Over seeds 1 to 16, run on the
same tests, every result write-back run took its 192 beats in 192 cycles beside 1.16 to 1.35 payload beats per
cycle, and 15 walker runs freed one slot per cycle while one freed 132 slots in 135 cycles, where the entry's
chains of one slot waited for their lookups. The walker runs wrote 1.21 to 1.34 payload beats per cycle.

The bank's synthesis is given in section 11.2. The crossbar is built from one block per bank
(``kin_xbar_bank``), which holds the grants, the column multiplexers, the staging and the result staging of
that bank. The column and result multiplexers are one AND-OR module (``kin_xbar_select``). The slang front end
of the flow elaborates one module per instance, so synthesis maps the eight blocks one by one, each about an
eighth of the flat crossbar, and a bank number given as a port would not make them one module. The bank number
is therefore a parameter, which lets synthesis fold the bank compare. The paths expected to be longest in the
crossbar are listed below, with the logic on each.

=====================================================  =====================================================
Path                                                   Logic on the path
=====================================================  =====================================================
Port beat to ``o_wr_ready`` in the crossbar            Bank compare, two thermometer prefix counts under a
                                                       registered priority mask, the room mask and the grant,
                                                       all between port registers
Grant to staging RAM or head                           One 16-input AND-OR multiplexer per column, ending at
                                                       the RAM input or the head flops
Link RAM output to the next quarter access             Only the address and the enable of the reserved
                                                       quarter depend on it (chain readers and the landing)
Head beats to the payload lanes                        The head is read by an 8-way multiplexer on a
                                                       registered position
=====================================================  =====================================================

A beat whose preferred quarter has no free slot takes a slot of the next quarter with one, since both slot
offers search every quarter's pool from the preferred one. ``make test TESTS=store_last_slots`` fills a bank,
frees slots of one quarter only, and sends charged chains of 2 to 12 beats, several chains at once and chains
beside the walker and the row reader. Every beat lands and reads back (249 fallbacks to another quarter).
``make test TESTS=store_xbar_reset`` resets the crossbar six times in mid-traffic and checks that no stream is
taken in reset and that a beat offered in the first cycle after reset is taken in that cycle. The reset input
gates only the grant outputs of each block, with one gate, so it stays out of the ranks, and
``store_xbar_reset_cone`` checks that the blocks still form grants in reset.

7.6 Staging macros
------------------

The payload staging holds the most macros of the store. Their size below is taken from the macro LEFs of the
ASAP7 platform. For comparison, the data and link macros of one bank take 46,092 um2.

The shapes of staging that were considered are listed below, each with the acceptance measured on the random
bank workload of section 7.5 (seed 63). The first is the staging as built.

========================  ======  =================  ===============  ======  ==========  ========  ==============================================
Staging of one bank       Grants  Macro              Macro size (um)  Macros  Area (um2)  Accepted  Measured by
========================  ======  =================  ===============  ======  ==========  ========  ==============================================
Four columns of 32 beats  3       fakeregfile_32x46  6.08 x 16.80     96      9,806       98.6%     ``make test TESTS=store_traffic``
Two columns of 64 beats   2       fakeregfile_64x64  8.36 x 28.00     34      7,959       88.7%     ``make test TESTS=store_traffic_two_columns``
========================  ======  =================  ===============  ======  ==========  ========  ==============================================

The eight banks hold 768 staging macros with an area of 78,447 um2. A staged beat is 1,065 bits wide, which
takes 24 macros of 46 bits or 17 of 64 bits in each column. The deeper and narrower staging saves 19% of the
area, but it accepts 88.7% of beats, below the 95% floor, and its staging never held more than 91 beats. The
grants per cycle set the limit, not the capacity. Three grants need three columns written in one cycle, the
column count is a power of two, and 32 beats is the shallowest register-file macro, so the staging keeps four
columns of 32 beats. No area budget holds the staging yet.

8. Reduction
============

The scheduler registers candidates and withdrawals and writes each chunk's descriptor into one of two 8,192 x
47-bit RAMs, one per candidate lane. Candidate lane k carries only entries whose bit 0 is k, so the entry names
the copy to read. A descriptor word holds the chunk's count, beats, children, opcode, type, result bank, root
flag and sequence bits 15 to 3. A candidate waits in a pending pool of 72 slots until none of the landing
registers it named at arrival still names it. The pool compares the ports' landing registers as they arrive
with their values of the previous cycle, so a register that clears leaves every mask in that cycle, and it
drains two slots per cycle, the lowest and the highest that are done. Ready chunks are marked in an 8,192-bit
array and issued through a two-level round-robin over 32 blocks of 32 groups. The oldest ready chunk of a group
is chosen by sequence bit 3 together with the entry index.

The ready array is built as 32 slices (``kin_sched_slice``), one per block of the arbiter. A slice holds the
ready bits and sequence bit 3 of its 256 entries, the summary of each of its groups for the arbiter and the
registered flag that express issue reads. The entry of each set, clear and sequence write is decoded inside
every slice against the slice index, which is a port, so that all 32 slices are the same module. The granted
group's ready and sequence bits are read from the slices in the cycle of the take and registered with the
sets, clears and writes of that cycle applied. These registers follow the granted group between takes, so
they always equal the array's bits of that group (``a_group_mirror``), and the pick of the next cycle starts
from flops instead of from two levels of 32-way multiplexers. No cycle is added.

A chunk that drains while the ready array is empty and no grant is in flight is issued at once (express
issue): it skips the array and the arbiter. The array is known to be empty from 32 registered block flags
together with the absence of any drain in the cycle before. Fairness is unaffected, because no other chunk is
ready. The pending pool shows its lane 0 drain a cycle before the drain register, and the descriptor of that
entry is read then whenever no pick uses the read port. An express pick whose descriptor was read this way
goes to the issue queue in the cycle of the pick, and any other pick reads its descriptor in its own cycle and
is queued in the next.

When a chunk is pushed to the issue queue, the scheduler also hands the replicator a prepared job (entry,
sequence, count, beats, opcode, type, root flag and result bank), described in section 9.

The sequencer sends the row requests of a chunk to its banks, aligns the returned beats in FIFOs of 4 beats
per bank, and passes one row of one beat per cycle to the datapath. A row beat that finds its FIFO empty and
the row complete goes to the datapath in the cycle it arrives. Only a beat that the FIFO takes is offered to
it, because the bank holds a refused beat. For groups of 9 to 32 children the rows of
a beat are passed in consecutive cycles, their binary32 partials are held in the partial buffer, and the
combiner reduces them. Result beats are written back through a 20-deep queue, one per cycle.

The write-back queue (``kin_seq_queue``) keeps up to 20 beats of 1,056 bits in a RAM of 32 words behind the
project's wrapper, which builds it from 23 register-file macros of 32 x 46 bits. The depth is a power of two
so that the pointers wrap on their own and stay within the RAM before reset. The RAM reads in the cycle after
its address, so the head of the queue is a stage of two beats in flops that is refilled from the RAM ahead of
the banks. A beat goes straight to the head while the RAM is empty and the head has room, and it passes to its
bank in the cycle it arrives when the queue is empty and the bank is ready, as with the flop FIFO it replaced.
In a random test of 40,000 cycles, run against that FIFO on the RAM's model and again on the macro tiles,
the queue showed the same handshake, count and data in every cycle (``make test TESTS="reduce_queue
reduce_queue_macros"``, unit).

The datapath has a latency of 12 cycles: unpack 1, three tree levels of 3 stages, and pack 2. The combiner adds
9. Both are constants of ``kin_reduce_pkg`` (``DP_LATENCY`` and ``COMB_LATENCY``), from which the sequencer
takes them. A lane operator's stages are classify and compare, then align, add and count leading zeros, then
normalise and round.

Each lane operator is built for the types that can reach its lane, as listed below. In the first tree level
an operand is one widened element, so fraction bits below the widest type carried are not built. Sums of
FP16 and FP8 elements are multiples of 2^-24 below 2^21 in magnitude, so an operator that carries FP8 alone
has no subnormal clamp and no overflow check. The operators are checked one level of the tree or combiner at a
time by ``kin_lane_check``, which asserts that every operand lies within its lane's types and checks every
result against its operands.

=========================  ======================  ==============================================
Lanes                      Types                   Left out
=========================  ======================  ==============================================
Tree lanes 0 to 31         every type              nothing
Tree lanes 32 to 63        BF16, FP16, E4M3, E5M2  INT32 order and sum, adder bits above 28
Tree lanes 64 to 127       E4M3, E5M2              as above, and the subnormal clamp and overflow
Combiner columns 0 to 31   every type              nothing
Combiner columns 32 to 63  BF16, FP16, E4M3, E5M2  INT32 order and sum, adder bits above 28
=========================  ======================  ==============================================

The stage count was chosen from the four-stage operator that every lane carried before, synthesized with
``make synth SYN_TOP=kin_lane_op SYN_FILELIST=rtl/kin_top.f`` at the slow corner and 480 MHz, before
placement, with data pins timed only. Its figures and the worst path into each stage register of its
floorplan database are given below. The input pins carry the SDC's input delay of 625 ps, which the table
leaves out of the classify stage.

======================================  ========  ===========  ===========  ======
Lane operator, four stages              Cells     Area (um2)   Slack (ps)   Stages
======================================  ========  ===========  ===========  ======
Every type, as built before             2,393     305.9        +649         4
======================================  ========  ===========  ===========  ======

==========================  ===========
Stage                       Path (ps)
==========================  ===========
Classify and compare        750
Align                       505
Add, count leading zeros    870
Normalise and round         890
==========================  ===========

Each path includes about 55 ps of clock to output. The required time is 2,025 ps after the clock
uncertainty and setup. Joining align with add gives a stage of about 1,320 ps, so three stages fit, and
that cut is the one used. Two stages, classify with align (about 1,200 ps plus the input delay) and add
with round (about 1,700 ps), were estimated in the same way and not synthesized.

The stages of the control path are listed below, counted from the cycle c in which a port clears the last
landing register of a chunk. A chunk that goes through the ready array reaches the sequencer in c+5, three
cycles after an express pick, or a cycle or two later when the arbiter changes block.

=====  =====================================================================
Cycle  Step
=====  =====================================================================
c      Landing register seen clear and removed from the pending masks
c+1    Pending slot done and drained, descriptor read
c+2    Express pick, chunk at the sequencer, row requests at the banks
c+3    Prepared job at the replicator
=====  =====================================================================

The write-back registers result-start, so it reaches the tracker and the replicator one cycle after beat 0 is
written.

8.1 Latency path
----------------

The unloaded latency is counted from the cycle L in which the last beat of the last contribution is taken on
its port to the cycle in which the first result beat is taken on an egress port. The first result beat is the
header of the result packet, which waits in the replicator until the bank offers result beat 0 (section 9).
``make test TESTS=top_latency`` measures it for 1 to 8 children (FP32 sum at the root) in two sets of cases,
and prints the cycle of each step of the path. In the first set the other children are sent 200 cycles before
the last, for chunks of 1, 2, 8 and 32 beats, and the cases took 39 or 40 cycles. In the second set the n
contributions are sent in the same cycles on n ports, for chunks of 1 and 32 beats. Their headers share a
tracker lane, which selects one of them per cycle, so the last decision comes n - 1 cycles after the first,
and the cases took 39 to 47 cycles. Every chunk was issued by express issue.

No forced sweep falls among the headers of a lane that arrive together, because an owed sweep yields to
waiting headers until the next interval begins (section 6). ``make test TESTS=top_latency_phases`` repeats
the second set at 16 consecutive offsets of the last beat from the engine's enable, so every phase of the
sweep interval is met. Its 256 cases took 39 to 47 cycles, and eight children took 46 cycles with one beat
and 47 with 32 at every offset, against the target of at most 48. A case of one beat takes one cycle more at
2 of the 16 offsets when it has fewer than eight children.

The steps are listed below for a chunk of one beat and a chunk of 32 beats of a single late child, each as the
cycle relative to L in which it was seen. A step named by its first beat refers to the earliest beat of the
chunk. From the last beat written onward the path does not depend on the chunk size or the child count up to
the result read, because the beats that wait at the port's FIFO head for the landing decision stay queued
until the packet ends.

=========================================================  ========  =========
Step                                                       One beat  32 beats
=========================================================  ========  =========
Header request taken by admission                          L         L-31
Decision at the port                                       L+8       L-23
Landing register set, first payload beat taken             L+9       L-22
Candidate to the scheduler                                 L+11      L-20
Bank reports the last beat written, register shown clear   L+13      L+13
Pending slot drained, express pick                         L+15      L+15
Chunk at the sequencer, row requests                       L+15      L+15
First row beat from the banks, pass into the datapath      L+21      L+21
Result beat 0 written into the bank                        L+33      L+33
Result-start at the tracker and the replicator             L+34      L+34
Prepared job loaded into the read stage                    L+34      L+34
Result read request taken by the bank                      L+35      L+35
Header pushed to the egress port with result beat 0        L+38      L+39
First result beat taken on the egress port                 L+39      L+40
Tracker's job at the replicator                            L+45      L+45
=========================================================  ========  =========

The bank reports a packet with no credit landed as its commit record leaves the queue (section 7.3), and the
event passes to the crossbar in the same cycle unless an older one waits. The descriptor of a lane 0 drain is
read in the drain cycle, so an express pick is queued for the sequencer in its own cycle (section 8). From the
read request the header waits for result beat 0, which the bank offers 2 cycles after the request when its
head table is free. A read of a result still being written starts once four beats are written in consecutive cycles (section 7.4),
so a 32-beat result's header leaves a cycle later than a one-beat result's, whose single beat is written at
L+33.

9. Egress
=========

Each replicator lane holds a queue of 8 jobs. A started job has its context looked up and waits in a FIFO of
3 jobs for the read stage. The read stage issues the job's result reads, one per round of a multicast, and
moves the job into the emit FIFO, from whose head the emit stage forms the header of each round and sends the
round's beats. The emit FIFO holds up to 6 jobs that read and 4 more places that only header-only jobs
(acknowledgements and notices) can fill. The lane keeps the group and entry of every started job until it
ends in a table of 16 places, one more than the lookup, the started FIFO and the emit FIFO hold together, so
the table never holds a job back. A multicast round moves only when every port of the round has room. Each
egress port has a FIFO of 2 beats per virtual channel and an 8-bit credit counter per channel. A beat pushed
into an empty FIFO can be sent in the same cycle, and is then not written.

The port loads its output register from one virtual channel per cycle. From the load of a result packet's
header to the load of its last beat, the result channel is loaded whenever it has a beat and a credit, and the
contribution channel only in the other cycles, because a contribution beat inside a round's packet would stop
the round on all of its ports. The packet's open flag is the register per channel that also drops the rest of
a packet cut by a link drop. Between result packets the channels alternate, and a waiting contribution takes
the beat that follows a result packet's last beat. The port asserts the rule on the packet as it is seen on
the bus (``a_result_keeps_port``).

That beat leaves the next round's header in the port's result FIFO, which then stays one beat behind the lane
for the whole round. A second contribution beat at the end of the round would fill the FIFO one cycle into the
following round and stop the lane inside the packets of that round's other ports. The port's result ready for
a header with payload is therefore the FIFO's empty flag, and for every other beat, a notice included, its
not-full flag. The lane holds the following round's header for one cycle while the FIFO drains, and the round
then runs without a gap. The ready is decoded from the lane's output register and the FIFO's count, so that no
path runs through the push. The port asserts the rule (``a_header_behind_empty``).

``make synth SYN_TOP=kin_egress_port`` gives the port a worst setup slack of 631 ps at 480 MHz. In the whole
block the header flag of the result lane's output register reaches all eight ports, and their result readies
return into the lane's take. ``make synth SYN_TOP=kin_egress SYN_CROSS="g_port*.port_ready?1?"`` gives the
worst path through those readies 667 ps of slack, from a port's result FIFO count to the lane's result-beat
ready into the bank (21 levels, 12 of them buffers). The worst path of the block has 168 ps of slack and runs
from the job input into the emit FIFO of lane 0.

``make test TESTS=egress_result_hold`` (unit) sends 48 multicasts of 4 to 16 beats, each to a port that is
sending a 32-beat send-up and to at least one other port, and then 48 runs of 4 such multicasts back to back.
It fails on an idle cycle or a contribution beat inside any result packet, and on more idle cycles between
rounds on any port than the send-up beats sent between them. In the 192 back-to-back rounds the send-up sent
144 beats between rounds.

The emit stage loads a round's header into the lane's output register and holds it there until the bank
offers the round's first result beat. The header is pushed to the ports in the cycle that beat is loaded
behind it, and the beats follow at one per cycle while the bank keeps up. The push is decided from the bank's
early flag of the cycle before (section 7.4), which the lane registers, because the bank's valid must not
reach the port FIFOs in the same cycle. No beat is taken from the bank while a header waits, so the flag
still holds when it is used. Acknowledgements and notices read nothing and are pushed at once. For a job
accepted in cycle t the context lookup starts at t+1, the read request leaves at t+5, beat 0 is offered at
t+8 with the bank's head table free, and the header is on the bus at t+9 when the port holds a credit.

A result of more than eight children is written by the partial combiner slower than one beat per cycle, so
its reads are whole reads, which the bank starts only once the last beat is written (section 7.4). The
first round's header then waits in the output register for the whole write. The lane marks a read as whole
from the group's child count in the context. A result of up to eight children is read while it is written,
once it is paced, and otherwise whole (section 7.4).

``make test TESTS=top_result_length`` sends one chunk at a time to an idle engine with every transmit port
ready and 64 credits per channel. The longest result packet on any port, from header to last beat, is
listed below in cycles.

=============  =====  =====  =====  ======
Children       B = 1  B = 2  B = 8  B = 32
=============  =====  =====  =====  ======
1, 3, 8        2      3      9      33
9, 16, 32      2      3      9      33
=============  =====  =====  =====  ======

Every round therefore takes B + 1 cycles on an idle engine. The same test then runs sixteen eight-child
groups at full rate with acknowledging hosts for 6,000 cycles and reports the packets above B + 1, which
``make test TESTS=top_result_length_checked`` fails on. ``make test TESTS=top_result_length_load`` runs four
root groups of 8, 3, 16 and 32 children on random ports with every transmit port ready. The figures of both
are in the project overview (Khoper-INA, Measured results). ``make test TESTS=egress_round_length`` (unit)
sends results of 1, 2, 8 and 32 beats as multicasts to 8 and 20 children, send-ups, resends, replays and
prepared jobs, one at a time and back to back, with the 20-child results still being written when their jobs
arrive, and fails on any packet longer than B + 1 cycles.

When jobs wait, the reads of a job are issued while the jobs ahead of it in the emit FIFO are still being sent,
so the next header follows the last beat of a round and the job's first result beat is back before its header
has left. The shortest rounds set the depth of the emit FIFO. A run of one-beat results takes two cycles per
job, and six jobs cover a read latency of up to 8 cycles from the request taken by the bank to beat 0 offered,
against 2 cycles in the bank's read lane when its head table is free. ``make test TESTS=egress_back_to_back``
(unit) sends 400 eight-child jobs and 120 jobs of 9 to 32 children back to back, with chunks of 1 to 32 beats
and runs of one-beat chunks, at read latencies of 5 and 8 cycles, as with a busy head table. After the first
job no port and no cycle of the result lane is idle. The test lets a bank take 8 requests ahead of its reads,
as the read lane does with 4 requests queued and 4 looked up. While the head table holds the lookups back the
lane takes only 4, and a read latency of 8 cycles can then leave idle cycles inside packets.

9.1 Retry notices
-----------------

A retry notice is a job of the result lane (``JOB_RETRY``) that reads nothing. The read stage passes it to the
emit FIFO with no read, and the emit stage forms its one header beat with kind 3, count zero and ``tlast``, for
child ``c`` on port ``c mod 8`` with ``ext_port = child_port[c]``. The notice ends when its header is loaded into
the lane's output register, and its done follows one cycle later, so it holds its half-free place until then.
With no credit on the port, the port FIFO of 2 beats and the lane's output register hold three headers, so
three notices are done and the lane waits behind the fourth. With ``tready`` low the port's output register
holds a fourth header. The lane asserts that a notice takes one port and one beat (``a_notice_one_port``).

A notice takes one cycle of the lane, where a one-beat result takes two. A FIFO of 2 started jobs would supply
one job per two cycles through the two-cycle context lookup, so a run of notices would leave the lane idle and
draw down the lead of the result reads behind it. With 3 jobs the lookup keeps up. The lead of the reads is
the sending time of the jobs ahead in the emit FIFO, and a notice there, worth one cycle, would stand in the
place of a result worth two or more. The emit FIFO therefore counts only reading jobs against its 6, and a
notice takes one of the 4 places beyond them. ``egress_back_to_back`` puts a notice after about 30 percent of
200 back-to-back eight-child results at a read latency of 5 cycles, and ``egress_notice_slow_read`` does the
same at 8 cycles. In both the result lane shows no idle cycle, so each notice costs its own beat slot and no
more
(``make test TESTS="egress_back_to_back egress_notice_slow_read"``). With an emit FIFO of 6 jobs of either
kind and a table of 8 started jobs, the 8-cycle case left 17 idle lane cycles inside packets for 56 notices.
A trial with this emit FIFO and a table of 8 left 6, because the table then held back the jobs that
would fill the FIFO. ``egress_unit`` and ``egress_random`` send notices between multicasts and replays,
under a port without credit and a port with ``tready`` low, and check that every notice is done exactly one
cycle after its header is formed.

9.2 Prepared jobs
-----------------

The job that sends a freshly reduced chunk (the multicast at the root, the partial up elsewhere) is prepared
when the chunk issues and armed when result beat 0 is written, so its header does not wait for the tracker.
Each lane keeps 4 prepared jobs. The scheduler's prepared job goes to lane 1 at the root and to lane 0
elsewhere. It takes a free slot, or is dropped when all 4 are taken, and the tracker's job then runs the
ordinary way. The slot's context lookup shares the lane's lookup port behind the queue head. A slot whose
context is not active, or whose root flag differs from the job's, is freed. Otherwise the slot holds the whole
job with the context's epoch, which is the epoch that the tracker captured for the chunk, because the epoch
changes only by an abort, and an abort writes the context as closing before it cancels jobs.

The write-back's result-start, which also goes to the tracker, arms the slot with the same entry. An armed job
goes to the read and emit stages ahead of the queue's started jobs, so the header is taken on the egress port 5
cycles after result-start arrives (6 after beat 0 is written) when the port holds a credit and the bank's head
table is free, and never before beat 0 is written. The tracker handles the same result-start a few cycles later and sends its own job, which
can wait in the tracker's job queue for as long as the ports stall. The job is matched to the slot by entry
and sequence. When the slot already holds its context, the job is absorbed: it is accepted but never queued,
and its done is given when the prepared job's last beat leaves, or at once if that has happened. A send-up
slot whose emission ends before the tracker's job arrives shows its entry and sequence to the tracker as
served, in every cycle until the job is absorbed, because a short result can end before the tracker's job is
even queued. When the
slot still waits for its context (the lookup port is shared and can be busy), the slot is dropped and the
tracker's job is queued as an ordinary job. A job is therefore never absorbed by a slot that its context
lookup could still free without a done. A tracker job of another kind, entry or sequence is queued as
before. A slot can still wait for the tracker's job of an entry's earlier result when the entry's next chunk
issues, which ``a_result_once`` allows.

A cancel by entry spares multicasts, send-ups and acknowledgements up in the tracker's job queue, in the
replicator's queue and in the slots, so a slot whose entry completes or is released before its tracker job
arrives still absorbs that job. A child acknowledges a result, and sends the chunk that releases it, only once
it holds the result, so a multicast or send-up spared in the tracker's job queue has already been sent by its
prepared job. The tracker marks such a job as spared and passes the mark to the replicator with the job, and
the result free of the entry does not wait for it. Behind jobs for stalled ports it can stay queued for
thousands of cycles, and the result's slots, its place in the result free queue and the entry's next chunk
would wait with it. A spared job that finds no prepared job to absorb it, which only a child that breaks
those rules can cause, enters the lane's queue cancelled and leaves with its done, unread.
``track_free_spared`` completes a root entry by its acknowledgements while its multicast waits behind eight
others with the replicator taking nothing, and requires the result free within 200 cycles and the multicast
marked as spared when it is taken.

A queued send-up can carry both marks. The served mark takes it out of the upward query and the spared mark
out of the entry query of the result free, and neither mark changes the group query. Once handed over, a job
counts as a reader of its entry until its done, whatever its marks, so the prepared job that absorbs it is
covered until its last beat leaves. A job handed over in the cycle of its entry's cancel takes the spared
mark along. Unmarked, it would send its result a second time where it found no prepared job (children that
break the rules above). Its record would keep the slots from being freed under that read, but the children
would receive the result twice. ``track_spare_handover`` has the replicator take a held multicast in exactly the cycle of the cancel of
the entry whose multicast waits at the head, and requires that multicast marked as spared.

A group cancel that matches a slot acts by the slot's state, as listed
below. A group cancel always follows every job that the tracker produced for the group before it, and the
tracker produces no job for a result-start seen while the group is aborting, so an armed job not yet
absorbed at the cancel will never be claimed.

========================  ===============================================================================
Slot state at the cancel  Action
========================  ===============================================================================
Waiting for the context   Freed when the context arrives, also when its lookup is taken in the cancel cycle
Held, not armed           Freed, nothing is sent
Armed, not started        Freed and nothing is sent, with a done when the tracker's job was absorbed
Running or ended          Unaffected when absorbed. Otherwise its packets are finished, with the epoch
                          captured for the result, a tracker job arriving in the next cycle is still
                          absorbed, and the slot is freed with a done only if that job came
========================  ===============================================================================

A busy query matches every slot in use. The unit tests ``egress_unit`` and ``egress_random`` drive prepared
jobs with the tracker's job arriving 0 to 25 cycles after the arm or after the packets ended, with an abort
before the arm, with an abort after the header left, with the arm before the context lookup returns, with the
tracker's job before the lookup returns, and with the lookup returning the group closing. The slot asserts
that any free of a slot holding an absorbed job gives its done (``a_free_owes_done``). ``egress_prepared_late``
cancels the entry of an armed multicast after its last packet, or while port 0 holds its first packet, and
only then sends the tracker's job, which must be absorbed so that each child receives the result once.
``egress_ack_up_cancel`` cancels the entries of acknowledgements up and send-ups that wait in the lane's queue
behind a stalled port, and of an acknowledgement up pushed in the cancel cycle, and requires each to be sent.

The tracker's job queue marks its jobs at the edge after a cancel, so a job loaded into its output register in
the cancel cycle reaches the lane one cycle after the cancel. A running or ended slot that a group cancel finds
not yet absorbed therefore still absorbs its tracker job in the next cycle, as listed above. An ended slot
waits that cycle before it is freed, because a job that finds no slot is queued and would send its packet a
second time. ``egress_cancel_handover`` sends the tracker's job one cycle after its group's cancel, for
send-ups and multicasts that have sent their header or their whole packet, and requires one packet and one
done for each.

9.3 Served report timing
------------------------

The four send-up slots show their state side by side, each with a valid bit, an entry and a sequence taken
from the slot registers alone, because the absorb check depends on the tracker's job input. A slot is shown
from the cycle after its emission ends until its job is absorbed, and a slot that absorbs its job after the
end stays shown until its done is taken. The tracker's upward job queue compares every shown slot with the
two pushes of the cycle, its 16 queued jobs and its 16 records of jobs handed over, and marks the send-up of
the same entry and sequence at the next edge. No slot waits for a turn, so the delay is bounded whatever the
number of ended slots and wherever the job waits. The timing at the tracker is listed below for a parent that
answers in the cycle its last beat is taken, which the interface allows.

=====  ===========================================================================================
Cycle  Event
=====  ===========================================================================================
E      Emission ends in the lane (last beat into the lane's output register)
E+1    Slot shown as served at the tracker, header taken on the wire at the earliest, done of a
       send-up absorbed before E at the tracker
E+2    Send-up marked served and no longer counted by the upward query, last beat taken on the
       wire at the earliest, parent's result header taken on a receive port at the earliest
E+6    Parent's result at s3, where the upward query is read, at the earliest
=====  ===========================================================================================

The mark therefore takes effect 4 cycles before the earliest s3 of an answer. Every path by which the
tracker's send-up can be handed over relative to E is listed below, with the last cycle in which it can
still hold off a parent's result.

============================================  =================================================================
Where the send-up is at E+1                   Last cycle it counts
============================================  =================================================================
In the tracker lane, s5 to s7 or the lane's   Never for an answer of its entry and sequence, which the lane
job register                                  compares with the shown slots at s3 (below)
Pushed in E+1 or later                        Never, it is marked at its push
Queued                                        E+1, marked at the next edge
Handed over, not yet at the lane              E+1, its record is marked at the next edge
Absorbed after E, done owed                   E+1, its record is marked, and no done clears it while shown
Absorbed before E                             E+1, its done is given at the end and clears its record
Running from the lane's queue                 Until its done, because it still reads the partial
============================================  =================================================================

A result start can be held in selection behind urgent and owed sweeps and other internal operations, and its
send-up then reaches the job queue several cycles after its prepared job has ended. The lane compares the
entry and sequence of every operation at s3 with the shown slots. On a match it does not count an upward
job of the same entry, sequence and kind (send-up) in the lane's job register or the write stage, and it
registers the match so that at s4 it does not count one in s5 to s7 either. An upward job of another kind or
sequence still counts. The compares at s4 read registers only, so they run beside the stage hits.

The lane gives one done per cycle, the end of an emission first, so the done of a send-up absorbed before E
reaches the tracker at E+1. A done carries only the entry. The tracker never clears the record of a send-up
whose slot is shown, because that slot's done is taken in the cycle before the done reaches the tracker,
and among the other records of the entry it clears a marked one first. A record marked and no longer shown
has ended, so clearing it in place of another job's keeps that job counted a little longer, never less.
This happens only after a group cancel took the slot out of the view. ``a_done_matches`` asserts that every
done finds a record.

Resends and acknowledgements up are never prepared. A resend counts as a reader until its done, which the
lane gives in the cycle after its emission ends, so it holds off a parent's result only while it reads the
partial and for one cycle after. A marked send-up of the same entry whose done is still owed stays shown, so
the resend's done clears the resend's own record. A group cancel takes a slot that has not absorbed its job
out of the view in the next cycle, and a job marked in the cancel cycle leaves the queue cancelled without
returning its place twice.

``egress_served_timing`` sends one-beat send-ups on idle ports with the tracker's job 1 to 12 cycles after
the last beat, and requires every slot shown at least one cycle before its last beat on the wire and the
closest exactly one cycle before, so one more cycle of delay fails. The prepared step of ``egress_unit`` and
``egress_random`` applies the same check, and every egress test requires a slot shown no earlier than the
cycle its header is taken, and no done given while every job of its entry on the send-up lane is shown.
``track_served_handover`` shows a slot only in the cycle the tracker pushes its send-up, with the upward lane
held, and another only in the cycle after the replicator took its send-up, with the done held back 400
cycles. ``track_served_start`` holds a result start in selection behind sweeps that waiting headers left
owed, shows its slot from 5 cycles after the start, and has the parent answer 0 to 6 cycles after the
earliest last beat. ``track_served_resend`` runs a resend beside a send-up whose slot is shown and whose
done is held back 400 cycles. Every parent's result in these tests must be taken.

10. Control and status
======================

The AXI4-Lite slave holds one write and one read at a time. A write's address and data are taken in either
order and applied one cycle after both are held, and a read is answered two cycles after its address is
taken. The drop counters are 128 flop counters fed from registered events, and the error log is a 16-entry
shift register filled in lane order.

``CLAIM_TIME`` and ``RESEND_DELAY`` are 12-bit flop registers, written per byte lane, that drive
``o_claim_time`` to the slot allocator and ``o_resend_delay`` to chunk control. ``POOL_CHARGED[k]`` is formed
at the read as 1,024 less the allocator's ``avail[k]``, so it always agrees with ``POOL_AVAIL[k]``.
``csr_registers``, ``csr_random`` and ``csr_backpressure`` check the reset values of both registers on the bus
and on the outputs, every bit, every strobe pattern and the outputs after each write, and the read-only
response and value of ``POOL_CHARGED`` against ``avail`` of 0, 1,024 and random values.

11. Synthesis
=============

11.1 Flow
---------

The full-size engine is synthesized block by block. ``make synth`` alone runs every entry of ``SYN_BLOCKS``
in the Makefile, two at once (``SYN_JOBS``), each under a lock of its own, and fails when any of them
fails. The entries are the blocks of ``kin_top`` that hold logic (the ingress ports, the GCT, the slot
allocator, chunk control, the CSR and the egress block), the crossbar and the bank of ``kin_store``, the
scheduler, the sequencer and the datapath of ``kin_reduce``, and the wrappers of section 11.7. ``kin_top``,
``kin_ingress``, ``kin_store``, ``kin_reduce`` and ``kin_egress`` only connect their blocks, and the eight
banks are identical, so the entries hold every register and gate of the engine. The whole engine in one run
(``make synth SYN_TOP=kin_top``) stopped at the 5,400 s limit inside Yosys's memory passes on the previous
design, and was not run again.

Each block is synthesized on its own by ``make synth SYN_TOP=<block> SYN_NAME=<name>
SYN_FILELIST=rtl/kin_top.f``, which runs the synthesis step of the OpenROAD flow with ``syn/config.mk``
(slang front end, hierarchy kept) and then times the netlist with ``syn/time.tcl`` at the ASAP7 slow corner
(SS) and fast corner (FF), at 480 MHz (2,083 ps) with 50 ps of setup uncertainty. Before the timing, OpenROAD
buffers the nets whose fanout breaks the slew and capacitance limits, as placement would. Without this step a
register driving a few hundred pins reads as 1.7 ns, and the flow's floorplan step does not insert buffers.
The buffering is done without placement and often builds a chain of buffers where placement would build a
tree, so high-fanout nets read slower here than they will after placement. The reset input's net is buffered
by the same step, and reset is timed as an ordinary input with no false path.

``syn/summary.sh`` reads the Yosys cell count and area (from the top module of a hierarchical report or the
single module of a leaf) and the timing report, and prints the cells after buffering, the macros, the area,
the worst setup slack at each corner and the worst path with its logic levels. The target fails when either
report lacks its area, summary or worst path, when a value does not parse and when the setup slack at the
slow corner is negative. ``SYN_STAGES`` lists register groups by name pattern, and the worst path into each
group is printed as well. ``SYN_CROSS`` lists groups of nets by name pattern, and the worst path through each
group is printed with its ends and logic levels. The report holds the ten worst paths and the ten worst paths
from register to register, where RAM macros count as registers.

Runs wait for the machine's synthesis lock (``/tmp/kin_syn.lock``, ``SYN_LOCK`` in the Makefile), which the
flow and the timing step each take, so only one runs at a time. A run is
stopped when the processes of the flow together pass ``SYN_MEMORY`` (12,000 MB) or when it runs longer than
``SYN_SECONDS`` (5,400 s), and the flow uses ``SYN_CORES`` (3) threads. The memory limit is half of the 24 GB
machine, because other builds share it.

The slang front end elaborates one module per instance, so a block with many instances of one module maps
each instance on its own. ``SYN_KEEP`` takes the form of ``ELAB_KEEP`` (``MODULE:PARAMETER,...``). The
module is then read as a black box, and ``syn/keep.tcl``, run by the flow's canonicalize step, reads it once
for each set of parameter values found on its instances, keeps each of these modules in the hierarchy, and
points the instances at them. With ``SYN_KEEP=kin_lane_op:FORMATS,WIDENED,CUTS`` the full-width datapath
reads its 896 operators as six modules, one per kind, in 21 s.

The port budgets are set in ``syn/constraint.sdc``. An input arrives 30 percent into the cycle and an output
is needed 30 percent before its end, which covers clock-to-output, a few gates and the wire between blocks
whose outputs leave from registers. A path with more logic than that on both sides of a block boundary is
checked only when the two blocks are timed together, in the wrappers of section 11.7. The minimum delays,
checked for hold, are 50 ps on inputs and 0 ps on outputs. All four delays are taken from the clock at one of
the block's registers rather than at the clock port, because the neighbouring blocks' registers sit on the
same clock tree and their outputs cannot change before its insertion delay. While the clock is ideal, as in
synthesis, this adds nothing. The flow's limit on an inferred memory is raised to 8,192 bits, because the
bank keeps beat FIFOs of four 1,042-bit beats in flops.

11.2 Results
------------

The entries of ``make synth`` on the final design are listed below. Each was run by ``make synth`` (the
entry's ``synth-block-<name>`` target), two or three at once on the shared machine. The timing steps of the
datapath and the crossbar and the crossbar's netlist step were stopped by the kernel when the machine ran
out of memory and were run again from the same netlist. Cells are counted after buffering, and the slack is
the worst setup slack before placement at the slow (SS) and fast (FF) corners.

======================  =========  ======  ==========  =======  =======  =======  ================================
Entry                   Cells      Macros  Area (um2)  SS (ps)  FF (ps)  Failing  Worst path
======================  =========  ======  ==========  =======  =======  =======  ================================
kin_ingress             547,575    416     122,071     +415     +612     0        ``i_landed_tag`` to ``o_adm_valid``
kin_gct                 40,706     160     49,928      +807     +1,130   0        Context read row to a RAM write
kin_slot_alloc          285,999    384     142,529     -420     +612     1,215    ``share_r`` into the claims
kin_chunk_control       231,969    128     66,595      +3       +778     0        Tracker jobs into the discard count
kin_xbar                1,439,173  768     248,483     -96      +373     15       ``i_wr_beat`` to ``o_wr_ready``
kin_bank                233,449    56      85,433      +73      +460     0        ``rbuf_head_r`` into a lane's count
kin_scheduler           282,984    128     71,222      +262     +539     0        ``i_hold`` to ``o_issue``
kin_sequencer           954,928    23      122,033     +144     +508     0        ``i_dp_tag`` into a combiner operator
kin_datapath            2,408,868  0       291,366     +538     +1,147   0        Inside a level 2 operator
kin_egress              342,847    0       48,673      +162     +607     0        ``i_arm_entry`` to an emit FIFO
kin_csr                 51,599     0       6,812       +615     +699     0        Reset to ``o_axil_arready``
kin_bound_ingress_xbar  734,019    512     153,996     +168     +595     0        Crossbar stage into a port buffer
kin_bound_bank_egress   595,814    184     169,769     -341     +508     7        Walker to a landed ready output
======================  =========  ======  ==========  =======  =======  =======  ================================

The slot allocator's row and the wrapper's are from runs of the final design's RTL in other build folders,
and the bank's and chunk control's rows agree with a second run there. The crossbar fails on the path from a beat's bank field through
the bank compare and the ranks to a port's write ready, which starts 30 percent into the cycle and must end
30 percent before its end. In the engine that path starts at the ingress port's beat register, and the
wrapper of the eight ports with a crossbar bank block times it with 168 ps of slack. The other wrappers of
section 11.7 were not run on the final design.

The rows below are of earlier designs. Each row was measured by ``make synth SYN_TOP=<block> SYN_NAME=<name>
SYN_FILELIST=rtl/kin_top.f`` with the block of the row and the flags given in the notes, except the two
wrappers of section 11.7, which take ``SYN_FILELIST=syn/bound/bound.f``. Cells are counted after buffering,
and the area includes the macros. Slack is the worst setup slack at the slow (SS) and fast (FF) corners, and
the failing endpoints are those at the slow corner. The fast corner was added to ``syn/time.tcl`` after most
rows were measured, and a row without it (n/m) was not run again. The rows of ``kin_slot_alloc``,
``kin_tracker``, ``kin_rep_lane`` and ``kin_bound_alloc_track`` were measured on commit e30be22 with reset
timed (section 11.1) and ``SYN_MEMORY=6000 SYN_CORES=2``. The rows of ``kin_chunk_control``, ``kin_bank`` and
``kin_replicator`` were measured with the same options on the RTL of this revision, with the owed sweep of
section 6, the eight contribution landing registers of section 4 and the read lane of section 7.4. The row of
``kin_bank`` was measured again with the grant order of section 7.1 and the paced start of section 7.4. It
meets 480 MHz by 73 ps, on a path from the result buffer's head register through the quarter grant and a
lane's issue to that lane's output FIFO occupancy (48 levels, 9 of them buffers). The path from the result
read request input through the head table's row compare to the output ``o_landed_valid`` has 105 ps of
slack. The commit queue pops on the table's clear signal, which is its grant without
its own request, so the landed event does not wait for the commit's own request to pass the table's
arbitration. Without it the bank missed by 46 ps at that output alone, on a path from a walker register
through the credit merge, the commit's request and the arbitration (38 levels, 15 of them buffers). The row
of ``kin_xbar_bank`` was also measured with reset timed. The row of ``kin_bound_ingress_xbar`` was measured on
the RTL of commit 3fc7634 with the same options. The row of ``kin_scheduler`` was measured with reset timed
and ``SYN_CORES=2`` on the RTL of the early descriptor read of section 8. The row of
``kin_ingress_port`` is of the port with eight contribution landing registers (section 4), run with
``SYN_MEMORY=6000 SYN_CORES=2``. Every other row was measured with ``i_rst_n`` as a false path, on an earlier revision of its
block, and was not run again.

======================  =========  ======  ==========  =======  =======  =======  =====================================
Block                   Cells      Macros  Area (um2)  SS (ps)  FF (ps)  Failing  Notes
======================  =========  ======  ==========  =======  =======  =======  =====================================
kin_slot_alloc          285,999    384     142,529     -420     +612     1,215    Chunk charges, see 11.3
kin_chunk_control       215,446    128     64,356      +23      +778     0        See the text
kin_tracker             123,387    128     52,471      +71      +459     0        Part of chunk control
kin_replicator          99,184     0       13,354      +180     +611     0        Two lanes, part of ``kin_egress``
kin_rep_lane (0)        54,942     0       6,991       +227     +621     0        Contribution lane, ``LANE=0``
kin_rep_lane (1)        54,919     0       6,994       +252     +612     0        Result lane, ``SYN_FLAGS=-GLANE=1``
kin_ingress_port        67,867     52      15,273      +443     +620     0        Eight contribution landing registers
kin_ingress             508,597    416     118,342     +574     n/m      0        Eight ports, before the FIFO change
kin_lane_op (all)       2,828      0       342         +573     n/m      0        ``SYN_FLAGS=-GFORMATS=63``
kin_lane_op (narrow)    2,695      0       327         +534     n/m      0        ``SYN_FLAGS=-GFORMATS=30``
kin_lane_op (FP8)       2,567      0       309         +540     n/m      0        ``SYN_FLAGS=-GFORMATS=24``
kin_lane_op (narrow)    2,145      0       259         +481     n/m      0        Widened, ``-GFORMATS=30 -GWIDENED=1``
kin_lane_op (FP8)       1,668      0       205         +758     n/m      0        Widened, ``-GFORMATS=24 -GWIDENED=1``
kin_bank                233,449    56      85,433      +73      +460     0        Begun result lanes first, see 7.1
kin_xbar_bank           179,632    96      31,028      +98      +460     0        One bank's crossbar block, ``BANK=0``
kin_scheduler           252,448    128     67,690      +235     +521     0        Early descriptor read, see the text
kin_sequencer           956,200    23      122,245     +144     n/m      0        Write-back queue in macros
kin_datapath            598,573    0       72,679      +607     n/m      0        ``SYN_FLAGS=-GBEAT_W=256``, 32 lanes
kin_gct                 40,706     160     49,928      +807     n/m      0
kin_csr                 51,830     0       6,816       +877     n/m      0
kin_egress              342,975    0       48,680      +168     +612     0        Result channel keeps the port
kin_bound_ingress_xbar  731,630    512     153,271     +279     +993     0        Eight ports and one bank's block
kin_bound_alloc_track   494,298    512     206,013     -461     +518     1,139    Chunk charges, see 11.7
======================  =========  ======  ==========  =======  =======  =======  =====================================

The worst path of each block is listed below, with its cell levels after buffering and, in parentheses, the
buffers among them.

======================  =============================================  ==================================  ==========  ==========
Block                   Start                                          End                                 Slack (ps)  Levels
======================  =============================================  ==================================  ==========  ==========
kin_slot_alloc          ``share_r`` (share of the free count)          Claim valid bit (``u_claims``)      -420        62 (29)
kin_chunk_control       ``u_admission.resv_r`` (reserved places)       ``u_recovery`` discard count        +23         52 (18)
kin_tracker             ``u_free.slot_r`` (free entry list)            Output ``o_release_query_entry``    +71         32 (19)
kin_replicator          Input ``i_job``                                Lane 0 emit FIFO entry              +180        35 (18)
kin_rep_lane (0)        Input ``i_job``                                Emit FIFO entry                     +227        33 (16)
kin_rep_lane (1)        Input ``i_arm_entry``                          Emit FIFO entry                     +252        31 (15)
kin_ingress_port        Input ``i_landed_valid`` (landed event)        Output ``o_adm_valid`` (request)    +443        10 (3)
kin_ingress             Input ``i_rsp`` (decision, port 1)             Credit FIFO second output register  +574        25 (11)
kin_lane_op (all)       Input ``i_b``                                  Classify stage register             +573        21 (4)
kin_lane_op (narrow)    Input ``i_b``                                  Classify stage register             +534        21 (6)
kin_lane_op (FP8)       Input ``i_b``                                  Classify stage register             +540        22 (7)
kin_lane_op (narrow)    Input ``i_a``, widened                         Classify stage register             +481        24 (5)
kin_lane_op (FP8)       Input ``i_b``, widened                         Classify stage register             +758        16 (4)
kin_bank                ``rbuf_head_r`` (result buffer head)           Lane 0 output FIFO occupancy        +73         48 (9)
kin_xbar_bank           Input ``i_upper`` (rotating priority)          Output ``o_grant`` (stream ready)   +98         19 (8)
kin_scheduler           Input ``i_hold``                               Output ``o_issue``                  +235        17 (8)
kin_sequencer           Input ``i_dp_tag``                             Combiner operator, classify stage   +144        36 (14)
kin_datapath            Level 2 operator, classify stage register      Same operator, add stage register   +607        36 (15)
kin_gct                 Command copy's read row register               Context RAM write data, copy 0      +807        28 (15)
kin_csr                 Input ``i_error``                              Error log entry register            +877        13 (6)
kin_egress              Input ``i_job``                                Lane 0 emit FIFO entry              +168        34 (18)
======================  =============================================  ==================================  ==========  ==========

The bank failed by 1,189 ps at 5,049 endpoints before the changes of section 7.3. Its worst path ran from the
header of write beat 0 through the write, allocation and landing logic to ``o_land_pop``, and from register to
register it failed by 494 ps, from ``u_write.slot_valid_r`` through the allocation and landing logic to a
quarter data RAM address (74 levels, 41 of them buffers). The bank now decodes its beats from held registers,
makes its payload quarter writes from registers a cycle after the decision, and takes the landing's beats and
commits through registers, so no input reaches a quarter address or an output through the allocation. A first
run with payload writes that kept clear of the readers' planned quarters failed by 428 ps at 1,051 endpoints,
from a link RAM output through a result lane's plan and the payload decision to the free count. With the
decision on registered state only, the bank failed by 106 ps at 182 endpoints, all on paths from the held read
place, whose register drove the data multiplexers of both lanes, through the allocation to the free count and
the commit queue. With the data multiplexers selecting by a one-hot copy of the read place and the free count
formed for each outcome of the takes, it failed by 26 ps at 2 endpoints (the row of the table), two bits of
the free count, on a path from the row reader through its slot free and the count of the frees. A count formed
from its register for each net change of the cycle, -2 to +3, and only selected by the frees and takes failed
by 66 ps at 67 endpoints and was not kept.

The result write buffer and the walk of section 7.4 were then added, and six runs were made on the way to
the row of the table. The first failed by 135 ps at 197 endpoints, and the second, with the walker's credit
queue and the payload decision kept out of the buffered result's quarter, by 242 ps at 116 endpoints. Both
worst paths ran from the held read place through the beat decode, the allocation, the payload grant and the
slot take to the free count, a path that the result writes and the walker do not touch, so the same logic
moved by about 100 ps between runs. The decision was then shortened in four steps, each run once: the
steering fields selected by their own one-hot place (130 ps at 9 endpoints), the takes formed from the grants
apart from the lanes' decisions and each stream's next quarter kept in a register (60 ps at 12 endpoints), the
next quarter selected by a one-hot stream code and the takes met with the grants in the bank (4 ps at 20
endpoints, all in the commit queue, through the choice of the commit record on lane 0's decision), and the
commit record chosen without the grants. That run met 480 MHz by 98 ps with no failing endpoint, on a
path from a link RAM output through a result lane's plan into its occupancy count, in 583 s. The run of the
table adds the landed event raised at the commit pop and passed to the crossbar without a register (section
7.3). It meets 480 MHz by 51 ps on the path of the payload decision into the free count, which it does not
change, and the landed output, which then followed the head table's grant, had 53 ps of slack against its
output delay. It took 394 s.

One bank's block of the crossbar (``kin_xbar_bank``) meets by 98 ps, and by 460 ps at the fast corner, with its
ranks counted in thermometer codes and reset timed. Its worst path runs from the rotating priority input
through the ranks to a grant output. The reset input reaches the grant outputs through one gate, with 646 ps
of slack, and the registers with 1,236 ps. When the reset gated the requests instead, the block met by 94 ps
with reset as a false path, and timed as an input the reset reached the grants through the prefix counts and
ranks (21 levels, 11 of them buffers) with 46 ps of slack, as the block's worst path. In the engine that path
starts 30 percent into the cycle while the beats start from registers, so the gate was moved to the outputs.
Before the thermometer codes the block failed by 61 ps at 8 endpoints, all of them its grant
outputs, which become the ports' ``o_wr_ready``. That path ran from the bank field of a stream's beat through
the bank compare, the two saturating prefix counts, the rank and the room limit to the grant (22 levels, 10 of
them buffers), and it took both port budgets, 625 ps before and after. In that run the column multiplexers and
the staging met with at least 11 ps from the inputs and 600 ps from register to register. An earlier run of the
block with the bank number as a port failed by 105 ps at 14 endpoints, all from that port, which the crossbar
ties to a constant.

The sequencer, which contains the partial combiner's 192 operators, meets with 144 ps on a path from the tag
input into a combiner operator, and from register to register with 534 ps inside a combiner operator. Its
write-back queue is now held in 23 register-file macros, so the run keeps the flow's memory limit of section
11.1. It took 36 minutes and 4.0 GB. That run had a RAM of 20 words with pointers that wrapped at 20. The RAM
now has 32 words, in the same macros, and this revision of the queue was not synthesized again. The run before
the queue moved, with the queue in flops and ``SYNTH_MEMORY_MAX_BITS=32768``, gave 1,044,583 cells, 133,029
um2 and 92 ps.

The scheduler meets with 235 ps. Its worst path runs from the hold input through the express pick and the issue
queue's bypass to the issue output, which an express pick with its descriptor read early reaches in the cycle
of the pick. From register to register it meets by 443 ps, on the path from a ready bit into the granted
group's mask. The run took 1,100 s, 946 s of them in the flow at a peak of 3.2 GB. It was made before the early
push was made to honour a withdraw taken in the same cycle, which puts a compare of the withdraw input with the
drained entry on the same path to the issue output, and the block was not synthesized again after that. The
scheduler as first built, with the whole ready array in its top module, was stopped after 15 minutes in ABC on
that module (about 247,000 gates).

Chunk control, with the owed sweep of section 6 and ten landing registers per port (section 4), meets 480 MHz
by 23 ps with reset timed, and by 778 ps at the fast corner. The run took 568 s, 458 s of them in the flow at
a peak of 791 MB. The worst path runs from the reserved places of admission (``u_admission.resv_r``) to the
discard count of ``u_recovery``, 52 levels with 18 buffers among them.

The tracker alone meets by 71 ps, on a path from its free entry list (``u_free.slot_r``) to the release queue
query output, which has the output budget (32 levels, 19 of them buffers), and by 534 ps from register to
register. Inside chunk control that output drives the release queue's entry query, and the path was not
reported apart there. The run took 414 s, 339 s of them in the flow at a peak of 447 MB.

Before those changes, with reset as a false path, the block met 480 MHz by 93 ps, and by 790 ps at the fast
corner. That run took 1,079 s, 889 s of them in the flow at a peak of 773 MB. Its worst path runs from the
tracker's free entry list to the candidate output, which has the output budget, and the worst path between
registers runs from the contribution channel's job queue count through selection into the reservation counts
(95 ps).

On earlier revisions the block failed by 269 ps at 44 endpoints while its ingress ready was formed by selection in
the same cycle, with the ready arriving near 1,680 ps after about 1,000 ps of buffer chains on two high-fanout
admission nets. The ready now comes from the header places of section 6, and the occupancies of the result free
queue and the discard slots are kept in registers, so selection starts from registers. The reservation counts
add the takes of selection last, as a choice among sums formed earlier in the cycle. The run in the table
(``make synth SYN_TOP=kin_chunk_control SYN_NAME=kin_chunk_control SYN_FILELIST=rtl/kin_top.f``) includes
the release hold, the late-error priority, the candidate hold, the registered charge answer and the
registered job cancel, and met 480 MHz by 57 ps, with its worst path from the entries of the result free queue
through the candidate hold's check to the candidate output. The run in the table (1,308 s) adds the job places
and the release queue's entry query, which replaced the tracker's copy of the release queues, and meets 480 MHz
by 50 ps. Its worst path runs from the contribution channel's job queue count through selection into the
reservation counts. It was made before the sweep's check for a completion in flight and the completion fix-up
of the decided words, which have not been synthesized. A run of the same block before the charge
answer and the cancel were registered met 480 MHz by 32 ps, on a path from the upward job queue's place count
through selection into the reservation counts.

The ingress port registers its final event, and a parent's result keeps its landing register for one more
cycle, until that event is raised, so no path runs from ``i_landed_tag`` to ``o_final_entry``. The landed
event does reach ``o_landing`` through a tag compare and two gates, because a register is shown clear in the
event's cycle (section 4). That path was not reported apart. The row is the run with eight contribution
landing registers (``make synth SYN_TOP=kin_ingress_port SYN_NAME=ingress_port``, 136 s). Its worst path runs
from the landed event (``i_landed_valid``) through the tag compare of a waiting request to ``o_adm_valid``,
with 443 ps of slack, and from register to register the port has 798 ps to spare. The eight ports together (``kin_ingress``, 1,044 s and
2.6 GB) were run on an earlier revision. Their worst path runs from a decision into the second output register
of a port's contribution FIFO, and they have 885 ps from register to register.

The replicator lane gives its result-beat ready from its own state, without the bank's valid, and any cancel
holds the head of its job queue for a cycle, so that the cancel's entry compare no longer reaches the context
lookup output. The row is the run of the block with the result channel's port hold of section 9, made with
``SYN_MEMORY=6000 SYN_CORES=2``, which took 761 s. Its worst path runs from the job input through lane 0's
prepared jobs into the emit FIFO. Each port's result ready depends on the lane's output beat, and the lane's
take depends on the eight readies, so ``make synth SYN_TOP=kin_egress SYN_CROSS='g_port*.port_ready?1?'``
reports the worst path through those readies, from a port's result FIFO count to ``o_rbeat_ready``, with
667 ps of slack (21 levels, 12 of them buffers).

The replicator and its lane were run on their own on commit e30be22 with reset timed. The replicator with its two lanes meets by 229 ps, on a path from ``i_arm_entry`` through lane
1's prepared jobs (``u_prep``) into its emit FIFO (32 levels, 17 of them buffers), and by 697 ps from register
to register, from lane 1's emit FIFO into the state of its prepared jobs. The run took 330 s, 126 s of them in
the flow at a peak of 685 MB. A lane alone meets by 227 ps as the contribution lane, on a path from the job
input through its prepared jobs into the emit FIFO, and by 252 ps as the result lane (``SYN_FLAGS=-GLANE=1``),
from the arm entry into the emit FIFO. The two lane runs took 140 s and 114 s.

The context table's worst path runs from the command copy's read row register through the command's checks
into the write data of every copy. The register block's row is the same as on the earlier revision.

Commit 5e8f544 adds the report of a send-up that its prepared job has already sent (``o_served_valid`` from
the contribution lane's prepared jobs), which the tracker's job queues take so that the queued send-up stops
counting as a reader of the partial. Four blocks were run again on it with the options above, and the rows
of the table stay those of commit e30be22.

=================  =========  ==========  =======  =======  =======  ==========================================
Block              Cells      Area (um2)  SS (ps)  FF (ps)  Failing  Worst path
=================  =========  ==========  =======  =======  =======  ==========================================
kin_rep_lane (0)   56,044     7,094       +40      +589     0        ``i_job`` into ``u_prep.o_served_entry``
kin_replicator     106,682    13,858      -79      +588     29       ``i_job`` into lane 0 ``o_served_entry``
kin_tracker        127,622    52,834      +119     +469     0        Lane 1 ``hit_far_r`` to ``o_charge_valid``
kin_chunk_control  213,482    64,053      -134     +768     10       Lane 0 job queue count to ``issue_depth_r``
=================  =========  ==========  =======  =======  =======  ==========================================

The lane's new worst path runs from the job input through the prepared jobs into the served entry
register (37 levels, 16 of them buffers), and its ten worst paths all end in that register, with 295 ps
from register to register. In the replicator the same path, from the job input into lane 0's served entry
register, fails by 79 ps at 29 endpoints (42 levels, 20 of them buffers), and the worst path from register to
register, into lane 1's served entry register, has 254 ps. The job input is given the full input budget,
although in the engine it leaves the tracker's job queue from a register (``out_job_r``). The path was not
timed from that register, because neither a wrapper of the two blocks nor the engine was run.

Chunk control fails by 134 ps at 10 endpoints, the job room bits and the reservation counts of admission, all
on paths from the count of the tracker's job queue for lane 0 (57 levels, 16 of them buffers). Admission and the count register are the same as on commit e30be22, where the
same kind of path failed by 16 ps from the lane 1 queue's count, and the difference was not traced. The
tracker's free entry list path to the release query output, which the commit does not change, reads 122 ps
where it read 71 ps. The runs of the lane, tracker, chunk control and replicator took 464, 428, 460 and
256 s, the first with about six minutes and the second with about one minute of waiting for the synthesis
lock, and the flow peaked at 294, 671, 747 and 525 MB.

Admission then forms the issue hold from a limit of registers alone, compared with the late job queue
counts, and leaves the result starts popped in the cycle out of the issued depth, which is lower by those
pops for one cycle. With that change on top of the served send-up report, chunk control meets 480 MHz by
28 ps at the slow corner and 788 ps at the fast corner (212,924 cells, 64,074 um2), on a path from the count
of the tracker's job queue for lane 1 into a reservation count of admission (49 levels, 11 of them buffers).
The run took 457 s, 372 s of them in the flow at a peak of 771 MB. The same change alone on commit e30be22
gave 48 ps.

The served report is now chosen from the slot registers (section 9.3), and a sent slot keeps absorbing its
tracker job for one cycle after a group cancel (section 9.2). The replicator was measured with ``make synth
SYN_TOP=kin_replicator SYN_NAME=replicator SYN_FILELIST=rtl/kin_top.f SYN_MEMORY=6000 SYN_CORES=2`` on three
revisions, listed below.

=================  =========  ==========  =======  =======  =======  ==========================================
Revision           Cells      Area (um2)  SS (ps)  FF (ps)  Failing  Worst path
=================  =========  ==========  =======  =======  =======  ==========================================
d9f0c49            106,682    13,858      -79      +588     29       ``i_job`` into lane 0 ``o_served_entry``
f3d0da8 (report)   106,248    13,798      +228     +591     0        ``i_job`` into lane 1 emit FIFO
7a88b7e (grace)    106,018    13,789      +183     +597     0        ``i_job`` into lane 0 emit FIFO
=================  =========  ==========  =======  =======  =======  ==========================================

The first row repeats the figure of commit 5e8f544 above. With the report taken from registers, no served
register is among the worst paths of the report, and the worst path returns to the one that led before the
report was added, from the job input through the absorb check into the emit FIFO (32 levels, 16 of them
buffers). The grace term adds one gate to the absorb check, and the path then has 35 levels, 18 of them
buffers. The three runs took 373, 505 and 605 s, including the wait for the synthesis lock, and the flow
peaked at 407, 661 and 684 MB.

The tracker's job queue then gained the spared mark of a multicast or send-up that a cancel by entry finds
queued, and a served send-up gives its queue place back at its report. With both, and with the replicator
changes above, the tracker meets 480 MHz by 77 ps at the slow corner and 469 ps at the fast corner (128,347
cells, 52,826 um2), on a path from lane 0's ``hit_far_r`` to ``o_mark_take`` (32 levels, 16 of them
buffers), measured by ``make synth SYN_TOP=kin_tracker SYN_NAME=tracker SYN_FILELIST=rtl/kin_top.f
SYN_MEMORY=6000 SYN_CORES=2``. Chunk control meets by 26 ps at the slow corner and 788 ps at the fast corner
(213,291 cells, 64,121 um2), on a path between two reservation counts of admission (50 levels, 14 of them
buffers), measured by ``make synth SYN_TOP=kin_chunk_control SYN_NAME=chunk_control
SYN_FILELIST=rtl/kin_top.f SYN_MEMORY=6000 SYN_CORES=2``. The two runs took 446 and 672 s.

Commit d9f81e6 replaces the rotating served report with the view of all four send-up slots (section 9.3),
and the tracker's upward queue compares each slot with its pushes, queued jobs and records of jobs handed
over. The two blocks were measured again with the commands above, before placement, as listed below.

=================  =========  ==========  =======  =======  =======  ==========================================
Block              Cells      Area (um2)  SS (ps)  FF (ps)  Failing  Worst path
=================  =========  ==========  =======  =======  =======  ==========================================
kin_tracker        143,351    54,889      +80      +459     0        ``i_job_done_entry`` to lane 0 queue
                                                                     ``o_places``
kin_replicator     100,454    13,410      +196     +602     0        ``i_job`` into lane 0 emit FIFO
=================  =========  ==========  =======  =======  =======  ==========================================

The tracker has about 15,000 cells more than in the run above. The commit adds 136 compares of 29 bits, and a
sequence and a kind bit to each of the 16 records of jobs handed over. Its worst path now runs from the done
entry through the done match, which keeps a record cleared in the cycle from being marked, and the count
of new marks into the place count (31 levels, 10 of them buffers). The replicator loses the report's
rotation and registers, and its worst path is the job input through the absorb check into the emit FIFO
(33 levels, 17 of them buffers), as before. The runs took 524 and 808 s, the second mostly waiting for the
synthesis lock, and the flow peaked at 624 and 307 MB. Chunk control, which holds the tracker, and the
engine were not synthesized on this revision.

The served view then stays shown until the done of a slot that absorbed its job after the end, the tracker
never clears the record of a shown slot on a done, and the tracker lane compares each operation at s3 with
the shown slots (section 9.3). The tracker meets 480 MHz by 114 ps at the slow corner and 501 ps at the
fast corner before placement (144,103 cells, 55,001 um2), measured by ``make synth SYN_TOP=kin_tracker
SYN_NAME=tracker SYN_FILELIST=rtl/kin_top.f SYN_MEMORY=6000 SYN_CORES=2``. The done match no longer feeds
the count of new marks, and the worst path now runs from lane 0's ``hit_last_r`` through the s4 decision to
``o_extra_take`` (33 levels, 17 of them buffers). The run took 598 s and the flow peaked at 712 MB. The
replicator, chunk control and the engine were not synthesized on this revision.

11.3 Slot allocator
-------------------

The slot allocator decides a chunk charge in all eight banks in one cycle, with lane 1 decided twice beside
lane 0. Four choices keep arithmetic off the path from one decision to the next.

* The account fields are one bit wider than an account, 12 bits, so the account less the reservation is the
  field sum modulo 4,096 read as signed. Stage 1 forms it as one sum of the four RAM fields and an offset from
  registers, with no second carry chain after the modular account.
* Every test of stage 2 is one sum of registers and of the account variants selected by the registered
  decisions of the cycle before: the free count is ``free_less_r + step_free_r``, and the claim and lane 1's
  test after lane 0 subtract their terms in the same sum. ``free_less_r`` is a copy of ``free_r`` less a
  reservation claim whose slots have not reached the free count yet.
* The fairness limit is held in two registers, the share of the free count and the share of the selected free
  count delta, so the fairness test is a comparison against their sum and no multiplier follows a decision.
* A reservation claim is checked against the free count alone, and the charges still in the lanes are decided
  after it. Its slots reach the free count two cycles after the check. Until then the lanes decide against
  ``free_less_r``, which takes the claim off in the cycle of the check whatever its outcome and in the cycle
  after it only if it fits, so the check neither waits for the decisions nor adds a term to them. The claim's
  share is taken off the fairness limit after the share of the free count is formed, which adds one
  subtraction at the end of the limit's path.

Three more changes were made after the first run of the chunk charge revision.

* Every bank test is made once for each of the four account variants, from the variant registers, and the
  decisions of the cycle before select one bit of each test rather than the accounts. Lane 1's test after lane
  0 is charged takes the variant of lane 1 for both lanes, because both lanes hold the same variant whenever
  that test is used.
* The next claims are formed for each of the four outcomes of the two lane decisions, which only select one.
* The group compares of stage 1 (the writes of the lanes one stage ahead, lane 0 against lane 1, and the two
  stages of each bank event) are made a cycle ahead from the stage 0 inputs and kept as match bits, so that
  stage 1 does not start from the widely loaded group registers.

The charge answer leaves from the stage 3 register of the decisions, as before, three cycles after the
request. The runs on the chunk charge revision are listed below, one row per step of the restructuring, each
measured by ``make synth SYN_TOP=kin_slot_alloc SYN_NAME=<name> SYN_FILELIST=rtl/kin_top.f`` with
``SYN_MEMORY=6000 SYN_CORES=2``. The per-packet allocator of the earlier revision gave 79,706 cells and failed
by 4 ps.

=====================================  =======  ==========  =======  =======  =======  =========  =================
Step                                   Cells    Area (um2)  SS (ps)  FF (ps)  Failing  Total (s)  Flow
=====================================  =======  ==========  =======  =======  =======  =========  =================
Chunk charges as written               250,835  138,681     -564     +713     1,669    2,059      1,832 s, 1,117 MB
Tests per variant, claims per outcome  274,827  141,376     -531     +713     1,981    2,415      2,145 s, 1,405 MB
Stage 1 group matches a cycle ahead    280,420  141,975     -426     +713     1,545    2,380      2,023 s, 1,444 MB
Install check, reset timed, e30be22    285,999  142,529     -420     +612     1,215    1,087      966 s, 1,481 MB
=====================================  =======  ==========  =======  =======  =======  =========  =================

The first run's worst path ran from a lane's variant select (``select_r``) through the buffers of its many loads,
the selected account, the lane 0 tests and the AND over the banks to lane 0's decision, which arrived
near 1,880 ps, and on through the claim update to a claim's valid bit (68 levels, 31 of them buffers). With
the tests made per variant, lane 1's decision arrives near 1,760 ps, and the worst path moved to stage 1. A
reading of every failing endpoint of the second run's netlist, with the buffering of ``syn/time.tcl``, gave
the classes below.

==========================================  =========  ==========  ===================================================
Endpoints                                   Failing    Worst (ps)  Worst path
==========================================  =========  ==========  ===================================================
Stage 1 lane accounts (``u_acct``)          1,034      -531        Group bit of a lane in stage 2, through a chain of
                                                                   14 buffers, the write match and the account sums
Claims (``u_claims``)                       288        -435        Share register (``share_r``), through 400 ps of
                                                                   buffers, lane 1's fairness test after lane 0 and
                                                                   the decision
Account RAM write enables                   64         -223        As above, through the decision
Fairness limit delta (``limit_step_r``)     132        -208        An event slot's copy of the decisions, through its
                                                                   free delta and the share products
Event slot accounts (``g_events``)          363        -170        Lane 1's stage 2 valid, through a chain of buffers
                                                                   and the event account into its free delta
Free count delta (``step_free_r``)          79         -138        Share register, through the decision
Other                                       21         -158        RAM write history and ``limit_base_r``
==========================================  =========  ==========  ===================================================

The third run failed by 426 ps at 1,545 endpoints. Its ten worst paths ran from an event slot's copy of the
decisions through the slot's free delta and its share products into the fairness limit delta
(``limit_step_r``), and from the share register through lane 1's fairness test after lane 0 and the decision
into the claims (422 ps). Its failing endpoints were not read by class. These were the two
attempts of this revision, so the allocator does not meet 480 MHz. The share register loads every share
product of stage 2 through about 400 ps of buffers. Forming the share products a stage earlier, beside the
accounts of stage 1, and giving each bank its own copy of the share register are the next steps, and were not
tried. No further restructuring was made, because a change could not be synthesized in the time left once
the wrappers of section 11.7 had the synthesis lock. The wrapper with chunk control failed on the same two paths,
by 430 ps, on commit 3fc7634.

The fourth run, the row of section 11.2, was made on commit e30be22, after the install's reservation check
moved to the slots charged and the fairness limit was checked against the share it was loaded with, and with
reset timed. It fails by 420 ps at 1,215 endpoints and meets by 612 ps at the fast corner. All ten of its
worst paths run from the share register (``share_r``) into the claims' valid bits and ages (``u_claims``),
the second of the third run's two paths, the worst through 62 levels with 29 buffers among them. Reset is on
none of them. The fast corner's slack fell from 713 to 612 ps, which was not traced.

11.4 Lane operators and datapath
--------------------------------

The lane operator has three stages: classify and compare, then align, add and count leading zeros, then
normalise and round. The worst path into each stage register of the operator synthesized alone is listed
below. The classify stage includes the input delay of 625 ps, which an operator fed from registers does not
see. Every stage has more than 450 ps of slack, so three stages per tree level fit at 480 MHz. Two stages
were not synthesized. Classify joined with align and add is estimated from the two stage paths at about
2,100 ps after the clock, which does not fit.

=========================  ===================  ====================  =====================
Operator                   Classify (ps)        Align and add (ps)    Normalise, round (ps)
=========================  ===================  ====================  =====================
Every type                 1,441                1,355                 1,307
BF16, FP16, FP8            1,492                1,279                 1,263
FP8                        1,474                1,189                 1,219
BF16, FP16, FP8, widened   1,543                1,268                 1,286
FP8, widened               1,266                914                   1,023
=========================  ===================  ====================  =====================

The figures are arrival times at the stage register, measured by ``make synth SYN_TOP=kin_lane_op
SYN_NAME=<name> SYN_FILELIST=rtl/kin_top.f SYN_FLAGS=-GFORMATS=<formats> SYN_STAGES="align_in*,add_in*,carry*
*summed_r* o_y*"``, with ``-GWIDENED=1`` added for the widened kinds. The required time is 2,014 ps.

The datapath was synthesized at a quarter of its width (32 lanes), with every operator mapped on its own. A
full-width run with each kind of operator mapped once was stopped before mapping (section 11.5). The Yosys
cells of each operator kind are taken from that run, where every kind appears, and scaled to the 1,088
operators of the full engine as listed below. The rest of the quarter-width datapath (unpack, pack and their
registers, 56,220 cells) is scaled by four.

=========================================  =========  =============  ============
Operator kind                              Operators  Cells each     Cells
=========================================  =========  =============  ============
Every type (tree and combiner)             320        2,506          801,920
BF16, FP16, FP8 (levels 2, 3, combiner)    192        2,355          452,160
BF16, FP16, FP8, widened (tree level 1)    128        1,899          243,072
FP8 (tree levels 2 and 3)                  192        2,206          423,552
FP8, widened (tree level 1)                256        1,548          396,288
Unpack, pack and registers                            4 x 56,220     224,880
Total                                      1,088                     2,541,872
=========================================  =========  =============  ============

Before the operators were built for their types, every one of the 1,088 operators was the four-stage operator
of 2,393 cells in section 8, about 2.6 million in all. The operators now come to 2,316,992 Yosys cells, 11
percent fewer, and with unpack and pack the datapath is about 2.54 million cells. Section 8 does not say
whether its count was taken before or after buffering. The three-stage operator of every type synthesized
alone is 2,464 cells before buffering and 2,828 after. The combiner's own pack and control are not included.

11.5 Not synthesized
--------------------

On the final design the crossbar, the full-width datapath and the sequencer were synthesized (section 11.2).
The whole engine in one run, ``kin_store`` and ``kin_combiner`` on their own, and the wrappers other than
``kin_bound_ingress_xbar`` and ``kin_bound_bank_egress`` were not. The table below is of an earlier revision.

The blocks below had not been synthesized on that revision. Runs are made one at a time behind the
synthesis lock. On this revision the synthesis time went first to the slot allocator, whose three runs took 34
to 40 minutes each, and to chunk control, and then to the wrappers of section 11.7 in the order
``kin_bound_alloc_track``, ``kin_bound_ingress_xbar``, ``kin_bound_bank``. The allocator wrapper's flow was
slowed to 79 minutes by a machine out of memory.

==========================  ==========================================================================
Block                       Reason
==========================  ==========================================================================
``kin_xbar``                Not run for want of time. Its eight bank blocks are mapped one by one,
                            and bank 0's block alone took 674 s in the flow, so the crossbar needs
                            at least 90 minutes. An earlier run was stopped after 16 minutes (about
                            1.2 million gates), and a run of the crossbar split into one module per
                            bank after 28 minutes, while ABC mapped its bank blocks one by one
``kin_bound_bank``          Not started (one bank with its crossbar block, section 11.7). The machine
                            had no memory left while the crossbar wrapper was timed, and the run
                            could not finish before the revision closed
``kin_store``               Not run, because the crossbar alone has not been run
``kin_combiner``            Not started, for the reason of ``kin_bound_bank``. The sequencer's run
                            of section 11.2 contains the partial combiner and its 192 operators
``kin_datapath`` (full)     Stopped unfinished on an earlier revision, see below, and not run again
                            for want of time
``kin_top``                 Not run for want of time, so the hierarchical run under an 8,000 MB guard
                            and a 60-minute limit was not tried and reached no figure of memory or
                            time. The rows of section 11.2, with eight banks and eight crossbar
                            blocks, add up to about 5.88 million cells after buffering without the
                            datapath
==========================  ==========================================================================

The full-width datapath was run by ``make synth SYN_TOP=kin_datapath SYN_NAME=kin_datapath
SYN_FILELIST=rtl/kin_top.f SYN_KEEP=kin_lane_op:FORMATS,WIDENED,CUTS``. Its 896 operators were read as six
modules, one per kind, and the run was stopped by hand after 2,140 s in the flow at a peak of 2,338 MB, still
in Yosys's coarse optimization before technology mapping, to close this revision. The machine had run out of
memory for a while during that time, which slowed every build on it. No figure of the full-width datapath was
obtained.

A run of the engine with the datapath and the combiner as black boxes and the rest mapped was considered, using
the flow's ``SYNTH_BLACKBOXES``. The flow's hierarchical synthesis refuses a black box. A trial on ``kin_egress``
with ``SYNTH_BLACKBOXES=kin_egress_port`` in the environment stopped in Yosys at the hierarchy step with
"Missing cost information on instanced blackbox kin_egress_port". ``SYN_KEEP`` does not make black boxes,
so it does not meet this limit.

Nothing here shows that the engine closes at 480 MHz.

The netlist can also be checked for reset by ``make synth-reset SYN_TOP=<block>``. Icarus starts the
synthesized netlist from X with the platform's cell models and the project's macro models, holds it in reset
with idle requests and unknown data, and requires every control output to be known in each of the cycles
after reset. The slot allocator's bench drives the chunk charge ports, and
``make synth-reset SYN_TOP=kin_slot_alloc SYN_NAME=<name>`` passes on the netlists of the second and third runs of section 11.3.
The same bench with reset never asserted fails on 192 unknown control outputs. ``kin_gct`` passed on an
earlier revision and was not run again. The egress port passes on the netlist of the synthesis step of its
layout run (section 11.6). The other blocks with a reset bench are listed in section 11.6.

11.6 Place and route
--------------------

``make pnr PNR_TOP=<block> PNR_NAME=<name> PNR_FLAGS=<options>`` takes one block through the whole OpenROAD
flow, from synthesis to the routed and extracted layout, with the configuration and constraints of section
11.1, and ``make pnr`` alone runs every entry of ``PNR_BLOCKS``, two at once (``PNR_JOBS``), each under a
lock of its own.

``PNR_BLOCKS`` holds 94 entries, from small to large. A unit under 40,000 cells is an entry at its engine
parameters, once for each set of parameter values the engine uses where the values change its logic. A larger
unit is covered by its sub-units and, where a parameter allows, by a reduced size (``kin_pack`` at 512 bits,
``kin_combiner`` at 64 bits, ``kin_admission`` with four ports, ``kin_sched_pending`` with 48 slots). The
glue logic of the allocator, the tracker, the bank, the scheduler, the sequencer and the crossbar between
their sub-units is not laid out by any entry. A sub-unit whose path runs from an input to an output takes
both port budgets when laid out alone, although its block meets 480 MHz.

On the final design 18 entries were run. ``kin_fifo`` and ``kin_rr_arb`` routed with the figures of the table
of earlier designs below and passed their gate-level benches on the routed netlist, the 15 entries of the
results table at the end of this section were run, and the egress port did not finish (below). The other 76
entries were not run, for want of time on the shared machine.

The egress port has 3,659 pins for about 30,000 cells. Run by ``make pnr PNR_TOP=kin_egress_port
PNR_NAME=kin_egress_port`` at the default floorplan, its detailed router left 6,262 violations after the
first pass, 3,372 of them M2 end-of-line keep-outs, with no overflow in global routing, and was stopped above
the 9,000 MB limit in the second pass. With the core sized for 30 percent and a site of padding on each side
of every cell it reached 70 percent of the first pass with 2,531 violations before passing the limit, and with
the core sized for 10 percent, which ``syn/config.mk`` now sets for this block, it reached 10 percent of the
first pass with no violation at 6.8 GB after 21 minutes before passing the limit. The router's memory
therefore grows with the batch rather than with the violations, and the port has no routed layout.

``make pnr`` is not part of CI. The floorplan is sized for 40 percent utilization and global placement aims
at a density of 0.60. The flow repairs setup and hold at both corners after clock tree synthesis and again
after global routing. Hold is
repaired to 5 ps of slack (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``) rather than to zero, because detailed
placement moves the hold buffers after each repair and the ingress buffer lost 7 ps at the fast corner that way
(see below). Every port, reset included, is timed with its minimum and maximum delays, and no false path or
multicycle path is set for layout.

``syn/pnr_report.tcl`` reads the final database with the slow (SS, 0.63 V, 100 C) and fast (FF, 0.77 V, 25 C)
libraries and the parasitics extracted by OpenRCX. It reports the cells, area and utilization, the routed
signal nets, and the worst setup and hold slack at each corner with the number of failing endpoints. Fillers,
decaps and tap cells are left out of the cells and the area. ``syn/pnr_summary.sh`` adds the detailed router's
violation count from the flow's metrics, and the time and peak memory of the flow's steps and of the whole
call (``/usr/bin/time -v``). A block fails when a report, a section or a figure is missing or does not parse,
when a signal net with two or more pins has no wire, when the router leaves a violation, or when a slack is
negative at either corner. The RAM macros have a single timing view, which is read at both corners.

Each run waits for the machine's place and route lock (``/tmp/kin_pnr.lock``), runs with ``PNR_CORES`` (2)
threads, and is stopped when the processes of the flow together pass ``PNR_MEMORY`` (9,000 MB). The limit
leaves room on the 24 GB machine for two full-size test builds and a synthesis run. The guard cannot protect a
run from the rest of the machine, because the kernel stops the largest process when memory runs out, so a run
should be started only with 11 GB available. The flow runs with jemalloc preloaded (``PNR_MALLOC``) where the
library is installed. With the C library's allocator the detailed router of the egress port took 40 minutes for
pin access and 27 minutes for the first fifth of its first pass, with a third of its processor time in the
kernel. With jemalloc the same steps took 16 to 19 and 7 minutes, with two threads instead of three.

The detailed router's memory rises through each quarter of its first pass and falls back at the end of it.
On the egress port it rose from 0.9 GB to 7.3 GB in the first quarter and dropped to 1.3 GB after it, which
fits a router that keeps the routing windows of one batch until the batch ends. A block therefore needs the
memory of its largest quarter for the whole of the pass.

The routed blocks are listed below. Each row was measured by ``make pnr PNR_TOP=<block> PNR_NAME=<name>
PNR_FLAGS=<flags>`` with the block's entry of ``PNR_BLOCKS``, with four threads on the shared machine at a load
average between 8 and 20, on earlier designs. Slack is in ps at the slow (SS) and fast (FF) corners, violations
are those the detailed router leaves, and the time is the sum of the flow's steps. The peak memory of these
runs was not kept. They repaired hold to zero, before the 5 ps margin was set, and were not run again with it.

===============  ===============  =====  ======  ==========  =========  ========  =======  ========  =======  ==========  ========
Block            Size             Cells  Macros  Area (um2)  Util. (%)  Setup SS  Hold SS  Setup FF  Hold FF  Violations  Time (s)
===============  ===============  =====  ======  ==========  =========  ========  =======  ========  =======  ==========  ========
``kin_fifo``     16 bits x 5      512    0       73          41.3       934       79       1,197     52       0           214
``kin_rr_arb``   5 requesters     78     0       8           50.6       472       78       640       64       0           120
``kin_lane_op``  every type       2,411  0       302         40.4       473       59       987       37       0           879
``kin_lane_op``  BF16, FP16, FP8  2,358  0       293         40.8       476       63       983       36       0           540
``kin_lane_op``  FP8              2,253  0       279         41.3       516       60       1,006     34       0           470
``kin_lane_op``  FP8, widened     1,472  0       185         41.4       728       62       1,100     34       0           575
===============  ===============  =====  ======  ==========  =========  ========  =======  ========  =======  ==========  ========

Every block in the table has all its signal nets routed, no router violation and positive setup and hold
slack at both corners. The FIFO and the arbiter are built at the sizes of their unit testbenches, which the
gate step below reuses, and the lane operator in its kinds of section 11.4.

Two blocks of ``PNR_BLOCKS`` have not been routed, so ``make pnr`` fails. The figures of the flow before
detailed routing are listed below, with its own estimate of the worst slack in ps over both corners after
global routing. The cells here are the flow's count of standard cells at that step. The egress port's row
is from the earlier run and the ingress buffer's from the run with the 5 ps hold margin on this design.

=======================  ==========================  ======  ======  ==========  =========  ========  =======
Block                    Size                        Cells   Macros  Area (um2)  Util. (%)  Setup     Hold
=======================  ==========================  ======  ======  ==========  =========  ========  =======
``kin_egress_port``      Full                        32,135  0       4,559       43         385       52
``kin_ingress_buffer``   1,155 bits x 32 (one VC)    18,777  26      4,922       43         498       -9
=======================  ==========================  ======  ======  ==========  =========  ========  =======

The egress port was run three times on the current design by ``make pnr PNR_TOP=kin_egress_port
PNR_NAME=kin_egress_port PNR_CORES=2``, with the ``PNR_MEMORY`` limits listed below. For the first two runs,
synthesis, floorplan, placement and clock tree synthesis gave databases identical byte for byte to those of the
earlier run whose figures are in the table above, so the global routing result of that run (37 minutes, 29 of
them in pin access, no overflow on any layer) was copied in, and both runs started at detailed routing. Before
the third run, synthesis of the current design was repeated and gave the same netlist and database byte for
byte, and clock tree synthesis was repeated with a 20 ps hold margin and gave the same database byte for byte,
since no endpoint was within 20 ps of a hold violation. The flow's 5 ps margin therefore gives that database
too. The repair after global routing had found no hold violation either, with 52 ps of hold slack at worst, so
the third run also started at detailed routing. All three were killed by the kernel when the shared machine ran
out of memory, below their own limits. Their progress is listed below. The peak is that of the router step by
``/usr/bin/time -v``.

===  ==========  ================  ==========  ==========  =========  ===========================================
Run  Limit (MB)  Pin access (min)  First pass  Violations  Peak (MB)  End
===  ==========  ================  ==========  ==========  =========  ===========================================
1    7,000       19.5              20 %        0           6,525      Killed by the kernel, machine out of memory
2    9,000       15.9              60 %        2,123       7,558      Killed by the kernel, machine out of memory
3    9,000       20.1              0 %         n/a         3,090      Killed by the kernel, machine out of memory
===  ==========  ================  ==========  ==========  =========  ===========================================

In the second run the first pass reached 10 percent after 3 minutes, 20 percent after 6 and 60 percent after
20. The first quarter peaked at 7.3 GB and the router reported 7.4 GB at 50 percent, so the block needs about
8 GB for the whole of its detailed routing, which the machine did not have while the full-size test builds
ran. The third run was killed as its first pass began, while three full-size test builds, their C++
compilers and a synthesis run held 21.7 GB. The first pass of the second run had 1,093 violations at 40
percent and 2,123 at 60 percent, which the later passes must clear. Whether the port routes without
violations, and its slack after routing, are therefore not known.
An earlier run with the C library's allocator and three threads reached 20 percent after 27 minutes at
6,218 MB and was stopped by a termination signal from outside the run, and the runs under the 6,144 MB limit
before it were stopped about 10 percent into the first pass.

The ingress buffer is built at the size of one virtual channel of the ingress port, with its 26 register-file
macros. It was run again by ``make pnr PNR_TOP=kin_ingress_buffer PNR_NAME=kin_ingress_buffer
PNR_FLAGS="-GWIDTH=1155 -GDEPTH=32 -GRAM_DEPTH=32" PNR_MEMORY=7000 PNR_CORES=2`` and gave the figures of the
table above again. Pin access took 7 minutes in global routing and 7 in detailed routing. The first pass
reached 20 percent after 5 minutes without a violation, 30 percent with 1,699 violations and 60 percent after
15 minutes with 3,241, and 70 percent after 19 minutes. The flow's processes peaked at 5,613 MB. The run was
stopped there, 54 minutes after it started, because the results had to be written up, so the violations left
after routing and the slack after routing are not known. An earlier run with the C library's allocator passed
6,306 MB 70 percent into the first pass.

The flow's hold estimate after global routing in that run was 7 ps negative at the fast corner, on the path
from a data input (``i_data``) to the write data of a register-file macro. The macro's single timing view
asks for 50 ps of hold at both corners, and its clock pin is later in the tree than the register whose clock
the input delays are taken from, so the input's 50 ps minimum delay and the hold buffers leave it short. The
repair had left 0.009 ps, and detailed placement then moved the hold buffers.

On this design the hold margin of the repair steps was raised, with the SDC unchanged. Synthesis was repeated
and gave the same netlist and database byte for byte, so each attempt resumed at clock tree synthesis from
the placed database. The repair after clock tree synthesis at each margin is listed below, with the
estimate after global routing at the fast corner where the run got that far.

===========  ===============  ========  ===============  ===========================
Margin (ps)  Buffers at CTS   Unplaced  Buffers at GRT   Hold after GRT (ps)
===========  ===============  ========  ===============  ===========================
0            547              0         266              -6.7 (earlier run)
20           1,412            32        n/a              n/a, placement failed
10           900              15        n/a              n/a, placement failed
5            710              0         366              -9.0 at 6 endpoints
===========  ===============  ========  ===============  ===========================

The buffers that could not be placed had been put by the repair in the 2 um between the core edge and the
column of macros along it, whose pins face that edge, and detailed placement found no free site for them within
its search window. It moves such buffers away from the pins, so the repaired delay is partly lost in the wire
back to the pin. On the worst path after global routing (``i_data[769]`` to ``wdata_in[33]`` of column 16) the
last hold buffer drives the pin with a 36 ps slew, and the macro's clock pin is 77 ps later than the reference
register, 104 ps of it in the wire of its leaf net. A larger margin adds buffers that do not fit, so the margin
alone does not close hold on this floorplan. A floorplan that keeps the macros off the core edge, or a clock
tree that brings the macro clock pins level with the registers, was not tried for want of time. The flow keeps
the 5 ps margin, which is the largest that placed.

With the 5 ps margin, clock tree synthesis (2 minutes) and global routing (13 minutes) were run as the flow's
own steps under the place and route lock and the memory guard, and detailed routing followed by ``make pnr
PNR_TOP=kin_ingress_buffer PNR_NAME=kin_ingress_buffer PNR_FLAGS="-GWIDTH=1155 -GDEPTH=32 -GRAM_DEPTH=32"
PNR_CORES=2 PNR_MEMORY=9000``. Pin access took 7 minutes, and the first pass reached 20 percent after 8 minutes
without a violation, 30 percent after 12 with 1,739 violations and 40 percent after 28, at a load average near
28 on the eight cores. It was stopped there, 37 minutes into detailed routing at a session peak of 4,578 MB,
because it could not end before the results had to be written up. The violations left after routing and the
hold slack after routing are therefore not known.

The layout set covers the hierarchy of the engine as slang elaborates it under ``kin_top``. A unit of fewer
than 40,000 cells is an entry of ``PNR_BLOCKS`` at its engine parameters, and its layout holds every module
inside it. A unit of 40,000 cells or more is laid out by its sub-units, and by an entry at a reduced size where
a parameter of its own brings it under 40,000 cells. The cells are the Yosys cells of the flow's synthesis step,
before buffering, read from ``synth_stat.txt`` of ``make synth SYN_TOP=<unit>`` or of the block that holds the
unit, or of the unit's own ``make pnr`` run. ``kin_gct`` has 31,627 such cells and 40,706 after the buffering of
``syn/time.tcl``, and is taken whole. Every port and channel of the ingress and egress has an entry of its own,
because ``PORT`` and ``VC`` make separate elaborations, although they only change constants and the bits picked
from a beat. The entries are listed below, small to large.

============================================  ===================  ==========================================================  ======  ====================================
Entry                                         Module               Parameters                                                  Cells   Engine instances
============================================  ===================  ==========================================================  ======  ====================================
``kin_bank_quarter``                          kin_bank_quarter     engine                                                      5       32 (bank), five RAM macros
``kin_rr_arb_2``                              kin_rr_arb           N=2                                                         12      1 (replicator)
``kin_ffs_8``                                 kin_ffs              N=8                                                         15      3 (tracker, scheduler)
``kin_rr_arb``                                kin_rr_arb           N=5 (test size)                                             78      test size of its unit testbench
``kin_fifo_8x2``                              kin_fifo             WIDTH=8 DEPTH=2                                             102     8 (bank)
``kin_ffs_51``                                kin_ffs              N=51                                                        122     4 (tracker)
``kin_rr_arb_16``                             kin_rr_arb           N=16                                                        151     10 (admission, crossbar bank blocks)
``kin_rr_arb_19``                             kin_rr_arb           N=19                                                        207     2 (admission)
``kin_sched_pair``                            kin_sched_pair       N=88                                                        355     2 (scheduler pending slots)
``kin_csr_axil``                              kin_csr_axil         engine                                                      417     1 (register block)
``kin_bank_credit``                           kin_bank_credit      engine                                                      487     8 (bank)
``kin_fifo``                                  kin_fifo             WIDTH=16 DEPTH=5 (test size)                                512     test size of its unit testbench
``kin_bypass_fifo_27x4``                      kin_bypass_fifo      WIDTH=27 DEPTH=4                                            651     8 (sequencer)
``kin_bypass_fifo_46x4``                      kin_bypass_fifo      WIDTH=46 DEPTH=4                                            1,072   1 (scheduler)
``kin_fifo_13x16``                            kin_fifo             WIDTH=13 DEPTH=16                                           1,219   16 (admission)
``kin_bank_commit``                           kin_bank_commit      engine                                                      1,251   8 (bank)
``kin_bank_walker``                           kin_bank_walker      engine                                                      1,503   8 (bank)
``kin_lane_op_fp8_widened``                   kin_lane_op          FORMATS=24 WIDENED=1                                        1,548   256 (tree level 1)
``kin_tracker_free``                          kin_tracker_free     engine                                                      1,775   1 (tracker)
``kin_rr_arb2``                               kin_rr_arb2          BLOCKS=32 PER_BLOCK=32                                      1,898   1 (scheduler)
``kin_lane_op_narrow_widened``                kin_lane_op          FORMATS=30 WIDENED=1                                        1,943   128 (tree level 1)
``kin_fifo_46x8``                             kin_fifo             WIDTH=46 DEPTH=8                                            2,084   1 (sequencer)
``kin_lane_op_fp8``                           kin_lane_op          FORMATS=24                                                  2,206   192 (tree levels 2 and 3)
``kin_lane_op_narrow``                        kin_lane_op          FORMATS=30                                                  2,421   192 (tree, combiner)
``kin_bank_rowctl``                           kin_bank_rowctl      engine                                                      2,447   8 (bank)
``kin_lane_op_all_widened``                   kin_lane_op          FORMATS=63 WIDENED=1                                        2,464   128 (tree level 1)
``kin_slot_lane_acct_0``                      kin_slot_lane_acct   TAKEN=0                                                     2,476   8 (slot allocator)
``kin_lane_op_all``                           kin_lane_op          FORMATS=63                                                  2,506   192 (tree, combiner)
``kin_slot_claims``                           kin_slot_claims      engine                                                      2,655   1 (slot allocator)
``kin_slot_lane_acct_1``                      kin_slot_lane_acct   TAKEN=1                                                     3,480   8 (slot allocator)
``kin_rep_queue``                             kin_rep_queue        engine                                                      3,622   2 (replicator lanes)
``kin_slot_totals``                           kin_slot_totals      engine                                                      4,236   1 (slot allocator)
``kin_bank_table``                            kin_bank_table       engine                                                      4,361   8 (bank)
``kin_release_queue``                         kin_release_queue    engine                                                      4,437   2 (admission)
``kin_fifo_291x3``                            kin_fifo             WIDTH=291 DEPTH=3                                           4,442   2 (replicator lanes)
``kin_slot_event_acct_3``                     kin_slot_event_acct  OWN=3                                                       4,445   8 (slot allocator)
``kin_slot_event_acct_2``                     kin_slot_event_acct  OWN=2                                                       4,652   8 (slot allocator)
``kin_fifo_13x64``                            kin_fifo             WIDTH=13 DEPTH=64                                           4,754   2 (admission)
``kin_csr_errlog``                            kin_csr_errlog       engine                                                      4,787   1 (register block)
``kin_sched_slice``                           kin_sched_slice      engine                                                      5,146   32 (scheduler)
``kin_rep_prep_0``                            kin_rep_prep         LANE=0                                                      5,955   1 (replicator lane 0)
``kin_rep_prep_1``                            kin_rep_prep         LANE=1                                                      5,989   1 (replicator lane 1)
``kin_ram_1r1w_8192x47``                      kin_ram_1r1w         DEPTH=8192 WIDTH=47                                         6,596   2 (scheduler)
``kin_slot_maint``                            kin_slot_maint       engine                                                      9,053   1 (slot allocator)
``kin_resend_delay``                          kin_resend_delay     engine                                                      9,768   1 (chunk control)
``kin_bank_alloc``                            kin_bank_alloc       engine                                                      11,276  8 (bank)
``kin_xbar_select``                           kin_xbar_select      engine                                                      12,548  40 (crossbar bank blocks)
``kin_ingress_buffer``                        kin_ingress_buffer   WIDTH=1155 DEPTH=32 RAM_DEPTH=32                            13,271  8 (VC 0 of each ingress port)
``kin_rep_emit_1``                            kin_rep_emit         LANE=1                                                      14,630  1 (replicator lane 1)
``kin_rep_emit_0``                            kin_rep_emit         LANE=0                                                      14,852  1 (replicator lane 0)
``kin_fifo_294x10``                           kin_fifo             WIDTH=294 DEPTH=10                                          14,992  2 (replicator lanes)
``kin_tracker_lane``                          kin_tracker_lane     engine                                                      16,017  2 (tracker)
``kin_fifo_1066x3``                           kin_fifo             WIDTH=1066 DEPTH=3                                          16,152  8 (crossbar bank blocks)
``kin_bank_land``                             kin_bank_land        engine                                                      16,442  8 (bank)
``kin_slot_ram``                              kin_slot_ram         COUNTERS=4 BANKS=8 COPIES=4 ROWS=256 WIDTH=48               16,549  1 (slot allocator)
``kin_recovery``                              kin_recovery         engine                                                      18,289  1 (chunk control)
``kin_tracker_jobs``                          kin_tracker_jobs     engine                                                      19,043  2 (tracker)
``kin_unpack``                                kin_unpack           engine                                                      19,232  8 (datapath)
``kin_seq_writeback``                         kin_seq_writeback    engine                                                      21,843  1 (sequencer)
``kin_bypass_fifo_1042x4``                    kin_bypass_fifo      WIDTH=1042 DEPTH=4                                          23,918  8 (sequencer)
``kin_ingress_vc_<p>_1``                      kin_ingress_vc       PORT 0 to 7, VC=1 DEPTH=16 SLOTS=2                          26,128  8 (one entry each)
``kin_pack_512``                              kin_pack             BEAT_W=512 TAG_W=49 (reduced)                               27,246  reduced, 2 at 1,024 bits (54,317)
``kin_egress_port``, ``kin_egress_port_<p>``  kin_egress_port      PORT 0 to 7                                                 28,298  8 (one entry each)
``kin_bank_read``                             kin_bank_read        CHAINS=4 DEPTH=4 META_W=2                                   29,273  8 (bank row reader)
``kin_gct``                                   kin_gct              engine                                                      31,627  1
``kin_ingress_vc_<p>_0``                      kin_ingress_vc       PORT 0 to 7, VC=0 DEPTH=32 SLOTS=8                          32,896  8 (one entry each)
``kin_bank_rlane_1``                          kin_bank_rlane       LANE=1                                                      34,302  8 (bank result lane)
``kin_bank_rlane_0``                          kin_bank_rlane       LANE=0                                                      34,308  8 (bank contribution lane)
``kin_xbar_stage_460``                        kin_xbar_stage       WIDTH=460 PUSHES=3 COLUMNS=4 COL_DEPTH=32 HEAD=8 (reduced)  35,034  reduced, 8 at 1,066 bits (81,322)
``kin_combiner_64``                           kin_combiner         BEAT_W=64 TAG_W=49 (reduced)                                35,158  reduced, 1 at 1,024 bits (553,203)
``kin_admission_4``                           kin_admission        P=4 V=2 (reduced)                                           35,624  reduced, 1 at eight ports (51,973)
``kin_sched_pending_48``                      kin_sched_pending    SLOTS=48 (reduced)                                          38,150  reduced, 1 at 88 slots (63,169)
``kin_bank_write``                            kin_bank_write       engine                                                      39,075  8 (bank)
============================================  ===================  ==========================================================  ======  ====================================

Three modules have no entry. ``kin_lane_check`` is a simulation checker and is not synthesized, and the RAM
tiles (``kin_ram_tile_1r1w``, ``kin_ram_tile_1rw``) hold one macro each and are placed inside their wrappers.
The widened operator of every type has the same logic as the unwidened one, because its widest format is
already 32 bits.

The units of 40,000 cells or more are listed below. The own cells are those of the unit itself together with
the small sub-units that the flow merged into it. The own logic of a unit without a reduced entry is not laid
out.

=========================  =========  =========  ========================  ====================================
Unit                       Cells      Own cells  Laid out by               Own logic
=========================  =========  =========  ========================  ====================================
``kin_top``                n/a        0          Its blocks                Wiring only
``kin_ingress``            n/a        0          Eight ingress ports       Wiring only
``kin_ingress_port`` (x8)  60,409     1,385      Its two VCs               Not laid out, no size parameter
``kin_slot_alloc``         244,891    94,824     Its sub-units             Not laid out, sizes from the package
``kin_chunk_control``      204,325    244        Its four blocks           Not laid out
``kin_tracker``            124,051    53,984     Its sub-units             Not laid out, sizes from the package
``kin_admission``          51,973     33,321     Its sub-units             ``kin_admission_4`` (P=4)
``kin_store``              n/a        0          Crossbar and banks        Wiring only
``kin_xbar``               1,293,745  1,164      Eight bank blocks         Not laid out
``kin_xbar_bank`` (x8)     161,646    1,448      Its sub-units             Not laid out, width from the package
``kin_xbar_stage`` (x8)    81,322     81,226     No sub-unit but RAM       ``kin_xbar_stage_460`` (WIDTH=460)
``kin_bank`` (x8)          208,162    35,153     Its sub-units             Not laid out, no parameter
``kin_reduce``             n/a        1          Its three blocks          One gate, not laid out
``kin_scheduler``          244,782    3,411      Its sub-units             Not laid out
``kin_sched_pending``      63,169     63,169     Its two pair units        ``kin_sched_pending_48`` (SLOTS=48)
``kin_sequencer``          847,261    14,483     Its sub-units             Not laid out
``kin_seq_partial``        627,018    73,815     The combiner              Not laid out, no parameter
``kin_combiner``           553,203    29,062     Operators and pack        ``kin_combiner_64`` (BEAT_W=64)
``kin_pack`` (x2)          54,317     54,317     No sub-unit               ``kin_pack_512`` (BEAT_W=512)
``kin_datapath``           2,082,386  12,911     Unpack, operators, pack   Not laid out, see below
``kin_egress``             n/a        0          Ports and replicator      Wiring only
``kin_replicator``         92,051     332        Lanes and arbiter         Not laid out
``kin_rep_lane`` (x2)      45,931     6,575      Its sub-units             Not laid out, no size parameter
``kin_csr``                44,696     39,909     Bus interface, error log  Not laid out, no parameter
=========================  =========  =========  ========================  ====================================

The datapath's own cells include the tree's registers, which the flow merged into it. The smallest beat that
keeps every lane kind is 32 bits (four lanes, 28 operators), about 60,000 cells by the operator counts, so no
reduced datapath or tree is in the set. ``kin_admission_4`` fails setup before placement by 353 ps at 249
endpoints, on a path from ``i_free_count`` to ``o_op`` (32 levels, 17 of them buffers) that takes both port
budgets, and ``kin_bank_credit`` fails by 436 ps from ``i_valid`` to ``o_ready`` through its arbiter (30
levels). Inside chunk control and the bank these paths do not meet a port, so the two entries fail for their
port budgets. They were measured by ``make synth SYN_TOP=kin_admission SYN_FLAGS=-GP=4`` and ``make synth
SYN_TOP=kin_bank_credit``.

The entries below were laid out on this revision, one at a time, by ``make pnr PNR_TOP=<module>
PNR_NAME=<entry> PNR_FLAGS=<flags> PNR_CORES=2 PNR_MEMORY=6000`` on the shared machine. Cells and area leave
out fillers and tap cells, slack is in ps, the flow time is the sum of its steps and the call time that of the
whole target. No run left a router violation, and none passed 2.1 GB.

===========================  =====  ==========  =========  ==============  ========  =======  ========  =======  ========  ========
Entry                        Cells  Area (um2)  Util. (%)  Nets routed     Setup SS  Hold SS  Setup FF  Hold FF  Flow (s)  Call (s)
===========================  =====  ==========  =========  ==============  ========  =======  ========  =======  ========  ========
``kin_rr_arb_2``             19     2           62.6       24 of 24        672       95       731       61       335       666
``kin_ffs_8``                24     2           68.7       32 of 32        573       112      690       79       106       329
``kin_fifo_8x2``             124    16          45.2       135 of 135      1,167     71       1,300     51       120       260
``kin_ffs_51``               171    14          56.9       222 of 222      442       144      630       95       107       306
``kin_rr_arb_16``            185    18          48.4       204 of 204      330       101      576       70       140       345
``kin_rr_arb_19``            241    23          43.5       262 of 262      280       82       555       66       137       294
``kin_csr_axil``             619    83          49.0       723 of 723      516       79       663       51       202       358
``kin_bypass_fifo_27x4``     698    97          42.2       715 of 715      679       74       736       52       212       337
``kin_bank_credit``          753    79          55.2       805 of 805      -260      100      300       59       217       370
``kin_bypass_fifo_46x4``     1,126  157         42.1       1,162 of 1,162  680       75       736       52       274       413
``kin_fifo_13x16``           1,208  174         40.7       1,206 of 1,206  743       85       1,113     52       518       725
``kin_bank_walker``          1,593  221         42.6       1,682 of 1,682  345       63       583       50       405       571
``kin_tracker_free``         1,813  217         41.9       1,847 of 1,847  462       37       638       45       509       636
``kin_fifo_46x8``            2,062  291         40.6       2,094 of 2,094  775       94       1,115     52       624       793
``kin_lane_op_all_widened``  2,411  302         40.4       2,468 of 2,468  473       59       987       37       785       933
===========================  =====  ==========  =========  ==============  ========  =======  ========  =======  ========  ========

``kin_bank_credit`` misses setup by 260 ps at one endpoint at the slow corner, on its port-to-port path through
the arbiter (see above), so the entry fails. The other entries of ``PNR_BLOCKS`` were not laid out on this
revision, for want of time. The entries of 15,000 cells or more need the memory and time of the egress port
(section above) or more.

After a block is routed, ``make pnr`` runs its gate-level benches (``PNR_GATE``) in Icarus on the routed
netlist, which holds the clock tree, the hold buffers and the resized cells, with the platform's cell models,
which have no delays. No register is given an initial value. A reset bench in ``syn/gate`` holds the block
in reset with idle requests and unknown data and requires every control output to be known in each of the 16
cycles after reset, and the valid outputs to be low. A unit testbench runs unchanged from ``dv/unit``. It sets the
block's parameters, which the netlist no longer has, so the copy of the netlist for these runs declares them,
unused, with the values of the build, and the testbench is given the same values. The benches and their
results are listed below.

=================================  ===========================================  ============  ==========================
Block                              Bench                                        Netlist       Result
=================================  ===========================================  ============  ==========================
``kin_fifo`` (16 x 5)              ``syn/gate/tb_reset_kin_fifo.sv``            Routed        Passes
``kin_fifo`` (16 x 5)              ``dv/unit/common/tb_kin_fifo.sv``            Routed        Passes, 20,000 cycles
``kin_rr_arb`` (5)                 ``dv/unit/common/tb_kin_rr_arb.sv``          Routed        Passes, 20,000 cycles
``kin_egress_port``                ``syn/gate/tb_reset_kin_egress_port.sv``     Synthesized   Passes
``kin_egress_port``                ``syn/gate/tb_reset_kin_egress_port.sv``     Global route  Passes
``kin_ingress_buffer``             ``syn/gate/tb_reset_kin_ingress_buffer.sv``  Synthesized   Passes, 400 cycles
``kin_rr_arb2`` (32 x 32)          ``syn/gate/tb_reset_kin_rr_arb2.sv``         Synthesized   Passes, also without reset
``kin_lane_op`` (every type)       ``syn/gate/tb_reset_kin_lane_op.sv``         Synthesized   Passes, also without reset
``kin_lane_op`` (narrow, widened)  ``syn/gate/tb_reset_kin_lane_op.sv``         Synthesized   Passes, also without reset
``kin_lane_op`` (FP8, widened)     ``syn/gate/tb_reset_kin_lane_op.sv``         Synthesized   Passes, also without reset
``kin_csr_axil``                   ``syn/gate/tb_reset_kin_csr_axil.sv``        Synthesized   Passes
``kin_csr_errlog``                 ``syn/gate/tb_reset_kin_csr_errlog.sv``      Synthesized   Passes
``kin_csr``                        ``syn/gate/tb_reset_kin_csr.sv``             Synthesized   Passes
``kin_bypass_fifo`` (46 x 4)       ``syn/gate/tb_reset_kin_bypass_fifo.sv``     Synthesized   Passes
``kin_seq_queue`` (1,056 x 20)     ``syn/gate/tb_reset_kin_seq_queue.sv``       Synthesized   Passes
``kin_rep_queue``                  ``syn/gate/tb_reset_kin_rep_queue.sv``       Synthesized   Passes
``kin_rep_emit`` (lane 0)          ``syn/gate/tb_reset_kin_rep_emit.sv``        Synthesized   Passes
``kin_rep_prep`` (lane 1)          ``syn/gate/tb_reset_kin_rep_prep.sv``        Synthesized   Passes
``kin_resend_delay``               ``syn/gate/tb_reset_kin_resend_delay.sv``    Synthesized   Passes
``kin_release_queue``              ``syn/gate/tb_reset_kin_release_queue.sv``   Synthesized   Passes
``kin_xbar_select``                ``syn/gate/tb_reset_kin_xbar_select.sv``     Synthesized   Passes, no clock
``kin_xbar_stage``                 ``syn/gate/tb_reset_kin_xbar_stage.sv``      Synthesized   Passes
``kin_bank_credit``                ``syn/gate/tb_reset_kin_bank_credit.sv``     Synthesized   Passes, also without reset
``kin_bank_commit``                ``syn/gate/tb_reset_kin_bank_commit.sv``     Synthesized   Passes
``kin_bank_alloc``                 ``syn/gate/tb_reset_kin_bank_alloc.sv``      Synthesized   Passes
``kin_bank_land``                  ``syn/gate/tb_reset_kin_bank_land.sv``       Synthesized   Passes
``kin_sched_pair`` (88)            ``syn/gate/tb_reset_kin_sched_pair.sv``      Synthesized   Passes, no clock
``kin_sched_pending``              ``syn/gate/tb_reset_kin_sched_pending.sv``   Synthesized   Passes
``kin_unpack``                     ``syn/gate/tb_reset_kin_unpack.sv``          Synthesized   Passes, also without reset
``kin_pack``                       ``syn/gate/tb_reset_kin_pack.sv``            Synthesized   Passes, also without reset
=================================  ===========================================  ============  ==========================

The reset benches of the units below the ingress buffer in the table ran by ``make synth-reset
SYN_TOP=<unit> SYN_NAME=g_<unit>`` on the netlist of ``make synth SYN_TOP=<unit> SYN_MEMORY=3000
SYN_CORES=1``, with ``SYN_FLAGS`` set to the unit's parameters in the engine where they differ from the
defaults (the size in the table). The three kinds of the lane operator share one bench. Outputs that only
carry data, such as an index, an entry or a beat, are read only with their valid. A query input without a
valid is held at a known value, because it is read in every cycle. ``kin_xbar_select`` and ``kin_sched_pair``
have no clock or reset, so their benches only apply idle inputs, and their ``make synth`` runs fail in the
timing step on the report from register to register. The timing step of ``kin_xbar_select`` took 35 minutes.
A copy of each bench with reset never asserted fails, except for the units marked "also without reset",
whose control outputs follow registers loaded from the idle inputs. Their copies with the request or valid
inputs unknown fail. ``kin_bank_credit`` alone misses setup by 436 ps on its path from ``i_valid`` to
``o_ready``, which the port budgets do not leave room for. Inside the bank it meets (section 11.2).

The egress port has no routed netlist (see above). Its reset bench was run by ``make synth-reset
SYN_TOP=kin_egress_port`` on the netlist of the synthesis step of its ``make pnr`` run, the flow step that
``make synth`` also runs. It was also run by ``make pnr-gate PNR_TOP=kin_egress_port
PNR_NETLIST=<netlist>`` on a netlist written by ``write_verilog`` from the database after global routing,
without its tap cells. That netlist holds the clock tree, the hold buffers and the resized cells, and
detailed routing adds no logic cell to it. With reset never asserted, the same bench fails on 48 unknown
control outputs on both netlists.

The unit testbench of the ingress buffer reads signals inside the block, which a netlist does not have, so the
buffer has a reset bench of its own at the size of its ``PNR_BLOCKS`` entry. After the reset check it pushes
and pops for 400 cycles and compares the count and the head with a queue, so the register-file macros and
their models are exercised as well. It passes on the synthesized netlist of the buffer's ``make pnr`` run, by
``make pnr-gate PNR_TOP=kin_ingress_buffer PNR_FLAGS="-GWIDTH=1155 -GDEPTH=32 -GRAM_DEPTH=32"
PNR_NETLIST=<netlist> PNR_GATE=<entry>``, and with reset never asserted it fails on unknown control outputs in
every cycle checked. The buffer has no entry in ``PNR_GATE`` until it routes.

The unit testbench of the FIFO checks every output against its queue model in each cycle, so it also fails on a
netlist built with other parameters. A first run whose flags did not reach synthesis, and so built the FIFO
four entries deep against the bench's five, failed it at cycle 14 on ``o_ready``.

One block at a time can run as its netlist inside the top-level testbench. ``make gate-top`` builds the
top-level testbench in Verilator as ``make test`` does, with the netlist of ``make synth`` for
``GATE_TOP_BLOCK`` (``kin_csr`` by default) in place of the block's RTL and the platform's cell models, and
runs ``GATE_TOP_TEST`` (``top_registers`` by default) on its own seed. The netlist keeps the block's module
name, and each RTL file named after a module of the netlist is left out of the build. The target fails when
the build did not read the netlist, when it read a file that was left out, when no flop of the cell models
is found in the build's hierarchy, or when the run ends without the test's pass line. The netlist's ports
are plain vectors where the RTL has packed structs, and Verilator connects them to the structs of
``kin_top`` at equal widths, so no adapter is needed. The specify blocks of the cell models are ignored by
Verilator and their warning is turned off.

``top_registers`` is the test for ``kin_csr``, because it reads the identification, capability and control
registers through the AXI4-Lite port, checks the responses to a read-only register and to a hole and a
strobed write, and installs and aborts a group through the command registers with the interrupt enabled. It
therefore passes through the block's read data, responses, command output and interrupt. The run on
commit fee8abb is listed below. The netlist is that of ``make synth SYN_TOP=kin_csr SYN_NAME=csr SYN_FILELIST=rtl/kin_top.f``, with 44,696 cells before
buffering, of which 6,104 are flops. Of these, 6,088 were found as cell models in the build's hierarchy.
The remaining 16 were not looked for by name. The cycles are derived from Verilator's simulated time at the
2.084 ns clock.

==============  ============================  ========================  ======  =======  =========  ======
Block           Netlist                       Test                      Cycles  Run (s)  Build (s)  Result
==============  ============================  ========================  ======  =======  =========  ======
``kin_csr``     Synthesized, 44,696 cells     ``top_registers``, 117    1,062   3.2      3,108      Passes
==============  ============================  ========================  ======  =======  =========  ======

The build took 852 s in Verilator, at 3.9 GB, and 2,182 s in the C++ compile with three compilers, on the
shared machine while synthesis and layout runs held most of its memory.

To show that the check can fail, the output connections of the read data registers of bits 0 and 1 were
exchanged in a copy of the netlist in the build folder. This is a deliberate test bug and is not part of the
repository. ``make gate-top GATE_TOP_NETLIST=<copy> GATE_TOP_WORK=<folder> LARGE_BUILD_JOBS=1`` built it
(5,169 s with one compiler) and the test failed at its first register read, with ``ID 4b494e42`` against
``4b494e41``, and the target failed.

Only ``kin_csr`` was run this way, and only with ``top_registers``. The whole engine cannot run as one
netlist, because it has not been synthesized as one (section 11.5). The top-level testbench also calls the C
reference model through DPI, which Icarus 13 does not accept, so these runs need Verilator. Icarus ran the
FIFO's routed netlist (512 cells) at about 14,700 cycles per second. Scaled by the number of cells, which is
only an estimate, the datapath alone would run near 3 cycles per second there.

11.7 Boundary timing
--------------------

Each block is timed alone against the port budgets of section 11.1. The budgets hold where a signal leaves a
register in the driving block or enters one in the receiving block, with a few gates at most on the other
side. A path with more logic than that on both sides of a boundary is timed by synthesizing the blocks
together in a wrapper under ``syn/bound``. A wrapper is a thin structural module that instantiates the blocks
and connects them as ``kin_top``, ``kin_store``, ``kin_xbar``, ``kin_reduce`` or ``kin_egress`` does. Every
other port of the blocks becomes a port of the wrapper with the usual budgets. Where a block repeats, as the
ports and the banks do, the wrapper holds one or two of them and the signals of the others are wrapper ports.
A wrapper is run by ``make synth SYN_TOP=<wrapper> SYN_NAME=<name> SYN_FILELIST=syn/bound/bound.f
SYN_CROSS="<nets>"``, where ``SYN_CROSS`` names the boundary nets.

11.7.1 Crossings
~~~~~~~~~~~~~~~~

The connections between synthesized blocks in ``kin_top``, ``kin_ingress``, ``kin_store``, ``kin_xbar``,
``kin_reduce`` and ``kin_egress`` were read in the RTL of this revision. The inputs that reach each output
of a block without passing a flop, a memory or a macro were also listed by ``syn/bound/cone.tcl`` for
``kin_ingress_port``, ``kin_egress_port``, ``kin_replicator``, ``kin_bank``, ``kin_xbar_bank``,
``kin_scheduler``, ``kin_sequencer``, ``kin_chunk_control``, ``kin_slot_alloc``, ``kin_gct`` and ``kin_csr``.
The datapath and the merge of landed events in ``kin_xbar`` were read only. The depth of logic on each side
was judged from the RTL and not measured.

A connection is a crossing when the driving block's output is combinational from its inputs or lies more than
a few gates after a register, and the receiving block's input passes more than a few gates before it reaches
a register or an output. The crossings are listed below with the wrapper that times each.

=====================================================  =====================================  ============================
Path                                                   Blocks                                 Wrapper
=====================================================  =====================================  ============================
A port's payload beat through the crossbar's grant     ``kin_ingress_port``,                  ``kin_bound_ingress_xbar``
back to the port's write ready                         ``kin_xbar_bank``
Staged beats into the bank's writes, and the bank's    ``kin_xbar_bank``, ``kin_bank``        ``kin_bound_bank``
pops back
Chunk charges, account checks and returns, and their   ``kin_chunk_control``,                 ``kin_bound_alloc_track``
answers                                                ``kin_slot_alloc``
Admission request. Its valid is combinational from     ``kin_ingress_port``,                  ``kin_bound_ingress_track``
the landed event, which shows a landing register       ``kin_chunk_control``
clear, and admission selects among the requests in
the same cycle
Landing registers, whose valid is combinational from   ``kin_ingress_port``,                  ``kin_bound_ingress_track``
the landed event, into recovery's discard and group    ``kin_chunk_control``
matches
Landing registers into the scheduler's pending masks   ``kin_ingress_port``,                  ``kin_bound_ingress_track``
                                                       ``kin_scheduler``
The bank's landed event, combinational from the        ``kin_bank``, ``kin_xbar``             ``kin_bound_bank_egress``
result read request through the head table, through
the crossbar's merge into its landed registers and
into the landed ready of the later banks
Result read data, from the macro through the read      ``kin_bank``, ``kin_replicator``       ``kin_bound_bank_egress``
lane's bypass, into the replicator lane's output
register
Result beat ready, combinational from the egress       ``kin_egress_port``,                   ``kin_bound_bank_egress``
ports' ready, into the read lane's occupancy and       ``kin_replicator``, ``kin_bank``
output FIFO
Job ready, combinational from the job through the      ``kin_replicator``,                    ``kin_bound_bank_egress``
prepared-job match, into the job queue's output load   ``kin_chunk_control``
Free walker ready, combinational from the free         ``kin_bank``, ``kin_chunk_control``    ``kin_bound_bank_egress``
request through the pending-entry match, into
recovery's free selection
Issued chunk, combinational from the descriptor RAM    ``kin_scheduler``, ``kin_sequencer``   ``kin_bound_sched_seq``
and the withdraw and hold inputs, through the
sequencer's dispatch back to the issue ready and on
to the row requests
Result writes, combinational from the datapath's       ``kin_sequencer``, ``kin_bank``        ``kin_bound_seq_bank``
output registers through the partial select and the
write-back bypass, into the bank's direct write, and
the bank's write ready back into the write-back pop
Row beats through the alignment bypass as operands     ``kin_bank``, ``kin_sequencer``,       ``kin_bound_seq_bank``
and pass valid into the datapath's unpackers           ``kin_datapath``
=====================================================  =====================================  ============================

Two of these paths cross two boundaries. The egress ports' ready reaches the bank through the replicator, and
``kin_bound_bank_egress`` holds all three blocks. The banks' row beats reach the datapath through the
sequencer, and ``kin_bound_seq_bank`` holds the bank, the sequencer and the datapath's eight unpackers, which
contain all of the datapath's logic ahead of its first registers. The scheduler's issue also reaches the
banks through the sequencer, but only into the input of a request FIFO, so ``kin_bound_sched_seq`` times it
to the sequencer's output with the output budget. The result read data does not continue into the egress
ports, because the lane's output register takes it and the lane's push waits on the registered early flag.
The crossbar's landed registers drive the ports' admission requests and landing registers, so the crossbar
is not needed in ``kin_bound_ingress_track``.

The other connections have a register, or a few gates at most, on one side. They are listed below with that
side.

==========================================  ==================================================================
Connection                                  Side with a register or a few gates
==========================================  ==================================================================
Decisions to the ports                      A port decode and one multiplexer after the tracker lanes'
                                            registers
Stop, withdraw, cancel, free requests and   Registers in recovery
returns
Late and final events, drops, link-ready    Registers in the port
Landed events to the ports                  Registers in ``kin_xbar``
Candidates to the scheduler                 Registered at the scheduler's input
Reduction hold                              A state decode and an OR of registers in chunk control
Reduction idle                              One state condition in recovery. The scheduler's idle is
                                            combinational from the withdraw and the hold, and the AND of
                                            ``kin_reduce`` is held in ``kin_bound_ingress_track``
Prepared jobs and arms                      Registers in the scheduler and in the write-back
Result read requests                        Registers and a bank decode in the replicator
Early result flags                          Registered at the replicator's input
Row requests                                The input of the bank's request FIFO
Row beats to the sequencer's pass control   The bank's output FIFO, registers with a four-way multiplexer.
                                            Their path into the datapath is a crossing (above)
Credits, free counts and free dones         Registers in the bank
Context lookups and their answers           RAM read enables and stage registers in the GCT, and answers
                                            from registers. The replicator's lookup valid is combinational
                                            from the cancel, a register in recovery
Reservations and their answers              A state decode in the GCT, and a few gates of the GCT's state
                                            after the allocator's ready. That ready is combinational from
                                            recovery's registered return valid
Group operations and commands               Registers and state decodes
Controls and counters of ``kin_csr``        Registers in ``kin_csr`` and at its counter inputs
Datapath results to the sequencer           Registers at the datapath's output
Result starts and dones to chunk control    A register in the write-back. Chunk control does not use the
                                            result done
Replicator lanes to the egress ports        Inside ``kin_egress``, which is synthesized whole
Crossbar bank blocks to the write ready     Inside ``kin_xbar``, a block of ``make synth`` not yet run
                                            (section 11.5)
==========================================  ==================================================================

11.7.2 Wrappers
~~~~~~~~~~~~~~~

The wrappers are listed below. A block named with a number is the instance of that port or bank, and the
others of its kind are wrapper ports.

============================  ====================================  ========================================================
Wrapper                       Blocks                                Boundary
============================  ====================================  ========================================================
``kin_bound_ingress_xbar``    ``kin_ingress`` (eight ports),        The sixteen payload streams drive the bank's block.
                              ``kin_xbar_bank`` (``BANK=0``)        A port's write ready is the OR of the block's payload
                                                                    and result grants and an input that stands for the
                                                                    other seven banks, as in ``kin_xbar``. The rotating
                                                                    priority mask enters through a register, as it leaves
                                                                    one in ``kin_xbar``
``kin_bound_alloc_track``     ``kin_slot_alloc``,                   Charges and account checks from chunk control, and the
                              ``kin_chunk_control``                 charge answer and account result back, as in
                                                                    ``kin_top``
``kin_bound_bank``            ``kin_xbar_bank`` (``BANK=0``),       The block's payload and result staging into the bank
                              ``kin_bank``                          and the pops back, as in ``kin_store``
``kin_bound_ingress_track``   ``kin_ingress_port`` (0 and 1),       Admission requests and decisions, landing registers,
                              ``kin_chunk_control``,                stop broadcast, late and final events, candidates,
                              ``kin_scheduler``                     withdraw, hold, issue and idle, as in ``kin_top`` and
                                                                    ``kin_reduce``
``kin_bound_bank_egress``     ``kin_chunk_control``,                Result reads and beats, jobs and their dones, served
                              ``kin_bank`` (0), ``kin_xbar``'s      jobs, cancels, busy queries, free walker requests and
                              landed merge, ``kin_replicator``,     landed events, as in ``kin_top``, ``kin_store``,
                              ``kin_egress_port`` (0)               ``kin_xbar`` and ``kin_egress``
``kin_bound_sched_seq``       ``kin_scheduler``,                    Issue and issue ready, and the AND of the two idle
                              ``kin_sequencer``                     flags, as in ``kin_reduce``
``kin_bound_seq_bank``        ``kin_sequencer``, ``kin_bank``       Row requests and beats and result writes, as in
                              (0), ``kin_unpack`` (eight)           ``kin_top``, and the pass valid, type and operands into
                                                                    the unpackers, as in ``kin_datapath``
============================  ====================================  ========================================================

The other seven banks' grants, taken as an input, see the input budget rather than their own logic. Their
logic is that of bank 0 with another constant in the bank compare, so the path through bank 0 stands for them.
The same holds for the landed events of banks 1 to 7 in ``kin_bound_bank_egress``. ``kin_xbar`` has no module
of its own for the merge of landed events, so the wrapper holds a copy of it, which must be kept in step with
``kin_xbar`` by hand. Bank 0 comes first in the merge, so its event passes every later bank's check on its
way to that bank's ready. The ready of banks 1 to 7 leaves with the output budget, which covers the few gates
of their landed queue. Both sequencer wrappers hold about 1.2 million cells by the block rows of section 11.2,
because the sequencer alone has 956,200.

``kin_bound_alloc_track`` left chunk control's issue input unconnected until this revision, and
``kin_bound_bank`` left the bank's early result flag unconnected. Both are wrapper ports now. The allocator
wrapper's runs below were made with the issue input undriven and were not run again.

The boundary nets of each wrapper are given to ``SYN_CROSS`` as below. The nets between two blocks carry
the wrapper's own signal names, and a pattern that also matches a wrapper port only adds paths with the usual
budgets to its group.

============================  ==============================================================================
Wrapper                       ``SYN_CROSS``
============================  ==============================================================================
``kin_bound_ingress_xbar``    ``*grant*,*land_grant* *wr_valid*``
``kin_bound_alloc_track``     ``*charge_ok*,*acct_done*,*acct_zero*,*return_ready*
                              *charge_valid*,*return_valid*,*acct_valid*``
``kin_bound_bank``            ``*bank_valid*,*land_valid* *bank_pop*,*land_pop*``
``kin_bound_ingress_track``   ``*adm_valid*,*adm_req* *landing* *reduce_idle* *rsp*``
``kin_bound_bank_egress``     ``*bank_landed* *rbeat* *rbeat_ready* *job_ready* *free_ready*``
``kin_bound_sched_seq``       ``*issue* *issue_ready*``
``kin_bound_seq_bank``        ``*rwrite* *row_valid*,*row_beat* *dp_operand*,*dp_valid*``
============================  ==============================================================================

11.7.3 Runs
~~~~~~~~~~~

The runs are listed below, with the flow's own time and peak memory. The allocator wrapper was run on commit
e30be22, with reset timed, by ``make synth SYN_TOP=kin_bound_alloc_track SYN_NAME=alloc_track
SYN_FILELIST=syn/bound/bound.f SYN_MEMORY=6000 SYN_CORES=2 SYN_SECONDS=2100
SYN_CROSS="charge_ok*,acct_done*,acct_zero*,return_ready*
charge_valid*,charge[*,return_valid*,return_item*,acct_valid*,acct_group*"``. Its timing step took 235 s,
158 s of them in the buffering. Its run on the RTL of commit 3fc7634, with reset as a false path, failed by
430 ps at 1,684 endpoints, and its flow took 4,743 s, 2,329 s of them in ABC, because full-size test builds
used up the machine's memory for about half an hour of it. The crossbar wrapper was run on commit 3fc7634 by ``make synth SYN_TOP=kin_bound_ingress_xbar
SYN_NAME=ingress_xbar SYN_FILELIST=syn/bound/bound.f SYN_MEMORY=6000 SYN_CORES=2 SYN_CROSS="grant*,land_grant*
wr_valid*"``. Its timing step took 1,340 s to the slack at both corners, 1,244 s of them in the buffering
while the machine had no memory left. The target then failed, because the second group's pattern
(``wr_valid*``) matched no net of the netlist, whose nets there carry the port names of the ingress block
(``u_ingress.o_wr_valid``). The run therefore has the summary, both corners and the grant group,
but neither the port beat group nor the lists of the ten worst paths. The figures of the earlier run, on the
RTL of commit 2de77fd, were 733,333 cells, 152,643 um2 and 254 ps of slack.

==========================  =========  =================  =======  =======  =======
Wrapper                     Total (s)  Flow               SS (ps)  FF (ps)  Failing
==========================  =========  =================  =======  =======  =======
``kin_bound_ingress_xbar``  3,662      2,292 s, 2,659 MB  +279     +993     0
``kin_bound_alloc_track``   1,482      1,245 s, 1,753 MB  -461     +518     1,139
==========================  =========  =================  =======  =======  =======

The worst path through each boundary is listed below, with its cell levels and, in parentheses, the buffers
among them. The answers to chunk control are the charge answer, the account result and the return ready, and
the requests to the allocator are the charges, the account checks and the never-written returns. The slack of
the worst path through a group of nets bounds every path through the group.

=====================================  ==========================================  ==============================================  =======  =======
Boundary                               Start                                       End                                             SS (ps)  Levels
=====================================  ==========================================  ==============================================  =======  =======
Crossbar grant to port write ready     Bank block's staging ``wr_pos_r``           Port 1, VC 0 buffer ``next_r``                  +279     45 (20)
Answers to chunk control               ``u_slot_alloc/o_charge_ok[0]`` register    ``u_slot_alloc/u_totals/charged_r``             +889     28 (16)
Requests to the allocator              ``u_recovery/o_return_valid`` register      ``u_slot_alloc/limit_base_r`` (fairness limit)  +5       51 (16)
=====================================  ==========================================  ==============================================  =======  =======

The crossbar run meets 480 MHz with 279 ps to spare, and by 993 ps at the fast corner. Its worst path through
the grants has the run's worst slack, so it is a worst path of the run. It starts at the staging's write
position register in the bank's block, runs through the room limit to the grant and leaves the block near 900
ps, then runs through port 1's write ready into its buffer's ``next_r`` register at 1,735 ps. The port beats
into the crossbar were not timed as a group on this revision (see above). On the earlier RTL the worst path
started at port 1's beat register and ran through bank 0's compare, prefix counts and room limit to port 6's
write ready (254 ps). One bank's block alone failed by 61 ps before its ranks were counted in thermometer
codes (section 11.2), because it is given both 30 percent budgets on this path.

Both boundaries between the slot allocator and chunk control meet on commit e30be22. The worst path through
the charge answer, the account result and the return ready runs from the answer register into the
allocator's own totals, arriving at 1,122 ps, so every path from them into chunk control has at least 889 ps
of slack. The worst path through the requests starts at the never-written return of ``u_recovery`` and
reaches the allocator's fairness limit base at 2,021 ps, with 5 ps of slack. On commit 3fc7634 the requests'
worst path ran from the tracker's classification to the read enable of an account RAM macro, with 673 ps of
slack.

The run fails by 461 ps at 1,139 endpoints. Seven of its ten worst paths run from the reservation input
(``i_resv_valid``, with the input budget) into the fairness limit base (``limit_base_r``), 49 levels with 15
buffers among them on the worst. The other three, and the worst path from register to register, which fails by
376 ps, run from the share register into the claims, as in section 11.3. Alone the allocator reported neither the
reservation input nor the limit base among its ten worst paths. The failing endpoints were not read by
block, so it is not known whether chunk control has failing endpoints of its own in this run. Alone it fails
by 16 ps at one endpoint (section 11.2).
