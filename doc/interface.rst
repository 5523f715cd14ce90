=======================================
Khoper-INA In-Network All-Reduce Engine
=======================================

-------------------------
Interface Specification
-------------------------

1. Description
==============

Khoper-INA aggregates gradients inside a 64-port 400G switch. It sits beside the switch core and connects to
it through eight 1,024-bit AXI4-Stream ports in each direction. Children of a reduction group send
contributions to the engine, the engine reduces every chunk once all of the group's children have delivered
it, and the result is sent up to a parent engine or, at the root of the tree, multicast back to every child.

The engine supports 1,024 concurrent reduction groups of 1 to 32 children each. It computes sum, minimum and
maximum over FP32, BF16, FP16, FP8 E4M3, FP8 E5M2 and INT32. Every result is bit-identical whatever order the
children's contributions arrive in, because the reduction order is fixed by child index.

The engine runs on one clock, ``i_clk``, at 480 MHz. It has one synchronous active-low reset, ``i_rst_n``.
Software configures it through a 32-bit AXI4-Lite port and is notified through one level interrupt.

2. Ports
========

2.1 Clock, reset and interrupt
------------------------------

The engine has the following global signals.

============  =========  =====  ==========================================================
Signal        Direction  Width  Description
============  =========  =====  ==========================================================
i_clk         in         1      Engine clock, 480 MHz
i_rst_n       in         1      Synchronous reset, active low
o_irq         out        1      Interrupt, active-high level (section 8.5)
============  =========  =====  ==========================================================

2.2 Switch ports
----------------

Each of the eight switch ports has one receive stream, one transmit stream, credit signals for both
directions and a link-ready output. The signals below are arrays indexed by port, ``p`` = 0 to 7.

=================  =========  ======  ===============================================================
Signal             Direction  Width   Description
=================  =========  ======  ===============================================================
i_rx_tvalid[p]     in         1       Receive beat valid
o_rx_tready[p]     out        1       Receive ready, equal to o_link_ready[p]
i_rx_tdata[p]      in         1024    Receive data
i_rx_tkeep[p]      in         128     Receive byte enables
i_rx_tlast[p]      in         1       Last beat of a packet
i_rx_tuser[p]      in         8       Receive sideband (section 3.2)
o_rx_credit[p]     out        2       Credit return, one bit per virtual channel, one credit per pulse
o_link_ready[p]    out        1       Engine side of the port is initialised (section 4.3)
o_tx_tvalid[p]     out        1       Transmit beat valid
i_tx_tready[p]     in         1       Transmit ready
o_tx_tdata[p]      out        1024    Transmit data
o_tx_tkeep[p]      out        128     Transmit byte enables
o_tx_tlast[p]      out        1       Last beat of a packet
o_tx_tuser[p]      out        8       Transmit sideband (section 3.2)
i_tx_credit[p]     in         2       Credits from the switch core, one bit per virtual channel
=================  =========  ======  ===============================================================

The switch core may deliver a child's packets on any of the eight receive ports, and a child's packets
need not all arrive on the same one. The engine identifies the sender by the header's child index and
``tuser.ext_port`` and never by the receive port, and it keeps no order between packets that arrive on
different ports. The transmit port of every packet the engine sends is fixed (section 6.8).

2.3 AXI4-Lite
-------------

The register port is an AXI4-Lite slave with 32-bit data that decodes a 64 KB window. Protection bits are
accepted and ignored.

================  =========  =====  ==============================================
Signal            Direction  Width  Description
================  =========  =====  ==============================================
i_axil_awvalid    in         1      Write address valid
o_axil_awready    out        1      Write address ready
i_axil_awaddr     in         16     Write byte address
i_axil_awprot     in         3      Ignored
i_axil_wvalid     in         1      Write data valid
o_axil_wready     out        1      Write data ready
i_axil_wdata      in         32     Write data
i_axil_wstrb      in         4      Write byte strobes
o_axil_bvalid     out        1      Write response valid
i_axil_bready     in         1      Write response ready
o_axil_bresp      out        2      Write response (section 8.1)
i_axil_arvalid    in         1      Read address valid
o_axil_arready    out        1      Read address ready
i_axil_araddr     in         16     Read byte address
i_axil_arprot     in         3      Ignored
o_axil_rvalid     out        1      Read data valid
i_axil_rready     in         1      Read data ready
o_axil_rdata      out        32     Read data
o_axil_rresp      out        2      Read response (section 8.1)
================  =========  =====  ==============================================

3. Packets
==========

3.1 Packet structure
--------------------

A packet is one header beat followed by 1 to 32 payload beats. An acknowledgement and a retry notice are the
header beat alone.
The header beat carries the reduction header in ``tdata[127:0]``. Bits above 127 of the header beat are
reserved: the engine ignores them on input and drives them to zero on output.

A payload beat carries 128 bytes. Element ``i`` of a packet occupies bytes ``i*E`` to ``i*E+E-1`` of the
payload, little-endian, where ``E`` is the element size of the data type (table 3.4). Payload beat ``b``
carries payload bytes ``128*b`` to ``128*b+127``, so byte ``k`` of a beat is ``tdata[8*k+7:8*k]``.

The number of payload beats of a packet follows from its header:

    B = ceil(count * E / 128)

The packet must satisfy these rules:

* ``tlast`` is set on payload beat ``B`` and on no earlier beat. An acknowledgement and a retry notice have
  ``tlast`` set on the header beat.
* The header beat has ``tkeep[15:0]`` all set. The rest of its ``tkeep`` is ignored.
* Every payload beat but the last has every ``tkeep`` bit set. The last beat's ``tkeep`` has exactly its low
  ``count*E - 128*(B-1)`` bits set.
* Contributions and acknowledgements travel on virtual channel 0, and results and retry notices on virtual
  channel 1.

Beats of the two virtual channels may be interleaved beat by beat on one port. Within one virtual channel the
beats of a packet are contiguous. The engine transmits under the same rules, and its result and partial
packets have every byte beyond the element count set to zero.

3.2 Sideband
------------

The ``tuser`` field has the same layout in both directions.

======  ========  ==================================================================================
Bits    Field     Description
======  ========  ==================================================================================
0       vc        Virtual channel: 0 contributions and acknowledgements, 1 results and retry notices
6:1     ext_port  External switch port: the source on receive, the destination on transmit
7       poison    Set on the ``tlast`` beat of a packet that the switch found corrupt; ignored elsewhere
======  ========  ==================================================================================

3.3 Reduction header
--------------------

The reduction header occupies the low 128 bits of the header beat. Reserved fields are driven to zero by
the engine and ignored on receive.

=========  =========  =====================================================================================
Bits       Field      Description
=========  =========  =====================================================================================
7:0        magic      Magic and version, 8'hA1
9:8        kind       0 contribution, 1 result, 2 acknowledgement, 3 retry notice
11:10      opcode     0 sum, 1 minimum, 2 maximum, 3 reserved
14:12      dtype      Data type (table 3.4)
15         reserved
25:16      group      Reduction group, 0 to 1,023
31:26      reserved
39:32      epoch      Group epoch
55:40      seq        Chunk sequence number, compared modulo 2^16
60:56      child      Child index of the sender (contribution, acknowledgement) or the receiver (result, notice)
63:61      reserved
76:64      count      Element count, 1 to the maximum of table 3.4 (ignored in an acknowledgement or notice)
127:77     reserved
=========  =========  =====================================================================================

3.4 Data types
--------------

The data type field selects the element format and the number of elements per beat.

=====  ======  ====================  ============  ===============  ===============
Code   Type    Format                Element size  Elements/beat    Maximum count
=====  ======  ====================  ============  ===============  ===============
0      FP32    IEEE binary32         4 bytes       32               1,024
1      BF16    bfloat16              2 bytes       64               2,048
2      FP16    IEEE binary16         2 bytes       64               2,048
3      E4M3    OCP FP8 E4M3FN        1 byte        128              4,096
4      E5M2    OCP FP8 E5M2          1 byte        128              4,096
5      INT32   two's complement      4 bytes       32               1,024
6, 7   --      reserved
=====  ======  ====================  ============  ===============  ===============

3.5 Header checks in the port
-----------------------------

A port checks the format of every header and drops a packet that fails. It counts the drop once per packet
under the reason of table 6.6.

* Magic other than 8'hA1, reserved opcode or data type, count of zero or above the type's maximum, or a
  kind on the wrong virtual channel: the packet is malformed. The count of an acknowledgement or notice is not
  checked.
* A contribution or result with ``tlast`` on its header beat, an acknowledgement or notice without it, or a
  header beat without every bit of ``tkeep[15:0]`` set: malformed.
* ``tlast`` before beat ``B`` or missing on beat ``B``, or a payload beat whose ``tkeep`` breaks the rules of
  section 3.1: length error. When this is found after the packet was admitted and its payload began to land, it is a late
  error (section 6.4).
* ``poison`` on the ``tlast`` beat: poisoned. On an admitted packet this is a late error.

When ``tlast`` is missing on beat ``B``, the port discards beats until the next ``tlast`` on that virtual
channel and counts one length error.

4. Flow Control
===============

4.1 Receive credits
-------------------

