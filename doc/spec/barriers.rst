Stop and flush barriers
-----------------------

A stop or flush becomes a barrier of its stream. The stream path places it among the bulk beats
and gives it a covered count, the number of beats accepted at its place (see the stream path
section). The ordering unit (crn_order) keeps the barriers of each stream in a queue, in the order
of their places, and completes the head barrier once every covered write and gap record has been
acknowledged by the memory.

Acknowledged floor
~~~~~~~~~~~~~~~~~~

The memory bridge keeps, for every stream, a circuit context on each memory port that holds
writes of the stream. A context records the sequence number one past its last formed burst
(issued) and the sequence number one past its last acknowledged burst (acknowledged). A context
holds writes while the two differ. The acknowledged floor of a stream is

  floor = min(issued count of the stream, acknowledged position of every context that holds writes)

where the issued count is the number of beats of the stream, data or dropped, that have been
formed into bursts. For a stream with several rings it is the issue floor over its rings, every
beat below it having been formed on every ring that writes it, except on a lost ring. A barrier with covered count C completes when floor >= C. The comparison is
made on the 64-bit sequence numbers, which never wrap.

A burst counts as issued, and its context holds it, from the cycle in which it is formed from the
head descriptor, not from the cycle in which its AW is sent. The issued count and the contexts are
sampled in the same cycle for the floor. A stream moved to another memory port keeps its context
on the old port until the last write there is acknowledged, so a barrier placed after the move
also waits for the old port.

A write response with SLVERR or DECERR acknowledges its burst like OKAY, so the floor moves past
it, and marks the stream with a write error at the burst's first sequence number (for a gap record,
its ``first_seq``). A stream keeps the lowest such number since it was last armed, and the next arm
clears it. Only a burst of the current acquisition marks the stream, that is a burst whose first
sequence number is at or above the stream's accepted count at its last arm. An error response to a
write of an earlier acquisition, still owed by an old port when the stream is armed again,
acknowledges its burst and marks nothing. A barrier whose covered count is above the marked number
still waits until the floor reaches its covered count, and then completes with an error. A barrier
whose covered count is at or below it completes with success, even if the error response came
first. Covered counts never go down within a stream, so every later barrier reports the error too,
until the stream is armed again. The error is reported as for any other error completion (see
`Completion`_), and a stop that completes this way still ends Stopping and makes the trigger record
final. A barrier of a stream that has just had an error response completes two cycles later than it
would otherwise, and one cycle more for every other memory port whose error response for the stream
waits to be taken in the same cycles.

An error response marks the stream that owned the burst, whatever becomes of its context. A context
can be freed and given to another stream, or to the same stream again, in any cycle after its last
response, and an error response of the new owner on it marks the new owner, while the mark of the
old owner still waits to be taken. The ordering unit holds the marks of each stream per memory
port and relies on two rules of its inputs: a stream never holds two contexts of one memory port
(see `Retirement`_), and the bursts of a stream on one memory port are answered in the order in
which they were formed.

Open barriers
~~~~~~~~~~~~~

The acquisition port places a barrier in the cycle in which the stream reaches its place, whether
or not the ordering unit has room for it. Its covered count is fixed then, and a stop moves the
stream to Stopping then. Placing takes one cycle in which the stream takes no bulk beat. A placed
barrier waits in the acquisition port until the ordering unit has room, and the bulk beats behind
it go on meanwhile.

=============================  ==========  ===================================================
Barriers of one stream         At most     Held until
=============================  ==========  ===================================================
in the ordering unit           8           the completion message has left
module barriers in the port    2           hand-over to the ordering unit
register barriers in the port  2           hand-over to the ordering unit
post-trigger or disable stop   1           hand-over to the ordering unit
containment stop in the port   1           hand-over to the ordering unit
=============================  ==========  ===================================================

