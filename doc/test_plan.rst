=======================================
Khoper-INA Test Plan
=======================================

1. Cases from the protocol models
=================================

Each counterexample of the protocol models (interface specification, section 10.5) becomes a directed
top-level test. The cases are stated at full size below, and the table names the test that repeats each
one. A test that does not pass yet is listed with its reason in ``dv/tests/known_failures.txt``.

=======  ======================  =========================================================================
Case     Test                    Notes
=======  ======================  =========================================================================
T-MC-1   top_ack_replay          Port 0 takes one beat of the replay, then the ACKs arrive
T-MC-2   top_replay_flood        Replays are optional in the model, the multicasts are required
T-MC-3   top_resend_parent       The first result must be dropped as DUPLICATE
T-MC-4   top_count_timeout       Also checks TIMEOUTS and the TIMEOUT interrupt
T-MC-5   top_discard_seen        The error log must stay empty
T-PL-1   top_same_entry          Either copy may be the admitted one
T-PL-2   top_next_chunk          Each child sends chunk s + 4 at the negedge after result s arrives
T-PL-3   top_ack_release         The ACK may be admitted or dropped as UNEXPECTED
PL-3     top_ops_flood           Headers on every port while issue, completion, acknowledgement free and
                                 release run (no stimulus below, because the case is a load)
T-AB-1   top_abort_half          Also checks SLVERR for a command written while the abort runs
T-INS-1  top_install_first       Chunks start to start + 3 are sent in a random order
=======  ======================  =========================================================================

