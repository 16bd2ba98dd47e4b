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
includes the beats of an aborted packet. Delivered beats of one stream reach the engine in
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
counted, and is reported as a credit overflow (see `Processing link checks`_). A packet of L
beats is started only while the switch holds at least L bulk credits, so a started packet never
waits for a credit.

Scheduling
~~~~~~~~~~

Each processing link has a 64-slot calendar and a credit bucket per circuit context, built and
run as for a memory port (see `Calendars and egress scheduling`_): a slot adds one beat to its
context's bucket, up to 256, and a packet of L beats takes L beats from it. A packet of a context
may start when no packet is in progress on the link, its stream's reader has a packet ready for
this link, its bucket plus 4 is at least L, and the link holds at least L bulk credits. When both
contexts may start, the one whose stream has more beats stored behind its oldest undelivered
beat goes first, and equal counts alternate, starting with context 0 after reset. Slots of a
context that has nothing to send are not kept, apart from what its bucket holds.

The reader reads the beats of its current segment ahead of the packets, in cycles in which the
memory reader does not read the segment buffer, into a staging buffer of 16 beats. A packet is
ready once all its beats are read, so its flits follow at one per cycle from the cycle after it
starts, apart from control flits that preempt it and the first flit, which can wait a few cycles
for the staging buffer. A link sends at most one flit per cycle.

Control flits
~~~~~~~~~~~~~

The link's control lane carries, as OpEvent and other messages exactly as sent, every message
addressed to the engine's node (8 for pe0, 9 for pe1): module events of class 3 or 4, and messages
of the ordering and containment units, delivered by the control network (see `Control network`_),
and the gap events of the streams copied to this engine. The two kinds take turns in round robin
when both wait, and gap events of different streams also take turns.

A control flit is sent in a cycle in which the link holds a control credit and the calendar slot
of that cycle is not owned by a backlogged context. A context is backlogged while a packet of its
stream is in progress on the link or its stream's reader has a packet ready for the link. In
every other cycle a waiting control flit goes ahead of a bulk flit, so it can preempt a packet at
any beat boundary, including directly before its last beat. The engine keeps the interrupted
packet and continues it with the next bulk flit. Control flits therefore use only link bandwidth
that no backlogged circuit has reserved. With two contexts of 27 slots each, at least 10 cycles in
64 are open to control flits.

Abandoned segments and aborted packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reader works on one segment at a time, its oldest copied segment that is not yet delivered in
full. It abandons that segment while it still has undelivered beats:

#. in a cycle in which the next beat it has to read into its staging buffer is 256 beats behind
   the next write position and the memory reader has already read it, so that the writer's next
   beat takes its entry;
#. in a cycle in which the reader holds 8 segments and dropped runs, to make room for the next;
#. in every cycle in which its processing port is fenced.

A packet of the abandoned segment that has started and has not sent its last flit ends at once.
If at least one of its flits was sent, it ends with an abort flit (``abort``, ``last`` and the
stream set, ``first`` clear). If none was sent, it ends without a flit. The engine must discard
every beat of an aborted packet. No further beat of the abandoned segment is sent, including
beats already in the staging buffer. A packet whose last flit is sent in the cycle of the
abandonment is delivered.

Gap events
~~~~~~~~~~

The engine learns of undelivered beats from gap events. A gap event is a control message with
opcode ``OpGapEvent``, ``src`` the stream number, ``dst`` the engine's node, ``tag`` 0 and payload
bits 43:0 equal to bits 43:0 of the sequence number of the first undelivered beat of its run.

The reader handles its segments in sequence order. An undelivered beat that it reaches while no
gap event of the stream waits begins a run, and the gap event of the run waits from then on.
Every later undelivered beat that the reader reaches before that event is sent joins the run, so
segments dropped or abandoned while an event waits produce no event of their own. After the event
is sent, the next undelivered beat begins a new run. A run never holds a delivered beat, because
no packet of the stream starts while its gap event waits. Every undelivered beat is therefore
covered by exactly one gap event, the first undelivered beat after a delivered beat (or after the
start of the stream) is always the payload of an event, and a stream has at most one gap event
waiting. Sequence numbers are those of ``ACCEPTED``, so a run may span a stop and the next arm, and
segments that are not copied lie between copied ones without ending a run.

A gap event is sent after the last flit (``last`` or abort) of every packet of its stream started
before the run began, and before the first flit of every packet holding beats after the run. A
run goes to the processing port of its first segment. The packets of a stream wait while its gap
event waits, even if they are for the other link.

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
progress on it ends without a further flit, segments copied to it are abandoned without gap
events, and gap events and control messages for the engine are dropped. While the port is
cleared, the link's credit counts, credit buckets and packet state return to their reset values,
and the engine advertises its credits again after its reset. The egress reports the port quiet while no
packet is in progress on the link and no stream holds a gap event for it.