A module barrier holds its barrier credit from the flit until its hand-over, and the credit is
then returned through the token bucket. A module can therefore have at most 8 + 2 +
``ctl_queue_depth`` barriers (14, and 12 at the reduced size) whose completions it has not
received. Eight are in the ordering unit and two in the port, and the completion messages of the
others wait in the ordering unit's queue for the module in the control network while the module
withholds its message-lane credits. While the ordering unit holds eight barriers of the
stream, the module gets no barrier credit back until the message of the oldest of them has left.
Its bulk lane, responses and events are not held. A barrier flit sent without a credit is a
credit overflow and is dropped (see `Checks`_).

Each stream has two register barrier slots. The register port counts the free slots and refuses
a ``CONTROL`` write that asks for more barriers than are free (see `Register port behaviour`_), so
the bulk path never waits for a register slot. The stream gives a slot back in the cycle in which
a register barrier is handed over, and for a stop or flush pulse merged with one of its kind still
waiting to be placed (``reg_return_o``), and the register port counts it from the next cycle. A
register stop or flush is therefore placed at once, unless another barrier of the stream is placed
in the same cycle. A pulse that finds both slots taken, which the register port never sends,
waits to be placed, and the stream takes no bulk beat while it waits. A post-trigger or disable stop always finds its place, because a stream has at most one of them in the port. A
containment stop is placed when the previous one of the stream has been handed over, and the
stream takes no bulk beat while it waits (see `Containment sequence`_).

Completion
~~~~~~~~~~

===========================================  ==============================================
Condition at the head barrier                Completion
===========================================  ==============================================
floor >= covered count, no write error or    success
lost-ring mark below the covered count
floor >= covered count, write error marked   error
below the covered count
memory response timeout on a context of      error, at once, and so for every later
the stream, or fence of its memory port      barrier until the stream is armed again
(entry without a ring set)
floor of the other contexts >= covered       error
count, lost-ring mark below the covered
count (entry with a ring set)
containment barrier of the acquisition       error, at once, for every barrier queued
port queued at or behind it                  before it and for the containment barrier
===========================================  ==============================================

A barrier never completes with success while a covered write or gap record is unacknowledged. A
memory response timeout seen on any context of the stream marks the stream's writes as lost. The
mark stays after the port is cleared, because the floor would otherwise pass the lost writes, and
it is removed by the next arm of the stream taken while no context of the stream shows a timeout.
An arm in the first cycle in which no context of the stream shows a timeout removes it, and an arm
in a cycle in which one still does keeps it.

A stream whose entry in force has ``ring_set`` set is not marked in this way, because its other
rings go on (see "Lost rings" under `Multicast to several rings`_). A lost context of such a
stream, by a response timeout or by the fence of its memory port, leaves the floor, and the stream
is marked at the first beat that the context's ring had not had acknowledged. That is the
context's oldest outstanding write, or, when it has none outstanding, the ring's own issue
position, the first beat that the ring had not yet formed into a burst, provided that the ring
still owes beats. A ring in force always owes beats, and a removed ring that still retires owes
them while it holds a descriptor that it has not issued. A lost ring that has no write outstanding
and owes no beat marks nothing. The outstanding writes, the issue position and whether the ring
owes beats are taken in the same cycle, and a burst counts in all three from the cycle in which it
is formed. The ring's issue position is never below the stream's issued count and lies above it
while another ring lags, so a barrier between the two completes with success once the other rings
have had the covered writes acknowledged.

The stream keeps the lowest mark of its lost contexts until it is next armed. The arm drops the
mark of a context whose loss reached the ordering unit in an earlier cycle, and a loss that
reaches it in the arm's own cycle marks the new acquisition. A barrier whose covered count is
above the mark waits for the floor of the other contexts and completes with an error, and a
barrier at or below it completes with success. Unlike a write error, a mark below the stream's
accepted count at the last arm is kept, because the ring has lost the later beats too. A barrier
of a stream that has just lost a context that marks it completes two cycles later than it would
otherwise, and one cycle more for every other such context of the stream taken in the same cycles.