::

   Each case is stated at full size (window 4, eight tracker entries per group,
   release of chunk s - 4 on chunk s).  "Group G" is installed at the root unless
   the case says otherwise, with two children c0 (port 0) and c1 (port 1), start
   sequence S, and a chunk of 4 beats.  Expected values of result data come from
   the reference model.  Drop counters are the per-port drop counters named by
   their reason.  Every case ends by checking that each bank reads free plus
   allocated equal to 1,024 and that the group's accounts read zero once the
   group is retired.

   T-MC-1  ack free during a running replay  (counterexample MC-1)
     Stimulus:
       1. c0 sends chunk S, c1 sends chunk S, 32 beats each.  Withhold result-VC egress credits
          on port 0 after the multicast of result S has been sent to both.
       2. c0 sends chunk S again (a retransmission), so a replay of result S to
          c0 is queued; give port 0 one credit so that the replay starts and
          then stalls after its header.
       3. c0 and c1 send ACK for chunk S while the replay is stalled.
       4. Return the credits on port 0.
     Expected:
       - The replay to c0 completes with result S, bit-identical to the
         multicast copy.
       - Entry S goes to done after the second ACK; its result slots are freed
         only after the replay's last beat (allocated slots in the result bank
         drop by 32 after the replay ends, not before).
       - A further copy of c0's chunk S is dropped and counted as duplicate.

   T-MC-2  replay flood while the multicast is queued  (counterexample MC-2)
     Stimulus:
       1. Withhold result-VC egress credits on ports 0 and 1.
       2. c0 and c1 send chunks S and S + 1; then both send chunk S again three
          times each while results S and S + 1 are final and their multicasts
          are queued.
       3. Return all credits.
     Expected:
       - Every copy is dropped and counted (replay reason).  No replay is
         queued while the multicast of S is queued, and no multicast is lost.
       - Both children receive results S and S + 1 at least once, and every
         copy carries the reference data.
       - The group then runs chunks S + 2 to S + 9 to completion (no hang).

   T-MC-3  parent result while a resend reads the partial  (counterexample MC-3)
     Stimulus (engine installed as non-root, parent on port 7):
       1. c0 and c1 send chunk S of 32 beats; the engine sends partial S up.
       2. c1 sends chunk S again, so a resend of partial S is queued.  Withhold
          contribution-VC egress credits on the parent's port so that the
          resend starts and stalls after its header.
       3. The parent sends result S while the resend is stalled.
       4. Return the credits; the resend completes.  The parent, seeing the
          resend as a retransmission, sends result S again.
       5. While the second result S is landing (stall its payload on the input
          side), c0 sends chunk S again.
     Expected:
       - The first result S is dropped and counted as duplicate; the resend carries partial
         S unchanged (bit-identical to the first send up).
       - The second result S becomes final after its tlast checks, is
         multicast to c0 and c1 with the parent's data, and the engine sends
         one ACK for S to the parent.
       - The contribution in step 5 is dropped and counted as duplicate, and no
         resend follows it.

   T-MC-4  wrong element count fixes the chunk, then times out  (MC-4)
     Stimulus:
       1. c0 sends chunk S with element count 100 (FP32) while the group uses
          512; then c1 sends chunk S with count 512.
       2. Wait for the chunk timeout.
       3. c0 and c1 retransmit chunk S with count 512.
     Expected:
       - c1's first packet is dropped and counted (count reason).
       - The chunk is discarded at the timeout; its slots are freed.
       - The retransmissions are admitted, and result S (count 512) is correct.

   T-MC-5  discard after the chunk was fully seen  (counterexample MC-5)
     Stimulus:
       1. Run chunks S to S + 3 to completion on both children.
       2. c0 sends chunk S + 4 (slow: stall its payload after beat 1), c1 sends
          chunk S + 4; this releases chunk S.
       3. c0's packet ends with poison on tlast, which discards chunk S + 4.
       4. c0 and c1 retransmit chunk S + 4.
     Expected:
       - Chunk S is released once: its entry serves S + 8 after step 2 and
         again after step 4 (no second release, no error log entry).
       - Result S + 4 is correct after step 4; chunk S + 8 from both children
         is admitted afterwards.

   T-PL-1  same entry on both admission lanes in one cycle  (PL-1)
     Stimulus:
       1. Present the headers of c0 and c1 for chunk S in the same cycle on
          ports 0 and 1, with both ports' FIFOs otherwise empty.
       2. Present two copies of c0's chunk S + 1 in the same cycle on ports 0
          and 2 (the switch core may route one child's packets over two ports).
       3. c1 sends chunk S + 1.
     Expected:
       - Chunk S is admitted from both children and its result is correct.
       - Of the two copies in step 2 exactly one is admitted; the other is
         dropped and counted as duplicate, and only one copy's slots are
         charged.

   T-PL-2  next chunk right after a result  (PL-2)
     Stimulus:
       1. Both children send chunks S to S + 3 back to back.
       2. Each child sends chunk S + 4 in the first cycle in which it holds
          result S (ingress model reacts to the result's last beat at once).
     Expected:
       - Chunk S + 4 from both children is admitted (no overrun drop), and the
         group runs to S + 12 without a drop.

   T-PL-3  acknowledgement and release in the same cycle
     Stimulus:
       1. Run chunks S to S + 3.  Hold c1's ACK for chunk S.
       2. c0 and c1 send chunk S + 4 (this releases chunk S) and, in the same
          cycle as c1's chunk S + 4 header, c1's ACK for S arrives on another
          port.
     Expected:
       - The ACK for S is dropped and counted (unexpected), or, if it is admitted
         before the release, chunk S goes to done and is then released; in
         both orders entry S serves S + 8 afterwards and the result slots of S
         are freed exactly once.

   T-AB-1  abort with half the operands present
     Stimulus:
       1. c0 sends chunks S and S + 1; c1 sends chunk S only; stall c0's chunk
          S + 1 payload mid-packet.
       2. Abort group G with its current epoch E.
       3. Release the stalled payload; c0 and c1 send chunk S + 1 with epoch E.
       4. Install G again with epoch E + 1 and start S; both children send
          chunk S with epoch E and then with epoch E + 1.
     Expected:
       - The abort completes with an interrupt only after the stalled packet
         stops writing; its remaining beats are counted as dropped.
       - After the abort the group's accounts read zero in every bank.
       - Packets with epoch E are dropped and counted (epoch reason) after the
         abort; result S of epoch E + 1 is correct and carries epoch E + 1.

   T-INS-1  first chunks after install
     Stimulus:
       1. Install G with start S; both children send chunks S to S + 3 in any
          order, then S + 4.
     Expected:
       - Chunks S to S + 3 complete with no release error; chunk S + 4 releases
         chunk S exactly once.

2. Further directed cases
=========================

The tests below cover the corner cases, recovery and concurrency rules of the specification. Each runs
from a random initial state with assertions on, checks every transmitted packet against the reference
model, and ends by comparing every port counter, the transmit packet counters, the receive credits
returned and, where stated, the bank accounts with the model.

============================  ==============================================================================
Test                          Case
============================  ==============================================================================
top_duplicate_done            Contribution and ACK repeated after every child acknowledged, replay before it
top_discard_landing           Poison on one child's packet while another child's packet of the chunk lands
top_replay_four               Replay of each of the four retained results, then retention of exactly four
top_late_errors               Poison and short length on contributions and on the parent's result
top_retire                    Retire refused with BUSY while collecting (the group stays active) and while a
                              32-beat multicast is held
top_errlog_overflow           Twenty lookup drops, overflow flag and interrupt, pop and refill
top_nonroot_sizes             Non-root groups of 1, 8, 9 and 32 children, resend, parent's result and ACK
top_permutations              All 24 arrival orders of a four-child FP32 sum give the same result
top_port_mix                  Every packet on a random port, parent's results beside contributions
top_concurrent                Two admissions to one bank, duplicate while landing, retransmission in the
                              tree, AXI4-Lite read and write of one register in one cycle
top_abort_multicast           Abort while a 32-beat multicast is stalled on one port after three beats
top_reset_busy                Reset with every port busy both ways, then a header on every port in the first
                              cycle after link-ready rises
top_pool_share                One group's chunk charges draining the shared pool beside a reserved group and
                              a small one, with the later contributions of every charged chunk admitted
top_replay_half               Retransmissions while fourteen multicasts hold the result job queue get no
                              replay, and one after the queue drains does. The same with send-ups and a
                              resend on the contribution channel
top_release_order             A two-child group sends chunk s + 4 as soon as each child holds result s,
                              while sixteen acknowledged results of 32 beats are freed in its bank
top_fair_share                FAIR_NUM set to 3, 12 and 0 (16/16) in turn. A 32-child group without a
                              reservation charges 128 slots per chunk until refused, every decision checked
                              against the fair share on the use before the charge, while a group within its
                              reservation is still admitted, and its abort returns the never-written slots
top_charge_exhaust            DM-1: forty eight-child groups start a 32-beat chunk each, so 32 chunks fill
                              every bank and eight are refused. Every other child then sends at once with no
                              chunk timeout, and every chunk completes through the hosts' retransmissions
top_charge_notice             A refused first contribution, its retry notice, and the host's retransmission
                              charged to completion once the blocking reservation is retired
top_charge_notice_lost        A notice lost before the host, covered by the host's loss timeout
top_charge_notice_half        A refusal while fourteen multicasts hold the result job queue, where no notice
                              may follow, covered by the host's loss timeout
top_charge_follow             CR-2: a contribution one cycle behind a refused charge of its entry is refused
                              with a notice, and one two cycles behind with another count is dropped as
                              ``COUNT``
top_charge_pair               CR-2: two first headers of one entry in one cycle on two ports, charged once
                              when accepted and both refused with a notice each when not
top_charge_count              CR-4: counts that differ after the charge, of fewer beats and of the same
                              beats, charge nothing. A refused charge fixes no count
top_charge_claim              CR-5: a 32-child chunk needing 128 slots in every bank against six one-child
                              groups streaming 16-beat chunks through 192 shared slots of bank 0. Their
                              children do not acknowledge, so the stream keeps bank 0 nearly full. The large
                              chunk is first sent while fewer than 128 shared slots are free, must be
                              refused, and is then charged through its claim while the stream runs
top_charge_claim_off          The same with ``CLAIM_TIME`` 0, reporting the cycles the large charge waited
top_charge_resend             CR-7: a parent's notice, a resend not before ``RESEND_DELAY`` x 16 cycles for
                              delays of 5 and 16, a second notice as ``DUPLICATE``, and notices that match no
                              waiting partial
top_charge_return             Never-written slots returned at a discard by timeout, a late error, an abort and
                              a discard ahead of a retire, with every pool register at its idle value once the
                              groups are gone. The retire after the discard may answer ``BUSY`` while the
                              discarded chunk keeps a seen child, and then passes once the chunk is collected
top_charge_registers          Reset values of ``CLAIM_TIME``, ``RESEND_DELAY`` and ``POOL_CHARGED``, read back
                              with byte strobes and reserved bits, and ``POOL_CHARGED`` read only
top_drop_log                  Every lookup drop (reasons 5 to 14) with its counter and error log entry,
                              the order of the group checks, two copies in one cycle where the first is
                              refused for space, a second parent's result while the first lands, and the
                              drops that are counted but not logged
top_irq                       Every IRQ_STATUS bit set with every enable clear, then each enable alone,
                              write-one-to-clear per bit, and reset values of the status registers
top_commands                  Every command and status code, the read-back of every staged field, the
                              epoch kept by retire and moved by abort, CMD_STATUS while a command runs,
                              and ENABLE kept when written as zero
top_egress_stall              Both rows of the egress stall table with a result of the listed length and
                              one beat longer, and a result passing a partial without credit on its port
top_credit_same_cycle         Transmit credit pulses that meet beats, then exactly two beats on the last
                              two credits of every port and channel. Receive credits reused at once while
                              eight ports fill bank 0, with NO_CREDIT zero
top_passthrough_nonroot       One-child non-root groups of every type and opcode with special values
top_wide_all                  Root groups of every child count from 9 to 32, with special values and with
                              reserved header bits, header bits above 127 and header tkeep above bit 15 set
top_release_replay            Release of a result while its replay is stalled after the header, with the
                              result's slots still allocated until the replay ends
top_ops_flood                 Sixteen eight-child groups of one-beat chunks, each child acknowledging
                              result s and sending chunk s + 4 as soon as it holds result s
top_result_backpressure       Eighteen one-child root groups without a reservation, chunks of 1 to 32
                              beats, every result on port 0 with tready high one cycle in four and 8 credits
                              per channel. Children keep the window and acknowledge on receipt. Every
                              acknowledgement and release is taken, no packet is ``UNEXPECTED`` or
                              ``OVERRUN``, every chunk is answered and ``POOL_CHARGED`` is 0 at idle
top_result_backpressure_long  The same with groups of 1 to 4 children, 30 chunks, 2 credits per channel
                              and every port ready half the time
top_result_copy_once          Root groups of 1 to 4 children with every port ready and 2 credits per
                              channel. No child receives a result more often than it sent the contribution
top_ack_up_cancel             Six non-root groups of 1 to 8 children and 32-beat chunks, the parent
                              answering each partial 0 to 4 cycles after its last beat while the children
                              acknowledge at once. Exactly one acknowledgement up for every result taken
top_abort_resend              A partial marked by a notice with ``RESEND_DELAY`` 40, the group aborted
                              100 cycles later, then another group on the freed slots, and a reinstall
                              that sends the same chunk up while the mark waits. Nothing with the old
                              epoch leaves after the abort starts, and the new partial is sent once
top_resend_storm              A 32-child non-root chunk of 32 beats whose children retransmit every 800
                              cycles, one every 25 cycles, with the parent's first result 1,000 cycles
                              after the partial and one 5 cycles after every later copy. The chunk must
                              be answered within 15,000 cycles of the partial
top_parent_child_index        A parent's result and notice with child index ``parent_child`` + 1 are
                              ``BAD_FIELD`` with and without the partial up, the partial stays, and the
                              parent's own result is taken after them
top_reset_readies             ``i_rst_n`` low for four cycles with the links up and a header offered on every
                              port at the falling edge, once with the transmit side idle and at four points
                              of a 32-beat multicast. Every ready output, link-ready and ``o_tx_tvalid`` must
                              be low in every cycle of the reset, the first included
top_reset_one_cycle           ``i_rst_n`` low for exactly one rising edge with the links up, after a drained
                              run and with traffic in flight both ways, each followed by ``ENABLE``, installs
                              and a run of eight groups with every assertion of the design on
top_install_traffic           64 eight-child groups with reserve 0 installed one after another, 200 cycles
                              apart, while the groups before them run chunks of 1 to 32 beats at full rate on
                              every port with acknowledging hosts. The run is repeated after a reset beside an
                              idle group whose reservation leaves 128 slots of every bank, so that the pool
                              stays close to full. No install may end with ``NO_SPACE``, and a refused install
                              is repeated so that every refusal is counted
top_result_after_partial      Non-root groups whose parent answers each partial 0 to 3 cycles after its last
                              beat, with children that never retransmit and acknowledge on receipt. Every
                              chunk is answered once, every acknowledgement up is sent once, and no parent's
                              result is dropped as ``DUPLICATE`` where the model takes it
top_retire_partial            A retire of a non-root group while its partial waits for the parent's result
                              is answered ``BUSY``, and the group retires once the result is taken
top_ack_up_port               Acknowledgements to the parent for chunks of every sequence residue leave on
                              port s mod 8 only
top_result_prompt             A non-root group of 1 to 8 children, each on its own port, queues chunks s,
                              s + 1 and s + 2 in consecutive cycles with 1 payload beat, or with 32 at up to
                              5 children whose ports the partials avoid. The parent starts each result
                              exactly k cycles after the last beat of its partial, for every k from 0 to 8,
                              and no child retransmits. Every result is taken, multicast to every child and
                              acknowledged up, with no ``DUPLICATE`` counted or logged. The measured k of
                              every answer is checked, and a k that no run reached fails the test
============================  ==============================================================================

The model cannot tell the outcome of a packet whose payload is still landing when its chunk is
discarded or aborted, because it decides each outcome when the packet ends. Those tests give the
outcome that the specification states (``DISCARD`` or ``DUPLICATE``) to the packet beforehand, and a
packet stopped while it lands is not expected in the error log.

3. Chunk control unit cases
===========================

The unit tests below drive the recovery and event queue limits of the chunk control block to their bounds
(microarchitecture, section 6). They run in ``tb_chunk_control``, which acts as the ports, the sequencer, the
replicator and the banks, and checks every decision against its reference tracker.

========================  ======================================================================================
Test                      Case
========================  ======================================================================================
track_timeout_full        Four late errors in one cycle on ports 0 to 3 take every discard slot within 2,000
                          cycles while their packets keep landing, at each of the eight phases of the forced
                          sweeps. A chunk admitted just after a time tick, on an entry that the sweep visits
                          just before the chunk becomes late, is then timed out between T x 1,024 and
                          (T + 1) x 1,024 + 32,768 + 16 cycles after admission, the bound with no header
                          waiting for an owed sweep to yield to, and must be within 64 cycles of it. Its slots
                          are freed only after a discard ends.
track_timeout_full_odd    The same on lane 1, where the fourth late error needs the last slot
track_event_bound         Port 4 fills its late queue to its bound of 15 with every discard slot taken, and its
                          final queue to its bound of 7 with the multicast queue filled by multicasts and finals
track_start_bound         Every chunk on lane 0 with the job queues blocked and result starts 300 cycles after
                          issue. The chunks past issue must fill the job room without exceeding 16, and no
                          result start may wait more than 8 cycles for selection.
track_replay_half         Retransmissions of a retained result queue no replay while 10 of 16 multicast places
                          are taken, and one replay once the queue has drained
track_free_reuse          One-child groups whose child sends chunk s + 4 and the acknowledgement of s together,
                          with result frees slowed to up to 200 cycles. No result of an entry may start while
                          a free of its earlier result is pending.
track_release_order       Nine acknowledged results whose frees the banks do not take fill the result free
                          queue, and a two-child group then runs with no acknowledgements. No contribution of
                          a child that keeps the window may be dropped as an overrun.
track_charge              The first admitted contribution charges the whole chunk, later contributions and
                          followers of an open charge charge nothing, and a refused charge refuses its
                          followers, each with a notice
track_notice              A contribution dropped for space gets a notice, unless the result job queue has
                          fewer than half its places free
track_parent_notice       A notice from the parent marks the partial, and the resend is queued only after the
                          delay, and not once the parent's result has landed
track_late_result         A late error on a parent's result discards the chunk, which returns nothing it
                          charged, and the children's retransmissions repair it
track_reset               Chunk control is reset in mid-traffic, and a request is made in the first cycle
                          after reset ends
track_follow_refused      Twenty-four refused charges, each followed by contributions of its entry decided
                          one to ten cycles later. Those decided within three cycles follow the charge and are
                          refused with a notice. The first decided later charges afresh, and some must be
                          decided four, five and six cycles after the refused charge on a follower's word
                          still in flight, or the test fails.
track_abort_stop          An abort of a group whose eight entries each hold a charged chunk still collecting,
                          with a return taken only every sixth cycle. Its stop must leave within 91 cycles of
                          chunk control taking the abort (96 from the write to ``CMD`` less the 5 of the
                          register block and the context table), which every test checks on every abort.
track_retire_empty        A retire is refused while a charged chunk collects, and passes once the chunk has
                          timed out and been discarded, and after a refused charge, although both chunks
                          keep their seen bitmap
track_timeout_wait        Chunks time out while every discard slot is taken, wait in the expire queue and are
                          discarded within 400 cycles of a slot freeing
track_timeout_wait_late   As track_timeout_wait with a late error waiting, which takes the freed slot first
track_timeout_wait_load   As track_timeout_wait with lane 0 full of waiting headers, so the discard waits
                          for an owed forced sweep that yields to them
track_sweep_phase         Eight header requests in one lane at each of 16 offsets from the start of the
                          sweep interval, which must be decided in eight consecutive cycles
track_sweep_load          Headers waiting on lane 0 in every cycle, under which one forced sweep per interval
                          must still be taken
track_charge_places       640 first contributions on lane 0 with eight multicasts held, and twelve replays
                          asked for, each of which must be queued
track_resend_abort        A notice marks a partial with a resend delay of 640 cycles, and the group is aborted
                          100 cycles later, then installed again with the same epoch and start, and its chunk
                          0 is sent up again. No resend operation or resend of the group may follow the
                          abort's start.
track_resend_spacing      Eight children retransmit chunk 0 of a non-root group, one retransmission a cycle,
                          while its partial is up, and the parent answers every copy. A parent's result must
                          be taken within 6,000 cycles.
track_parent_child        A result and a notice from the parent's port with a child index other than
                          ``parent_child`` are dropped as ``BAD_FIELD``, with no partial up and with the
                          partial up, which stays unmarked and takes the parent's own result afterwards
track_start_blocked       A root result starts while the multicast queue is full of other multicasts, and both
                          children acknowledge it 12 cycles later. Neither may be dropped, and the multicast
                          of the completed entry must still reach the replicator.
track_served_result       Two non-root chunks send up while the upward lane takes no job. The replicator
                          reports the second send-up served by its prepared job, and that chunk's parent's
                          result must be taken, while the first chunk's is dropped as ``DUPLICATE``.
track_free_spared         Both children acknowledge a root result whose multicast waits behind eight others
                          with the replicator blocked. The result must be freed within 200 cycles, and the
                          multicast must reach the replicator marked as spared.
track_served_place        Two non-root chunks send up while the upward lane takes no job. The second send-up
                          is reported served, and its place must return within 8 cycles while the first keeps
                          its own. Every place must return once the lane runs again.
track_served_handover     A send-up is shown served only in the cycle the tracker pushes it, with the upward
                          lane held, and another only in the cycle after the replicator takes it, with its
                          done held back 400 cycles. Each parent's result, sent at once, must be taken.
track_served_start        A one-beat partial's result start is held in selection behind sweeps that waiting
                          headers left owed, and its slot is shown served from 5 cycles after the start. The
                          parent answers 0 to 6 cycles after the earliest last beat, over 112 trials. Every
                          answer must be taken, and one taken at the earliest last beat must have met the result
                          start in the lane's later stages.
track_served_resend       A resend runs beside its entry's send-up, which is shown served while its done is held
                          back 400 cycles. The parent's result sent after the resend's done must be taken.
track_spare_handover      A root multicast waits at the head of the job queue while another is held at its
                          output. The replicator takes the held job in the cycle of the cancel of the completed
                          entry, and the multicast handed over in that cycle must be marked as spared.
========================  ======================================================================================

Every test checks that a replay or resend is queued only while at most 8 of the 16 places of its job queue
are taken.

4. Reference model
==================

The reference model decides the outcome of every packet when its last beat has been sent, and it
expects every packet that the engine must transmit. It follows the chunk rules of the interface
specification, sections 6.3 to 6.5 and 10.4. The rules below are where the model can only bound what
the engine does.

* The model counts the replicator jobs of each channel that are open, from the moment it expects
  their packets until the last one is seen, and adds those that closed after the first beat of the
  retransmission. A replay or resend is expected only while this count, plus a margin of two for
  headers of other ports that the engine took first, leaves at least 8 of the 16 places free.
  Otherwise the job is optional. A test that holds more than half of the queue
  (``top_replay_half``) tells the model so, and then no job may follow.
* A replay is optional while the multicast of the same result or a replay of it to the same child is
  still expected.
* A parent's result is dropped as ``DUPLICATE`` while a send-up or resend of its entry still has a
  packet to send, or sent its last beat at or after the result's first beat.
* Release, the last acknowledgement and abort make every packet their cancelled jobs would still send
  optional. Only the jobs of that entry or group are visited. An acknowledgement up is never cancelled
  by its entry, and an abort drops every resend that a notice of the group marked.
* A retransmission of a partial is expected to queue a resend only when no send-up or resend of its
  entry is queued or running and the engine's time count has advanced by 2 since the last resend. The
  model counts time in units of 1,024 cycles from the release of reset. A header within 16 cycles of a
  unit edge, a job whose last beat left within 40 cycles after the header, or an optional resend before
  it makes the resend optional.
* A retransmission of a partial whose header left its credit FIFO more than 2 cycles after the
  parent's result's header, and before the result's tail did, reached the engine while the result
  landed. It is a duplicate with no resend and no replay, whether the model decided it before or after
  the result. One within 2 cycles of the result's header or of its tail exit, or up to 16 cycles after
  the tail exit, may be either, and the counters of its port are then compared loosely.
* The model charges a chunk at its first admitted contribution and predicts a refusal, with a retry
  notice, from the accounts it holds. It also decides the charge with the slots of its frees of the
  last 1,000 cycles taken away and with its charges of headers in the last 8 cycles given back,
  because the engine frees later and charges earlier than the model. A test can widen both by
  ``pool_margin``. The slots of other groups' uncertain charges are also given back in that reading,
  because the engine may have refused them without a notice. Where the readings differ the charge is
  uncertain. The model admits the contribution, marks the chunk uncertain and admits every later copy
  of the chunk on trust. Replays and resends of an uncertain chunk are optional.
* The model returns the operand slots of a complete chunk, other than the result child's, when the
  last child is stored. The engine frees them as the reduction reads them, and issue can wait
  thousands of cycles while the result job queue is nearly full. The reading that takes recent frees
  away therefore also takes away these slots, from completion until a packet of the chunk's result or
  partial is seen on a port or its entry is released, and for 1,000 cycles after that.
* A contribution whose header arrives within 3 cycles of a refused charge of its entry follows it, and
  a copy of the refused child's contribution is a duplicate.
* The engine decides at the header and the model at the last beat, so where the specification lets
  the engine choose between outcomes the model keeps the copy under its child as open and takes the
  engine's choice from the packets the engine sends. The open copies of a child are a copy admitted on
  trust, the copy admitted as the chunk's charge or within 64 cycles of that copy's header, a copy
  refused for space, and a copy counted as a duplicate or a retransmission while its chunk's charge
  was open. Once the engine has refused one copy of a chunk that the model admitted, every admitted
  copy of that chunk is open.
* A retry notice that the model does not expect is matched to one open copy of its child: first a
  copy admitted on trust, then the copy admitted with or near the charge, then a duplicate or a
  retransmission. That copy becomes a refusal. A notice that finds no open copy, or that comes after
  the engine has sent the chunk's result, fails the test.
* A result or partial that the model does not expect, for a chunk that it holds as collecting, shows
  that the engine admitted a copy of every child that the model has not stored. Each such child must
  have an open copy refused for space or counted as a duplicate, and its first is admitted, with its
  notice no longer expected. A result for a final chunk that the model does not expect is taken as the
  replay of an open copy of that child sent before it. Where the child has no open copy but an older
  copy refused for space still waits for its notice, the engine admitted that older copy, and the copy
  the model stored after it was a retransmission that was replayed. Any other unexpected packet fails
  the test.
* When the engine refuses the copy that completed a chunk in the model, the child's later copies are
  admitted on trust until the engine sends the chunk's result, and a copy behind another such copy
  may be answered with an optional replay.
* A copy refused for space whose older refused copy of the same child had not left its credit FIFO
  more than 3 cycles before it arrived may have been decided as a duplicate of it, so its notice is
  optional and its count may move from ``NO_SPACE`` to ``DUPLICATE``.
* The model does not run the timeout sweep. A notice that matches no open copy, for a chunk of a group
  with a timeout whose copy of that child was decided more than the timeout after the chunk's charging
  copy arrived, is taken as a discard by timeout. The model discards the chunk, refuses that copy, and
  treats the copies of other children stored after it as open. The counters of a test in which
  ``TIMEOUTS`` is not zero are not compared with the model.
* Every outcome taken from the engine moves the model's predicted counters and the error log entries
  the test expects. Each test prints how many refusals were admitted, admissions refused,
  duplicates or retransmissions refused or replayed, and discards by timeout taken.
* The engine decides a contribution at its header, so a retry notice or a replay can leave the engine
  before the contribution's last beat has been sent. A packet from the engine that the model does not
  expect while a contribution of its chunk is still being sent is checked once that contribution has been
  decided, and later packets of the same chunk wait behind it. A packet still waiting at the end of a
  test fails it.
* An uncertain charge may have been refused in the engine. That refusal takes a claim in every bank
  where its shared part did not fit and no claim stood, and it leaves the group's own claims standing.
  The model keeps each such claim as possible, for ``CLAIM_TIME`` x 16 cycles plus 8, with the shared
  part the refusal would have had. A later charge of another group is also read with the largest
  possible claim of each bank, and it is uncertain where that reading refuses it. A charge of a group
  that may itself hold a bank's claim is also read with that claim alone standing there. The tests
  that run charges concurrently also set ``pool_margin`` so that every charge with a shared part is
  uncertain.
* The engine decides charges in the order their headers are selected, and the model at their last
  beats. The model orders two charges by their header exits when these are more than 8 cycles apart,
  and leaves the order open otherwise or when an exit is not yet known. A claim from a charge that may
  come after the one decided is read both with and without it, and a refusal ordered before a claim
  the model gave earlier takes that bank's claim in its place.
* A retry notice to the copy that charged an uncertain chunk shows that the charge was refused. A
  possible claim of that charge becomes the bank's claim when its part was too large in every reading
  and no other claim can have come first, in place of any claim the model gave since to a later
  refusal. The other possible claims stay open, and the claim the model holds in their banks is then
  read both ways until it ends. A result or partial of the chunk, or a charge of the group that the
  model is sure of, ends the group's possible claims.
* The half-free rule can stop the notice of any refusal, so the engine's choice for an open copy may
  never show on the ports. The model then keeps the choice open to the end of the test, and the
  counters are compared with the predicted counts changed by any selection of the open choices. A copy
  admitted on trust may have been refused (``NO_SPACE`` instead of accepted). When a later copy of the
  same chunk and child comes while the first is still open, the refusal goes with that later copy's
  admission, as it would be the chunk's first admitted copy of the child (accepted instead of
  ``DUPLICATE`` or ``REPLAY``). A retransmission of another child that found the chunk final before
  that later copy may then have been a ``DUPLICATE``. A choice that the engine later shows on its ports
  is no longer open. Apart from these choices and the repeats that may be replays, every counter must
  equal the model's. The measurement windows are the exception: while any choice is open they leave
  the accepted, ``NO_SPACE``, ``DUPLICATE`` and ``REPLAY`` counts unchecked and compare only the others.
* The error log follows the same open choices. A packet whose choice is open may or may not be
  logged, or logged under either of two reasons, and it is placed among the expected entries by the
  cycle of its last beat and then by port. Each entry the engine logged is matched in order: a settled
  entry must equal it, and an open one of the same port, child, group and sequence with an allowed
  reason takes that reason. An open entry it passes over takes its unlogged choice, and one that has
  none fails the test. Open entries after the last logged one were not logged when the log has room or
  shows no overflow. Every choice settled this way moves the predicted counters before they are
  compared.
* A retry notice is optional where the half-free bound cannot tell, and none is expected while a test
  holds more than half of the result job queue.
* A drop decided at the header writes nothing, so a packet dropped by the group checks or by the
  chunk tracker as ``STALE``, ``OVERRUN``, ``UNEXPECTED``, ``COUNT``, ``NO_SPACE`` or ``DUPLICATE`` is
  predicted under that reason whatever its ``tlast``, ``tkeep`` or poison. A length error or poison
  is predicted only for an admitted contribution or parent's result. A retransmission of a final result
  or a partial, and an acknowledgement or notice, still take the length error or poison first, because
  no test has shown the engine's order for them.
* The model takes it that the engine decides a header at the latest when the header leaves the port's
  credit FIFO, which the port driver sees through the credits returned. Under load that can be over a
  hundred cycles after the packet's last beat arrived. A repeat that the model drops as ``DUPLICATE``
  while its chunk collects, and whose header is still in the FIFO when the chunk completes, may
  therefore be answered as ``REPLAY``. So may a repeat whose header arrived before the last
  acknowledgement of its result left its FIFO. Its replay or resend is optional, and the two counts
  are compared as a sum.

5. Cover points
===============

Each case above has a cover point that counts the event the case exists to reach. The top-level testbench
counts its points in a module bound into it, and ``tb_chunk_control`` counts the unit points. Every run prints
one line per point (``COVER <point> <count>``) at its end, and ``make coverage`` reads the count of each point
from the ordinary ``make test`` run of the test named below, so the top level needs no coverage build of its
own. The target fails when a point is not reached, when its line is missing or when its test does not pass,
unless the test is listed in ``dv/tests/known_failures.txt``. The points are kept in
``formal/coverage/cover_points.txt``.

The points of the protocol model cases (section 1) are given in the following table.

========  ==========================  ===========================================================================
Case      Point                       Event counted
========  ==========================  ===========================================================================
T-MC-1    ack_during_replay           An acknowledgement admitted for an entry while a replay job of the entry runs
T-MC-2    replay_drop_tx_held         A contribution dropped as ``REPLAY`` while a port holds a beat it may not send
T-MC-3    result_dup_during_resend    A parent's result dropped as ``DUPLICATE`` while a resend of its entry runs
T-MC-4    timeout_after_count_drop    A chunk timeout after a contribution was dropped for its element count
T-MC-5    discard_after_seen          A late-error discard of a chunk already handed to the reduction as complete
T-PL-1    same_entry_same_cycle       Two contributions to one entry taken by admission in the same cycle
T-PL-2    next_chunk_after_result     A contribution to chunk s + 4 admitted within 100 cycles of result s's job end
T-PL-3    ack_with_release            The acknowledgement of chunk s taken in the cycle of a contribution to s + 4
T-AB-1    abort_while_landing         A group abort started while a packet of the group is landing
T-INS-1   install_out_of_order        After an install, a contribution admitted behind a later chunk of the window
========  ==========================  ===========================================================================

The points of the further directed cases (section 2) are given in the following table.

=====================  ======================  ================================================================
Test                   Point                   Event counted
=====================  ======================  ================================================================
top_duplicate_done     ack_duplicate           An acknowledgement dropped as ``DUPLICATE``
top_discard_landing    discard_beside_landing  A late-error discard while another port's packet of the entry lands
top_replay_four        replay_four_entries     Replay jobs for four entries of one group
top_late_errors        late_error_result       A late error on a parent's result
top_retire             retire_busy             A retire answered ``BUSY``
top_errlog_overflow    log_overflow_set        Cycles with the error log's overflow flag set
top_nonroot_sizes      wide_send_up            A send-up of a chunk of more than eight children
top_permutations       all_orders              The 24th distinct arrival order of a four-child chunk
top_port_mix           result_beside_contrib   A parent's result and a contribution taken in the same cycle
top_concurrent         dup_while_landing       A contribution dropped as ``DUPLICATE`` while its entry lands
top_concurrent         retransmit_in_tree      A retransmission decided while its chunk is in the reduction
top_abort_multicast    abort_result_open       A group abort started while a result job of the group runs
top_reset_busy         header_every_port       Cycles with a header offered to admission on all eight ports
top_pool_share         no_space                Contributions refused for space
top_replay_half        replay_over_half        A ``REPLAY`` answer while more than 8 of 16 multicast places are taken
top_release_order      release_wait            Candidate cycles held for the release of the chunk four behind
=====================  ======================  ================================================================

The points of the chunk control unit cases (section 3) are given in the following table.

========================  ========================  ==========================================================
Test                      Point                     Event counted
========================  ========================  ==========================================================
track_timeout_full        track_timeout_full_lane0  A lane 0 timeout while every discard slot is taken
track_timeout_full_odd    track_timeout_full_lane1  A lane 1 timeout while every discard slot is taken
track_event_bound         track_late_queue_bound    Cycles with a port's late-error queue at its bound of 10
track_event_bound         track_final_queue_bound   Cycles with a port's final-event queue at its bound of 6
track_start_bound         track_issue_held          Cycles with the reduction held for the job room of issued chunks
track_replay_half         track_replay_over_half    A ``REPLAY`` answer while more than 8 of 16 multicast places are taken
track_replay_half         track_replay_queued       A replay job queued
track_free_reuse          track_free_hold           Candidate cycles held while a result free of the entry is pending
track_release_order       track_release_wait        Candidate cycles held for the release of the chunk four behind
========================  ========================  ==========================================================

A point counts a necessary event of its case, not the whole case. The checks of each test decide whether the
engine handled the case correctly.
6. Features and rules at the top level
======================================

Every feature of the README and every rule of the interface specification, sections 3 to 8, is exercised by a
top-level test that checks the engine against the reference model. The first table maps the features to the
tests, and the second maps the rules. A test listed in ``dv/tests/known_failures.txt`` does not pass and
shows the feature only as the known issue it records. Tests of the measurement windows are named only where
they are the one top-level test of a feature.

========================================================  ============================================================
Feature                                                   Top-level tests
========================================================  ============================================================
Credit FIFOs of 32 and 16 beats, credit return            Every test, which checks the whole allotment back at the
                                                          switch when idle. top_credit_same_cycle, top_no_credit
Link-ready                                                Every test (enable), top_reset, top_reset_busy
Header checks, landing registers, stop and late errors    top_drops, top_drop_log, top_late_errors,
                                                          top_discard_landing, top_abort_half
Headers admitted ahead of the FIFO head                   Every test with back-to-back packets. The rate is measured
                                                          by top_one_beat_rate_ci, which fails
Two-lane admission and group lookup                       top_same_entry, top_concurrent, top_drop_log
Chunk protocol: duplicate, stale, overrun, count          top_drops, top_drop_log
Replay and resend                                         top_retransmit, top_replay_four, top_nonroot,
                                                          top_nonroot_sizes
Half-free rule on both channels                           top_replay_half
Acknowledgement, release and retention                    top_acks, top_duplicate_done, top_install_first,
                                                          top_next_chunk, top_replay_four, top_release_replay
Chunk charges and immediate drops                         top_pool, top_pool_share, top_fair_share, top_drop_log,
                                                          top_charge_pair, top_charge_follow, top_charge_count
Retry notices and the hosts' retransmission               top_charge_notice, top_charge_notice_lost,
                                                          top_charge_notice_half, top_charge_exhaust
Claims                                                    top_charge_claim, top_charge_claim_off
Never-written slots and the pool invariant                top_charge_return, and every test through
                                                          check_pool_invariant
Delayed resend after a parent's notice                    top_charge_resend
Backpressure bounds on internal event queues              top_ops_flood and the stress seeds. The bounds are driven
                                                          to their limits only in unit tests (section 3)
Reservations, fair share with FAIR_NUM programmed         top_pool_share, top_fair_share
Install check that refuses with NO_SPACE                  top_install_space, top_commands
Context table: install, read back, retire, abort          top_commands, top_basic, top_retire, top_abort
Operand store, landing engine and free walker             Every test, with the accounts read back by
                                                          check_pools_model. Parents' results: top_nonroot,
                                                          top_port_mix. Frees under a running job: top_ack_replay,
                                                          top_release_replay, top_egress_stall
Scheduler and sequencer for 1 to 32 children              top_passthrough, top_passthrough_nonroot, top_types,
                                                          top_wide_all, top_one_beat. Express issue: top_latency
Datapath and partial combiner                             top_types, top_specials, top_vectors, top_permutations,
                                                          top_wide, top_wide_all
Replicator: a lane per channel, multicast rounds,         top_egress_stall, top_wide_all (rounds of up to eight
header rewrite                                            children), every test (headers against the model)
Egress ports with per-channel credits                     top_backpressure, top_credit_same_cycle, top_egress_stall
Registers, counters per port and reason                   top_registers, top_commands, and every test through
                                                          check_counters
Error log and its overflow                                top_drop_log, top_errlog_overflow
Level interrupt                                           top_irq, top_registers
========================================================  ============================================================

The rules of the interface specification are mapped in the following table.

========================================================  ============================================================
Rule (interface specification section)                    Top-level tests
========================================================  ============================================================
Packet framing, reserved bits ignored on input, zero      top_drops, top_drop_log, top_wide_all. Every transmitted
on output, bytes beyond the count zero (3.1 to 3.3)       packet is checked by the port monitor
Header checks of the port (3.5)                           top_drops, top_drop_log
NO_CREDIT per beat (4.1)                                  top_no_credit
Credit pulse and beat in one cycle (4.1, 4.2, 7)          top_credit_same_cycle
Choice of the channels, an open result packet keeping     top_egress_stall, top_result_length_mix. The egress
the port, result passing a contribution without credit    unit test egress_result_hold drives back-to-back rounds
(4.2)                                                     beside a send-up
Egress stall table, both rows (4.2)                       top_egress_stall
Link-ready within 8 cycles, first beat in the first       Every test (enable), top_reset_busy
cycle after it rises (4.3)
Reset with every port busy, AXI4-Lite access in the       top_reset_busy, top_reset
first cycle after reset (4.4)
Reset values of counters, error log and status (4.4)      top_reset, top_irq
Arithmetic, all six types with each opcode (5)            top_types, top_specials, top_vectors
One-child passthrough at the root and not at the root     top_passthrough, top_passthrough_nonroot
(5.2)
Groups of 9 to 32 children at the root (5.2)              top_wide_all (every count), top_wide
Every command status (6.2)                                top_commands, top_install_space, top_retire
Window, release and retention (6.3)                       top_next_chunk, top_install_first, top_replay_four
Outcome table of a contribution (6.4)                     top_drop_log, top_retransmit, top_nonroot,
                                                          top_duplicate_done
Two copies within three cycles, the first refused (6.4)   top_drop_log
Second parent's result while the first lands (6.4)        top_drop_log
Chunk timeout and TIMEOUTS (6.4)                          top_count_timeout, top_irq
Order of the group checks (6.5)                           top_drop_log
Every drop reason with its counter and error log entry    top_drop_log (5 to 15), top_drops (2 to 4), top_no_credit
(6.6, 8.5)                                                (1)
Fair share with FAIR_NUM programmed (6.7, 8.3)            top_fair_share
Chunk charge, follower and count after the charge         top_pool, top_charge_pair, top_charge_follow,
(6.4, 6.7, 7)                                             top_charge_count
Pool registers and their sums (6.7, 8.2)                  Every test through check_pool_invariant
Claims and CLAIM_TIME (6.7, 8.3)                          top_charge_claim, top_charge_claim_off
Retry notices, half-free rule (6.8, 10.4.4)               top_charge_notice, top_charge_notice_half
RESEND_DELAY after a notice (6.8, 8.3)                    top_charge_resend
Result ports, sideband and header rewrite (6.8)           Every test
Concurrent requests (7)                                   top_same_entry, top_concurrent, top_release_replay,
                                                          top_abort_multicast, top_discard_landing, top_abort_half,
                                                          top_commands, top_credit_same_cycle
AXI4-Lite read and write in one cycle (7)                 top_concurrent
Register access and responses (8.1 to 8.4)                top_registers, top_commands
Interrupt status and mask (8.5)                           top_irq
Error log overflow (8.5)                                  top_errlog_overflow, top_irq
Counterexamples of the protocol models (10.5)             Section 1
========================================================  ============================================================

The rules below have no top-level test.

* At most four discards run at once, and a chunk that times out while four run waits in the expire queue for a
  discard slot (6.4). Reaching four discards needs four late errors whose packets keep landing, which the unit tests
  ``track_timeout_full`` and ``track_timeout_full_odd`` drive and a top-level test was not written for.
* The bounds of the internal event queues (microarchitecture, section 6) are reached only in the unit tests of
  section 3, because the ports cannot be held at the bound from outside the engine.

7. Checks and their options
===========================

The test command of the README, ``make ci``, runs lint, elaboration, the tests, the formal proofs, a sample of
the mutants and coverage. This section gives what each target does and the options that change it.

``.ci/run`` installs the Debian and Python packages it needs and then runs ``make ci``. It needs the tools of the
rtl-flow image: Verilator 5.052, slang, Yosys with read_slang and SymbiYosys. The longest chain of CI is the
full-size build of the top-level testbench followed by the 86 top-level tests, so ``make ci`` starts it at once in
a make of its own, with six compilers for the build (``CI_TOP_BUILD_JOBS``) and then seven tests at a time
(``CI_TOP_JOBS``), the longest tests first (``CI_TOP_LONG``). Beside it a second make runs ``lint elab test formal
coverage-runs mutants`` over the unit tests with six jobs (``CI_JOBS``, ``CI_CHECKS``) at nice level 10, so that
it takes the cores the chain leaves idle, above all during the single-threaded Verilation, without slowing the
chain. That make starts its longest parts first (``CI_FIRST``): the elaboration and lint of the engine, the
full-size unit builds, the two reduced coverage builds, the unit builds named in ``CI_FIRST_BUILDS`` and the
formal proofs, each list in order of CPU seconds measured in CI. make then starts the shorter parts in the order
of ``CI_CHECKS``. It starts a test's run only once every build of the stream has started, because it looks for
runnable targets again only after a full pass over its goals, so the runs come last, the longest first
(``CI_UNIT_LONG``). When both makes are done the coverage report, the summary of every test and the largest parts
of the run (``make ci-times``) are printed, with the wall-clock and CPU seconds of each stream. A failure in any
part fails the target, and every part runs to its end (``make -k``) so that all failures are reported. Each stream
is timed in a shell of its own, because a shell's timer counts every child it has reaped, and the figure of the
other stream had held the CPU seconds of the top-level stream as well.

Test builds are compiled at -O1 from generated C++ split into bounded files and functions and joined into 24
compile units. A unit build with coverage counters is compiled at -O0 instead (``UNIT_OPT_FAST``), because its
compile is most of its cost. The level of the C++ optimization does not change the simulated logic. The store
tests show the cost of the runs at -O0: ``store_traffic`` took 159 CPU seconds at -O0 against 14 at -O1 (``make
test TESTS=store_traffic``), which is why the builds without counters stay at -O1. Each build runs its own
compilers outside the jobserver of the calling make, two for a unit testbench and three for a full-size one
(``TEST_BUILD_JOBS``, ``LARGE_BUILD_JOBS``), and at most three full-size builds run at once on the machine
(``LARGE_BUILD_SLOTS``), mutant copies included. Every build and run writes its wall-clock and CPU seconds beside
its status. A build is kept while its inputs are unchanged since it last passed. The inputs are the Verilator and
compiler versions, the arguments, and the content of every file that the last Verilation read (Verilator's own
list, which holds the sources, the included files, the file lists, the configuration files and Verilator itself)
and of every file named in the arguments, such as the C sources. Any difference rebuilds, and a failed or
interrupted build is never kept. A second ``make test TESTS=common_fifo`` took 4.5 s against 27.9 s for the first,
most of it make reading the test registrations, and a change of one line in the FIFO's source rebuilt it. For the
top-level build the check reads 112 files, which took 3.5 s at load 25. A second ``make test TESTS=top_basic`` was
not timed, because the full-size build made for it did not finish on the loaded machine. ``make test TESTS="name
..."`` runs a subset. ``make test`` runs the eight-child and 32-child throughput, one-beat rate and skew workloads
over 20,000 cycles, and ``make measure`` runs them over 200,000 cycles, outside CI.

``make test`` ends with one line for each test and a count of the results, and ``make test-summary`` prints the
same from the results already in the build folder. A failing test is a known failure only when a line of
``dv/tests/known_failures.txt`` describes its failure. Each line holds the test name, the kind of the failure, an
extended regular expression in double quotes and the reason, and a test may have one line for each failure it is
known to show. A wall-clock time-out is matched against the status line of the run and is taken only by a line of
kind ``time-out``. Any other failure of a run is matched against the first ``TEST FAILED`` line of its log, and
a failure without one, such as a build error or a crash, against the status line. A log is read only when the
status names it, because a failed build leaves the log of an earlier run in place. The pattern names the packet,
the result data or the target that the reason gives, so that another failure of the same test is not taken. The
target fails on any other failure of a listed test, on a listed name that is not a registered test and on a line
that does not parse, has an unknown kind, an invalid pattern or a pattern that matches an empty line. A listed
test that passes is reported as such, so that its line can be removed. The kinds are given in the following table.

==========  ======================================================================================
Kind        Failure
==========  ======================================================================================
figure      A measured figure below its target
packet      A packet that the reference model did not predict, or whose header, sideband or length
            differs from the model's
data        Result data that differs from the model's
drain       Results that did not drain after the traffic
end-check   Checks at the end of the run, such as counters and error-log entries against the model
watchdog    The testbench's cycle watchdog
check       Any other check of the testbench
time-out    The wall-clock limit of the run (``TEST_TIMEOUT``)
==========  ======================================================================================

``make elab`` reads each of the six kinds of lane operator once and the rest of the engine flattened, which took
3.5 minutes and 5.7 GB on a loaded 8-core machine (``make elab-kin_top``), against 11 minutes and 9 GB fully
flattened.

``make mutants`` applies each row of the mutant table to a copy and runs its test against the unmutated result
of the same make. A survivor without a waiver, a build error or a time-out fails it. ``MUTANT_SAMPLE=N`` runs N
consecutive rows of each unit instead of all, from a row set by the commit (``MUTANT_SEED``), so that
successive commits take successive rows, and the rows taken are printed. CI takes one row of each of its six
units (``CI_MUTANT_SAMPLE``, ``CI_MUTANT_UNITS``), and ``make mutants`` alone runs the whole table. The rows
of unit top are run against top-level tests, so each copy takes a full-size build, and CI leaves them out. Mutant
copies compile their C++ at -O0 (``MUTANT_OPT_FAST``) for the top-level testbench as well, because a mutant's
build is most of its cost, and their unit builds have the options of the unmutated builds. For the chunk
control testbench -O0 took the build from 205 to 141 CPU seconds and the run of ``track_random`` from 0.5 to
7.3 s (``make test TESTS="track_charge track_random"`` at -O1 and -O0, on the loaded machine).
``make model`` runs the rumur models and
``make synth SYN_TOP=<block> SYN_NAME=<block>`` synthesizes and times one block, both outside CI.

``make pnr`` places and routes blocks at 480 MHz with the stock OpenROAD flow for ASAP7, from the one
configuration and the one constraint file in syn/, also outside CI. `make pnr PNR_TOP=<block>
PNR_NAME=<name> PNR_FLAGS="<-G options>"`` runs one block, and ``make pnr` alone runs the blocks of
``PNR_BLOCKS`` in the Makefile two at a time: every unit of the engine under 40,000 cells at its engine
parameters, the larger units by their sub-units and five of them at reduced sizes, and the FIFO and the
round-robin arbiter at the sizes of their unit tests. A block fails on an unrouted net, a router
violation, a negative setup or hold slack at the slow or fast corner, a missing figure or a run above 6 GB.
After routing, Icarus runs the block's gate-level benches on its routed netlist. The Place and route section
of the microarchitecture gives the flow, the figures and the blocks that were not run.

``make formal`` runs SymbiYosys on the blocks below and then runs the same properties in Verilator, bound into
the unit testbenches (and, for the bypass FIFO, into a small harness in formal/sim). The properties are bound
into the ordinary build of each unit test listed in ``FORMAL_SIMS``, so every test of that build checks them,
and the Verilator runs of ``make formal`` are those test runs. ``store_bank`` is the exception
(``FORMAL_OWN_BUILD``) and keeps a build of its own, because the bound modules shift the random sequence of
the bank testbench. In the shared build ``store_walker_rate`` then freed 132 slots in 135 cycles beside
payload writes, against one slot per cycle, while it passes without them and on Verilator seeds 68 to 71 with
them (``scripts/run_test.sh run`` on the shared build).
The RTL is read as for
synthesis, with the RAM wrapper replaced by a model whose read data is free except in the cycle after a clean
read. Each proof is unbounded (k-induction, with the depth of the induction step) or bounded (cycles from
reset), and each cover task must reach every cover point. A counterexample, an undecided induction, an
unreached cover, a failing Verilator run or a time-out (``FORMAL_TIMEOUT``, 300 s per task) fails the target.
Proofs that fail or stay undecided are listed with their reasons in ``formal/known_failures.txt``, so that they
stay in without failing the target, in the way ``dv/tests/known_failures.txt`` lists tests.
The target runs in CI beside the tests, the longest proofs first.

The blocks and their properties are listed in the following table.

.. list-table:: Formal proofs
   :header-rows: 1

   * - Block
     - Sizes
     - Properties
   * - ``kin_fifo``
     - depths 1, 3 and 4
     - every push leaves at the pop its place in line gives, with its data; count, ready and valid follow the handshakes; head stable while stalled
   * - ``kin_bypass_fifo``
     - depths 2 and 3
     - as the FIFO, and a beat meeting an empty queue and a ready reader leaves in the same cycle
   * - ``kin_rr_arb``
     - 4 and 5 requesters
     - one-hot grant, only to a requester, valid with any request, a held request taken before N - 1 other takes
   * - ``kin_rr_arb2``
     - 2 x 2 and 4 x 2
     - grant only to a requester, a held request taken before N - 1 other takes, at most BLOCKS cycles in a row without a grant while a request is held
   * - ``kin_ingress_buffer``
     - 3 and 4 credits, 4-entry RAM
     - order as the FIFO, count and empty flag, no RAM read and write of one address together, head shown in every cycle with an entry
   * - ``kin_ingress_port``
     - full size
     - a beat is taken exactly when the sender has credit, the credit counter equals the sender's, credits outstanding stay within the FIFO depth, and counter, FIFO, beat in flight and credit pulse add up to the allotment
   * - ``kin_egress_port``
     - full size
     - nothing sent without credit, the counter equals the receiver's grants less the beats received and the loaded beat, zero after link-ready falls, every beat carries the VC whose credit it took
   * - ``kin_bank_alloc``
     - 16 and 32 slots unbounded, 1,024 slots bounded
     - free count plus slots handed out is the bank's slots, free count equals the map and pools of each quarter, a watched slot is in exactly one of map, pool or handed out, and is never handed out twice

The ports take their sizes from the package, so they are proven at full size. The allocator's slot count is a
parameter (``SLOTS``, the package's 1,024 by default). Its induction over the full map does not finish (see
Known issues), so the slot properties are proven at 16 and 32 slots, the count properties at 16 slots, and the
full size is run bounded, for 12 cycles from reset (slots) and 5 cycles (counts). The count proof runs on
Bitwuzla, which decided it in about 30 s where Yices, the solver of the other proofs, ran past 200 s. In the ingress
port proof each virtual channel is a stand-in (formal/model) that keeps only what the credit FIFO proof shows,
and the egress port is read inside a wrapper that leaves its data outputs open, so that the data path is
removed. Assumptions stand for the callers' rules that the RTL asserts on its inputs (no push into a full
FIFO, a take only with a grant, a free only of a slot handed out, a sender within its credits). In the
Verilator runs every assumption is checked as an assertion. The properties are concurrent assertions of one
Boolean expression each, with ``$past`` where needed, because that is the form Yosys reads. The RTL's own
assertions use implications and are restated in that form in formal/bind.