Each port holds a credit FIFO per virtual channel: 32 beats for contributions and 16 beats for results. Every
beat received, header beats included, takes one credit. The engine returns one credit, as a one-cycle pulse
on ``o_rx_credit[p][vc]``, for every beat that leaves the FIFO, whether the beat is kept or dropped. At most
one credit per virtual channel is returned per cycle.

``o_rx_tready`` equals ``o_link_ready``. The engine accepts every beat offered while the link is ready. A
beat that arrives on a virtual channel for which the switch core holds no credit is dropped and counted as
``NO_CREDIT`` on that port. The engine keeps its own count of credits outstanding per virtual channel to
detect this.
A beat that arrives while the count is zero is ``NO_CREDIT``, also in a cycle in which a credit pulse leaves.

Headers are checked and admitted ahead of the FIFO head, so back-to-back packets on one virtual channel
stream at the rate given in section 9.

4.2 Transmit credits
--------------------

The engine holds a credit counter per port and virtual channel for the switch core's buffers. Each counter
is zero after reset and is incremented by every pulse on ``i_tx_credit[p][vc]``. A beat is sent on a virtual
channel only while its counter is nonzero, and it takes one credit. ``o_tx_tvalid`` then stays high, with the
beat unchanged, until ``i_tx_tready`` is high. Each beat is taken from a virtual channel that has a beat and a
credit, so a result never waits behind a contribution that has no credit. Once the header of a result packet
is on the bus, the result channel keeps the port until the packet's last beat, and a contribution beat is sent
only in a cycle in which the result channel has no beat or no credit. Between result packets the two channels
take turns in round-robin order, so a waiting contribution sends the beat that follows a result packet.

Each port buffers the beats it takes from the replicator in a FIFO of 2 beats per virtual channel and in an
output register shared by both channels, which holds the beat on the bus. The replicator holds one more beat
per virtual channel, which it hands to every port of a multicast round together. A port takes the header of
a result packet with payload only while its result FIFO is empty. When rounds follow each other without a
gap, a contribution beat sent between two result packets leaves one beat in the port's result FIFO during the
next round, and the header of the round after it waits one cycle on every port of that round. A contribution
therefore never stops a round inside its packets. A retry notice has no payload and needs only a free place in
the FIFO.

When a port stalls from the header of a packet onward with nothing else buffered, the packet's job reads the
number of result beats given below from the operand store and then stops. A job whose result is no longer
than that reads its whole result and ends while the port stays stalled, and the job behind it on the same
virtual channel reads nothing until the port moves.

==============================================  ==============  ==========  ==================
Stall                                           Port buffers    Replicator  Result beats read
==============================================  ==============  ==========  ==================
``i_tx_tready`` low, credit available           3 beats         1 beat      3
No credit on the virtual channel                2 beats         1 beat      2
==============================================  ==============  ==========  ==================

The beats buffered in the port include the header. ``make test TESTS=egress_unit`` checks both rows with a
multicast to one child, once each for a result longer than the figure, equal to it and of one beat.

4.3 Link-ready
--------------

``o_link_ready[p]`` is low in reset and while the global enable (section 8.3) is clear. It rises at most 8
cycles after reset ends and enable is set, and stays high until the next reset.

While ``o_link_ready[p]`` is low, ``o_rx_tready[p]`` is low and the engine sends nothing on port ``p``. The
switch core must then zero its credit counters for the port, abandon any packet it was sending to the engine,
and treat an unfinished packet from the engine as aborted.

When ``o_link_ready[p]`` rises, the switch core holds the engine's full allotment, 32 credits on virtual
channel 0 and 16 on virtual channel 1, without any credit pulse. It may send a beat in the first cycle after
the rise. The switch core returns its own allotment for the transmit direction as pulses on
``i_tx_credit``.

4.4 Reset
---------

A reset takes effect when ``i_rst_n`` is low at one rising edge of ``i_clk``.
The engine has one clock domain, so a reset always resets the whole engine. While ``i_rst_n`` is low, no
switch port accepts a beat and no AXI4-Lite channel accepts a transfer (every ready output is low). The
switch ports accept beats again once link-ready rises. After reset:

* every group is invalid and every slot of the operand store is free;
* every counter, the error log and the interrupt status are zero;
* no beat is transmitted, and every transmit credit counter is zero;
* the global enable is clear, so every link-ready output is low until software sets it.

The AXI4-Lite port accepts a transfer in the first cycle after reset ends. A reset of the engine alone in
mid-traffic is safe: every packet in flight in either direction is abandoned under the link-ready protocol,
and every group must be installed again.
As AMBA AXI4 requires, the AXI4-Lite port shares ``i_rst_n`` with its master. The master is therefore reset
with the engine, or has no transaction outstanding when ``i_rst_n`` falls.

5. Arithmetic
=============

5.1 Widening
------------

Every element is first widened to IEEE binary32. The widening is exact for BF16, FP16, E4M3 and E5M2,
subnormal values included. E4M3 follows the OCP E4M3FN format, which has no infinity, a largest finite value
of 448 and NaN encoded as S.1111.111. INT32 elements stay 32-bit integers.

5.2 Reduction order
-------------------

A group of up to eight children is reduced in the fixed order

    ((c0 + c1) + (c2 + c3)) + ((c4 + c5) + (c6 + c7))