The head barrier is checked against the floor in every cycle. A barrier whose covered writes are
all acknowledged completes within 16 cycles of the write response of the last of them, once every
earlier barrier of the stream has completed and the ordering unit has taken it from the port. Its
``OpStopDone`` or ``OpFlushDone`` is on the module's control link in the fourth cycle after the
completion when the module holds a message-lane credit and no other message or trigger word is
ahead of it.

The containment barrier is placed by the acquisition port at the fence of its containment (source
``BarContain`` of ``crn_barrier_t``). It completes as a stop with an error, ends Stopping, and sends
no message, because the module is being reset.

Each completion sends ``OpStopDone`` or ``OpFlushDone`` to the module of the stream with the tag of
the barrier (0 for a register or post-trigger barrier) and the error flag in payload bit 0, and
sets the stream's bit of ``STREAM_DONE`` (stop, flush, and error). Completions of one stream
leave in the order of the barriers' places. Completions of different streams have no order.

The messages of the streams are offered in round robin, one at a time, among the streams whose
queue of the ordering unit in the control network has room, so the network takes an offered message
in the cycle in which it is offered. A stream whose message was offered in the previous cycle is
passed over for one cycle, because its queue's room does not yet show that message. A module that
withholds its control-link credits therefore holds back only its own stream. Once its queue in the
network is full, the stream's completed barriers keep their places in the ordering unit until their
messages leave, and its later barriers wait in the port, while the barriers and messages of every
other stream go on. The ``STREAM_DONE`` bits and the end of Stopping do not wait for the message. A
stop completion also ends the stream's Stopping state and makes its trigger record final.

Containment
~~~~~~~~~~~

A memory response timeout on a port tears down every stream that holds writes on it, except a
stream with a ring set that keeps a ring on another port, which loses only its ring there. Writes
already sent on another port are still acknowledged there, but a stream that is torn down accepts
no further beats. The containment of an acquisition port acts as a stop at the fence. The beats already in
the bulk FIFO are taken by the stream, the descriptors already queued are written, an open gap
run is closed with its gap record, and the barriers of the stream complete with an error. The
fence of a failed memory port marks every stream with a circuit context on it like a memory
response timeout, as lost or, with a ring set, at the first beat that its lost ring had not had
acknowledged, if the ring has a write outstanding or owes beats. Both sequences are part of containment (see `Containment sequence`_).

Decisions from model checking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following rules were fixed by the models described below. Each counterexample is a directed
test of the stream and barrier tests.

=====  ==========================================================  ===================================
Rule   Failing case without it                                     Counterexample
=====  ==========================================================  ===================================
B1     A flush placed after beats dropped with their segment,      a run of dropped beats stays open
       with no later bulk traffic, never completes, because the    and the flush waits on it forever
       gap run stays open until a later segment is admitted.
       Every barrier ends the open gap run at its place.
B2     A flush placed inside an admitted segment that is cut       the flush after beat 4 of an
       short later covers beats that become part of a gap run.     admitted segment, then beat 5
       The run is opened after the barrier passed, so B1 does      finds the buffer full
       not end it. A segment cut short after a barrier inside
       it ends its run at the cut, and the rest of the segment
       begins a new run.
B3     A segment cut short could hold a beat that was already      formed bursts not limited, buffer
       formed into a burst. At most buffer - segment (192)         full of formed but unread beats
       beats of a stream may be formed and not yet read from
       the segment buffer.
B4     A context that records a burst only when its AW is sent     a flush placed after beat 0
       shows no writes while the issued count already covers       completes while the burst of beat 0
       the burst, so the floor jumps past it.                      waits for its AW
B5     Sequence numbers wide enough for the buffer plus the        see below
       writes in flight alias during a long gap, because
       dropped beats advance the count without bound.
B6     After a move, the new port's W data could read beats        W data of the two ports read in
       ahead of beats still owed to the old port. The segment      formation order
       buffer is read in formation order, across ports.
=====  ==========================================================  ===================================

Gap runs ended by barriers (B1 and B2) are not bounded by the segment buffer. With two barriers
in flight the message model needs four descriptor entries for five beats. The acquisition port
holds the link back when its descriptor queue is full (see the stream path section).

