==========================================
Khoper-INA Design Review Record
==========================================

1. Scope
========

The architecture plan was reviewed before any RTL was written, by reviewers who had no part in it and were
given only the requirements and the plan. Each finding below is a concrete case that the plan handled wrongly,
the fix that the plan and the specification now carry, and the test that covers it. A second review of the
revised plan followed, and its cases are in section 3. Architecture changes made later get the same review
and are added here.

A test marked "unit level" exercises the fix in its block's own testbench. "Not yet" means that no passing
test shows the case at present.

2. First review
===============

The findings of the first review are listed below.

======  ==============================================  ========  ==================================================  ============================
ID      Failing case                                    Severity  Fix                                                 Covered by
======  ==============================================  ========  ==================================================  ============================
DR-1    A multicast started at result beat 0 reads      serious   The bank counts the result beats written and a      store_bank and egress_unit
        beat 1 before the tree writes it, and at a                result read never passes that count. A parent's     (unit level)
        non-root it overtakes the parent's result as              result becomes final only after its tlast checks.
        it lands.
DR-2    Back-to-back one-beat chunks on every port      serious   Admission takes two headers per cycle. Chunks of    top_one_beat_rate_ci, which
        offer four headers per cycle against one                  three beats or more stream at full rate, and all-   fails: 0.95 contributions
        admitted.                                                 one-beat traffic is admitted at half rate, which    admitted per cycle (known
                                                                  the specification states.                           issue)
DR-3    Reclaiming a retained result under pressure     serious   No reclaim. A retained result is freed only at its  track_basic and track_random
        frees the wrong bank's slot, and a child that             release or once every child has acknowledged it.    (unit level), top_acks and
        lost the result can never get it back, so its             Release of s-4 needs every child seen for s,        top_ops_flood
        group hangs.                                              stored or not.
DR-4    A non-root's partial waiting for contribution   serious   The replicator has one lane per virtual channel,    egress_unit (unit level),
        credits blocks a multicast queued behind it.              each with its own job queue and read stream.        top_egress_stall (a result
                                                                                                                      passes a partial without
                                                                                                                      credit)
DR-5    A discard frees the slots of a packet still     serious   The entry refuses contributions while discarding,   ingress_port and track_late
        landing, whose later beats then overwrite                 landing packets stop at their next beat, and the    (unit level),
        another group's operands.                                 slots are freed only once none is landing.          top_discard_landing

DR-6    Two refused packets at the heads of two ports   serious   A refused packet is dropped and counted at once,    track_space (unit level),
        each block the other group's admitted child.              and its credits return. It never waits at the head  top_pool_share
                                                                  of its FIFO.
DR-7    A parent's result poisoned on tlast after the   serious   The parent's result is final only after its tlast   top_late_errors
        multicast started sends bad data with a clean             checks, and a late error discards the chunk for
        tlast.                                                    the children's retransmissions to repair.
DR-8    A group-wide base pointer makes results that    serious   No base pointer. Each tracker entry holds its own   track_random (unit level)
        become final out of order either stale a                  sequence. The protocol model reuses entries.
        needed retransmission or overrun a legal
        chunk.
DR-9    A reset of the engine alone leaves the switch   serious   A link-ready output per port. While it is low the   ingress_port and egress_unit
        core's credit counters out of step, and an                switch core zeroes its credits and abandons         (unit level), top_reset and
        unfinished output packet runs into the next               packets in both directions. When it rises both      top_reset_busy
        header.                                                   sides hold their full allotment.
DR-10   The store cannot hold the worst-case skew plus  serious   No reclaim. The skew target uses a random offset    Not yet: the skew tests do
        four retained results per group.                          per child of 0 to 800 cycles. The pattern in which  not pass yet
                                                                  every group's same child lags 800 cycles exceeds
                                                                  one bank and is reported as measured.
DR-11   With only the first beat choosing its quarter,  serious   Beat b of a chain is placed in quarter (q0 + b)     store_bank and store_traffic
        the bank taking a result writes payload at                mod 4, so two streams collide at most once per      (unit level)
        0.98 beats per cycle against 0.94 arriving.               chunk. Bank staging is sized by a per-quarter
                                                                  simulation.