where ``ck`` is the contribution of child ``k`` and ``+`` is the operator of section 5.3. A position without
a child (a child index at or above the group's child count) is absent, and a node with one absent input
passes the other input through. A single-child group therefore passes its contribution through unchanged,
except that a NaN becomes the canonical NaN of its type.

A group of 9 to 32 children is reduced in two levels. Children ``8r`` to ``8r+7`` form row ``r``, each row
is reduced in the order above to a binary32 or INT32 partial ``Pr``, and the partials are reduced in the order
``((P0 + P1) + (P2 + P3))`` with absent rows passed through. Partials are not rounded to the output type.

5.3 Operators
-------------

Each node of the tree applies the group's opcode as follows.

==========  =========================================================  ===================================
Opcode      Floating-point types                                       INT32
==========  =========================================================  ===================================
sum         binary32 addition, round to nearest even, subnormals kept  addition modulo 2^32
minimum     IEEE 754-2019 minimum                                      signed minimum
maximum     IEEE 754-2019 maximum                                      signed maximum
==========  =========================================================  ===================================

A sum that is exactly zero is +0, except that (-0) + (-0) is -0. Minimum and maximum return NaN if either
input is NaN and order -0 below +0. Every NaN produced by a node is the binary32 quiet NaN 0x7FC00000.

5.4 Output rounding
-------------------

The binary32 result is rounded once to the output type, to nearest even, with subnormal results kept.

* E4M3 saturates: a value whose magnitude rounds above 448, infinity included, becomes 448 with its sign.
* BF16, FP16 and E5M2 overflow to infinity of the same sign.
* Every NaN is written as the canonical quiet NaN of the type.
* Bytes beyond the element count of the last beat are zero.

The canonical NaN of each type is listed below.

======  ==============
Type    Canonical NaN
======  ==============
FP32    0x7FC00000
BF16    0x7FC0
FP16    0x7E00
E4M3    0x7F
E5M2    0x7E
======  ==============

6. Groups and Chunks
====================

6.1 Group context
-----------------

Each group has a context that software writes with an install command. Its fields are listed below.

==============  =====================================================================================
Field           Description
==============  =====================================================================================
epoch           Epoch carried by every packet of the group
start_seq       Sequence number of the group's first chunk
children        Child count n, 1 to 32
opcode          Reduction operator (section 5.3)
dtype           Data type (table 3.4)
root            Set when this engine is the root of the group's tree
parent_port     External port of the parent engine (non-root only)
parent_child    This engine's child index at the parent (non-root only)
child_port[c]   External port of child c, for c = 0 to n-1
reserve         Slots reserved for the group in each bank it uses, 0 to 1,024
timeout         Chunk timeout in units of 1,024 cycles, 0 for none
==============  =====================================================================================

The contributions of child ``c`` are held in bank ``c mod 8`` of the operand store, so a group of ``n``
children uses banks 0 to ``min(n, 8) - 1``.

6.2 Commands
------------

Software issues one command at a time through the registers of section 8.4. A command ends with a status
code and sets ``IRQ_STATUS.CMD_DONE``.

* Install writes a context. It fails with ``BUSY`` if the group is not invalid, and with ``BAD_ARG`` if a
  field is out of range. It fails with ``NO_SPACE`` unless, in every bank the group uses, the slots not
  charged, less every other group's unfilled reservation, are at least ``reserve``. Install checks ``BUSY``,
  then ``BAD_ARG``, then ``NO_SPACE``. The reservation is claimed in the same step as the check. Install
  initialises the group's eight tracker entries to serve sequences ``start_seq`` to ``start_seq + 7``.
* Read returns the context of a group in the staging registers, including its state and epoch. Fields that
  the group does not use (child ports at or above the child count, and the parent fields of a root group)
  read back as they were installed. For a group that is not installed it ends with ``INVALID``, and the
  staging registers still show the group's state and last epoch. For a group never installed since reset the
  staged fields other than the state are undefined.
* Retire removes a group that has drained. It fails with ``EPOCH`` unless the epoch given equals the group's
  epoch, and with ``BUSY`` while any chunk of the group is collecting with a charge, in the tree, retained
  with a replicator job queued or running, or sent up as a partial that waits for the parent's result. A chunk
  left empty by a refused charge or a discard holds no charge, so it does not hold back a retire. A retired
  group is invalid and its slots and reservation are returned, and it keeps its epoch. While the check runs
  the group counts as being retired, so its packets are dropped as ``UNKNOWN_GROUP``. A retire that fails with
  ``BUSY`` leaves the group installed as it was.
* Abort removes a group at once. The epoch is incremented and the group's queued replicator jobs are cancelled
  in the same step. Packets of the group are then dropped as ``UNKNOWN_GROUP`` until it is installed again,
  and packets of an older epoch as ``EPOCH`` after that. The group is then quiesced: packets of the group
  still landing stop writing at their next beat and are counted as ``DISCARD``, chunk issue pauses until the
  tree holds no chunk, and the engine waits until no replicator job of the group is running. Every entry is
  then discarded, every slot freed, the reservation returned and the group made invalid. A replicator job that
  was already running finishes with the epoch captured when its result became final. The quiesce starts once
  the decisions already in flight have settled, and its stop reaches the ports at most 96 cycles after the
  write to ``CMD`` is accepted on the AXI4-Lite port. A packet of the group whose last beat lands before the
  stop is accepted, and one still landing at the stop stops at its next beat and is counted as ``DISCARD``.

The command status codes are listed below.

=====  ==========  ================================================================
Code   Name        Meaning
=====  ==========  ================================================================
0      OK          Command completed
1      BUSY        Group in the wrong state for the command
2      NO_SPACE    Reservation does not fit (install)
3      EPOCH       Epoch does not match (retire)
4      INVALID     Group is not installed (read, retire, abort)
5      BAD_ARG     Field out of range (install)
=====  ==========  ================================================================

6.3 Chunk tracking
------------------

The engine tracks each group's chunks in eight entries, one for each value of the sequence number modulo 8.
An entry serves one sequence at a time and records, per child, whether a contribution header for that
sequence was seen and whether its payload is stored. There is no group-wide base sequence, because results
can become final out of order.

A child follows the window rule: it sends chunk ``s`` only after it holds the result of chunk ``s - 4``. A
contribution for chunk ``s`` therefore proves that its sender holds result ``s - 4``. When every child has been
seen for chunk ``s``, a release of the entry that serves ``s - 4`` is queued. It takes effect when it is decided
in the entry's lane (section 10.4.7), so a packet of chunk ``s - 4`` decided before that still finds the entry
serving ``s - 4``, and a retransmission can then be replayed or dropped as ``DUPLICATE`` rather than dropped as
``STALE``. When the release takes effect, the entry's sequence advances to ``s + 4``, its queued replicator jobs
are cancelled, and its slots are freed as soon as no job is reading them. A release applies only while the entry still serves ``s - 4``. Chunk ``s`` is not reduced before the release of ``s - 4``
has taken effect, so a child that keeps the window never finds the entry of its next chunk still serving
``s - 4``, and a contribution within the window is never dropped as ``OVERRUN``.

A host acknowledges every result on receipt, and retransmits a contribution a short delay after a retry
notice for it (section 6.8) or after its own loss timeout. With the notice for chunk ``s`` it acknowledges
again every result of a later chunk that it holds. A result stays retained until its entry is
released, or until every child has acknowledged it. An acknowledgement from child ``c`` for chunk ``s``
states that ``c`` holds result ``s``. When every child has
acknowledged, the result's slots are freed and the entry stays complete at the same sequence until it is
released.

The drain of every started chunk relies on these acknowledgements. Children that do not acknowledge can hold
their group for good: a refused chunk waits for shared slots that the retained results of the group's later
chunks occupy, and the fair share of section 6.7 refuses it as long as they stay, while they are freed only by
releases that wait for the refused chunk.

At a non-root engine the reduced chunk is a partial. It is sent to the parent and retained, and the parent's
result later lands over it in place. The parent's result becomes final only after its ``tlast`` checks pass.
The engine then multicasts it to every child and sends an acknowledgement for it to the parent.

6.4 Chunk outcomes
------------------

The outcome of a contribution for chunk ``s`` from child ``c`` depends on the entry that ``s`` maps to. The
group checks of section 6.5 come first. The sequence ``e`` that the entry serves is compared with ``s`` modulo
2^16, and ``s - e`` is always a multiple of 8.

===============================================  ===========================================================
Entry state and condition                        Outcome
===============================================  ===========================================================
``s`` older than ``e``                           Dropped as ``STALE``
``s`` at least 8 ahead of ``e``                  Dropped as ``OVERRUN``
Collecting, child ``c`` already stored           Dropped as ``DUPLICATE``
Collecting, count differs from the chunk's       Dropped as ``COUNT``
Collecting, an older charge of the entry         Takes that charge's outcome: admitted without a charge, or
unanswered                                       dropped as ``NO_SPACE`` with a retry notice
Collecting, no charge, chunk charge refused      Dropped as ``NO_SPACE`` with a retry notice
Collecting, no charge, chunk charge accepted     Admitted; the count and ``B`` are fixed with the charge
Collecting, chunk charged                        Admitted without a charge
Discarding                                       Dropped as ``DISCARD``
Every child stored, not yet final                Dropped as ``DUPLICATE``
Final result retained                            Retransmission: payload dropped as ``REPLAY``, result
                                                 replayed to child ``c`` alone on the result channel
Partial sent up, parent's result not yet final   Retransmission: payload dropped as ``REPLAY``, partial
                                                 sent to the parent again, with resends spaced as below
Complete, every child acknowledged               Dropped as ``DUPLICATE``
===============================================  ===========================================================

The comparison of ``s`` with ``e`` in the first two rows comes first for every packet kind that the chunk
tracker takes, so a result, acknowledgement or retry notice for a chunk older than the entry's is dropped as
``STALE`` and one 8 or more ahead as ``OVERRUN``. The rules below for those kinds apply when ``s`` equals ``e``.

Every contribution that passes the group checks and has ``s`` equal to ``e`` marks child ``c`` as seen,
whatever its outcome, so that the release of ``s - 4`` proceeds even when a payload was refused.

A result from the parent for chunk ``s`` is admitted only at a non-root engine whose entry serves ``s`` with
the partial sent up and with the same count. It lands over the partial and becomes final when its ``tlast``
checks pass. A result that finds a send-up or resend job of its entry queued or running is dropped as
``DUPLICATE``, because the job may still read the partial, and the parent's answer to the next copy of the
partial brings it again.
Any other result that matches no such entry, including a repeated result after the first became final, is
dropped as ``UNEXPECTED``, or as ``COUNT`` when only the count differs.

An acknowledgement for chunk ``s`` is taken when the entry serves ``s`` and holds a final result. A repeated
acknowledgement is dropped as ``DUPLICATE`` and any other as ``UNEXPECTED``.

A retry notice from the parent for chunk ``s`` passes the group checks of a result. It is taken only at a
non-root engine whose entry serves ``s`` with the partial sent up and no result from the parent landing or
final, and it marks the partial for resend (section 6.8). A notice that finds the partial already marked is
dropped as ``DUPLICATE``, and any other notice as ``UNEXPECTED``.

Two contributions of one child for one chunk that arrive within three cycles of each other are both counted
against the first. The second is dropped as ``DUPLICATE`` even when the first is then refused for space.
When the two copies arrive on different ports, either may be taken as the first. Every
retransmission is dropped as ``REPLAY``. Its replay or resend is queued only while at least half of the job
queue of its channel is free (section 10.4.4) and the group is not being aborted. Otherwise no job is queued,
and the child's next retransmission asks again. A second result from the parent while the first is still
landing is dropped as ``DUPLICATE``.

Resends for retransmissions are spaced, so that the parent's answer to a copy of the partial finds no upward
job of the entry while the children keep retransmitting. The engine counts time in units of 1,024 cycles
from reset. A retransmission queues a resend only when no send-up or resend of the entry is queued or
running, and only when the count has advanced by at least 2 since the last resend of the partial was queued,
whether for a retransmission or for a notice. The first resend after the send-up is not held back. A resend
for a retransmission therefore follows the resend before it by at least 1,025 cycles, and a parent's answer
that reaches the engine within 1,024 cycles of its copy's queuing never meets another resend.

A chunk is discarded when it times out while collecting, or when one of its packets fails after its payload
began to land (a late length error or poison). The entry then refuses contributions (``DISCARD``), packets of
the chunk still landing stop writing at their next beat and are counted as ``DISCARD``, and once none is
landing the chunk's slots are freed and the entry returns to empty collecting at the same sequence, with
nothing stored and no count, while the seen bitmap is kept (section 10.4.2). The children's retransmissions
then collect it again. A late error on a parent's
result discards the chunk in the same way, and the children's retransmissions repair it.

A chunk times out when it is still collecting longer than the group's timeout after its first contribution
was admitted. The timeout is checked by a background sweep that visits every entry at least once every
32,768 + 11 cycles. A chunk with a timeout of ``T`` units is therefore timed out more than ``T`` x 1,024 cycles
and at most (``T`` + 1) x 1,024 + 32,768 + 26 cycles after its first contribution was admitted, and the
``TIMEOUTS`` counter and ``IRQ_STATUS.TIMEOUT`` follow within a few cycles. From then on the entry refuses
contributions as ``DISCARD``. At most four discards run at once, and a late error takes a free discard slot
ahead of a timeout. A chunk that times out while four run, or while a late error waits for a slot, is timed
out at the same time, and its discard starts once a slot is free and no late error waits for one. Up to 16
such chunks of even sequence and 16 of odd sequence wait, each group in the order it timed out, and a
further one is discarded at a later sweep visit that finds a slot free.

A discard drops the stored contributions too, and a child whose copy was stored sends again only after its
own loss timeout. A timed-out chunk is therefore sure to complete only when the group's timeout is longer than the
hosts' loss timeout. With a shorter timeout a round can be discarded before the children that had already
been stored resend, and every later round can end the same way.

6.5 Group checks
----------------

Every packet that passes the port's format checks is looked up by group. The checks are made in the order
below, and the first that fails gives the drop reason.

1. The group is installed and not being aborted or retired, else ``UNKNOWN_GROUP``.
2. The epoch equals the group's epoch, else ``EPOCH``.
3. The opcode and data type equal the group's, the child index is below the child count, and the source
   external port is ``child_port[child]``, else ``BAD_FIELD``. For a result or notice the source must be
   ``parent_port`` and the child index ``parent_child`` at a non-root engine. A result or notice at the root is
   ``UNEXPECTED``.

6.6 Drop reasons
----------------

Every dropped packet is counted once in the drop counter of its receive port and the reason below. A beat
without credit is counted per beat. A packet that is not dropped is counted once as accepted (``r = 0`` of
``PORT_COUNT``), when its last payload beat has landed or, for an acknowledgement or notice, at its decision. A packet
that is admitted and then fails on tlast or is stopped by a discard or abort is counted under that drop
reason only. A packet dropped by the group checks is counted under that reason, whatever its ``tlast``,
``tkeep`` or poison. The same holds for a contribution or result that the chunk tracker drops at its header
as ``STALE``, ``OVERRUN``, ``UNEXPECTED``, ``COUNT``, ``NO_SPACE`` or ``DUPLICATE``, because it was never
admitted.

====  =============  ===================================================================
Code  Name           Cause
====  =============  ===================================================================
1     NO_CREDIT      Beat received while the switch core held no credit (per beat)
2     MALFORMED      Header format check failed (section 3.5)
3     LENGTH         Length or ``tkeep`` error
4     POISON         Poison on ``tlast``
5     UNKNOWN_GROUP  Group not installed, or being aborted or retired
6     EPOCH          Epoch differs from the group's
7     BAD_FIELD      Opcode, type, child index or source port does not match the group
8     DUPLICATE      Child already stored, or acknowledgement repeated
9     STALE          Sequence older than the entry's
10    OVERRUN        Sequence 8 or more ahead of the entry's
11    NO_SPACE       Chunk charge refused, or the charge that the contribution followed
12    DISCARD        Chunk discarding, or packet stopped by a discard or abort
13    COUNT          Element count differs from the chunk's
14    UNEXPECTED     Result, acknowledgement or notice that matches no waiting entry
15    REPLAY         Retransmission: payload dropped and the result replayed or resent
====  =============  ===================================================================

6.7 Slot accounts
-----------------

Slots are charged to a group's account in each bank by chunk. The first contribution of a chunk to be admitted
charges the whole chunk: ``m(b) x B`` slots in every bank ``b`` that the group uses, where ``m(b)``, the number
of the group's children held in bank ``b``, is ``ceil((n - b) / 8)`` for ``b < min(n, 8)``, and ``B`` is the
chunk's payload beats. The charge is one decision over all the banks, and it succeeds only if every bank
accepts its part. The element count and ``B`` are fixed with the charge. Later contributions of the chunk
charge nothing and are never refused for space, so every charged beat that lands finds a free slot.

In each bank, the part of a charge within the group's reservation is always accepted. The part above it is
drawn from the bank's shared slots, and it is accepted when all of the following hold:

* it fits in the shared slots still free, which are the bank's slots that are neither charged nor held by an
  unfilled reservation (``POOL_AVAIL`` less ``POOL_UNFILLED``), counted before the charge;
* the group's shared use in the bank before the charge is below ``FAIR_NUM/16`` of the shared slots still free
  (16/16 when ``FAIR_NUM`` is 0), so a group with no shared use is charged whenever the slots are free;
* no claim of another group stands in the bank, or the shared slots still free after the charge cover it.

Two charges in one cycle are decided in admission order in every bank, lane 0 (even chunk sequence) first, and
the second is decided against the totals that the first leaves.

A bank holds at most one claim. When a charge is refused because its shared part in a bank does not fit in the
shared slots still free there, and the bank holds no claim, the bank takes a claim for the group of that many
slots. A claim is never taken for a refusal by the fair share alone. The claim ends when its group is charged in
that bank, or ``CLAIM_TIME`` x 16 cycles after it was taken. A ``CLAIM_TIME`` of 0 turns claims off. The
claim keeps a stream of small charges from starving a large one (a 32-child chunk of 32 beats needs 128 slots
in every bank).

A refused first contribution is dropped at once as ``NO_SPACE``. It never waits at the head of its credit
FIFO. Its child is marked seen, the entry stays collecting with nothing stored and no count, and the engine
sends the child a retry notice (section 6.8). The next contribution of the chunk asks for the charge again. A
contribution that is decided while an older contribution of the same entry still waits for its charge answer
follows that charge: it is admitted without a charge when the charge succeeds, and dropped as ``NO_SPACE`` with
a notice when it fails. This holds for every older contribution waiting, also when the youngest older request
of the entry is itself a follower. A follower whose count differs from the charge's is dropped as ``COUNT``.

Every slot of a charge returns to its account exactly once. A written slot returns when its bank frees it. A
slot that was never written returns when its chunk is discarded or its group aborted: the shares of the
children not stored at the discard are returned by chunk control, and the unwritten tail of a packet stopped
while it lands is returned by its bank. Returns, reservation releases and account checks are never held back by
the banks' slot credits. Each ends within six cycles of its request, or of the end of the one before it if
that is later.

The pool registers of section 8.2 show the accounts of every bank. ``POOL_AVAIL + POOL_CHARGED`` is always
1,024, and ``POOL_UNFILLED`` never exceeds ``POOL_AVAIL``, so every reservation is honoured. When no packet is
landing, no chunk is in the tree and no free is pending, ``POOL_FREE + POOL_CHARGED - 1,024`` equals the
never-written slots of the chunks still collecting with a charge, and it is zero when no chunk holds a
charge. After a group is retired or aborted its accounts are zero in every bank.

The result of chunk ``s`` of group ``g`` overwrites, beat for beat, the contribution of child
``((s + g) mod 8) mod min(n, 8)``, and the other children's slots are freed as they are read. Results never
need free slots.

6.8 Results and replication
---------------------------

At the root, the result of a chunk is multicast on the result channel to every child. The copy for child
``c`` leaves on port ``c mod 8`` with ``tuser.ext_port = child_port[c]``. At a non-root engine the partial
(a contribution of child ``parent_child``) and the acknowledgement to the parent leave on virtual channel 0 on
port ``s mod 8`` with ``tuser.ext_port = parent_port``. The header of every packet sent is rewritten as below.

=========  =====================================================================================
Field      Value
=========  =====================================================================================
magic      8'hA1
kind       Result or retry notice to a child, contribution (partial) or acknowledgement to the parent
opcode     The group's opcode
dtype      The group's data type
group      The group
epoch      The epoch captured when the partial was written or the result became final, or for a notice the
           group's epoch
seq        The chunk sequence
child      The destination child, or ``parent_child`` toward the parent
count      The chunk's element count (zero in an acknowledgement or notice)
=========  =====================================================================================

A contribution dropped as ``NO_SPACE`` gets a retry notice, a header-only packet of kind 3 on the result
channel to the refused child. It leaves on port ``c mod 8`` with ``tuser.ext_port = child_port[c]`` and
carries the group, the group's epoch, the chunk sequence and the child, with count zero. It is queued like a
replay, under the half-free rule of section 10.4.4, and none is queued while the group is being aborted. The
rule is applied when the charge is answered, so a contribution whose charge succeeds takes no place. When the
rule stops it, or when a replay of a chunk of the same sequence parity decided three cycles after the refused
contribution takes a place at that moment, no notice is sent, and the host's loss timeout covers the refusal.

At a non-root engine, a notice taken from the parent (section 6.4) marks the partial for resend. A resend is
queued under the half-free rule ``RESEND_DELAY`` x 16 cycles after the notice was taken, if the entry still
serves the chunk with the partial sent up and no result from the parent landing or final, and the group is
installed and not being aborted or retired. The abort of a group, and a retire once its checks have passed,
drop every marked partial of the group, so no resend of an earlier installation follows an abort or a
reinstall. A resend is queued for a notice whatever the spacing of section 6.4. At most 16 marked
partials wait for their delay at once, counting the notices taken and not yet queued, and a notice that finds
16 waiting is dropped as ``DUPLICATE``. A notice for an odd chunk sequence also counts a place for a notice of
an even sequence decided in the same cycle, so it is dropped when it finds 15. The delay keeps a parent whose
pool is full from being flooded with resends.

Jobs are queued per virtual channel, so a result never waits behind a partial. A multicast reads each result
beat once for every round of up to eight children and sends it on those ports together. The first beats of a
result can leave before its last beat is written, but never before they are written.

7. Concurrent Requests
======================

Where requests meet on one resource, the outcome is as listed below.

================================================  =================================================================
Case                                              Outcome
================================================  =================================================================
Two admissions for one entry in one cycle         Applied in admission order. The second sees the first's update.
Two chunk charges in one cycle                    Decided in every bank in admission order, lane 0 first. The
                                                  second is decided against the totals the first leaves and can
                                                  be refused for space.
Two first contributions of one chunk              The second follows the first's charge and takes its outcome.
A claim and another group's shared charge         The charge is taken only if the claim stays covered.
An install and chunk charges not yet decided      The install is checked against the slots charged before it.
                                                  The charges are decided after it, against the totals it
                                                  leaves, and can be refused for space. A charge decided while
                                                  the check is made is decided as if the reservation were
                                                  taken, also when the install then fails.
Contributions of one chunk landing on two ports   Independent. The chunk is ready when both have landed.
A duplicate arriving while the original lands     Dropped as ``DUPLICATE``. The original lands unchanged.
A retransmission while the chunk is being         Dropped as ``DUPLICATE``. The child gets the multicast.
reduced
Release while a replay or multicast runs          The running job finishes. Queued jobs are cancelled, and the
                                                  slots are freed after the running job ends.
Abort during a multicast                          The running multicast finishes with the captured epoch. The
                                                  abort completes after it.
Abort while a packet of the group lands           Accepted if its last beat lands before the abort's stop, which
                                                  comes within 96 cycles of the write to ``CMD``, and otherwise
                                                  stopped at its next beat and counted as ``DISCARD``.
Discard while a packet of the chunk lands         The packet stops writing at its next beat. Whether its last
                                                  beat lands first is free, and the chunk is discarded either way.
A command while another runs                      The write to ``CMD`` gets ``SLVERR`` and is not executed.
AXI4-Lite read and write in one cycle             Both are served. A read of the register being written returns
                                                  the value before the write.
Credit pulse and a beat on one channel            Both counted in the same cycle.
================================================  =================================================================

8. Registers
============

8.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. Write strobes are honoured per byte on read-write
registers. Reserved bits read as zero and ignore writes. Responses are given below.

=========  =====  ==================================================================================
Response   Code   When
=========  =====  ==================================================================================
OKAY       0      Access to a defined register
SLVERR     2      Write to a read-only register, or to ``CMD`` while a command is busy
DECERR     3      Access to an address with no register (reads return zero)
=========  =====  ==================================================================================

Access types are RO (read only), RW (read and write), W1S (write one to set), W1C (write one to clear) and
WO (write only, reads return zero).

8.2 Register map
----------------

The register map is summarised below. ``p`` is a port, 0 to 7, ``k`` a bank, 0 to 7, and ``r`` a drop
reason, 0 to 15.

=====================  ======================  ======  ==============================================
Offset                 Name                    Access  Description
=====================  ======================  ======  ==============================================
0x0000                 ID                      RO      0x4B494E41
0x0004                 VERSION                 RO      0x00010000
0x0008                 CAPS0                   RO      Ports, banks, groups
0x000C                 CAPS1                   RO      Slots per bank, children, beat bytes
0x0010                 CTRL                    RW      Enable and fairness
0x0014                 STATUS                  RO      Enable, command busy, link-ready
0x0018                 CLAIM_TIME              RW      Lifetime of a bank's claim
0x001C                 RESEND_DELAY            RW      Delay of a resend marked by a notice
0x0020                 IRQ_STATUS              W1C     Interrupt status
0x0024                 IRQ_ENABLE              RW      Interrupt enable
0x0100                 CMD                     WO      Starts a group command
0x0104                 CMD_STATUS              RO      Command busy, done and status code
0x0110                 STG_CTRL                RW      Staged children, opcode, type, root, epoch
0x0114                 STG_SEQ                 RW      Staged start sequence
0x0118                 STG_PARENT              RW      Staged parent port and child index
0x011C                 STG_RESERVE             RW      Staged reservation
0x0120                 STG_TIMEOUT             RW      Staged timeout
0x0124                 STG_STATE               RO      Group state from the last read command
0x0140 + 4*w           STG_CHILD_PORT[w]       RW      Child ports 4w to 4w+3, w = 0 to 7
0x0200 + 16*k          POOL_AVAIL[k]           RO      Slots not charged in bank k
0x0204 + 16*k          POOL_UNFILLED[k]        RO      Unfilled reservations in bank k
0x0208 + 16*k          POOL_FREE[k]            RO      Free slots in bank k
0x020C + 16*k          POOL_CHARGED[k]         RO      Slots charged to the groups' accounts in bank k
0x0300                 RESULTS_FINAL           RO      Results that became final: reductions at the root
                                                       and results from the parent, not partials
0x0304                 TIMEOUTS                RO      Chunks discarded by timeout
0x0400 + 8*p + 4*vc    TX_PACKETS[p][vc]       RO      Packets transmitted
0x0800                 ERRLOG_STATUS           RO      Error log count and overflow
0x0804                 ERRLOG_POP              WO      Removes the oldest error log entry
0x0840 + 8*i           ERRLOG_ENTRY[i]         RO      Error log entry i, word 0, i = 0 to 15
0x0844 + 8*i           ERRLOG_SEQ[i]           RO      Error log entry i, word 1
0x1000 + 64*p + 4*r    PORT_COUNT[p][r]        RO      Accepted packets (r = 0) and drops per reason
=====================  ======================  ======  ==============================================

Counters are 32 bits, count up from zero after reset and wrap.

8.3 Identification and control
------------------------------

The identification and control registers have the fields below.

============  ======  ======  =======  ========================================================
Register      Bits    Access  Reset    Description
============  ======  ======  =======  ========================================================
CAPS0         7:0     RO      8        Ports
CAPS0         15:8    RO      8        Banks
CAPS0         31:16   RO      1024     Groups
CAPS1         15:0    RO      1024     Slots per bank
CAPS1         23:16   RO      32       Largest child count
CAPS1         31:24   RO      128      Bytes per beat
CTRL          0       W1S     0        ENABLE: set to raise link-ready; cleared only by reset
CTRL          11:8    RW      8        FAIR_NUM: shared-pool fraction, in sixteenths, 0 for 16
STATUS        0       RO      0        ENABLE
STATUS        1       RO      0        CMD_BUSY
STATUS        15:8    RO      0        Link-ready of ports 0 to 7
CLAIM_TIME    11:0    RW      64       Claim lifetime in units of 16 cycles, 0 for no claims
RESEND_DELAY  11:0    RW      16       Resend delay after a notice, in units of 16 cycles
============  ======  ======  =======  ========================================================

8.4 Group command interface
---------------------------

Software writes the staging registers and then ``CMD``. The command runs while ``CMD_STATUS.BUSY`` is set,
and on completion sets ``CMD_STATUS.DONE``, the status code and ``IRQ_STATUS.CMD_DONE``. A read command loads
the staging registers with the group's context.

===============  ======  ======  =====  ============================================================
Register         Bits    Access  Reset  Description
===============  ======  ======  =====  ============================================================
CMD              1:0     WO      --     Command: 0 install, 1 read, 2 retire, 3 abort
CMD              25:16   WO      --     Group
CMD_STATUS       0       RO      0      BUSY
CMD_STATUS       1       RO      0      DONE, cleared when the next command starts
CMD_STATUS       6:4     RO      0      Status code of the last command (section 6.2)
STG_CTRL         5:0     RW      0      Children, 1 to 32
STG_CTRL         7:6     RW      0      Opcode
STG_CTRL         10:8    RW      0      Data type
STG_CTRL         11      RW      0      Root
STG_CTRL         23:16   RW      0      Epoch (for retire, the epoch to match)
STG_SEQ          15:0    RW      0      Start sequence
STG_PARENT       5:0     RW      0      Parent external port
STG_PARENT       12:8    RW      0      This engine's child index at the parent
STG_RESERVE      10:0    RW      0      Reserved slots per bank used
STG_TIMEOUT      11:0    RW      0      Chunk timeout, units of 1,024 cycles, 0 for none
STG_STATE        1:0     RO      0      0 invalid, 1 active, 2 closing
STG_CHILD_PORT   5:0     RW      0      External port of child 4w
STG_CHILD_PORT   13:8    RW      0      External port of child 4w+1
STG_CHILD_PORT   21:16   RW      0      External port of child 4w+2
STG_CHILD_PORT   29:24   RW      0      External port of child 4w+3
===============  ======  ======  =====  ============================================================

8.5 Interrupts and error log
----------------------------

The interrupt output is high while any bit of ``IRQ_STATUS`` is set whose bit in ``IRQ_ENABLE`` is also
set. Status bits are set by hardware and cleared by writing one.

==============  ====  ======  =====  ==================================================================
Register        Bit   Access  Reset  Description
==============  ====  ======  =====  ==================================================================
IRQ_STATUS      0     W1C     0      CMD_DONE: a group command completed
IRQ_STATUS      1     W1C     0      ERROR: an entry was added to the error log
IRQ_STATUS      2     W1C     0      ERRLOG_OVERFLOW: an error was lost because the log was full
IRQ_STATUS      3     W1C     0      TIMEOUT: a chunk was discarded by timeout
IRQ_ENABLE      3:0   RW      0      Enables for the bits above
==============  ====  ======  =====  ==================================================================

The error log holds the oldest 16 drops found by group lookup (reasons 5 to 14), in arrival order. These
include the drops of the chunk tracker (``DUPLICATE``, ``STALE``, ``OVERRUN``, ``NO_SPACE``, ``DISCARD``,
``COUNT`` and ``UNEXPECTED``) but not ``REPLAY``, and not packets stopped while they land. Entry 0 is
the oldest. Writing ``ERRLOG_POP`` removes entry 0 and moves the others down. An error that finds the log full
is lost and sets ``ERRLOG_OVERFLOW``.

==============  ======  ======  =================================================
Register        Bits    Access  Description
==============  ======  ======  =================================================
ERRLOG_STATUS   4:0     RO      Entries held, 0 to 16
ERRLOG_STATUS   8       RO      Overflow since the last pop
ERRLOG_ENTRY    3:0     RO      Drop reason
ERRLOG_ENTRY    6:4     RO      Receive port
ERRLOG_ENTRY    12:8    RO      Child index
ERRLOG_ENTRY    25:16   RO      Group
ERRLOG_SEQ      15:0    RO      Chunk sequence
==============  ======  ======  =================================================

9. Performance
==============

The engine is specified for the throughput below. Each measured figure is listed with the make target that
measured it in the project overview (Khoper-INA, Measured results).

* Two headers are admitted per cycle across all ports. A port streams back-to-back packets at full rate when
  they are three beats or longer. Back-to-back one-beat chunks on every port are admitted at half rate.
* The tree takes one pass per cycle. Consecutive chunks issue without a bubble.
* A multicast round takes ``B + 1`` cycles on every port it uses.
* Unloaded, the first result beat leaves at most 48 cycles after the last beat of the last contribution,
  for groups of up to eight children.

Throughput is counted per port and cycle while every port offers a beat in every cycle. A beat counts as
accepted when the port takes it and the engine does not drop its packet, so admitted contributions and the
acknowledgements of the hosts count. Beats stalled for credit, idle cycles and beats of dropped packets,
contributions refused for space and retransmissions dropped as ``REPLAY`` among them, count against it.

10. Protocol Model Check
========================

The recovery protocol of the chunk tracker (timeouts, duplicates, retention,
replay, acknowledgement, release, abort, chunk charges and retry notices) and
the admission pipeline that reads and writes tracker entries are checked in
rumur before the recovery RTL was written. The models are in ``model/`` and
run with ``make model``, outside CI. This section gives what the models cover, their results, the rules they
added to the specification and the cases they leave out.

10.1 Models
-----------

The message-level model (``model/kin_chunk_protocol.m``) contains the root
engine of one group, two hosts as its children and a network between them.
The network loses, duplicates and reorders packets, retry notices included.
Hosts keep the window, retransmit on their own timeout and after a notice, and
acknowledge each result. The engine runs chunk timeouts, late errors on tlast
(length error or poison), element count checks, release, acknowledgement free
and replay. Its pool holds the slots of one chunk, so refusals for space come
from the traffic itself. The first contribution of a chunk charges the chunk
when the pool is free and is refused otherwise, with a notice to its child
under the half-free rule. The charge is held until the chunk is discarded or
its result freed, or by a running replay that still reads a freed result. Group
abort with reinstall in a new epoch is written in the model and enabled by
its constant ``ABORTS``, which ``make model`` leaves at 0 (section 10.6).
Every message that a state does not expect stops the run with an error.

The pipeline model (``model/kin_admission_pipeline.m``) is cycle accurate for
one lane. A request is decided on the decided word of the youngest older
request of its entry still in flight, or on the entry (sequence, state, seen,
stored and count), stays in flight for three cycles and writes in the last,
where a chunk charge is answered and may be refused. A contribution that
finds nothing stored charges the chunk, and one decided while an older charge
of its entry is in flight follows it. A refused charge clears the stored bits
and the count of the younger decided words of its entry and refuses its
followers, and every refused contribution is sent again as after a notice.
The write takes the fields that it does not set from the entry as the older writes left it,
and the last stored child completes the chunk there. Release, result start
(completion), the timeout sweep and the end of a discard enter the same lane
as internal operations. A reference tracker applies each request at its write
with the charge answer known, and the pipeline's decisions and writes are
compared with it.

The non-root model (``model/kin_nonroot_protocol.m``) contains one chunk of a
group at a non-root engine, its two hosts and a parent that acts as a
one-child root. The retained partial is one buffer, which holds the partial,
the parent's result while it lands, or the result. Upward jobs (send-up and
resend) are queued and then read the buffer in two steps, and the parent
stops the run if the partial it receives was read while the buffer changed.
The network loses and duplicates packets, the parent's result can fail on
tlast, and a run suffers up to three of these disturbances. The parent can
also refuse the first copy of the partial for space, up to twice, and answers
each refusal with a retry notice. A notice taken by the engine marks the
partial, and once the resend delay has passed a resend is queued if the
partial is still sent up with no result of the parent landing or final.
Hosts retransmit whenever they hold no result and no copy of their own is on
its way, so retransmissions go on while upward jobs run. A retransmission
queues a resend only while no upward job is queued or running and the resend
spacing has passed. The send-up sets the spacing as passed, every resend
clears it, and it passes again only once no copy of the partial and no answer
from the parent is on its way, which stands for a parent that answers within
the spacing. Upward jobs start and end in queue order. Besides a
half-overwritten partial, the run stops with an error when a parent's result
is refused under a resend that a retransmission queued after the first.
Egress and the hosts send only while the network, which holds four packets,
has room.