The barrier rules of multicast, a stream written to up to four rings, one per memory port, were
checked with a third model (multicast.m) before the ordering unit was changed for it, and the
rules below were fixed by it. Each ring has its own reader of the descriptor queue and its own
circuit context on its port, and writes with the stream's AXI ID. Each counterexample is a
directed test of the multicast tests. Each is given as the stimulus and the wrong outcome that the
model showed without the rule, with mem0 and mem1 for memory ports 0 and 1 and beats numbered from
the arm.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - Rule
     - Rule and failing case without it
     - Counterexample
   * - B7
     - A ring reader keeps its own issued position, which passes over descriptors outside its
       ring set. The floor is the lowest issued position of every reader that still owes a
       descriptor, a removed ring's reader included, and the acknowledged position of every
       context that holds writes. A floor taken over the rings in force alone passes the writes
       that a removed ring still owes.
     - A stream on mem0 is moved to mem1 while beats 0 and 1 are unread for mem0, and a flush
       is placed after beat 1. The flush completes when the hand-over segment starts, before
       either write to mem0 is issued.
   * - B8
     - A ring added on a port where a removed ring of the stream still drains takes over that
       context and its reader, which issues the removed ring's descriptors before the new
       ring's. Two contexts of the stream on one port share its AXI ID, so a write response can
       be credited to the wrong one.
     - A stream on mem0 is moved to mem1 while beats 0 and 1 are unread for mem0, so segment 1
       is dropped. It is moved back to mem0 while the write of beat 1 is owed there, with a
       flush after beat 3. The write of beat 1 gets SLVERR, and the response is credited to the
       new context, whose first write is beat 4. The stream is marked at beat 4 and the flush
       completes with success.
   * - B9
     - A ring reader issues a beat of the segment still being filled only while the free space
       of the segment buffer covers the rest of that segment. This also holds for the added ring
       of a move. A move now has two readers, so the single reader in formation order of B6 no
       longer keeps the new port behind the old one.
     - A stream on mem0 is moved to mem1 while mem0 has not read beat 1. mem1 writes beat 2, the
       first beat of the hand-over segment, at once. Beat 3 finds the buffer full, the segment
       becomes a gap, and mem1 holds the data of beat 2 under a gap record.
   * - B10
     - Every hand-over ends the open gap run, so a gap descriptor holds exactly one ring set.
       A run that goes on across a hand-over gives its gap record to the rings of the old set
       only.
     - Rings on mem0 and mem1, segment 1 dropped in a stall, and the mem0 ring removed at
       segment 2, which is dropped too. The gap record of mem0 covers segment 2, which mem0 no
       longer writes, and mem1 alone should have a record of it.
   * - B11
     - Fencing a memory port cancels every pending change that places a ring on that port, and
       admission refuses such a change while the port is fenced.
     - Rings on mem0 and mem1, a move of the stream to mem1 alone committed, and mem1 fenced
       before the hand-over. The hand-over places the only ring on the fenced port. Every later
       segment becomes a gap that is never written, and the stream neither writes nor stops
       (the model deadlocks).
   * - B12
     - Fencing a memory port marks the stream with an error at the lowest beat that the lost
       ring owes, written or not yet formed, which for a ring in force that has formed every
       beat is the accepted count, like an error response at that beat. A barrier covering only beats below it completes with success. A later barrier
       still waits for the floor of the other rings and then completes with an error, so the
       other rings' writes are ordered as before. Only the loss of the last ring tears the
       stream down, with its barriers failed at once.
     - Rings on mem0 and mem1 and a flush after beat 0. mem0 acknowledges beat 0 and mem1 is
       fenced while it owes beat 0. Without the mark the flush completes with success.

A removed ring holds buffer space until it has read its last descriptor, and a lost ring frees
its space in the cycle its port is fenced. The model reached B7 and B12 as failing cases by
taking the rule out of a copy, and B8 to B11 by the switches named under `Model checking`_.
With two hand-overs and one barrier the model needs four descriptor entries for six beats. An
earlier version with two barriers overflowed four entries and needed five.