DR-12   The chunk tracker needs more read-modify-       serious   Readiness comes from the ports' landing registers.  track tests (unit level)
        writes per chunk than one RAM port gives, and             The tracker runs two lanes, each taking one
        the timeout sweep starves.                                operation per cycle, and the sweep has a forced
                                                                  slot every 8 cycles.
DR-13   A 128-lane tree with a 128-lane combiner is     serious   The RTL is parameterised, and synthesis runs the    Blocks in the Synthesis section;
        far too large for synthesis and layout here.              datapath at a quarter of its width and keeps the    layout of the datapath not run
                                                                  lane operator's hierarchy. The combiner has 64
                                                                  lanes used twice. Layout runs only for the lane
                                                                  operators, not for a reduced datapath.
DR-14   At a non-root every chunk costs 9(B + 1) beats  minor     Throughput targets are measured with the engine as  Not yet: the throughput test
        each way, so contributions cannot fill the                root.                                               does not pass yet
        ports.
DR-15   A 16-beat credit FIFO has no margin over the    minor     FIFOs of 32 contribution and 16 result beats, with  ingress_port (unit level)
        credit round trip, and admission at the FIFO              headers admitted ahead of the FIFO head.
        head leaves a gap after every packet.
DR-16   A single-cycle round-robin over 1,024 groups    minor     Two-level arbiter over 32 blocks of 32 groups with  common_rr_arb2_full (unit
        is about 23 logic levels.                                 registered summaries.                               level)
DR-17   A queued replay of result s-4 delays its        minor     Release advances the sequence at once and cancels   track_basic (unit level),
        release, so every child's chunk s+4 overruns.             queued jobs. A running job's slots are freed when   top_release_replay
                                                                  it ends.
DR-18   A job started between an abort's epoch bump     minor     Jobs carry the epoch captured for the group's       top_abort_multicast
        and its cancel sends old data with the new                entries, which an abort does not change, and the
        epoch.                                                    abort cancels queued jobs right after the bump.
======  ==============================================  ========  ==================================================  ============================

3. Second review
================

The second review worked six further cases through the revised plan. Each held for the plan, and the
specification now settles them as below.

======  ==============================================  ========  ==================================================  ============================
ID      Failing case                                    Severity  Fix                                                 Covered by
======  ==============================================  ========  ==================================================  ============================
SR-1    Idle groups keep their last four results for    serious   Children acknowledge each result with a header-     track_random (unit level),
        good. With enough idle groups a bank fills                only packet. Once every child has acknowledged,     top_acks and top_ops_flood
        with retained results and a live group's chunk            the result's slots are freed and the entry stays
        is refused on every retransmission.                       complete until its release.
SR-2    Admission counts free slots per bank, but a     serious   When the preferred quarter has no free slot, the    store_bank (unit level)
        chain's next beat needs a slot in one quarter,            next beat is placed in the next quarter that has
        which may be full while others have room.                 one, and the rotation continues from there.
SR-3    Installing a group under traffic reserves       serious   Install succeeds only if, in every bank the group   ingress_slot_alloc (unit
        slots that other groups already occupy, so a              uses, the available slots less all unfilled         level), top_install_space
        later beat within the reservation finds no                reservations cover the new reservation, claimed in  and top_commands
        slot.                                                     the same step. Otherwise it ends NO_SPACE.
SR-4    Children of one chunk send different element    serious   The first admitted contribution fixes the chunk's   track_classes (unit level),
        counts, so the sequencer reads past a short               count. A later contribution or parent's result      top_drops and
        chain into another group's slots.                         with another count is dropped as COUNT.             top_count_timeout
SR-5    An abort frees the slots that a running         serious   The abort's quiesce also waits until no replicator  track_abort (unit level),
        multicast still reads, so children receive                job of the group runs on either lane.               top_abort_multicast
        another group's data.
SR-6    Groups at the same sequence retain their        serious   The result of chunk s of group g overwrites child   track_random (unit level)
        results in the same banks, which overflow                 ((s + g) mod 8) mod min(n, 8), so groups at one
        while others have room.                                   sequence spread their results over the banks.
======  ==============================================  ========  ==================================================  ============================

4. Review of the store and latency changes
==========================================

The operand store was changed to take a random bank per packet at full rate (three grants per bank into 128
beats of RAM staging, a landing engine for parents' results, and result read lanes that take one request per
cycle), and a shorter latency path was planned (express issue, prepared replicator jobs and FIFO bypasses).
Both plans were given, with the requirements only, to a reviewer who had no part in them. The findings are
listed below. The latency path was taken into the engine later, with the fixes of RV-2 and RV-3, and its
column was replaced by the path measured at the top level (RV-1).

