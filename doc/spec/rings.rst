Multicast to several rings
--------------------------

A stream can be written to up to four rings, at most one on each memory port. Each ring is a
circuit on its port: it takes one of the port's two contexts, counts against the port's 54 slots
and writes with the stream's circuit ID (``0x80 + s``), as the one ring of a single-ring stream
does. Every ring of a stream has the stream's slot count. The stream is stored once, in one
segment buffer with one set of sequence numbers, and its segments are dropped once, so every ring
holds the same beats and the same gap records at its own addresses.

An entry (``crn_circ_entry_t``) with ``ring_set`` set has the rings of ``ring_mask``, the ring on
port m with ``ring_base[m]`` and ``ring_size[m]``. An entry with ``ring_set`` clear has exactly one
bit of ``ring_mask`` set, with the ring's base and size in ``ring_base[m]`` and ``ring_size[m]`` of
that port m, and keeps every rule of `Stream path`_, where the ring settings wait for
the next arm and a move to another port carries the ring position over. The rest of this section
applies to entries with ``ring_set`` set. ``CFG`` bit 5 selects the mode (see `Registers`_).

Ring addressing
~~~~~~~~~~~~~~~

Each ring r has a base B, a size S and an origin O, a sequence number. The beat with sequence
number n is written in ring r at

  B + 64 * ((n - O) mod (S / 64))