Model checking
~~~~~~~~~~~~~~

The barrier ordering was checked with two Murphi models in ``model/`` before the ordering unit was
written, and multicast with a third before the ordering unit is changed for it. ``make model``
builds each model with rumur, compiles it with ``-O2 -mcx16`` and runs it, and fails on an error,
a cover statement that is not reached, or a run past five minutes. The quiescent end state of
each model flips a ghost bit, so that it is not taken for a deadlock, while a state from which
nothing can move still is.

=============  ====================================================================================
Model          Contents
=============  ====================================================================================
stream_msg.m   Messages of one stream: module, link receiver with bulk framing, bulk lane and
               barrier class with credits, preemption of a packet by a barrier flit, arming,
               segment admission, segments cut short, whole-segment drop, gap runs and merging,
               stops, flushes and the post-trigger stop, descriptor queue in ring order, bursts to
               two memory ports with writes and acknowledgements in any interleaving, a move to the
               other port with writes pending, the barrier queue and floor, a memory response
               timeout and a link protocol break. A message that a state does not expect fails an
               assertion.
write_pipe.m   The write pipeline cycle by cycle: descriptor queue, burst formation with the
               formed-beat limit, AW dispatch on an egress grant, W beats from the segment buffer,
               write responses in order, circuit contexts with issued and acknowledged positions,
               age timers, the registered floor and barrier completion, a move, and stream
               teardown on a timeout. Each memory port stalls, accepts, or accepts and responds in
               any cycle.
multicast.m    Messages of one stream written to rings on two memory ports: ring set in force and
               pending change, hand-over at a segment boundary with rings added, removed and
               re-added, segment admission, segments cut short, whole-segment drop and gap runs,
               descriptors with their ring set and an issued count per reader, the segment buffer
               freed at the oldest beat still owed, the read rule of B9, one context per port and
               reader with writes answered in order per port and credited by AXI ID, error
               responses, the fence of a memory port, the floor and a barrier.
=============  ====================================================================================

stream_msg.m and write_pipe.m check that every accepted beat is written exactly once, in sequence
order, or is covered by exactly one gap record, that the segment buffer returns the right beat,
and that no barrier completes with success ahead of an unacknowledged covered write. stream_msg.m
also checks that completions leave in order and that credits are conserved per lane and class,
and finds any state from which nothing can move (a run first decides whether the module will break the link, so that this
escape does not hide a stuck state). write_pipe.m checks, as liveness properties, that from every
reachable state every flush can still complete and every stored beat can still be written. It
also checks that, while no beat has been dropped, the accepted count stays within the buffer plus
the writes in flight of the floor.

multicast.m checks that every ring writes, in sequence order, exactly the beats of the segments
for which it was in force, or their gap records, that every write response is credited to the
context that issued the write, that a stream holds one context per port and no ring on a fenced
port, and that the buffer stays within its size. No barrier completes before every covered write
of every ring is acknowledged, except that the loss of the last ring fails the barriers at once.
A barrier completes with an error exactly when a covered write got an error response or was lost
with its port, or when it covers the position of a lost ring (B12). A state from which nothing
can move fails the run. Twelve cover statements make the run fail unless it reaches each of these
cases: a ring added, a ring removed with writes owed, a ring re-added where its removed ring
drains, a hand-over with a gap run open, a segment cut short with two rings in its set, a port
answering while the other owes writes, a fence with a change onto the port pending, a fence of a
port that holds only a draining ring, a fence after which the other ring keeps writing, and a
barrier completing with success over writes of both ports, with an error over a lost write while
another ring writes, and with an error over an error response.

==============  =============================================================  ============  ========
Model           Size                                                           States        Run time
==============  =============================================================  ============  ========
stream_msg.m    5 beats, segments of 2 beats, buffer of 2 beats, packets of     7,482,887     103 s
                1 or 2 beats, bursts of up to 2 beats, 2 bulk credits, 1
                barrier credit, 2 module barriers and the post-trigger stop
                (count 1), barrier queue of 2, 2 memory ports with 2 writes
                in flight each, 1 move, 1 timeout, 1 link break