======  ==============================================  ========  ==================================================  ============================
ID      Failing case                                    Severity  Fix                                                 Covered by
======  ==============================================  ========  ==================================================  ============================
RV-1    The planned latency column is worked from the   serious   The column is now measured. ``top_latency``         top_latency
        one-beat, two-child case, counts no cycle for             prints the cycle of every step of the path for
        the alignment FIFO and uses a shorter header              each of its 32 cases, and the microarchitecture
        delay than the replicator section, so the                 gives the worst case step by step. The alignment
        worst case reaches 48 to 49 cycles.                       queue now passes a row beat in the cycle it
                                                                  arrives.
RV-2    A prepared job that absorbed the tracker's      serious   A tracker job is absorbed only by a slot that       egress_unit and egress_random
        job is freed without its done when the                    holds its context. A tracker job that arrives       (unit level, with the group
        group's context lookup returns closing, so                earlier drops the slot and runs from the queue,     closing at the lookup and the
        the entry is never released.                              and a slot whose lookup is in flight is freed       tracker's job before the
                                                                  only after the answer. The RTL first built          lookup returns)
                                                                  absorbed only after the lookup, but sent the
                                                                  result twice when the tracker's job came first.
                                                                  ``a_free_owes_done`` requires the done on every
                                                                  free of a slot that absorbed a job.
RV-3    An ingress bypass beat takes the output entry   serious   A bypass beat never takes the place of a read in    ingress_buffer and
        that a read-ahead already in flight will fill,            flight. A read that returns in the same cycle       ingress_buffer_16 (unit level,
        so one beat is lost or reordered.                         takes the first free output register and the beat   over 200 pushes into a read
                                                                  the one behind it, and with both taken the beat     in flight per run, and no
                                                                  goes to the RAM. The first RTL made the bypass      cycle without a head while
                                                                  wait for reads in flight, which left the head       the FIFO holds beats)
                                                                  empty for a cycle under back-to-back pops.
RV-4    Two parents' results to one bank interleave     serious   Holds in the engine: the landing engine keeps a     store_bank (three landings
        beat by beat in the result staging, and one               cursor per stream (port and virtual channel), so    at once, interleaved beat by
        landing cursor writes one into the other's                interleaved beats follow their own chains. The      beat)
        chain.                                                    microarchitecture now states it.
RV-5    A late error in the middle of a parent's        serious   Holds by the chunk protocol: a parent's result is   top_late_errors
        result leaves the retained chain half                     final only after its tlast checks, and a late
        overwritten, and a reader could send it as a              error discards the chunk, which the children's
        valid result.                                             retransmissions repair. No reader is started on
                                                                  a chain that is not final.
RV-6    The store's 97.8% over 20,000 cycles does not   minor     The acceptance target is measured at the top        top_throughput_ci, which
        show 95% at the engine over 200,000 cycles,               level over 200,000 cycles with children on random   fails at no more than 28.43%
        since a saturated bank drains 0.74 beats per              ports. A second payload lane that takes another     (known issue)
        cycle.                                                    stream's beat on a quarter conflict is not built.
RV-7    The staging's 768 register-file macros are in   minor     Open for the budget. The macros take 78,447 um2     store_traffic_two_columns
        no budget, and the stated capacity (128)                  (Khoper-INA Microarchitecture, section 7.6). A      (two grants accept 88.7%)
        differs from body plus head (136).                        deeper, narrower staging of two columns saves 19%
                                                                  but accepts too few beats, so none is built. The
                                                                  room counter uses 128 beats, and the head only
                                                                  holds beats already counted in it.
======  ==============================================  ========  ==================================================  ============================

5. Finding of the drain measurement
===================================

The fault below was found at the top level by the drain phase of the throughput measurement, after the
reviews. An escape chunk was designed first and not adopted, because an independent review found that it can
still deadlock. The fault is fixed by the slot charging revision of section 6.