``make coverage`` takes the counts of Verilator's line coverage from the unit test runs, merges them with
verilator_coverage and prints a table of line and branch points per RTL folder. Line points are Verilator's,
one per block of statements, and branch points are one per arm of each if and case. The rules of
formal/coverage/exclusions.txt leave out the assertion sections, the RAM wrappers' macro choice (made while
parameters are elaborated), the lane operator checker, the top-level wiring and four functions of the
datapath's unpack and pack, each with its reason. Those four are chains of returns whose later arms Verilator
5.052 never counts, although they run. The unit builds carry the coverage counters, so each unit test gives
its pass or fail and its counts in one run. The counters form loops that let immediate assertions see
unsettled values, and in the bank and store testbenches (``COVERAGE_APART_TOPS``) the assertions of
``kin_ffs_from`` failed on them at 0 ns and 27 ns. The tests of those two testbenches are therefore built
twice, once with assertions and without counters for the pass or fail, and once with counters and without
assertions for the figures.

The full-size tests of the reduction block carry no counters and are replaced by two reduced builds without
assertions, so that no coverage build needs a build slot.
``cov_reduce_control`` is ``reduce_control`` with an INT32 stand-in for the lane operator
(formal/coverage), so its scheduler, sequencer, write-back queue, unpack, tree, pack and combiner are the RTL.
``cov_datapath_quarter`` runs the datapath and the combiner at BEAT_W = 256 on the low quarter of the softfloat
and ml-dtypes vectors and checks the low quarter of each result, which gives the lane operator's points. The
builds of ``datapath_model`` and ``top_bfm_loopback`` carry no counters, because they read no RTL.