The sizes of the message and pipeline models are reduced as the following
table shows.

.. list-table:: Model sizes
   :header-rows: 1

   * - Parameter
     - Engine
     - Message model
     - Pipeline model
   * - Children per group
     - 1 to 32
     - 2
     - 2
   * - Window (chunks outstanding per child)
     - 4
     - 2
     - 2
   * - Tracker entries per group
     - 8
     - 4
     - 4
   * - Sequence numbers
     - modulo 2^16
     - modulo 16
     - chunks 2 to 4
   * - Release on chunk s
     - s - 4
     - s - 2
     - s - 2
   * - Slot pool
     - 1,024 slots per bank
     - one chunk
     - one refused charge per run

With the reduced window, chunk s releases chunk s - 2, whose entry then
serves s + 2. In the message model every sequence number is shifted down by a
multiple of four after each step, so entry 0 always serves 0. This keeps entry
indices and distances and removes copies of the same state.

10.2 Properties
---------------

The message model checks the properties below. Each is an assertion at the
step that could break it, except progress, which is a rumur liveness
property (from every reachable state a state that satisfies it can be
reached).

.. list-table:: Message model properties
   :header-rows: 1

   * - Property
     - Check
   * - Every final result combines exactly one contribution of each child
     - At reduction every child's stored payload carries the sequence of the
       chunk, and each host checks the data of every result it accepts
   * - No result is freed while a child may still need it
     - At every free, every host holds the result
   * - No job reads freed or reused slots
     - At the end of every job the entry still serves the job's chunk and
       holds its result, unless the job owns the slots after a free
   * - Entries are reused only for the sequence they serve
     - Release finds its entry serving the released chunk, in state final
       or done, and the entries of a group never span half the sequence
       space
   * - Release happens once per chunk
     - A second release finds the entry serving another chunk
   * - No overrun from a child that keeps the window
     - A contribution four ahead of its entry is an error
   * - Every slot of a charge returns exactly once
     - An invariant: the free pool, the charged entries and a running job
       that holds a freed result add up to one chunk, and a second charge or
       return is an error
   * - Only a chunk's first contribution is refused
     - A contribution that finds a stored child and no charge is an error,
       and a refused one leaves the entry with nothing stored and no count
   * - A notice is sent only for a chunk the host has sent
     - A notice for an unsent chunk, beyond the window or from a later epoch
       is an error at the host
   * - Every started chunk completes (progress)
     - Host 0 passes a chunk boundary at 0 and 2 modulo 4 from every state
       (the hosts are symmetric). A host passes a chunk only once it holds
       its result, so every chunk it has started completes, which also
       excludes deadlock and livelock

