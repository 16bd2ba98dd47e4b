Processing egress
-----------------

A stream whose configuration has ``pe_enable`` set sends a copy of its accepted beats to one
processing engine (``pe_port``) besides writing them to memory. The copy is best effort. It is
read from the port's segment buffer by a processing reader of its own, which never holds back the
stream's writer or its memory reader, and it is abandoned, with a gap event to the engine, when
the writer needs the buffer space it still occupies. The processing link also carries the
control messages addressed to the engine.

Segments copied
~~~~~~~~~~~~~~~

A segment is copied when the configuration in force when its first beat is accepted has both
``enable`` and ``pe_enable`` set, and it goes to that configuration's ``pe_port`` (see
"Configuration changes" under `Stream path`_). The reader takes a segment only once it is
completely stored, that is after its 64th beat has been stored, or, for a segment cut off by a
stop, after the stop has entered Stopping. A segment that the writer drops, whole or cut short
(see "Segments and gap records"), is never sent, so no beat that reaches an engine is later given
up by the memory path (finding S3 of "Design review").

Every beat of a copied segment is either delivered or undelivered. A beat is delivered when it is
sent in a packet that ends with ``last`` and without ``abort``. Undelivered beats are those of
dropped segments and those of abandoned segments from the first beat not yet delivered, which
includes the beats of an aborted packet. Delivered beats of one stream reach each engine in
sequence order, each exactly once.

Packets
~~~~~~~

A copied segment is sent as packets of up to 16 beats, in sequence order. A packet never holds
beats of two segments, and its beats start at a multiple of 16 beats from the segment's start,
so a complete segment is four packets of 16 beats, and a segment cut off by a stop ends with one
packet of the remaining 1 to 16 beats. The first flit of a packet has ``first`` set, its last flit
``last``, and a one-beat packet has both. Bulk flits of different packets never interleave on one
link. Gaps of idle cycles or control flits may fall between any two flits of a packet.

Credits
~~~~~~~

The switch holds no credits of either lane after reset and after a clear of the port. Each pulse
on ``pe_credit_i.bulk`` or ``pe_credit_i.ctl`` adds one credit to its lane, and every flit uses one
credit of its lane, the abort flit included. A credit pulse in cycle t can be used by a flit on the
link from cycle t+2. An engine may advertise at most 16 credits per lane. A pulse that arrives
while the switch holds 16 credits of that lane and sends no flit of it in that cycle is not
counted, and is reported as a credit overflow (see `Processing link checks`_). Every bulk flit
waits for a bulk credit, so an engine that withholds credits holds back the packet in progress,
and the stream's writer then abandons the segment as it needs the space.

Scheduling
~~~~~~~~~~

Each processing link has a 64-slot calendar and a credit bucket per circuit context, built and
run as for a memory port (see `Calendars and egress scheduling`_): a slot adds one beat to its
context's bucket, up to 256, and a packet of L beats takes L beats from it. A packet of a context
may start when no packet is in progress on the link, or in the cycle in which the packet in
progress sends its last flit, while its stream's reader has a packet ready for this link, its
bucket plus 4 is at least L, and the link holds at least one bulk credit. When both
contexts may start, the one whose stream has more beats stored behind its oldest undelivered
beat goes first, and equal counts alternate, starting with context 0 after reset. Slots of a
context that has nothing to send are not kept, apart from what its bucket holds.

The reader reads the beats of its current segment ahead of the packets, and of the next segment
when that one is copied and completely stored, into a staging buffer of 32 beats, in cycles in
which no ring's reader reads the segment buffer. A packet is ready once all its beats
are read, so its flits follow at one per cycle from the cycle after it starts, except where
control flits preempt it or a bulk credit is missing. A link sends at most one flit per cycle.

Control flits
~~~~~~~~~~~~~

The link's control lane carries, as OpEvent and other messages exactly as sent, every message
addressed to the engine's node (8 for pe0, 9 for pe1): module events of class 3 or 4, and messages
of the ordering and containment units, delivered by the control network (see `Control network`_),
and the gap events of the streams copied to this engine. The link takes a message from the
control network (``pe_ctl_ready`` of `Delivery`_) while it holds fewer than two, and sends them in
the order taken. Messages and the gap events of the eight streams take turns in round robin when
several wait.

A control flit is sent in a cycle in which the link holds a control credit and the calendar slot of
that cycle is not owned by a backlogged context. Every flit is decided one cycle before it is on the
link, so this cycle and its slot are those before the flit's cycle, and the calendar is at slot n
mod 64 in the n-th cycle after reset, as a memory port's. A context is backlogged while a packet of
its stream is in progress on the link or its stream's reader has a packet ready for the link. In
every other cycle a waiting control flit goes ahead of a bulk flit, so it can preempt a packet at
any beat boundary, including directly before its last beat. The engine keeps the interrupted packet
and continues it with the next bulk flit. Control flits therefore use only link bandwidth that no
backlogged circuit has reserved. With two contexts of 27 slots each, at least 10 cycles in 64 are
open to control flits.