The report also counts the cover points of the test plan (test plan, section 5). Each test prints one line per
point at its end, and the report reads the count from the log of the ordinary ``make test`` run, so the top-level
points need no coverage build of the full-size engine. ``make coverage`` therefore depends on those test runs,
and run alone it builds the full-size engine for them. The target fails below 90% of line or branch points over
the measured RTL, when an RTL folder or a file with always blocks has no points, when a cover point is not
reached or not counted, and when a coverage run or the test of a cover point does not pass, unless the test is
listed in ``dv/tests/known_failures.txt``. ``make coverage-report`` prints the report again from the data already
built. The target runs in CI after the tests, from
whose logs it reads the cover points.

``make speed`` builds the top-level testbench from scratch without ccache and runs the throughput workload
over 2,000 cycles (``SPEED_TEST``, ``SPEED_CYCLES``), also outside CI. It prints the Verilation and compile
times with their CPU seconds, the largest process and the simulation rate in cycles of the 480 MHz
testbench clock, each with the load average of the machine at the time. A failing run still gives its rate,
and the line says that the test failed.

A clean-clone run of ``.ci/run`` on commit 3f9bcf7, before the cuts below, took 2,148 s for ``make ci``: 1,455 s
in the top-level stream and 2,142 s in the other, with about 13,800 CPU seconds in all. The other stream printed
13,805 CPU seconds, but that figure held the 5,422 of the top-level stream, so its own share was about 8,400.
Its largest parts are given in the following table, read from the logs and file times of that run's build
folder. Builds are timed from Verilator's report, so a wait for a build slot is left out. That run recorded
CPU seconds only for the coverage builds and runs and for the Verilation.