so each ring wraps on its own segment boundaries. An arm takes B and S of every ring of the entry
in force and sets every O to the first beat accepted after it. A hand-over (see "Configuration
changes" under `Stream path`_) takes effect at the first beat h of the segment after it:

==========================================  =====================================================
Ring of port m at a hand-over               From beat h on
==========================================  =====================================================
in the old and the new entry, same base     written as before, O unchanged (a ring lost
and size                                    since counts as added)
in the old and the new entry, other base    B and S of the new entry, O = h
or size (re-based)
in the new entry only (added)               B and S of the new entry, O = h, the ring writes
                                            beats from h on
in the old entry only (removed)             writes no beat from h on. Its beats before h are
                                            still written, and its context retires afterwards
==========================================  =====================================================

A hand-over between an entry with ``ring_set`` clear and one with it set, in either direction,
counts every ring of the new entry as added, and the carrying over of the ring position of
`Stream path`_ applies only between two entries with ``ring_set`` clear. A hand-over of an idle or stopped stream changes the rings at once, and the
next arm sets every origin again.

A beat is written to the rings in force when its segment began, a gap record to the rings in
force when its run began. A segment or run therefore never spans two ring sets, and every
hand-over ends a run (finding M3 of "Design review").

Gap records
~~~~~~~~~~~

A run of dropped beats gives one gap record in every ring of its ring set, each at that ring's
address of the first dropped beat, with ``addr`` giving that address. The other fields are the same
in every ring. The rules of "Segments and gap records" under `Stream path`_ hold for each ring:
every ring of a segment's set holds either all of its beats or a gap record covering them, never
part of the segment (finding M1). A ring writes no beat of the segment still being received unless
the buffer's free space covers the rest of that segment, so a fast ring never writes beats of a
segment that is later cut short. For the same reason a ring does not issue the gap record of a
run that only the admission of the segment still being received has ended until that rule would
let it write the segment's beats: a segment cut short joins such a run (see "Segments and gap
records" under `Stream path`_), so the run is still open while the segment can be cut.

Reading the segment buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ring has its own reader. It shows its memory bridge the head of its own part of the
descriptor queue, the oldest segment or run whose set holds the ring and that the ring has not
issued in full, and it issues bursts from that head. A queued segment or run leaves the queue once
every live ring of its set has issued it. A segment or run queued while ``ring_set`` is clear is
shown only once it is the oldest in the queue, so a single-ring stream keeps the order of
`Stream path`_ across a change of memory port.

The segment buffer has one read port, one beat per cycle in all. Every ring reads the beats it has
issued, in issue order, into a staging buffer of four beats from which its bridge takes them. The
rules of the read port are:

#. A ring wants a read while it has an issued beat not yet read and its staging buffer, counting
   the beat read in the last cycle and less the beat its bridge takes in this cycle, holds fewer
   than four beats. A ring whose bridge cannot take a beat therefore takes no read cycle once its
   staging buffer is full.
#. Among the rings that want a read, the read goes to the one whose next beat is the oldest, that
   is the furthest behind the write position in the buffer (finding M4).
#. Rings at the same position are served in round-robin order by port, starting with the port
   after the one served last.
#. The processing copy reads only in a cycle that no ring takes.

A live ring holds the buffer from its read position on while it has issued beats not yet read or
segments and runs still queued for it. The occupancy is the largest distance of such a position
behind the write position, and the buffer is full at an occupancy of 256 beats, which is the rule
of "Segments and gap records" under `Stream path`_ with the slowest live ring in place of the one
memory reader. After a stall of one ring's memory port the other rings keep writing, and the
stalled ring catches up at up to the rate its memory port and the read cycles left over allow.

A ring issues a beat of the segment still being received only while

  256 - occupancy >= 64 - b

where b is the number of that segment's beats stored so far (finding M1). The writer's next beats
lower both sides alike and reads raise only the left side, so a segment of which any ring has
issued a beat is never cut short. While the rule holds a ring back, its descriptor of the segment
shows an end equal to its start.

Issue floor
~~~~~~~~~~~

``issued_seq_o`` of ``crn_acq_in`` is the stream's issue floor. In each cycle it gives the value
for the queue as it stands at the start of the cycle:

* the accepted count when no segment or run is queued;
* else, for the oldest queued segment or run, its first sequence number plus the fewest of its
  beats that a live ring of its set still issuing it has issued, a run counting as none;
* or that segment's or run's end when every live ring of its set has issued it.

Every beat below the floor has been issued on every live ring whose set holds it. The oldest
segment or run leaves the queue in the cycle its last ring issues it, and at most one leaves per
cycle, so after a lost ring the floor can take up to 17 cycles to pass the segments and runs that
only the lost ring still owed. For a stream with one ring the floor is the issued count of release
1.0 in every cycle.

Admission of rings
~~~~~~~~~~~~~~~~~~

Admission (see `Admission`_) checks every ring of the entry on its own port, counting each ring
as one circuit of the stream there, and checks the read budget of the stream: the slot count
times the number of rings, plus the slot count when the entry has a processing copy, must be at
most ``port_max_slots`` (54 slots of a 64-slot calendar period), which leaves 10 read cycles in 64
for catch-up. A stream of 27 slots can therefore have two rings, or one ring and a processing
copy, and a stream of 13 slots four rings.

A ring added on a port where a removed ring of the same stream still retires takes over that
context as a change on the same port, counted once with the larger slot count (finding M2). A
stream never holds two contexts of one port, and its writes on a port share one ID.

Lost rings
~~~~~~~~~~

When memory port m is fenced while stream s has a ring or a retiring context there, the ring is
lost, and the other rings of the stream go on without losing a beat to it. The stream takes the loss
from the circuit table's pulse (``ring_lost_i[m]``), which comes in the cycle after the fence rises.
From the cycle of the pulse the ring holds no buffer entry, and from the cycle after it the ring
shows no descriptor and holds no queued segment or run. For the bursts in flight, bridge m issues a
circuit burst to the stream at the latest in the cycle of the pulse, from a grant taken in the first
fence cycle, and drops without an issue a grant that it takes later of a burst still on offer
(Memory manager ports, Fence and clear). The bursts issued up to and including the cycle of the
pulse are still sent on the ring's write data channel, in order and with their ``wdat_last``,
because the fenced bridge takes and drops them before it reports quiet, but their data is undefined,
because the buffer entries may already hold newer beats. A stream with ``ring_set`` clear loses its
ring in the same way. The circuit table removes m from the stream's entry in force and drops every
pending change of any stream that places a ring on m, which is reported in ``COMMIT_STATUS`` with
``RejPortDown`` (finding M5). Until the port is brought up, a commit with a ring on it is rejected
with ``RejPortDown``. After bring-up the ring can be committed again and is then an added ring.

``RING_STATUS[7:4]`` shows the rings lost since the arm, or since reset before the first arm. The last address of a lost ring
(``RINGm_LAST``) is the ring address of the last beat that the memory acknowledged on that ring
before the fence, or 0 when none was acknowledged since the arm. It is found from the ring's
acknowledge state at the pulse (``ring_ack_i[m]``): with writes pending, the beat before the oldest
unacknowledged one, else the beat before the ring's next issue, at its address from the ring's
origin. A ring whose first unacknowledged beat is at or before its origin reports 0, which includes
a ring re-based after the arm whose writes of the old base were not all acknowledged. The lost rings
are worked out one at a time, the lowest port first, in about 60 cycles each, and the record becomes
final only after the last of them. A stream with ``ring_set`` clear keeps the rule of release 1.0
given in `Containment sequence`_ instead: every loss since the arm, of its ring or of a retiring
one, gives a position (the ring's oldest unacknowledged beat, or the issue floor when none is
pending), and ``LAST_ADDR`` is the address in the ring in force of the beat before the lowest of
them. Every stop or flush that covers a write that the lost ring had
not had acknowledged completes with an error, on every stream whose ring was lost there. These are
the ring's writes outstanding at the loss and, while the ring still owes beats, every beat from
the first one that it had not yet formed into a burst. A ring in force owes beats until it is
removed, and a removed ring that still retires owes them while it holds a descriptor that it has
not issued. A removed ring lost with no write outstanding and no descriptor left fails no barrier.
A barrier that covers only beats that the lost ring had formed and had acknowledged completes with
success, also while another ring of the stream lags behind it (see "Stop and flush barriers"). A
stream whose last ring is lost places its containment stop and is torn down as in `Containment
sequence`_.
The containment of the stream's acquisition port tears down every ring.

Barriers
~~~~~~~~

A stop or flush covers every ring. It completes when every ring that holds covered writes, on
every memory port, has had those writes and gap records acknowledged, including a removed ring
that still retires. It completes with an error when any covered write on any ring got SLVERR or
DECERR or was lost with a failed memory port.

Trigger record of every ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======================  ===========================================================================
Field                    Value
=======================  ===========================================================================
``RINGm_TRIG``           address of the trigger beat in the ring of port m, when that ring was in
                         force for the trigger beat's segment (``RING_STATUS`` bit 8 + m), else 0
``RINGm_LAST``           address in the ring of port m of the last beat accepted before the stop
                         that entered Stopping, among the beats written to that ring. For a lost
                         ring, the last acknowledged address as above. 0 when neither exists
``RING_STATUS[15:12]``   the rings in force for the segment of the last accepted beat, lost rings
                         included
=======================  ===========================================================================

A ring lost during the acquisition counts here as in force until the next hand-over or arm, so
that ``RING_STATUS[15:12]`` and ``LAST_ADDR`` of a stream whose one ring was lost show that ring.
A lost ring that a hand-over adds again is a live ring from then on, and its ``RINGm_LAST`` is
that of the beats written to it after the hand-over once there are any.

Every field is cleared by the arm, like the rest of the record, and the record becomes final when
the stop that entered Stopping completes. For a stream with ``ring_set`` clear, ``RING_STATUS`` and
the registers of the ring of port m give its one ring by the same rules, with m the port in force
for the beat in question, so ``TRIG_ADDR`` and ``LAST_ADDR`` read as in release 1.0.