Abandoned segments and aborted packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reader works on one segment at a time, its oldest copied segment that is not yet delivered in
full. It abandons that segment while it still has undelivered beats:

#. in a cycle in which the oldest undelivered beat of the segment is a full segment buffer
   (256 beats) behind the next write position and every live ring has already read it, so
   that the writer's next beat takes its entry;
#. in a cycle in which the reader holds 8 segments and dropped runs, to make room for the next;
#. in every cycle in which its processing port is fenced;
#. in every cycle in which the stream's acquisition port is fenced, so that a torn-down stream
   holds no copied segment while its engine withholds credits.

A packet of the abandoned segment that has started and has not sent its last flit sends no
further beat. If at least one of its flits was sent, its next bulk flit is an abort flit
(``abort``, ``last`` and the stream set, ``first`` clear), which ends it. If none was sent, it
ends without a flit. The engine must discard every beat of an aborted packet. No further beat of
the abandoned segment is sent, and the staging buffer is emptied. A packet whose last flit is
decided in the cycle of the abandonment is delivered.

Gap events
~~~~~~~~~~

The engine learns of undelivered beats from gap events. A gap event is a control message with
opcode ``OpGapEvent``, ``src`` the stream number, ``dst`` the engine's node, ``tag`` 0 and payload
bits 43:0 equal to bits 43:0 of the sequence number of the first undelivered beat of its run.

Runs are kept for each stream and engine apart. The reader handles its segments in sequence
order, and an undelivered beat belongs to the engine its segment was copied to. An undelivered
beat that it reaches while no gap event of the stream for that engine waits begins a run, and the
gap event of the run waits from then on. Every later undelivered beat for the same engine that the
reader reaches before that event is sent joins the run, so segments dropped or abandoned while an
event waits produce no event of their own. After the event is sent, the next undelivered beat for
the engine begins a new run. A run never holds a delivered beat, because no packet of the stream
for an engine starts while the stream's gap event for that engine waits. Every undelivered beat is
therefore covered by exactly one gap event to its own engine, the first undelivered beat for an
engine after a beat delivered to it (or after the start of the stream) is always the payload of an
event to that engine, and a stream has at most one gap event waiting for each engine. Sequence
numbers are those of ``ACCEPTED``, so a run may span a stop and the next arm, and segments that are
not copied to the engine, including those copied to the other engine, lie between its segments
without ending its run.

A gap event is sent after the last flit (``last`` or abort) of every packet of its stream on its
link started before the run began, and before the first flit of every packet of the stream for the
engine holding beats after the run. The packets of the stream for the other engine do not wait for
it, so an engine that withholds its credits holds back only its own copies. The order of a gap
event and the packets on the other link is not defined.

Order
~~~~~

=====================================================  =========================================
Flits that meet on one link                            Order
=====================================================  =========================================
beats of one stream                                    sequence order, in packets of one segment
packets of different streams                           no order, never interleaved
a gap event and the packets of its stream              as given in `Gap events`_
messages of one source to the engine                   sent order (see `Control network`_)
module events, completions, notices and bulk flits     no order
=====================================================  =========================================

After a stop, the engine receives the copied segments up to the segment cut off by the stop, which
ends with a packet shorter than 16 beats unless the stop fell on a segment boundary. No flit marks
the stop, and beats discarded in Stopping and Stopped are neither sent nor counted by gap events.
A copy that is disabled, or moved to the other engine, takes effect with the segments begun after
the hand-over, and segments begun before it are still sent to the engine they were begun for.

Containment
~~~~~~~~~~~

Processing port p (8 or 9) is fenced by the containment unit from the cycle after the break until
its clear ends. While it is fenced, the link sends no flit and counts no credit pulse, a packet in
progress on it ends without a further flit, segments copied to it are abandoned without gap events,
and gap events and control messages for the engine are dropped. A segment still being stored
loses its copy to the port in the first fenced cycle, so it is neither sent nor reported when it
completes after the clear. While the port is cleared, the
link's credit counts, credit buckets and packet state return to their reset values, and the engine
advertises its credits again after its reset. The egress reports the port quiet while no packet is
in progress on the link and no stream holds a gap event for it.

While the acquisition port of a stream is fenced, its reader abandons every copied segment at once
(rule 4 of `Abandoned segments and aborted packets`_), with gap events to the engines that are not
fenced. A gap event of the stream that still waits then no longer holds the stream's processing
contexts, so they retire while an engine withholds its credits. The event stays waiting, and is
sent once the engine returns a control credit, because the port's clear does not reset the reader.

