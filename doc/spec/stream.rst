Acquisition link
----------------

Each acquisition port receives the flits of its link into one FIFO per lane and class. A flit is
checked in the cycle after it arrives and is then either written to its FIFO or dropped. A
dropped flit changes no state of the port: the packet framing, the sequence numbers and the
stream all stay as they were.

===============  =======  ============================================================
Lane or class    Entries  Entry
===============  =======  ============================================================
bulk             8        one 512-bit beat with its mark and trigger number
response         4        one control message
barrier          2        one control message and its place among the bulk beats
event to host    4        one control message
event to pe0     4        one control message
event to pe1     4        one control message
===============  =======  ============================================================

Credits
~~~~~~~

The switch returns one credit pulse for every entry it frees, at most one pulse per cycle on each
field of ``acq_credit_o``. Bulk credits are returned unpaced, the first in the cycle after its
beat leaves the FIFO.
The credits of the barrier and event classes are paced by the module's token bucket: a freed
entry makes the credit owed, and one owed credit is returned in the cycle after the control
network grants a token for it. Pacing delays only the credit. The message itself is passed on as
soon as its destination takes it. A barrier entry counts as freed when its barrier is handed to
the ordering unit, not when it is placed (see "Open barriers" under `Stop and flush barriers`_).
The response class has no credit pulses, because the switch
grants one response credit with every request it sends to the module.

After reset the module holds no credits. The full count of each credited lane and class is then
returned as one pulse per cycle, the first in the cycle that begins at the first rising edge of
``clk_i`` after ``rst_ni`` rises (bulk in that cycle and the seven after it, barrier in that
cycle and the next, each event class in that cycle and the three after it). No owed credit is
returned, and no token is requested, while a class is still being advertised.

Checks
~~~~~~

A flit on a credited lane or class that holds no credit is a credit overflow. It is dropped and
uses no credit. A flit that breaks one of the rules of `Acquisition link checks`_ is malformed and
is dropped as well. If it arrived on a credited lane or class that held a credit, that credit is
used and then returned like the credit of a freed entry, so the module and the switch keep the same
count. A control flit whose class is above 4 uses no credit.

The port keeps no count of response credits, because the requests that grant them leave on the
control link, which the port does not see. It takes every well-formed response while the
response FIFO has room and drops a response that finds the FIFO full. A response without an
outstanding request is therefore passed on while the FIFO has room, and only the protocol
checker, which counts the requests, reports it as a credit overflow of the response class. The
FIFO holds as many responses as there are module tags, so a module that keeps to its credits
can find it full only after a request to it has timed out.

A control message on the link in cycle t is offered to the control network in cycle t + 2 when
its class FIFO holds nothing older.

A packet is open from its first beat until the beat with ``last`` set. A control flit may arrive
between any two beats of a packet, including before its last beat. It goes to its class FIFO,
and the packet continues with its next bulk beat. Packets do not matter further on: every bulk
beat is one beat of the stream.

A protocol break is reported by the protocol checker and contains the port (see `Containment
sequence`_). The clear of the port closes an open packet.

Stream path
-----------

Every bulk beat that leaves the bulk FIFO is handled by the stream of its port. What happens to
it depends on the stream state. Accepted beats are numbered with the 64-bit sequence number
``ACCEPTED``, which starts at 0 at reset and never restarts. Discarded beats are counted in
``DISCARD_COUNT``, a 32-bit count that wraps.

===========  ================================================================================
State        Bulk beat
===========  ================================================================================
Idle         discarded
Armed        accepted. The first marked beat is the trigger beat and moves the stream to
             Triggered
Triggered    accepted. The post-trigger count runs
Stopping     discarded. Left for Stopped when the stop that entered Stopping completes
Stopped      discarded
===========  ================================================================================