write_pipe.m    8 beats, segments of 2 beats, buffer of 4 beats, bursts of up   252,194       57 s
                to 2 beats, formed-beat limit 2, per port 1 formed burst, 1
                burst in W and 1 awaiting its response, age limit 4 cycles,
                2 flushes, barrier queue of 2, 2 memory ports, 1 move
multicast.m     6 beats, segments of 2 beats, buffer of 2 beats, 1-beat data    1,072,480     22 s
                writes and gap records of any length, 2 memory ports with 2
                writes in flight each, a ring on port 0 or on both ports at
                the start, 2 ring-set changes, 1 barrier, descriptor queue
                of 4, one fault (an error response or a port fence)
==============  =============================================================  ============  ========

The figures are those of one run of ``make model`` on the committed text, on a build machine
shared with other jobs that kept it loaded well beyond its cores. Every model reports no error
and reaches every cover statement. In an earlier run of the same two release models on a lightly
loaded machine, stream_msg.m took 18 s and write_pipe.m 33 s, with the same state counts. Setting
``BARRIER_CLOSES_GAP`` to false in stream_msg.m reproduces B1 as a deadlock in about one second.

Each of the switches ``TAKE_OVER``, ``FAST_RING_WAITS``, ``GAP_SAME_SET`` and ``CANCEL_ON_FENCE``
in multicast.m, set to false, takes out the rule of B8, B9, B10 and B11 in that order, and the
model then fails in under a second. Without the read rule it fails the check that no ring writes
a beat of a segment that is then dropped, and without the gap rule the check that a ring writes
only beats that it owes. Without the cancel, the hand-over fails the check that no ring sits on a
fenced port, and with that check taken out of a copy the model deadlocks as in B11. Without the
take-over, the hand-over fails the check of one context per port, and with that check and the
credit check taken out of a copy, the flush of B8 completes with success over the failed write.

Narrow sequence numbers. With ``SEQ_NARROW`` set, write_pipe.m compares sequence numbers modulo
16, which covers the 8 beats of buffer and writes in flight of the model, and runs 11 beats with an
age limit of 12 cycles and no move. The model then fails in 13 cycles: a first flush completes at
once, memory port 0 stalls from the start, beat 0 is formed and holds the floor at 0, beats 1 to 3
fill the buffer, beats 4 to 8 are dropped with their segments, and a flush placed after beat 8
(covered count 9) completes two cycles after it arrives, because (0 - 9) mod 16 = 7 reads as
"floor not behind". The design therefore uses 64-bit sequence numbers. The matching test places
a flush after a stall long enough to drop more segments than the ring holds and checks that it
completes only after the stalled write is acknowledged.

What the models leave out: barriers from a register (placed like a link barrier between two
beats), the event and response classes, the processing reader, several streams on one port and
the calendars, ring addresses and wrap (every position is a sequence number), re-arming after a
stop, beat data (a beat is identified by its sequence number), error responses from memory, and
the containment sequence after the port clear. In stream_msg.m the bulk credit returns as its entry
is freed, and only the barrier class models the return path. write_pipe.m has no link protocol
break and no stop.

multicast.m leaves out the link and its credits (a beat is accepted and placed in its segment in
one step), stops, register barriers, more than one barrier, the processing reader, bursts of more
than one data beat, the read port and its oldest-first order, bandwidth and the calendars, slot
counts and every admission check but the refusal of a fenced port, the bring-up of a fenced port
(it stays fenced), re-arming, ring addresses and the trigger record, several streams, and a
response timeout other than the fence. It starts with a ring on port 0 alone or on both ports,
which covers the start with a ring on port 1 alone by symmetry. A run holds at most one fault,
so an error response and a fence never meet in one run. A version with two barriers, a barrier
queue of two and five descriptor entries reached 5,547,324 states with no error in 141 s and in
205 s on the loaded machine, too close to the five-minute limit to be kept in ``make model``.