The circuits of a fenced engine are torn down, while the streams copied to it keep writing
memory. In the cycle after the fence rises, every stream that holds a processing context on the
engine is handed its entry again with ``pe_enable`` clear where the entry's copy goes to this
engine. A waiting change whose copy goes to this engine loses the copy and its reserved context
on the engine, and a waiting change that moves the copy to the other engine keeps it. The stream
takes the entry at its next segment boundary, or at once when it is idle or stopped. The engine's
contexts leave its calendar at the fence and are freed by its clear, so the engine's containment
never waits for a segment boundary of a stream copied to it (finding T2 of "Design review"). A
context can still retire before the clear once its stream has taken the entry. A commit of the
stream that waits for admission when the fence rises is rejected with ``RejBusy``. While the
engine is fenced, a commit of a stream that still holds a context on it is rejected with
``RejBusy``, and so is a commit of any stream whose copy goes to the engine. The circuit table
holds nothing the engine's quiet must wait for. The copy stays disabled after the engine is
brought up, until software commits it again.

Measured results
~~~~~~~~~~~~~~~~

The unit test of the processing egress (``dv/unit/crn_xbar_pe``, run by ``make test`` with seeds 1
and 2, seed 3 from a random initial state of ``crn_xbar_pe``, and seed 4 with ``CrnCfgReduced``)
runs three segment buffers with their processing readers and both link schedulers. A model of the
stream stage stores, drops and cuts segments as the specification gives, a memory reader paced
like a circuit of 27 slots stalls at random, each engine returns credits or withholds them, and
the control network's side sends numbered messages. Streams 0 and 1 are copied to pe0, stream 2 to
pe1, each at 96 Gb/s (5 beats in 12 cycles) with a context of 27 slots, and stream 0 also holds a
context on pe1, so that from the second phase on its copy moves between the engines at
hand-overs. The checker is written
from this section. On every flit it checks the flit format, the packet rules, the credit count,
that a beat is the right beat of a completely stored copied segment, the order of delivered beats,
that no control flit takes a slot of a circuit with a packet in progress, and the order and
payload of gap events for each engine. At the end it checks that every copied beat was delivered
once or covered by exactly one gap event to its own engine, that every message arrived once and in
order, and that control flits fell inside packets and directly before a packet's last beat (679 of
them with seed 1).

==========================================  ===================================================
Phase (20,000 cycles each, cases shorter)   Result, seed 1
==========================================  ===================================================
engines return credits at once, messages    1,550 packets on both links, no abort and no gap
at 5% of each link                          event, so two copies at 96 Gb/s share one link
engines withhold credits for about 250      aborts and gap events, no error
cycles at a time, stops, copy changes and
moves
memory stalls                               cut and dropped segments reported by gap events
all of it, messages at 40% of each link     no error
isolation case: pe0 holds back both lanes   91 packets of stream 0 on pe1 in 4,000 cycles
while it owes stream 0 a gap event, and     while the event for pe0 waits (at least 20
stream 0 then moves to pe1, no memory       required)
stalls
teardown case: pe0 holds back both lanes,   the reader holds nothing for pe0 5 cycles after
stream 0 stops and its acquisition port is  the fence (at most 200 allowed), and its gap event
fenced                                      reaches pe0 once pe0 returns credits
pe1 fenced under traffic, cleared           no flit while fenced, quiet, flits again after
pe1 fenced in the cycle after the egress    16 fences, no flit in a fenced cycle, quiet each
decided a bulk flit, once at each of the    time, and the next flit after the clear begins a
16 positions of a packet, then cleared      packet
==========================================  ===================================================

The test was also run by hand on copies of the design with one deliberate test bug each, none of
which is in the design. Each was caught by the checker named.

=================================================================  ================================
Deliberate test bug                                                Caught by
=================================================================  ================================
a control flit may take any slot                                   slot of a backlogged circuit
the reader takes a segment that is still being stored              segment not copied whole
an abort flit with ``first`` set                                   malformed abort flit
a gap event for every loss, without merging into the waiting one   undelivered beat without a gap
a run begins at the packet that completes as its segment is        gap event out of order
abandoned
no abandonment when the writer reaches the oldest undelivered      gap event out of order, packet
beat                                                               start
=================================================================  ================================

The reader of the earlier design, which kept one gap event per stream for both engines and held
its copied segments while the acquisition port was fenced, fails the test with seed 1 in the
isolation case, in the teardown case, and in the final check with a beat for pe0 that no gap event
to pe0 covers.

The egress of the earlier design, which sent a flit decided in the cycle before the fence in the
first cycle of the fence, fails the test with seed 1 at each of the 16 fences.