The pipeline model checks that every decision and every completion equals
the reference tracker's, with the two exceptions of 10.4.7, that a refused
contribution leaves its entry collecting with nothing stored, no count and its
child seen, that a chunk is charged only with nothing stored and never while
another charge of its entry is in flight, that every contribution admitted
after an open charge follows it, that no update is lost (every write equals the reference entry after that request, and every
entry with no write in flight equals the reference entry), that no
contribution is counted twice (no child is admitted twice into one chunk
between discards), that release happens exactly once per sequence, and that
no internal operation finds its entry in the wrong state.

10.3 Results
------------

The table below gives the last runs of the models, each with the commands of section 10.7 (two verifier
threads, memory capped at 3 GB) on an 8-core machine that other builds were loading. ``make model`` ran the
three models one after the other at a load average of about 7. The two variants are copies of a model with
one constant changed, run with the same commands one after the other at a load average of about 20.
The non-root model's row is from a later ``make model``, run while a top-level testbench was compiling.
Processor time is the verifier's user time over both threads, and wall time is its elapsed time at that load.

.. list-table:: Model check results
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Processor time
     - Wall time
     - Result
   * - Message model
     - 1,737,403
     - 9,275,309
     - 185 s
     - 150 s
     - no error, liveness holds
   * - Message model, ``ABORTS`` at 1
     - 2,851,777
     - 14,715,384
     - 293 s
     - 302 s
     - no error, liveness holds
   * - Pipeline model
     - 1,732,853
     - 5,517,247
     - 106 s
     - 61 s
     - no error
   * - Pipeline model, ``EXTRA`` at 1
     - 6,684,581
     - 25,133,537
     - 539 s
     - 587 s
     - no error
   * - Non-root model
     - 809,169
     - 5,702,571
     - 17 s
     - 41 s
     - no error, liveness holds