===============================================  ========  ===========================================
Part (commit 3f9bcf7)                            Wall (s)  CPU (s)
===============================================  ========  ===========================================
Full-size build of ``tb_kin_top``                880       396 in the Verilation, compile not recorded
Build of ``tb_kin_store`` for ``store_traffic``  523       not recorded
Run of ``top_skew_lag_drain_ci``                 517       not recorded (a failing run)
Full-size build of ``tb_kin_reduce``             497       107 in the Verilation, compile not recorded
Run of ``top_skew_lag_ci``                       470       not recorded (a failing run)
Build of ``tb_chunk_control``                    403       not recorded
Build of ``tb_kin_store`` with two columns       379       not recorded
Build of ``tb_kin_bank``                         345       not recorded
Elaboration of the engine                        344       not recorded
Coverage build of ``cov_reduce_control``         269       455
===============================================  ========  ===========================================

By kind, the other stream held 34 unit builds (3,660 s of wall-clock between them, slot waits included), 30
coverage builds (1,518 s, 2,239 CPU seconds), 71 coverage runs (933 s, 894 CPU seconds), 14 builds for the
runs with the bound properties (657 s), 26 proofs (670 s), 75 unit test runs (126 s, 123 CPU seconds) and six
mutant rows (320 s). Every unit testbench was thus compiled up to three times, once for its tests at -O1, once
for coverage and once for the bound properties, and run twice.