An arm is taken in Idle and Stopped while the configuration in force has ``enable`` set, and is
ignored otherwise. It moves the stream to Armed, starts the ring at its base and clears the
trigger record. A stop taken in Armed or Triggered moves the stream to Stopping. A stop or flush
in any other state is still placed and completed, but changes no state.

Ring addressing
~~~~~~~~~~~~~~~

The ring base, ring size and post-trigger count are taken from the configuration in force when
the stream is armed, and hold until the next arm. The base is 4 KiB aligned and the size a
nonzero multiple of 4 KiB. The first beat accepted after an arm is written at the base, and each
accepted beat moves the position on by 64 bytes, from ``base + size - 64`` back to ``base``. A
segment is the 64 beats of one 4 KiB-aligned piece of the ring, so every arm starts a segment
and a wrap falls on a segment boundary. A beat dropped with its segment still takes its place
in the ring and its sequence number.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

A change accepted by the circuit table is applied by the stream at the next segment boundary,
that is while the next beat to be accepted would be the first beat of a segment, or at once in
Idle and Stopped. A stream in Stopping applies it only if stopped on a boundary. The memory port
of a change applies to the segments started after it, and the ring settings to the next arm.
Two changes are never applied in consecutive cycles.

An entry with ``enable`` clear has no ring. Applied in Armed or Triggered, it ends the acquisition
at that boundary as a stop does. In the cycle of the hand-over the stream places a stop barrier of
the post-trigger source that covers the beats accepted before the boundary (the disable stop), and
moves to Stopping, so every later bulk beat is discarded. A module or register barrier due in the
same cycle follows the disable stop from the next cycle on, with the same covered count, and a
post-trigger stop due then is the disable stop itself. The rings of the old entry write no beat from
the boundary on. They write the beats accepted before it, and their contexts then retire and are
freed (see `Retirement`_). The stop completes like any other stop. Applied in Idle, Stopped or
Stopping, a disabled entry changes no state. While a running stream waits for its containment stop,
because its acquisition port is fenced or it is torn down for a failed memory port, a disabled entry
is not applied before that stop has moved the stream to Stopping. The beats taken before that stop
therefore still go to the rings in force, and no other stop is placed.

Segments and gap records
~~~~~~~~~~~~~~~~~~~~~~~~

Accepted beats are held in the port's segment buffer of 256 beats until they are written to
memory, and each entry is freed once its beat is read out for its memory write. A segment is
admitted when its first beat finds one free entry. If the buffer is full when a later beat of an
admitted segment arrives, the segment is cut short: its stored beats are given up, and this beat
and the rest of the segment are dropped. None of its beats has been written by then, because at
least 192 older beats are still in the buffer ahead of them. A segment whose first beat finds no
free entry is dropped whole. A stream stopped part way through a segment writes the beats it
accepted. The stream writes every accepted beat exactly once, at its ring address and in
sequence order, unless the beat is covered by a gap record. The beats of one segment are either
all written or all covered by gap records.

A stream at 96 Gb/s loses no beat to a memory stall of up to 1.3 us with one or two circuits and
no requester traffic on its memory port, and of up to 1 us with saturating requester traffic there,
because the requester bursts granted before the stall ends are written ahead of the circuit's
(``make test``, stall_phase and stream_eight_flush).

A gap record describes one run of dropped beats and is written as one beat at the ring address of
its first beat. Its fields (``crn_gap_record_t``) are:

==========  =======  =====================================================================
Field       Bits     Value
==========  =======  =====================================================================
stream      7:0      stream number
zero        31:8     0
magic       63:32    0x43524e47
first_seq   127:64   sequence number of the first dropped beat
beats       191:128  number of dropped beats
addr        255:192  port-local ring address of the first dropped beat
reserved    511:256  0
==========  =======  =====================================================================