``make model`` passed its three models within the limit of 300 s each. The two variants take about five and
ten minutes on a loaded machine, so ``make model`` runs both models with the constant at 0.

Each model was also run with one rule put back as it was before a fix, or
weakened, to show that the checks catch it. These runs are on copies, and
each failed as listed in section 10.5.

10.4 Rules added to the specification
-------------------------------------

The models needed the rules below, which the earlier rules left open or which
a counterexample showed to be wrong. They are stated at full size (window 4,
eight entries).

10.4.1 Install and release
~~~~~~~~~~~~~~~~~~~~~~~~~~

In the model, install sets the entries of chunks start to start + 3 empty and
the entries that chunks start - 4 to start - 1 would use to done with no
retained result, so that chunks start to start + 3 release a real entry. The
engine instead makes those entries serve chunks start + 4 to start + 7 at
install (section 6.2), so the release that chunks start to start + 3 raise
finds its entry serving a later chunk and does nothing. Both leave the same
entries after the first four releases. Release of
chunk s - 4 is triggered when the seen bitmap of chunk s becomes full, and
only then. A release finds its entry serving s - 4 in state final or done.
It advances the entry to s + 4 and clears its bitmaps and count at once,
cancels the queued replays, resends and retry notices of the entry, and frees
the result slots when no job reads them.