The work was cut as listed in the following table, and each cut keeps every check that ran before.

==========================================================  ==========================================================
Cut                                                         What it keeps
==========================================================  ==========================================================
One build per unit testbench, with coverage counters and    Each test passes or fails on its own checks and
the bound properties, in place of 26 of the 30 coverage     assertions. The coverage figures, exclusions and gates
builds, 12 of the 14 builds of the bound-property runs      are those of before, from the same runs. Each run of
and 61 of the 71 coverage runs                              ``FORMAL_SIMS`` still checks its properties, and the other
                                                            tests of its build now check them too.
Unit builds with coverage counters at -O0                   The simulated logic, which the C++ optimization level
                                                            does not change.
Longest parts first in both streams and six jobs in the     Every part and its order of dependence. Only the start
other stream                                                order and the number of parts at once change.
Each stream timed in a shell of its own                     Nothing is cut. The figures of each stream are its own.
==========================================================  ==========================================================

No two proofs show the same property at the same size, so none was dropped. The tasks of one .sby file share
only the reading of the sources, which takes seconds.

After the cuts every unit test was run with ``make test`` at two jobs, on the shared machine at a load average of
15 to 30, and its builds and runs give the figures of the following table. The bound-property runs were checked
with ``make formal`` and the coverage table with ``make coverage-report`` on the same runs. The coverage build of
``store_traffic_two_columns`` is new, because the tests of the store testbenches keep builds of their own.

===================================================  ============================================  ==================
Part                                                 Before (CPU s)                                After (CPU s)
===================================================  ============================================  ==================
Unit builds with coverage (25, then 26 testbenches)  1,034 at -O0, and again at -O1 for the tests  1,013 at -O0
Largest of them, ``tb_chunk_control``                156 at -O0, and again at -O1 for the tests    149 at -O0
Builds of the bound-property runs                    14 builds, 657 s of wall-clock                2 builds
Unit runs with coverage (61, then 62)                about 405, and again at -O1 for the tests     447
Coverage builds of the store testbenches             361 (two builds)                              580 (three builds)
Coverage runs of the store tests                     489 (8 runs)                                  656 (9 runs)
===================================================  ============================================  ==================

The chunk control build first took 675 CPU seconds at a load average of 28 with no memory free, and 149 when
it was built again alone (``make test TESTS=track_basic``), which is the figure given.

``make ci`` as a whole was not measured after the cuts. A clean-clone run takes the whole machine for about half
an hour and needs 14 GB free, and during the session the machine had 0 to 11 GB free at a load average of 15 to
31. The removed work was not timed in CPU seconds either: the 25 unit builds at -O1 come to about 1,500 CPU
seconds if they cost 1.45 times their -O0 builds, as the chunk control build did, and the 12 bound-property builds
to about 500, and the 61 unit runs at -O1 took about 100. Less the 430 CPU seconds added above, the cuts take
about 1,700 of the 13,800 CPU seconds of the last measured run. On eight cores that gives about 1,680 s at 90% use
and 1,890 s at the 6.4 cores the last run kept busy. That is an estimate from the parts and not a measurement, and
it is above the 25 minutes aimed at, so a loaded CI machine may not meet the 30 minutes.

Two ways to shorten the full-size build were tried and dropped. Hierarchical Verilation (``--hierarchical``)
was tried with one wrapper without parameters for each of the six kinds of lane operator, each marked as a
hierarchical block and chosen by a generate on the lane's kind. Verilator built one model per kind and
accepted ``--top-module``, and the quarter-width datapath and combiner test passed (the sources of
``cov_datapath_quarter``, built by hand with the options of ``make test``). The build took 346 s against 253 s
flattened and the run 10.1 CPU seconds against 4.3, because each of the 272 operators then becomes a model of
its own that the parent calls through DPI functions, with about 130 KB of generated C++ for every instance in
the parent. Keeping the lane operator as a module of its own with its inputs as public variables
(``no_inline`` and ``public_flat_rd`` in the Verilator configuration) shortened the same quarter-width build to
177 s. At full size it gave 371 MB of C++ against 376 MB, because Verilator still emits the scheduled code of
every instance apart, and its Verilation took 8.3 CPU minutes against 8.7 for a flattened build in an earlier
CI run (``make test TESTS=top_basic`` at load 15 to 28). The quarter-width builds were made at a load average
near 20.

8. Hosts
========

8.1 Hosts of the directed tests
-------------------------------

The top-level testbench models the hosts of the children as the specification describes them (section
6.3). A host acknowledges every result once, on receipt, and sends its contribution again a fixed delay
after a retry notice for it. It can also send a contribution again when no result came within a loss
timeout. The hosts act only while ``hosts_on`` is set, and they know only the contributions sent through
``host_contribute``. Other traffic sources call ``host_answer`` and ``host_retransmit_at`` directly.

The hosts are controlled through the variables and functions below, all in ``tb_kin_top``.

=========================================  ===========================================================================
Name                                       Use
=========================================  ===========================================================================
``hosts_on``                               Set to let the scoreboard pass every transmitted packet to
                                           ``host_answer`` and call ``host_step`` once per cycle
``host_ack_on``                            Acknowledge results (set by default)
``host_ack_off[g]``                        Set for a group whose children do not acknowledge
``host_retry_delay``                       Cycles from a retry notice to the retransmission, 32 by default
``host_loss_timeout``                      Cycles without a result before a retransmission, 0 (none) by default
``host_contribute(packet)``                Sends a contribution and keeps it for retransmission
``host_answer(packet)``                    Acknowledges a result, or schedules the kept contribution after a notice
``host_retransmit_at(packet, due)``        Sends a copy of a packet, marked as a retransmission, at cycle ``due``
``host_step()``                            Sends what has fallen due
``hosts_idle()``                           True when nothing waits and every loss timer's child has received its
                                           result
``host_acks``, ``host_notices``,           Counts of acknowledgements sent, notices taken, retransmissions after a
``host_retransmissions``,                  notice and retransmissions after a loss timeout
``host_loss_retransmissions``
=========================================  ===========================================================================

``reset_engine`` clears the hosts and turns them off. ``drain`` also waits for ``hosts_idle`` while the hosts are
on. ``check_pool_invariant`` runs at the end of every test, after the engine has gone quiet, and checks the
pool registers of every bank against section 6.7 and the model.

8.2 Hosts of the measurement windows
------------------------------------

The measurement windows of section 9 use hosts of their own, which follow the same rules of the interface
specification (section 6.3) at full rate. Every child has a fixed port, and every port has one host queue. A contribution
enters the queue of its child's port when it becomes ready, and the queue is served in that order whatever
the kind of the contribution. The events that make a contribution ready are given in the table below.

==========================  ==================================================================================
Contribution                Ready
==========================  ==================================================================================
First transmission          When the child holds the result of chunk ``s - 4`` and its delay after that result
                            has passed (0 cycles, or the skew of section 9.1)
Retransmission, notice      16 to 64 cycles after the retry notice, drawn per notice from the fixed seed
Retransmission, loss        30,000 cycles after the last copy left the queue without a result since
==========================  ==================================================================================

A contribution leaves the queue for the port's driver while the driver holds fewer than two packets on the
contribution channel. A retransmission whose result arrived while it waited is removed without being sent.
A first transmission therefore waits only behind the contributions of its own port that became ready before
it, and a stream of refused retransmissions cannot hold a port while a first transmission waits. Each child
holds at most one first transmission in the queue and has at most four chunks open, so the queue of a port
is bounded by the number of its children.

With ``+ack``, acknowledgements bypass the queue and go to the driver when the result is received, because the
specification asks for them on receipt. Without it no acknowledgement is sent. The hosts never read the pool registers and never hold back a first
transmission to spare the engine a refusal, so a refusal for space stays possible in every window and is
counted. They do not send the repeated acknowledgements that the specification asks for with a retry notice,
so a lost acknowledgement would be repaired only by the release of its entry.