======  ==============================================  ========  ==================================================  ============================
ID      Failing case                                    Severity  Fix                                                 Covered by
======  ==============================================  ========  ==================================================  ============================
DM-1    With chunk timeout 0 and the pool exhausted,    serious   Fixed. Each chunk is charged whole at its first     top_charge_exhaust (forty
        partly collected chunks of many groups hold               admitted contribution in every bank its group       groups on a pool of 32
        every shared slot, each missing a payload                 uses, so no chunk is ever partly collected for      chunks, every chunk
        that was refused for space. Every                         lack of space, and a refused child gets a retry     completes) and
        retransmission of a missing payload is                    notice. The escape chunk (the last 128 shared       top_throughput_ack_ci. The
        refused again and no chunk completes.                     slots of each bank kept for one chunk at a time)    drain runs without
                                                                  was not adopted: a former escape chunk's retained   acknowledgements stop at
                                                                  result can keep the next one from fitting for       the reference model (known
                                                                  ever, and election has no fairness.                 issue)
======  ==============================================  ========  ==================================================  ============================

6. Review of the slot charging revision
========================================

Slots were first charged per packet in the packet's own bank. That left partly collected chunks holding the
shared slots (DM-1), so the plan was revised to charge each chunk as a whole at its first admitted
contribution, with retry notices to refused children and hosts that acknowledge every result. The revision was
reviewed in the same way as the plan, and its seven cases and their fixes are listed below.

======  ==============================================  ========  ==================================================  ============================
ID      Failing case                                    Severity  Fix                                                 Covered by
======  ==============================================  ========  ==================================================  ============================
CR-1    A bank is fully charged and its two free slots  serious   The quarter rotation is a preference only. A beat   store_last_slots (unit
        lie in one quarter. A charged two-beat                    whose preferred quarter has no free slot takes a    level, 249 fallbacks)
        contribution puts beat 0 there, finds no slot             slot in any quarter that has one, so a charged
        in the next quarter for beat 1, and its port              beat always finds a slot.
        stalls behind a chunk that waits on that port.
CR-2    Two first headers of one chunk in one cycle     serious   Charges are decided in admission order in every     top_charge_pair and
        both see the entry empty and both charge the              bank, the second against the totals the first       top_charge_follow
        chunk, or the second is refused although the              leaves. A contribution that meets an older
        chunk was charged.                                        unanswered charge of its entry takes that charge's
                                                                  outcome.
CR-3    With one acknowledgement per result per child,  serious   Every beat the hosts present counts as offered,     The loss account of every
        contributions at full rate and their                      acknowledgements and retransmissions included,      measurement window
        acknowledgements exceed a port's beat rate, so            and the beats of packets not dropped count as       (top_loss_account_ci)
        95% of the contribution beats alone cannot be             accepted.
        accepted.
CR-4    A later header gives a smaller count than the   serious   The count and the beats per child are recorded      top_charge_count
        first. It is admitted without a charge, the               with the charge, and a later contribution or
        sequencer reads past its last beat, and slots             parent's result with another count is dropped as
        charged and never written are never returned.             ``COUNT`` before any beat is written.
CR-5    A 32-child group needs 128 slots in every bank  serious   The fair share compares the group's shared use      ingress_slot_alloc (unit
        per chunk, and under steady eight-child                   before the charge. Each bank keeps a claim for its  level). top_charge_claim
        traffic freed slots keep going to small                   oldest charge refused for lack of free slots,       fails on a reference model
        charges, so the large group is never charged.             which other shared charges may not pass, for        limit (known issue)
                                                                  ``CLAIM_TIME`` x 16 cycles.
CR-6    The skew budget left out landing, reduction     minor     The budget row is corrected, and the lagging-child  top_skew_lag_ci, which does
        and results awaiting acknowledgement, and with            pattern is held to the skew target.                 not drain (known issue)
        whole-chunk charges the lagging-child pattern
        spreads over all eight banks.
CR-7    A non-root engine whose parent's pool is full   minor     A notice from the parent marks the partial, and     track_parent_notice (unit
        resends its partial on every notice, so a                 the resend is queued once ``RESEND_DELAY`` x 16     level) and top_charge_resend
        32-beat partial loops about every 50 cycles.              cycles have passed.
======  ==============================================  ========  ==================================================  ============================

7. Review of the result read and served view revision
======================================================