10.4.2 Discard
~~~~~~~~~~~~~~

A discard (timeout or late error) clears the stored bitmap and the fixed
element count of the chunk and keeps the seen bitmap. The entry returns to
empty at the same sequence once no packet of the chunk is landing. Keeping
the seen bitmap makes release happen once per chunk. Clearing the count lets
a chunk whose count was fixed by a wrong contribution collect again.

10.4.3 Acknowledgement
~~~~~~~~~~~~~~~~~~~~~~

A child sends one ACK for each result it accepts, and none for a duplicate
result. When the last child acknowledges, the entry goes to done, its queued
jobs are cancelled as at release, and the result slots are freed when no job
reads them. An ACK for a done entry or for an older sequence is dropped and
counted.

10.4.4 Replicator jobs
~~~~~~~~~~~~~~~~~~~~~~

Each virtual channel has a job queue of 16 entries in front of the
replicator, and the replicator holds at most 16 jobs of the channel that it
has taken and not yet reported done. Multicasts and replays use the result
channel's queue, and send-ups, resends and acknowledgements up use the
contribution channel's. A job takes a place when it is queued and holds it
until the replicator has read its whole result from the operand store, in
every round of a multicast, or until it is cancelled before it starts. An
acknowledgement up holds its place until its header is formed. A job whose
port stalls therefore keeps its place unless its result fits within the beats
that the port and the replicator take (section 4.2). A job that a job prepared
at issue has already served keeps its place until the prepared job has read
its last beat. Places are counted against 16 per channel, and the count can
exceed 16 while the replicator holds jobs.

A retry notice uses the result channel's queue and holds its place until its header is formed. It is queued
only while at least 8 of the 16 places are free, like a replay, and is otherwise not sent.

A multicast, a send-up and an acknowledgement up are never dropped, and a
cancel of their entry leaves them queued. A multicast or send-up still queued
at that cancel has been sent by the job prepared at issue, because children
acknowledge a result and send the chunk that releases it only once they hold
it. It therefore no longer holds back the free of the result, and it is not
sent again when no prepared job absorbs it, which only children that break
those rules can cause. Each needs a free entry in its job
queue, and none waits for places, because the job prepared at issue may
already have sent the result. The entry must therefore reach its next state
within a few cycles of result beat 0, or an acknowledgement, a release or a
parent's result that comes back quickly would find the entry still issued and
be dropped. A chunk therefore takes the queue entry of its multicast or
send-up when it issues, in both queues, and chunks are not issued while fewer
than 6 entries of either queue are free. A replay is not queued while the multicast of
the same result is still queued, or while a replay of the same result to the
same child is queued. A replay or a resend is queued only while at least 8 of
the 16 places are free, counting the places of the jobs admitted ahead of it
in the same or earlier cycles. Otherwise it is not queued, and the child's
next retransmission asks again. The contribution that asks for a replay is
dropped and counted as a replay request in every case.

10.4.5 Results from the parent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A result from the parent is dropped as a duplicate while a send-up or resend
job of its entry is queued or reading the retained partial. A send-up whose
partial the job prepared at issue has already sent (section 10.4.4) no longer
counts once the partial's last beat is taken on the port, so a result whose
first beat arrives in that cycle or later is taken. While the result
lands, a contribution for the entry is dropped and counted as a duplicate, and
no resend is queued, because the result overwrites the retained partial in
place. The engine refuses the result under a queued job as well as a running
one, so that no job can start between the check and the landing.

A result refused in this way is brought again only by the parent's answer to
a later copy. If every retransmission queued a resend, children that
retransmit more often than the round trip to the parent would keep a resend
queued or reading, and every answer would be refused. A retransmission therefore
queues no resend while an upward job of its entry is queued or running, nor
within two time units of the last resend (section 6.4), and the answer to the
last copy finds the entry free of upward jobs.

10.4.6 Sequence comparison
~~~~~~~~~~~~~~~~~~~~~~~~~~

A header whose sequence is behind its entry by 1 to 2^15 chunks is stale. One
that is ahead by 8 to 2^15 - 1 chunks overruns the window. The rules assume
that no packet lives longer than the time the group takes to advance 2^15
chunks, so that sequence numbers do not alias.

10.4.7 Admission pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~

Lane k holds the entries whose lowest bit is k, so the two lanes never
share an entry. A lane takes one request per cycle: a forced sweep that has
waited a full interval, then a forced sweep while no header waits, then
internal operations, then headers. It handles its requests as if one were
applied at a time, with the two exceptions below. A request is decided in
stage 4 on the decided word of the youngest older request of its entry in
stages 5 to 7, or otherwise on the entry as every earlier write left it. It
writes in stage 7, where a chunk charge is answered. Until then an open
charge is taken as granted. A contribution whose word shows nothing stored
charges the chunk, and one decided while any older charge of its entry is in
stages 5 to 7 follows it, so a contribution behind a follower follows the
same charge. A refused charge clears the stored bitmap and the count of the
decided words of the younger requests of its entry, and its followers are
refused with it. The write that completes a chunk moves those words to issued.
A request writes the state, the stored bitmap and the count only where it sets
them, and otherwise keeps them as the older writes left them.

Two outcomes can differ from a one-at-a-time tracker, both after a refused
charge, and the child's next retransmission is decided again in each case.
A contribution decided while a contribution of the same entry and child waits
for a charge answer is a duplicate even if that charge is refused. A
contribution decided against the count of a charge still unanswered is
dropped as ``COUNT`` even if that charge is refused. Both last only until the
answer, because the refusal clears the words that younger requests are
decided on. A follower of a refused charge is refused where a one-at-a-time
tracker would ask for a new charge, which section 6.7 requires.

Every internal operation carries the sequence it was raised for. A release
applies only to an entry of its own sequence, which must be final or done.
The result start must find its entry issued and the end of a discard must
find it discarding. Any other state is an error. Chunk s does not issue before the release of chunk
s - 4 has entered its lane. The timeout sweep visits entries without reading
them and is decided in the lane like any request. It leaves a collecting
entry with every child stored, because the write that completes that chunk is
then still in flight.

10.4.8 Chunk charges and retry notices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the model the pool of one chunk stays charged from the chunk's first
admitted contribution until the chunk is discarded or its result is freed,
because the result alone leaves too little room for another chunk, and a
running replay that still reads a freed result keeps it until it ends. Chunks
then complete out of order, and a retained result can keep the pool that an
older chunk of the group needs. The release of that result needs a later chunk,
which the children send only once the older chunk completes, so only the
acknowledgements can free it. A host therefore acknowledges again, with the
notice for chunk s, every result of a later chunk that it holds (section 6.3).
When a notice is lost, or not queued under the half-free rule of 10.4.4, the
child's loss timeout sends the contribution again, which is refused and asks
for a notice again.