Each window prints, for first transmissions and for both kinds of retransmission, the number that left the
host queues with their mean and largest wait, and the largest queue on any port. With
``+perf_trace_group=G`` it also prints every contribution of group ``G`` as it becomes ready, with the number
of contributions ahead of it, as it reaches the driver, and as its header leaves with the outcome that the
model predicted on its arrival.

9. Measurements
===============

The top-level measurements run the engine as root with every port at full rate. Each child has a fixed port,
drawn at random per group and child so that every port carries the same number of children, and the switch
returns egress credits at full rate. A child sends chunk ``s`` only once it holds the result of ``s - 4``, and
the hosts of section 8.2 send, retransmit and acknowledge the contributions. After the
window no chunk is started, and the run drains when every child holds the result of every chunk that its
group started. A run that has not drained four retransmission periods after the window fails.

9.1 Workloads
-------------

The workloads below are selected by ``+test``. ``+cycles`` sets the window (200,000 by default) and ``+ack``
makes every host acknowledge each result.

=============  =========================================================================================
Workload       Traffic
=============  =========================================================================================
throughput     64 groups of 8 children, chunks of 1 to 32 beats drawn uniformly per chunk
throughput32   16 groups of 32 children, chunks as above
skew           As throughput, each child delayed by a fixed random 0 to 800 cycles after every result
skew_lag       As throughput, child 7 of every group delayed by 800 cycles after every result
one_beat_rate  64 groups of 8 children, back-to-back one-beat chunks
=============  =========================================================================================

9.2 Beat slots
--------------

Every beat slot of the window on every port counts as offered, acknowledgements and retransmissions
included. A beat of a packet that the engine does not drop counts as accepted, and an idle slot counts as
offered and not accepted. The accepted share is taken from the engine's admission decisions and the port's
landing events, matched to the packets in wire order on each port and virtual channel, so no drop needs the
error log. A beat of a packet that is still undecided when the run ends counts as undecided.

Each window prints a loss account, in which every slot of every port falls in exactly one of the classes
below. The test fails when the classes of a port do not add up to the window or when a decision or landing
event matches no packet (``top_loss_account_ci`` runs a 4,000-cycle window for this check alone).

=================  ========================================================================================
Class              Slot
=================  ========================================================================================
accepted           A beat of a packet admitted and, for a payload, landed
dropped            A beat of a packet dropped, by the reason of section 6.6 of the interface specification
undecided          A beat of a packet without a decision or landing event at the end of the run
credit stall       A packet waits at the switch with no credit on its virtual channel
idle               Nothing to send, because every child of the port waits on the window or its delay
=================  ========================================================================================

A credit stall also records what the head of that credit FIFO waited on in the same cycle. The causes are
given in the table below.

=========  ===================================================================================
Cause      Head of the credit FIFO
=========  ===================================================================================
moving     A beat leaves the FIFO in this cycle, so the stall is the credit round trip
empty      The FIFO shows no beat at its head
request    A header whose request admission has not taken
decision   A header whose request was taken and whose decision has not come back, or a header-only
           packet whose decision has not come back
landing    A header whose landing register is still held by an older packet of the port
grant      A payload beat refused by the crossbar with staging room left (more than three requests)
staging    A payload beat refused by the crossbar while the bank's staging has no room for three
event      A beat held by the port's drop and accept record
=========  ===================================================================================

A credit stall in a cycle in which the FIFO moves is the credit round trip that follows a blocked head, so
the account also counts it under the last cause that held the head before it. Because a port can never send
faster than its FIFO drains, the loss of a port is better read from the head of the FIFO in every cycle of
the window, which the account gives by the causes above, together with the cycles in which a parsed request
waited for a landing tag held by an older packet. With ``+acct_trace_port=P`` the window also prints one line
per cycle for the contribution channel of port ``P``, from ``+acct_trace_from`` cycles after its start for
``+acct_trace_cycles`` cycles (200 by default): the beat on the wire, the switch's credits, the FIFO count,
the cause at the head, the landing tags and the decision of the cycle.

The account also gives, for each bank, the mean and largest staging occupancy, the quarter accesses per 100
cycles by kind (payload write, row read, result write, result read, walker), the cycles with none to four
accesses and the beat-cycles in which a staged payload beat waited for the bank. For each egress port it
gives the cycles that sent a beat and the idle cycles with a beat waiting for credit, with a job of the port
waiting for a result beat from the bank, with a job waiting elsewhere in its round, and with no job. It gives
the mean and largest collection span, from the first to the last admitted contribution of a chunk, and the
charged slots of every bank every 2,000 cycles, with their mean and largest value.

9.3 Tests and targets
---------------------

The table below gives the tests, their targets and the make targets that run them. The 20,000-cycle windows
run under ``make test`` and the 200,000-cycle windows only under ``make measure``. A test that misses its
target fails, and a test that fails is listed in ``dv/tests/known_failures.txt`` with its measured figure.

===========================  ===============================================  ==============================
Test                         Target                                           Window
===========================  ===============================================  ==============================
top_throughput_ci            At least 95% of beat slots accepted, with        20,000 cycles, ``+ack``
                             acknowledging hosts
top_throughput               As above                                         200,000 cycles, ``+ack``
top_throughput32_ci          At least 75% of beat slots accepted              20,000 cycles, ``+ack``
top_throughput32             As above                                         200,000 cycles, ``+ack``
top_skew_ci                  No credit-stalled slot and no refusal for space  20,000 cycles, ``+ack``
top_skew_lag_ci              As above                                         20,000 cycles, ``+ack``
top_skew, top_skew_lag       As above                                         200,000 cycles, ``+ack``
top_one_beat_rate_ci         The header budget of two contributions admitted  20,000 cycles
                             per cycle, 0.25 chunks per cycle
top_one_beat_rate            As above                                         200,000 cycles
===========================  ===============================================  ==============================

The drain runs check that every started chunk is answered and that the counters match the model, and report
their figures without a target. ``top_throughput_drain_ci``, ``top_throughput32_drain_ci``,
``top_skew_drain_ci`` and ``top_skew_lag_drain_ci`` run the windows without acknowledgements, and
``top_throughput_ack_ci`` and ``top_skew_ack_ci`` the throughput and skew windows with them, every group with
the chunk timeout at 0. ``top_throughput_timeout_ci`` and ``top_skew_timeout_ci`` run without
acknowledgements with a chunk timeout of 8 units, ``top_throughput_one_port_ci`` puts every child of group
``g`` on port ``g mod 8``, and ``top_throughput_release`` is the throughput window without acknowledgements
and without the drain-only option.

9.4 Refusals in the skew windows
--------------------------------

The skew targets allow no refusal for space, but the pool cannot hold every charge that the workload offers
at the start of a window. Every group offers its first four chunks at once, and each chunk of an eight-child
group charges ``B`` slots in every bank, so the 64 groups ask for about 64 x 4 x 16.5 = 4,224 slots per bank
against 1,024. Each group's reservation of 8 slots per bank holds 512 of them, and the part of every charge
above the reservation competes for the other 512 shared slots. A charge is therefore refused whenever the
shared slots still free (``POOL_AVAIL`` less ``POOL_UNFILLED``) fall below its shared part, even while 165 to
306 slots per bank sit in reservations that their groups do not fill.

The table below gives the pool samples of the skew windows with the hosts of section 8.2, taken from the
20,000-cycle windows that stopped at the reference model's unexpected result (``make test TESTS="top_skew_ci
top_skew_lag_ci"``). No sample after the stop was taken, so the refusals of the rest of the window are not
known.

================  ======  ============================  =============================  ==============================
Test              Cycle   Refusals for space, 8 ports   Charged slots per bank         Unfilled reservation per bank
================  ======  ============================  =============================  ==============================
top_skew_ci       2,000   673                           713 to 721                     301 to 306
top_skew_lag_ci   2,000   420                           793 to 825                     165 to 190
top_skew_lag_ci   4,000   795                           775 to 776                     221
================  ======  ============================  =============================  ==============================

Because ``POOL_AVAIL`` is 1,024 less the charged slots, the samples leave about 5 shared slots free per bank
in ``top_skew_ci`` and 30 to 45 in ``top_skew_lag_ci`` (the charged and unfilled samples are up to 200 cycles
apart). A chunk of more than that many beats is refused unless its group's reservation covers it, so the
refusals are those of the shared pool and not of the bank. With child 7 late by 800 cycles, every charged
chunk is held for at least 800 cycles, and 375 more refusals came between the two samples of that window.

9.5 Latency, result length and streaming
----------------------------------------

Seven measurements run on stimulus of their own rather than in a window of section 9.1. Each fails when any
of its cases misses the target, and all seven run under ``make test``. The table below gives their stimulus
and targets.

======================  ============================================================  ==============================
Test                    Stimulus                                                      Target
======================  ============================================================  ==============================
top_latency             An idle engine and 1 to 8 children. Every child but one       At most 48 cycles from the last
                        sent, then the last alone, for 1, 2, 8 and 32 beats. Then     beat of the last contribution
                        the n contributions sent in the same cycles on n ports, for   to the first result beat, in
                        1 and 32 beats                                                every case
top_result_length       An idle engine with every transmit port ready and 64          ``B + 1`` cycles from the
                        credits per channel, one chunk at a time for 1, 3, 8, 9, 16   header of every result packet
                        and 32 children and 1, 2, 8 and 32 payload beats. Then 16     to its last beat. The figure
                        eight-child groups at full rate with acknowledging hosts for  under load is reported without
                        6,000 cycles                                                  a target unless ``+check_load``
                                                                                      is given, as in
                                                                                      top_result_length_checked
top_result_length_load  Four root groups of 8, 3, 16 and 32 children with random      ``B + 1`` cycles for every
                        types, opcodes and ports, six chunks each under the window    result packet, as for
                        rule with acknowledging hosts. Chunks 0 and 3 carry 32        top_result_length. The count
                        payload beats and the others 1 to 32. Every transmit port is  of packets above ``B + 1``
                        ready in every cycle, with 64 credits per channel returned    and the worst excess are
                        in the cycle after each beat                                  printed as figures
top_result_length_mix   Root and non-root groups of 1, 2, 9 and 32 children, 16       ``B + 1`` cycles for every
                        chunks each under the window rule with acknowledging hosts.   result packet, as for
                        Chunk 0 carries 32 payload beats, chunk 1 one beat, and 80%   top_result_length. One
                        of the others one of the two. The testbench answers every     acknowledgement up per chunk.
                        partial as the parent 0 to 24 cycles after its last beat.     Partials are measured against
                        Ports and credits as top_result_length_load                   their own port and reported
                                                                                      only
top_three_beat          24 eight-child groups with every child on receive port 0,     One beat per cycle on port 0
                        each contribution a header and two payload beats, sent back   and no cycle in which the
                        to back. Results leave on port ``c mod 8`` with 32 credits.   switch holds a beat without a
                        The window is 4,000 cycles after 1,000 of warm-up             credit
top_latency_phases      The together cases of top_latency for 1 to 8 children and     At most 48 cycles, as for
                        1 and 32 beats, each at 16 consecutive offsets of its last    top_latency, at every offset
                        beat from the cycle in which the engine was enabled
top_three_beat_stream   As top_three_beat with the children of the 24 groups in a     As top_three_beat
                        random order (``+order=2``), no acknowledgements, 32
                        contribution credits, and a window of 3,000 cycles after
                        500 of traffic
======================  ============================================================  ==============================

top_result_length_mix runs at seed 199, and top_result_length_mix_3 runs the same test at seed 3. The
testbench records every beat taken from each port and checks that a result packet's own channel carries
exactly its beats from header to last beat. A cycle inside the packet without one of its beats, idle or taken
by a contribution beat, counts against the target.