A run grows while beats keep being dropped, and it ends at the admission of a segment, at a
barrier (stop or flush, from any source), at an applied configuration change and at the stop.
A segment cut short joins the run before it if nothing but the admission of this segment ended
that run, its gap record has not yet been issued to memory and no barrier was placed inside the
segment. Otherwise it starts a run of its own at its first beat. If a barrier was placed inside
the segment, that run ends at the cut. Its gap record covers the segment from its first beat up
to and including the beat that found the buffer full, and the rest of the segment begins a new
run. A run that begins after a barrier inside a dropped segment starts at the first beat after
the barrier. While a run is open, its gap record is not written, so a barrier placed after
dropped beats completes once the run has ended and its record is acknowledged. A run and each
data segment belong to the memory port in force when they began.

The port holds up to 16 queued segments and runs, and 17 while the entry in force has
``ring_set`` set (see `Multicast to several rings`_). A beat that would begin a new one while the
queue is full waits in the bulk FIFO, and the link is held back by its credits until the memory
writes catch up. A segment or run queued for a single ring is issued only after every older one
has been issued on every ring, so the beats are written in sequence order also across a change
of memory port.

Trigger and trigger record
~~~~~~~~~~~~~~~~~~~~~~~~~~

Triggers are numbered from 0 at reset, in the order of the trigger words sent to the module, and
every port keeps the timestamps of the last 16. The port counts a trigger in each cycle in which
its control link shows a trigger word, so the numbers hold in the cycles around a fence as well
(see `Trigger broadcast`_). A marked beat carries in ``trig_id`` the trigger number modulo 16 of
the trigger it marks. In Armed, the first accepted marked beat becomes the trigger beat, whether it
is written or dropped with its segment. Marks in any other state are ignored. A trigger beat with
sequence number M stops the stream after its last covered beat M + ``POST_COUNT``, by a stop
barrier of the post-trigger source whose covered count is M + 1 + ``POST_COUNT``. A post-trigger
count of 0 stops the stream right after the trigger beat.

==============  ========================================================================
Record field    Value
==============  ========================================================================
TRIG_TS         timestamp of the trigger that the trigger beat marks
TRIG_ADDR       ring address of the trigger beat
LAST_ADDR       ring address of the last beat accepted before the stop that entered
                Stopping (the beat numbered covered - 1). 0 if no beat was accepted after
                the arm
GAP_COUNT       gap records begun since the arm
DROP_COUNT      beats dropped since the arm
STATUS.4        a trigger beat was seen since the arm
STATUS.3        the stop that entered Stopping has completed; the record is final
==============  ========================================================================

Every field is cleared by the arm. A stop that completes with an error still makes the record
final. The error is reported in ``STREAM_DONE``.

Barriers
~~~~~~~~

Every stop and flush becomes a barrier with a covered count, the number of beats accepted at
the barrier's place in the stream. A barrier completes when the memory has acknowledged every
covered write and gap record.

================================  ==========================================================
Source                            Place
================================  ==========================================================
barrier class of the link         after every bulk beat received on the link before the
                                  barrier flit, including beats still in the bulk FIFO
stop or flush from a register     after every beat accepted before the cycle in which the
                                  control reaches the stream
post-trigger count                after beat M + ``POST_COUNT``
disable stop                      at the segment boundary at which a disabled entry ends the
                                  acquisition
================================  ==========================================================

A ``CONTROL`` write reaches the stream in the cycle after its start (see `Register port
behaviour`_), which is the second cycle after the later of its AW and W handshakes when no access
waits ahead of it, and the cycle in which its ``BVALID`` rises.

A stop also moves a running stream to Stopping at that place, so every later beat is
discarded. Barriers leave the stream in the order of their places. Barriers with the same
covered count may leave in any order. A barrier from the link carries the tag of its message,
the others carry tag 0. A register stop or flush that arrives while another of the same kind is
still waiting to be placed is merged into it. An arm that arrives in the same cycle as a stop or
flush, or while one waits, is taken after it. Stop completions return in the order of the stops,
so a completion of a stop placed before the current Stopping does not end it.