10.5 Counterexamples
--------------------

Every counterexample found while the models were written is listed below
with the fix now in section 10.4. The test list names the top-level test that
repeats each one.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Id
     - Model
     - Failing case
     - Fix
   * - MC-1
     - message
     - A copy of child 0's contribution arrives after chunk 0 is final and
       queues a replay. The multicast is delivered and both children
       acknowledge. The replay starts, and the last ACK frees the result
       slots at once while the replay reads them.
     - Acknowledgement free leaves the slots of a running job to be freed
       when it ends (10.4.3).
   * - MC-2
     - message
     - Both children retransmit chunk 0 while its multicast is queued. Two
       replays and the multicast fill the three-place job queue, and the
       multicast of chunk 1 finds no room.
     - No replay while the multicast is queued, and replays only while half
       the queue is free (10.4.4).
   * - MC-3
     - message (non-root)
     - A child's retransmission queues a resend of partial 0. The parent's
       result for chunk 0 starts to land over the retained partial while
       the resend reads it, so the resend sends a half-overwritten partial.
     - The parent's result is refused while a send-up or resend is queued
       or runs, and no resend is queued while the result lands (10.4.5).
   * - MC-4
     - message
     - Child 0's contribution for chunk 0 carries a wrong element count and
       fixes the chunk's count. Child 1's contribution is dropped for its
       count, and the chunk times out. With the count kept over the discard
       every later contribution is dropped, and the group never progresses
       (liveness fails).
     - Discard clears the count (10.4.2).
   * - MC-5
     - message
     - Both contributions of chunk 0 arrive and release chunk -2. The chunk
       times out, and with the seen bitmap cleared the retransmissions fill
       it again and release chunk -2 a second time, from an entry that now
       serves chunk 2.
     - Discard keeps the seen bitmap (10.4.2).
   * - PL-1
     - pipeline
     - Child 0 and child 1 send chunk 2 on the two lanes in one cycle. Both
       read the entry with nothing stored, and lane 1's write drops child
       0's stored bit. With two copies of one child's contribution, both are
       admitted and the child is counted twice.
     - Lane 1 waits a cycle on a same-entry pair (10.4.7).
   * - PL-2
     - pipeline
     - The last contribution of chunk 2 raises the release of chunk 0 and
       the issue of chunk 2. Issue and completion go first, the children
       send chunk 4, and chunk 4 reaches entry 0 while it still serves
       chunk 0, so it is dropped as an overrun.
     - Chunk s issues only after the release of s - 4 has entered the
       pipeline (10.4.7).
   * - PL-3
     - pipeline
     - Internal operations waited while headers kept arriving, and a
       four-place operation queue overflowed.
     - Internal operations take lane 0 ahead of headers (10.4.7).
   * - PL-4
     - pipeline (three in flight)
     - Child 0's contribution to chunk 2 is refused for space, after a copy
       from the same child was decided as a duplicate. Child 1's contribution
       with another count is decided on the duplicate's word, which still
       holds the refused count, and is dropped as ``COUNT``.
     - Stated as the second exception of 10.4.7.
   * - PL-5
     - pipeline (three in flight)
     - The timeout sweep reaches chunk 2 one cycle after its last
       contribution. It is decided on that contribution's word, which is
       still collecting, and discards the chunk that the contribution's
       write has just issued.
     - The sweep leaves a collecting entry with every child stored (10.4.7).
       ``track_sweep_complete`` repeats it.
   * - MC-6
     - message (pool of one chunk)
     - Both first contributions of chunk 14 are refused while chunk 15
       holds the pool. Chunk 15 is reduced and multicast, host 0's
       acknowledgement is lost in a full network and host 1's result copy is
       lost. The result of chunk 15 keeps the pool until both acknowledge or
       until its release, which needs chunk 17. The hosts send chunk 17 only
       after chunk 14 completes, and chunk 14 cannot be charged, so no state
       where host 0 passes a chunk boundary is reachable (liveness fails).
     - A host acknowledges again every later result it holds with each
       notice (10.4.8).
   * - PL-6
     - pipeline (three in flight)
     - Copies of a completed chunk's contributions arrive every cycle, each
       decided on the word of the one before, which was decided before the
       completion and shows the entry collecting. The result start is decided
       on that chain and finds no issued entry.
     - The completing write moves the decided words of its entry to issued
       (10.4.7). ``track_complete_chain`` repeats it.
   * - MC-7
     - non-root (hosts retransmitting at will)
     - A host's copy of chunk 0 arrives after the send-up and queues the
       first resend. The parent answers the send-up, a host retransmits
       again, and the retransmission queues a second resend, under which
       the answer is dropped as ``DUPLICATE``. Every later copy meets the
       same, so the chunk is never answered while the hosts retransmit.
     - A retransmission queues no resend while an upward job of its entry
       is queued or running, nor within two time units of the last resend
       (6.4, 10.4.5). ``track_resend_spacing`` repeats it.

MC-1, MC-4 and MC-5 were repeated on copies of the final message model with
the rule put back, before the pool and the notices were added. MC-6 was found
by the model with the pool as first written, in which a host did not
acknowledge again. A copy of the final pipeline model without stage 2
forwarding fails in three cycles: a repeated contribution in the cycle after
the first is admitted again. A copy of the final pipeline model whose refused
charge leaves its count in the younger decided words fails in eight cycles:
child 1's contribution with another count, decided in the cycle after the
refusal on the word of child 0's repeat, is dropped as ``COUNT`` although the
entry holds nothing. A copy of the non-root model that queues the
resend when the delay has passed, whatever the state of the entry, fails: the
parent's result starts to land after the notice was taken, the resend reads
the buffer while it is overwritten, and the parent receives a
half-overwritten partial. A copy of the final non-root model whose
retransmissions queue a resend whenever the job queue has room fails as MC-7.

10.6 Cases left out
-------------------

The message model was cut down to run in under five minutes and leaves out
these cases:

- Group abort and reinstall in a new epoch, unless ``ABORTS`` is set to 1.
  Abort is then the one disturbance of its run.
- The non-root engine with its parent. It is checked in the separate
  non-root model, which was cut down to one chunk to finish in seconds.
- More than one disturbance per run. A run has one loss, duplicate, slow
  landing (which can then time out or fail on tlast) or wrong count. Refusals
  for space come from the pool of one chunk and are not disturbances. The
  network holds two packets, and a third is lost.
- The chunk charge is one step with the contribution, so a charge is never
  open when another contribution arrives. Followers of an open charge are
  checked in the pipeline model. One group has the pool, so reservations, the
  fair share and claims are not modelled.
- A chunk in the tree while an abort quiesces, because issue and the tree
  pass are one step. Retire is not modelled apart from abort.
- A multicast is one step. Replays have a separate running phase.
- Hosts retransmit only when no copy of their packet or of the result is on
  its way and no queued job will send the result. Other retransmissions are
  the same as network duplicates.
- Packets of chunk s - 4 leave the network when chunk s is released, in
  place of the packet lifetime of 4.6.

The pipeline model sends chunks 2 to 4 only, with one refused charge, one
header with another count and one timeout sweep per run. ``make model`` runs
it without extra headers (retransmissions, stale copies and repeated
acknowledgements, constant ``EXTRA``), whose run with one extra header is
given in section 10.3. The
model has one lane over all four entries, because the engine's lanes share no
entry, and leaves out the stages ahead of the decision, whose reads follow
every write. A result start may follow its completion at once, earlier than
the reduction allows. Abort, install, the probe, late errors, the non-root
states, acknowledgement frees and the ports' landing registers are not
modelled, and slot accounting is one refused chunk charge per run, whose
notice is the child's free repeat of the refused chunk.

The non-root model leaves out these cases:

- More than one chunk. There is no window, release, entry reuse, sequence
  comparison or acknowledgement, and the parent keeps its result for ever.
- Timeouts, refusals for space at this engine, count errors and abort. A
  discard comes only from a late error on the parent's result.
- The limit of 16 marked partials, because there is one chunk, and the length
  of the resend delay, which is one step that can come at any time.
- Issue, reduction and result beat 0 are one step, and a multicast is one
  step per child.
- The job queue is two places and a resend that finds it full is not queued.
  The half-free rule of 10.4.4 is not modelled.
- Hosts retransmit only when no copy of their own contribution and no result
  for them is on its way, and not while the parent's result lands.
- The length of the resend spacing. It passes in one step once no copy and no
  answer is on its way, so a parent that answers later than the spacing is not
  modelled.

10.7 Running the models
-----------------------

``make model`` runs each model in ``model/`` with these commands, here for the
message model:

.. code-block:: sh

   rumur --threads 2 --deadlock-detection off --pack-state off \
         model/kin_chunk_protocol.m -o build/model/kin_chunk_protocol.c
   cc -O2 -mcx16 -o build/model/kin_chunk_protocol \
         build/model/kin_chunk_protocol.c -lpthread
   (ulimit -v 3145728; build/model/kin_chunk_protocol)

A run passes only if the verifier exits with 0 and prints "No error found".
Deadlock detection is off because the pipeline model ends its finite runs in
idle cycles, and the message model checks progress with liveness
properties, which also catch deadlock.