Result rounds under load left idle cycles inside their packets, because the row reader took the quarters
that a result read needed, and a parent's result that came back within a few cycles of the partial was
dropped as a duplicate. The bank's grant order was revised to serve result reads whose packet has begun
first and to read a result early only behind a paced write, and the egress ports keep an open result packet
on the wire ahead of the contribution channel. The replicator shows every ended send-up to the job
queue. The store and replicator revisions were reviewed in the same way as the plan. RR-6 was found by a
testbench probe of the egress port with rounds sent back to back beside a send-up. The cases and their
outcome are listed below. Cases RR-1 and RR-4 have no fix and stand among the known issues of the project
overview (Khoper-INA, Known issues).

======  ==============================================  ========  ==================================================  ============================
ID      Failing case                                    Severity  Fix or reason for none                              Covered by
======  ==============================================  ========  ==================================================  ============================
RR-1    A direct result paced by four writes in         serious   None. Each delay of the write after it is paced     Not yet.
        consecutive cycles is then delayed three times            would need a bound in the sequencer's write-back    top_result_length_checked
        by one cycle (beats of a 32-child result in               queue, in the other banks' row reads and in the     fails on it (listed)
        the write-back queue, or refused row reads).              combined path. The cases that remain are listed in
        The first delay gives a lead of 4, where the              Khoper-INA Microarchitecture, section 7.4.
        write meets its own read's quarter and is
        buffered (lead 2). The second gives lead 1,
        which a buffered write still meets, and the
        third holds the read inside the packet.
RR-2    A begun lane that pauses on its own ports       serious   A begun lane that is not reading in this cycle and  a_begun_granted in every
        takes the buffered result write's quarter at              holds three beats in its output FIFO ranks below    test (no directed test)
        each resume. After one give-way, two resumes              the buffered result write and the other begun
        bring the lead to 1 and put an idle cycle into            lane.
        a packet whose ports are all ready.
RR-3    A held payload write is refused by the row      serious   A held write on its fourth waiting cycle keeps      a_stall_bounded and
        reader, a lane's last beat, the other lane,               every requester out of its quarter, and a lane      a_urgent_written in every
        the first lane's next packet at beat 1 and the            before beat 0 keeps out of the quarter just before  test
        buffered write. It waits 5 cycles against the             a held write. A begun lane that meets that fourth
        bound of 4.                                               cycle loses one beat (listed).
RR-4    The result child's chain took a slot of the     serious   None. A slot taken from another quarter's pool      Not yet (listed)
        next quarter because the preferred pool was               breaks the rotation, and the failed guess costs
        empty. The read's guess fails and leaves an               the round one cycle, or two when two pools are
        idle cycle on every port of the round.                    empty and the lane then goes second to the other
                                                                  begun lane.
RR-5    The row reader waits a cycle at about every     minor     No change of rank, because a beat that a begun      store_bank (unit level)
        row while a lane is begun. Four chains per                lane misses is an idle cycle on every port of its
        bank lose up to one pass in five.                         round. The row reader's measured rate is given in
                                                                  Khoper-INA Microarchitecture, section 7.1.
RR-6    At a non-root engine a send-up on one port of   serious   An open result packet keeps its port, and a result  egress_result_hold (unit
        a round takes every other beat of that port in            header with payload is taken only into an empty     level) and
        round-robin order. The port's result FIFO                 port FIFO. A contribution beat then goes between    top_result_length_mix
        fills and the round stops on all its ports. A             two packets, and a later round's header waits one
        contribution beat sent between two                        cycle on all its ports.
        back-to-back rounds fills it one cycle into
        the next.
SV-1    A result start waits two cycles in selection    serious   The tracker lane compares the answer's entry and    track_served_start (unit
        behind two owed sweeps. The parent answers a              sequence with the shown send-ups at s3 and does     level)
        one-beat partial in the cycle of its last                 not count a matching send-up that is still in
        beat, and at s4 the answer meets the result               flight.
        start still in flight and is dropped as
        duplicate.
SV-2    A send-up absorbed before its prepared job      minor     A slot that absorbs its job after the end stays     track_served_resend (unit
        ends counts until its done. Other dones can go            shown until its done, and a done never clears the   level)
        ahead of that done, and a prompt answer                   record of a shown send-up.
        reaches s3 four cycles after the last beat on
        the wire.
SV-3    The served timing takes the parent's header     minor     The timing table starts the answer in the cycle of  egress_served_timing and
        one cycle after the last beat, but an answer              the last beat and gives a margin of 4 cycles.       top_result_prompt
        in the same cycle is allowed.
======  ==============================================  ========  ==================================================  ============================