The packets of a round are gathered by group, chunk and ``c / 8``, each on a port of its own and starting
within 32 cycles of the round's first header. A replay to one child forms a round of its own. The
contribution-channel beats sent on the round's ports from its first header to its last beat on its last port
are counted once for the round and do not extend the target. The worst packet is printed with its round's
count, and the largest count of any round is printed as ``figure mixed_round_vc0_beats`` without a target.
The specification gives no length for a partial, so partials are measured against their own port's
result-channel beats and printed as ``figure mixed_partial_gap_cycles`` without a target unless
``+check_partials`` is given.

The latency test prints the worst case of each kind and of both together, and the last as
``figure latency_cycles``. The offset test prints its cycles as a table by offset and its worst case as
``figure latency_phase_cycles``.

10. Stress test
===============

10.1 Traffic
------------

The stress test (``test_stress``) installs 48 groups of 1 to 32 children with every opcode and data type, a
reservation of 4 to 12 slots per bank and ``FAIR_NUM`` at 12. One group in four is not root, and its parent
is played by the testbench. Every child sends its chunks in order as the window allows, on a port of its
own, and draws nothing from the pool beforehand, so chunks are refused for space whenever the shared slots
run short. A chunk has 1 to 8 payload beats, and one chunk in ten has 1 to 32. Every port has random idle
cycles on receive. On transmit, ``tready`` is high in 70 to 100 percent of cycles, drawn per port, and
credits return one a cycle or one every two cycles. The run ends when every child holds every result, and it
fails when no child receives a new result for 60,000 cycles, which is longer than the longest loss timeout.

A chunk is opened by the first child that reaches it, and only while the bank 0 charges of the open chunks
(``ceil(n/8)`` x ``B`` for ``n`` children and ``B`` beats) stay within a budget of 256 slots. It stays open
until the engine has sent its result to every child. With more chunks open the ports' queues grow, and
results take longer without more of them completing. The budget is below the shared slots of bank 0, which
are at least 448 (1,024 less 12 reserved slots for each of 48 groups), and the four CI seeds at this budget
refuse no chunk charge. The refusal, notice and follower paths are therefore left to a seed whose budget is
raised above the shared slots.

The hosts acknowledge every result they receive. A child that gets a retry notice acknowledges again every
result of a later chunk that it holds, and sends the chunk again after a random delay of 16 to 96 cycles.
Each child keeps a loss timer as a TCP sender does. Its timeout is the smoothed result time of its earlier
chunks plus four times their mean deviation, 6,000 cycles before the first result and never below 2,000,
with up to half again added at random so that the children of a chunk do not time out together. A chunk
sent more than once gives no sample. When the timer of a chunk expires the child sends it again and doubles
that chunk's timeout, up to 40,000 cycles, and the next chunk starts again from the estimate.

A retransmission waits in its port's queue. A port takes first transmissions and retransmissions in turn,
and either waits while two packets of the contribution channel are queued at the port, so that
retransmissions never push past the first transmissions that a charged chunk waits for. The traffic is also
paced by the error log, which the test reads at about one entry every nine cycles:

* no host sends while the log held 4 or more entries at the test's last pass over it;
* a retransmission leaves only while fewer than 8 others are sent whose decisions the log has not yet been
  read past, where a copy whose header is not seen to leave its FIFO within 2,000 cycles stops counting;
* a late error is left out when more than 4 packets of its chunk are still waiting for their decisions,
  because every one of them would be logged as ``DISCARD``.

The faults below are drawn from the seed, with the same rates for root and non-root groups.

=================================  =====  ==============================================================
Fault                              Rate   Applied to
=================================  =====  ==============================================================
Lost contribution                  1%     Every send and retransmission of a contribution
Late duplicate                     2%     A contribution, copied to a random port once the original's
                                          header has left its FIFO
Header fault                       1%     A copy of a contribution with a wrong magic, epoch, source port
                                          or group
Late error                         2%     Any child's first send of a chunk, at most one a chunk, poisoned
                                          or cut short while the other children's packets land
Lost result or acknowledgement     2%     Every result a child receives, and every acknowledgement
Lost parent's result               2%     Every partial the parent receives
Repeated parent's result           2%     A second copy within 40 cycles of the first
Corrupt parent's result            2%     Poison or a short length on the parent's answer
=================================  =====  ==============================================================

The parent answers every partial it receives, send-up and resend alike, 64 to 300 cycles later on a random
port, so its results meet resends of the same partial. After a late error the chunk's children send nothing
new for 256 cycles after the faulty packet's last beat has left its FIFO, because the specification gives no
bound for a discard. Packets already sent land during the discard.

10.2 Following the engine's choices
-----------------------------------

The test reads the error log while the traffic runs. It reads ``ERRLOG_STATUS`` and ``IRQ_STATUS``, then
every entry held, and pops them, so the log never holds more than one pass of entries. The overflow bit of
``ERRLOG_STATUS`` clears at the next pop, so an entry lost during a pass shows only in
``IRQ_STATUS.ERRLOG_OVERFLOW``, which is never cleared during the run.

The specification lets the log overflow when drops come faster than they are popped. The test cannot follow
the engine's choices through a lost entry, because it takes them from the log, so it paces the hosts as in
section 10.1 and fails on an overflow. It does not yet follow the engine from the ports and the counters
alone.

The scoreboard takes the packets that the engine received in the order in which their headers left the
credit FIFO, where the engine decides them, and the packets that it sent in the order of their first beats.
The order of last beats, which the other tests use, let a retransmission whose header came after a parent's
result be decided before that result, so that its replay was not expected. A received packet is taken only
once its last beat has left the FIFO and the log has been read at least 32 cycles after its header left,
and every later event waits for it and for the headers of packets still being sent. A header can be decided
before it leaves the FIFO, so a sent packet that nothing expects yet is put back once by 40 cycles, or until
a header decided in the meantime makes the model expect it. An acknowledgement goes after the packet that
caused it. The test takes it that the engine logs every decision within 32 cycles of the header leaving the
FIFO.

A retransmission of a chunk whose partial the model holds also waits until 40 cycles after its header has
left the FIFO and until every upward packet of the chunk that began by then has arrived. The model takes an
upward job that it has not seen by then as queued at the header, so the upward packets that it expects are
checked ahead of the retransmission, up to the first one that nothing expects yet.

Where the specification leaves the outcome free, or where it rests on the pool's timing, the engine's
choice is taken from the log as the table below gives. Every other logged drop must be one the model
predicts, with the same reason, port, child, group and sequence.

===========================================  =========================================================
Case                                         Outcome taken
===========================================  =========================================================
First contribution of a chunk, or one        ``NO_SPACE`` in the log: refused, child seen, nothing
decided while an older charge was            stored, a notice owed. Otherwise admitted, and a chunk
unanswered (6.4, 6.7, 7)                     without a charge is charged in the model's accounts
Second copy of a child within 8 cycles       ``DUPLICATE`` in the log, nothing stored (10.4.7)
of a refused copy
Repeat while the chunk collects in the       No ``DUPLICATE`` in the log: taken as a replay, whose
model                                        replay is optional
Repeat answered as a replay in the model     ``DUPLICATE`` in the log: taken as a duplicate (7)
Contribution landing when a late error       ``DISCARD`` in the log, or else accepted or stopped and
discards its chunk (6.4, 7)                  not stored. ``PORT_COUNT`` may count it either way
Contribution whose header arrived before     Taken as landing, as above. ``DUPLICATE`` in the log:
the faulty tail left its FIFO                dropped, its child stored in the old chunk. Where its
                                             header left the FIFO later, a later copy of its child
                                             logged as ``DUPLICATE`` shows it stored anew, unless an
                                             undecided copy of the same key may own that entry
Later contribution of a chunk with a late    ``DUPLICATE`` in the log: decided before the error was
error                                        found. Otherwise admitted and stored as a new first
                                             contribution
Parent's result while a send-up or resend    ``DUPLICATE`` in the log: dropped. Otherwise it lands,
may read the partial (6.4, 10.4.5)           even where the model still counts the job as reading
Parent's result that finds the partial idle  Lands. A logged ``DUPLICATE`` of the same key belongs to
                                             a later result of the chunk
Second parent's result while the first       ``DUPLICATE`` in the log, else ``UNEXPECTED``
lands
Repeat at a non-root engine while the        ``DUPLICATE`` in the log, else a replay that queued no
parent's result lands and fails              resend
===========================================  =========================================================

Each answer to a chunk charge is checked against the accounts. The model reads them three ways, as it holds
them, as if its frees of the last 1,000 cycles had not yet returned, and as if its charges of the last 8
cycles had not yet been made, each with and without a claim that ends near the charge. A refusal where every
reading accepts the charge, or an admission where none does, fails the test. A refused charge takes the claims that the model's reading gives.

A notice is owed to every refused contribution unless the result channel could have held 8 or more jobs when
the contribution arrived, counting the model's open jobs, a margin of two and the refusals of the 64 cycles
before it. Every notice must match a refusal, and every owed notice must arrive. A notice is checked for its
port, kind, channel, sideband, epoch, child and zero count.

10.3 Checks at the end
----------------------

When no child receives a new result for the progress limit, or a pass over the log waits 5,000 cycles on a
register access, the test prints the hosts' queues, the driver credits of every port, the pool registers
and the children that lack the result of each open chunk before it fails.

Once the traffic has drained and the transmit ports have been quiet for 1,000 cycles, the test reads the log
a last time and checks the following.

* Every tracker entry of every group, counted by the first result of each chunk, was reused at least three
  times. The test prints the least and the mean reuse.
* Every log entry belongs to a packet, and every predicted lookup drop was in the log.
* Every ``PORT_COUNT`` reason equals the model's, with duplicates and replays compared as a sum, and accepted
  and discarded packets as a sum within the count of packets that were landing at a discard.
* Every ``PORT_COUNT`` reason from 5 to 14 except ``DISCARD`` equals the entries of that port and reason read
  from the log, because only stopped packets are counted and not logged.
* ``TX_PACKETS`` equals what the monitors saw, and ``RESULTS_FINAL`` equals the model's count.
* No chunk still collects with a charge. In every bank ``POOL_AVAIL + POOL_CHARGED`` and ``POOL_FREE +
  POOL_CHARGED`` are 1,024, ``POOL_UNFILLED`` does not exceed ``POOL_AVAIL`` and equals the reservations left
  unfilled, and ``POOL_CHARGED`` equals the slots of the results the model still retains.

Half the groups are then retired and half aborted, after which every bank must read free.

10.4 Seeds
----------

Every seed runs the traffic of section 10.1 for the chunks given below. A group's tracker entry serves one
chunk in eight, so at 40 chunks every entry of every group serves five chunks, and is reused four times, and
at 256 chunks it serves 32. The seeds of CI are run by ``make test``. The long seeds are registered only when
``TESTS`` names them, and are run by ``make test TESTS="top_stress_long_1 top_stress_long_2" TEST_TIMEOUT=7200``.
``top_stress_refuse`` raises the bank 0 budget to 1,024 slots, and it fails at the end when no chunk charge
was refused.

===================  ====  ======  ===================================  ===============
Test                 Seed  Chunks  Groups                               Run by
===================  ====  ======  ===================================  ===============
top_stress_1         131   40      48, one in four not root             CI
top_stress_2         132   40      48, one in four not root             CI
top_stress_3         133   40      48, one in four not root             CI
top_stress_4         134   40      48, one in two not root, 30% wide    CI
top_stress_refuse    137   40      48, one in four not root             CI
top_stress_long_1    135   256     48, one in four not root             outside CI
top_stress_long_2    136   256     48, one in two not root, 30% wide    outside CI
===================  ====  ======  ===================================  ===============
