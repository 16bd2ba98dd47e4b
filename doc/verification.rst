Careen-SW top-level verification
================================

The top-level testbench drives ``crn_switch`` through its ports only, with a model of every device
that the switch connects: eight acquisition modules, four memory controllers, the host and two
processing engines on AXI4, the register manager on AXI4-Lite and the trigger source. A
transaction-level reference model written in C and called over DPI-C predicts what the switch
must write to memory and what it must deliver, and a scoreboard compares the two. The testbench
and the model are written from "Careen-SW interface specification" alone. Expected values never
come from the design.

One test runs per simulation. It is selected with ``+test=NAME``, and the simulator's seed option
seeds every random choice of the testbench and the model. The process that runs the test is seeded
from that seed and the test's name alone, so a test or a monitor added to the testbench leaves the
random sequence of every other test as it was. A cycle watchdog (``+max_cycles=N`` overrides each
test's own limit) ends a run that hangs. A run ends with the line ``TEST PASSED <name> seed=<n>``
only when every check passed, at least one check ran and the scoreboard is empty. Otherwise it ends
with ``$fatal``. The tests of ``dv/top/tests.list`` run under ``make test``, some of them a second
time from a random initial state of the design.

Testbench
---------

The models are plain modules that call the cycle method of a class once per clock. The classes
hold the knobs and the state that the tests set and read.

=========================  =====  ========================================================================
Model                      Count  Behaviour
=========================  =====  ========================================================================
acquisition module         8      Bulk packets of 1 to 64 beats at a programmed rate up to 96 Gb/s
                                  (5 beats every 12 cycles), optionally sent whole at link rate.
                                  Control flits of every class at any beat boundary, or at a chosen
                                  position in the packet. Credits kept per lane and class, with a
                                  check that the switch never returns more than it advertised.
                                  Receive queue of 4 messages on the control link with credits
                                  returned after reset and per freed entry. Register file of 1024
                                  words answered after a programmable module time. Numbers the
                                  trigger words it takes from its last reset, gives the model the
                                  event of each, and marks the next beat with the trigger number
                                  modulo 16.
                                  Sends events and flushes at its token-bucket cap, or single
                                  barrier messages, when asked. Fault knobs for flits without credit,
                                  every malformed-flit rule and a register request never answered. A flit that breaks the link
                                  marks the break, and the module no longer reports the flits that
                                  the fence drops to the model. On its bit of ``port_rst_no`` the
                                  module drops its state, and after the reset it waits for the
                                  credits and expects ``OpPortUp`` from node 12. Events it sent
                                  before such a reset may be missing at the host.
memory controller          4      AXI4 subordinate over a sparse byte memory. Random latency, write
                                  responses reordered across IDs, read data interleaved across IDs,
                                  random ready, refresh-like stalls and stall windows of any length.
                                  Fault knobs for a write response that never comes, a memory that
                                  stops answering, a read beat or write response of an unknown ID
                                  (even in a stall), a wrong RLAST and extra read latency. Checks the
                                  AXI4 rules of the manager side and the memory burst format of the
                                  specification. On its bit of ``port_rst_no`` it forgets every burst
                                  and fault and keeps its contents. Pages chosen by a test are
                                  answered with SLVERR or DECERR and not written.
AXI4 manager               3      Host, pe0 and pe1. Random INCR, WRAP and FIXED bursts of every size,
                                  aligned and unaligned, with random strobes, IDs and ready. A burst
                                  that overlaps one in flight waits, except writes of the same ID,
                                  whose order the switch must keep. Every read byte is checked.
                                  Bursts that break an AXI4 rule at their address handshake, and a
                                  hold that offers a burst in a chosen cycle. In containment mode
                                  every response is recorded and checked against the containment
                                  model once the break cycles are known, and a write that does not
                                  end with OKAY leaves its lines unknown. The engines reset on their
                                  bits of ``port_rst_no``.
register manager           1      AXI4-Lite accesses one at a time, or several outstanding on each
                                  channel with the responses taken in order per channel, with
                                  offsets taken from the software header through the C side, so the
                                  header is tested. An access can be held back until an older one
                                  has started, which the manager sees when the older one's channel
                                  is ready again.
trigger source             1      Timestamped trigger events, single, in runs or in chosen cycles.
processing engine          2      Receive queues of 16 entries per lane, whose credits are advertised
                                  after reset and returned per freed entry after a random delay.
                                  Knobs free bulk entries at a fraction of the link rate, stall the
                                  engine, or withhold the credits of either lane. Checks every flit
                                  against a held credit, the sideband rules of bulk, abort and control
                                  flits, and that packets of different streams never interleave.
                                  Records every beat and control message with its cycle and its
                                  position inside the packet it interrupts. Its
                                  link state is reset by its ``port_rst_no`` bit, after which it
                                  advertises its credits again.
cover monitor              1      Cover groups over the switch's ports.
statistics monitor         1      Counts the events of every statistics counter at the switch's
                                  ports and keeps the counters, periods and captures that the
                                  switch must show (see `Statistics`_).
=========================  =====  ========================================================================

Every bulk beat describes itself: its first word is the module's send number, the second holds a
tag, the stream number and a hash, and the rest is derived from the hash. A beat written in the
wrong place is reported by stream and send number.

Reference model and scoreboard
------------------------------

The model follows each stream through the stream states of the specification from the flits the
modules send, in link order, and from the register controls. It numbers the accepted beats,
records the ring address of each, places every barrier with its covered count, and keeps the
trigger record. The timestamp of a trigger beat is the event of the trigger word that its module
took under the beat's trigger number, counted on the module's control link from its last reset.
The memory models report every write beat. A write with a circuit ID is compared
with the model's next beat of that stream: port, ring address and all 512 data bits. A gap record
in its place is checked instead and accepted only when it is consistent:

* its first sequence number is the next beat to be written, and its address field and its write
  address are the ring address of that beat,
* it starts a segment, or continues a dropped segment after a barrier,
* it ends at a segment boundary, at a barrier or at the end of a stopped stream,
* no data beat of a segment follows a gap record inside that segment,
* the tests whose stall profile allows no loss accept no gap record at all.

A record can arrive before the beat after its run, while the link is paused on a segment
boundary. It then ends there only at a barrier, at the stop, or where a change committed or a ring
lost while the stream ran is handed over: the first boundary after it, or the next one for a
commit less than 32 beats before the first.

Which segments are dropped depends on timing, so the model takes the drops from the gap records
and checks them as above. A stream moved to another memory port is followed in the same way: its
first write on the new port must start a segment accepted after the commit, and from that beat on
the new port holds the stream's writes. The writes and write responses of each port are checked
in order. Every write response of a circuit acknowledges the beats that its burst covered. A
response with SLVERR or DECERR also marks the stream at the first beat of its burst, and the model
then expects the error bit on every completion whose covered count is above the lowest mark since
the stream was armed, and on no other.

A stream with several rings is followed ring by ring. Each accepted beat holds the ring set in
force when its segment began, and each ring of the set has its own base, size and origin, so the
beat's address differs from ring to ring. The writes of memory port m are compared with the next
beat that ring m owes, and every ring of a beat's set must write it or a gap record that covers it,
once and in order. A gap record must appear in every ring of its run's set, at that ring's address
of the first dropped beat, with the same first beat and length, and the stream's gap counts take
each record once. A change of the ring set is placed as a move is: an added ring, or a ring with a
new base or size, places the hand-over with its first write, which must start a segment accepted
after the commit. From that beat on the beats take the new set, and a ring that the change took
them from, or moved to another address, must not have written them. A change that only removes
rings is placed at the first segment start after the commit, or one segment later when the commit
came less than 32 beats before that start and a removed ring writes the next segment. A gap record
that spans a hand-over is an error, whichever ring shows it. When a newer commit or an arm arrives
before any ring placed a change, the change is taken at the first segment start after its commit.

A ring lost with its memory port owes no write from the fence on. The tests tell the model at the
fence, and from then the beats that the ring had not written are no longer required there, the
writes of bursts begun before the fence are still compared in order, and the first beat the ring
had not had acknowledged marks the stream like an error response, so every barrier that covers it
must complete with an error. The lost ring stays in the ring set of the beats accepted until the
stream takes the entry that containment hands it, at the next segment boundary or at once while the
stream is idle or stopped, and ``RING_STATUS[3:0]`` shows it until then. The trigger record of every
ring, ``RING_STATUS`` and the legacy ``TRIG_ADDR`` and ``LAST_ADDR`` are predicted from the ring sets
of the trigger beat and of the last accepted beat, so a trigger beat or a last beat in the segment
of the loss names the lost ring. The last address of a lost ring is checked against the acknowledgements of its port
in the two cycles before the fence, as for a stream torn down with its memory port.

The invariants below are checked in every test.

=====================================================  ==============================================
Invariant                                              Check
=====================================================  ==============================================
Every accepted bulk beat written exactly once at its   Each circuit write beat is compared in order, and
ring address, in order, or covered by a gap record     at the end every accepted beat is written or
                                                       covered and acknowledged.
Control messages never lost or duplicated, in order    Register requests and responses are matched one
per source                                             for one, host events are read back and matched
                                                       in order per module, completions are matched to
                                                       their barriers.
Credits conserved per lane                             A credit returned beyond the advertised count, a
                                                       message sent to a module without a credit, a
                                                       flit sent to an engine without a credit, and a
                                                       lane not back at its full count at the end fail.
A flush never completes ahead of an unacknowledged      At every stop and flush completion every covered
write                                                  beat, on whichever port, must be acknowledged.
=====================================================  ==============================================

The processing copy of a stream is followed by a second part of the model from the flits that
each engine receives, against the stream's accepted beats. A bulk flit must carry a beat of its
sideband's stream, uncorrupted and accepted after the copy began. The model holds the packet open
until its last flit, and only then counts its beats as delivered, so the beats of a packet that
ends with an abort flit are undelivered. It checks:

* a packet begins at a multiple of 16 beats from its segment's start, holds consecutive beats of
  one segment, at most 16, and is shorter only when it ends a segment cut off by a stop,
* delivered beats of a stream rise in sequence order, each once,
* a packet that skips undelivered beats comes after a gap event whose payload is the first of
  them, and no packet holds a beat at or after a gap event already received,
* gap events of a stream rise, name a beat that is accepted and not delivered, carry tag 0, and
  arrive while no packet of the stream is open,
* the beats of an aborted packet are covered by a gap event sent after the packet began,
* at the end, the undelivered tail of the copy is covered by a gap event, and no beat that
  reached the engine, delivered or aborted, lies in a segment covered by a gap record in memory.

Which beats go undelivered depends on timing, so the model takes the runs from the gap events and
checks them as above. A copy moved to the other engine or disabled is followed in epochs: the new
engine's first flit or gap event must name a segment start at or after the commit, the old engine
may still send the segments begun before the hand-over and no later beat, and each engine's part
is checked as a copy of its own. Every top-level test ends with these checks for every copy. Module events to an engine are matched in order per module with what each
module sent on that class. When an engine is contained, the test tells the model at its fence, and
the copies to it are torn down. A packet open at the fence ends without a flit, the beats not
delivered are lost without a gap event, and a later flit or gap event of the stream on that engine
is an error until software commits the copy again. Where a test expects a copy to be whole, it also requires no gap
event and no undelivered beat.

Containment model
~~~~~~~~~~~~~~~~~

A third part of the model (``dv/model/crn_model_contain.c``) follows the containment sequence of
"Containment sequence" in "Errors and containment". The tests tell it every break they cause, with
the cycle of the offending transfer, or, for a timeout, the window in which the specification puts
it. The logged time of a timeout is checked against that window and then places the break. From the
breaks the model derives the fence of each port (from the second cycle after the break), and it
checks every clear that the switch shows on ``port_clear`` and ``port_rst_no``: that it serves a
break, starts after the fence, lasts the containment reset length, overlaps no other clear, and
takes the waiting ports in turn after the port served last. A port can be contained several times
in a test. A requester burst is then checked against the first sequence of its port, or of a
memory port it used, whose fence came before the burst ended and whose clear ended after the
burst was accepted. A port disabled through
``PORT_ENABLE`` has no break and no entry, and its clear must last until the sequencer takes it
again after its enable rose, and the reset length more.

======================================  ==========================================================
Prediction                              Rule
======================================  ==========================================================
response of a requester burst           SLVERR when the burst was open at the fence of its
                                        subordinate or of its memory port. On a failed memory port
                                        a read beat that the memory handed over before the fence
                                        ends with OKAY and its data. A burst taken while its port
                                        was fenced may end either way, and one taken after the
                                        clear ends with OKAY.
a burst taken by a fenced subordinate   an error
stream of a contained acquisition       stopped by the containment barrier after the last beat
port                                    before the fence. Every accepted beat is written or covered
                                        by a gap record, and its barriers complete with an error.
stream on a failed memory port          torn down, stopped with an error. ``LAST_ADDR`` is the ring
                                        address of the last beat the port acknowledged before its
                                        fence, or 0.
error log                               one entry per break, with cause, port, detail and time,
                                        also for a break on a port already fenced, which starts
                                        nothing more
======================================  ==========================================================

A monitor checks in every cycle of a fence or clear that the port is quiet: no credit pulse and no
control word on an acquisition port, no address ready and no flit on a host or engine port, which
may still take the W beats of its open writes and end its open bursts in the fence but shows no
ready and no response in the clear, and on a memory port no new request in the fence, where a
request already shown may wait for its handshake and the W beats of bursts begun or owed are
finished, and no request at all in the clear, with RREADY and BREADY high in the fence and low in
the clear. A W beat without strobes writes nothing and is not compared with the model. It also checks that each reset output equals the clear of its port in every cycle, and that
a host or engine subordinate shows no ready in the first cycle after its clear.

Requester reads are checked byte by byte against a reference of the global address space, updated
by each write when its response returns, with the address map of the specification
(``local = {global[39:14], global[11:0]}``, port ``global[13:12]``). Ring lines hold what the model
predicted for them. Lines of dropped segments are not checked on readback, and the readback
reports how many it skipped.

Module register accesses
~~~~~~~~~~~~~~~~~~~~~~~~

A fourth part of the model (``dv/model/crn_model_host.c``) predicts the outcome of module register
accesses that are outstanding together, from "Module register access" in "Control network". The
tests register each access in the order in which it starts. Accesses on one channel start in the
order of their address handshakes, and an access to a register that has an access of the other
kind outstanding is held back until that one has started.

===========================================  ===============================================================
Case                                         Prediction
===========================================  ===============================================================
access ended by its response                 OKAY. A read returns the value of the last write to its register
                                             that started before it, or the module's value when none did
access whose response the module drops       SLVERR with data 0, the timeout logged in its window and the
                                             module contained
access to a module that is fenced before     SLVERR with data 0, sent or not
its response, or that starts in the fence
access that may end either way               its response, or SLVERR with data 0
write that did not end with its response     may or may not have reached the module, so a later read of its
                                             register may return either value
===========================================  ===============================================================

At the end every request that each module received is matched, in arrival order, with the accesses
to that module. A request may not overtake an access of its own channel, or an access of the other
channel to the same register, that ended with its response. Every access that ended with its
response must have reached its module. The manager takes the responses of a channel in the order
of its handshakes, so a response out of order shows as a wrong response or wrong data.

Statistics
----------

The statistics monitor watches the switch's ports and counts, for each of the 205 statistics
registers, the events that the tables of the specification define, each in its counting cycle. It
sees a snapshot in the cycle S in which the write's ``BVALID`` is first high, captures the counts of
the selected groups with counting cycles before S, and clears them when bit 8 is strobed and set.
The tests read the registers of the captured groups, and mostly all 205, right after each snapshot
and compare them with the capture. Registers of groups that were not selected must read what they
read before.

Where the event is seen at a port, the count is predicted exactly in every period. Where the event
happens inside the switch, the monitor keeps a lower and an upper bound from what the ports show,
and the value read for a period must lie between them. At the end of a test, with every queue
empty, the sum of the periods must equal the total that the specification gives.

=====================================  ==========  ===============================================================
Counters                               Check       Prediction
=====================================  ==========  ===============================================================
acquisition ``BULK_BEATS``,            exact       The credit counts and rules of "Checks" are applied to every
``PACKETS``, ``CTL_*``,                            flit and credit pulse at the link, counted in cycle t+2.
``PREEMPTIONS``, ``NO_CREDIT``                     ``CTL_RESP`` takes the response FIFO to have room, which holds
                                                   because the modules answer only requests. A break in cycle t
                                                   fences the port from cycle t+2, and its flits are not counted
                                                   until the port's reset output rises again.
acquisition ``SEG_DROPS``,             bound       Counted at the stream stage. The lower bound counts the gap
``GAP_RECORDS``, ``GAP_BEATS``                     records written to memory before S, the upper bound the dropped
                                                   beats, records and segments of all gap records whose beats
                                                   arrived on the link before S. The sums must equal
                                                   ``GAP_COUNT``, ``DROP_COUNT`` and the segments that the records
                                                   cover.
every memory port counter              exact       Handshakes at the port. The owner of a tag is known from the
                                                   address, because each requester uses its own region.
requester counters but ``TAG_WAIT``    exact       Handshakes at the subordinate, bridge answers included.
``TAG_WAIT``                           bound       ``tag_req_o`` and ``tag_gnt_i`` are internal. A cycle can count
                                                   only while a memory burst of an accepted burst, cut as the
                                                   specification gives, has not yet appeared at memory. For pe1 in
                                                   the tag phase a cycle must count while all 64 tags are held by
                                                   bursts in flight at the memory, none of them pe1's, and a read
                                                   of pe1 accepted 16 or more cycles before waits.
processing counters                    exact       Flits on ``pe_valid_o``, counted in the cycle of the flit. At the
                                                   end of the stats test ``BEATS``, ``ABORTS`` and ``GAP_EVENTS``
                                                   must also equal what the engine model took, and ``EVENTS`` the
                                                   engine events taken on the acquisition links.
``MESSAGES``                           bound       The take from a class FIFO is internal. A module's count lies
                                                   between its paced credits returned (less those of malformed
                                                   flits) plus its answered register accesses, and its ``CTL_*``
                                                   counts. The host's lies between the requests seen on the
                                                   control links and the window accesses, the ordering unit's
                                                   between the completions seen and the barriers sent, and the
                                                   containment unit's is the notices seen. At the end the sums
                                                   must equal the ``CTL_*`` totals, the requests, the completions
                                                   and the notices.
module ``HOLD``                        bound       ``pace_req_o`` and the bucket are internal. A cycle can count
                                                   only if a paced credit is outstanding and no paced credit pulse
                                                   follows, since a token would have been granted. It must count
                                                   if a host event credit is owed, its flit 42 or more cycles old
                                                   while the host event store had room, and no pulse follows.
host ``HOLD``                          bound       A cycle can count from the address handshake of a window access
                                                   to 3 cycles before its request is on the control link, and must
                                                   count from 3 cycles after the handshake to 8 cycles before.
ordering and containment ``HOLD``      exact       Always 0.
``CONTAINED``                          exact or    An acquisition port's sequence is counted when its fence rises,
                                       bound       in cycle t+2 for a break in cycle t that the monitor finds on
                                                   the link itself, so it is predicted exactly. The breaks of the
                                                   other ports are not followed, and their counts are bounded by
                                                   the port resets seen. The sums must equal the port resets.
=====================================  ==========  ===============================================================

After a port's clear its ``NO_CREDIT`` counts the bulk credits as after the global reset, from the
credits that the port advertises again, and the cycles of the clear count, because the port then
holds no credit. A contained port's ``MESSAGES`` may fall short of its ``CTL_*`` counts by the
messages that its clear dropped, at most the 18 entries of its class FIFOs. An event to an engine
is counted in ``MESSAGES`` when the network takes it, and up to three per engine may then wait
between the class FIFO and the link (the network's output register and the two messages that the
link holds). Before the final snapshot of the stats test the engines therefore return every credit
and the test waits until each engine has taken every event sent to it and its link is idle. The
final sums of ``MESSAGES`` must then equal the ``CTL_*`` totals exactly, and every engine event taken
on an acquisition link must have appeared on its processing link. Error counts are checked at saturation (``0xffff``) for
``READ_ERRORS`` and the requester ``ERRORS``. A count that wraps (2^32 events) or a cycle count that
saturates (2^32 cycles) is out of reach of a simulation and is not checked. The monitor also checks
the answer time of every read of a switch, stream or statistics register (2 and 3 cycles after the
address handshake).

Tests
-----

====================  ======================================================================  ================================
Test                  Stimulus and checks                                                     Covers
====================  ======================================================================  ================================
stream_one            One stream into its ring at 96 Gb/s, a trigger, the post-trigger stop,  build order step one, trigger
                      completion only after the memory acknowledged, the trigger record, the  record, register reset values
                      host readback of the ring and module register round trips.
regs                  Reset values, read-back of every RW register under its field mask,      register map and software header
                      byte strobes, read-only and write-only registers, unmapped addresses
                      (SLVERR), ``IRQ_STATUS`` and ``IRQ_ENABLE`` against ``irq_o``, and a
                      module window write with partial strobes (SLVERR, no request). The
                      per-port settings and every statistics register are read at their
                      reset values from the register table, through the offsets of the
                      software header. The ``PORT_ENABLE`` patterns disable ports, which are
                      held and then brought back. Once every port is back in service, each
                      ``CONTAINED`` counter equals the number of clears of its port, and the
                      processing counters read 0 after a snapshot. ``STATS_SNAPSHOT`` reads
                      0 after a write, writes to the counters are ignored, and every other
                      word of the statistics block gets SLVERR. Each module's
                      ``BUCKET_ACQn`` is set to its own rate (16 to 58 cycles per token,
                      depth 1) while every module sends flushes, and its barrier credits
                      over 3,000 cycles must match its own rate within 2.
stream_eight          All eight streams at 96 Gb/s, two circuits of 27 slots per memory       target: no lost beat at 96 Gb/s;
                      port, the memory stall profile of the specification, host and           ring wrap on the trigger beat
                      processing traffic saturating every port, events at their cap. No gap
                      record is accepted. Each trigger beat falls on the ring's last
                      address.
stream_eight_flush    The stream target. The same streams, with the host and both engines     target: no lost beat at 96 Gb/s
                      keeping 32 reads and 32 writes outstanding over every port, every       with saturating arbitrated
                      module sending flushes and events to the host and to both engines at    traffic, control at its cap and
                      its token-bucket cap, and the host keeping six module register          1 us stalls
                      accesses outstanding, each checked by the model. Each memory port must
                      move at least 0.95 read and write beats per unstalled cycle, and each
                      module must send its flushes and events at no less than 0.95 of one
                      per 20 cycles. The host's requests that reach the modules over the
                      measured window must number at least the tokens its bucket adds in
                      the window less one, and at most those tokens plus the bucket depth
                      and one, and their rate is printed. Every written beat is
                      checked by the model, every flush must complete without error, every
                      event sent to an engine must reach it in order per module, and the
                      module backlog stays under 64 beats. Prints the beats checked, the
                      stalls applied, the flushes completed and the events delivered to each
                      engine.
stall_phase           One circuit per memory port. Stalls of 450 and 585 cycles started at    R1
                      every fourth beat of a segment (seed 1) or at every beat (seed 2,
                      ``+phase_step=1``), and a 450-cycle stall followed by a refresh-like
                      stall. A gap record is an error, and checking goes on behind it.
long_stall            A stall longer than the buffer absorbs. Gap records checked for         gap records
                      consistency, counters and readback, and a second stream on another
                      port unaffected.
stall_phase_pair      Two circuits of 27 slots at 96 Gb/s on every memory port, stream s on   1.3 us stall with two circuits
                      port s mod 4, and no requester traffic. Stalls of every channel of a    on a port
                      port for 450 and 585 cycles, started at every beat of a segment of the
                      port's first stream and spread over the four ports (seed 1 at the even
                      beats, seed 2 at the odd ones with ``+phase_first=1``, seed 6 at the
                      even ones). A port stalls again once five times the stall has passed
                      since its end and both its streams are back within 24 beats. A gap
                      record is an error, and ``GAP_COUNT`` and ``DROP_COUNT`` must read 0
                      on every stream. Prints the peak backlog of every stall and the cycles
                      its port took to catch up.
stall_req             One circuit of 27 slots at 96 Gb/s on a memory port picked from the     1.3 us stall with saturating
                      seed, and the host and both engines each keeping four reads and four    requester traffic on the port,
                      writes of 16 beats queued to that port alone. 64 stalls of every        and the 1 us that the
                      channel of the port, one started at each beat of a segment, of 585      specification promises there
                      cycles (1.3 us), or of 450 cycles (1 us) with ``+stall_ns=1000``
                      (seed 1 at both lengths, seed 2 at 585 cycles). The walk of the stalls
                      is that of stall_phase_pair. The port must move at least 0.95 beats
                      per unstalled cycle, with reads counted at their address handshake
                      because their data still returns in a stall. A gap record is an
                      error, ``GAP_COUNT`` and ``DROP_COUNT`` must read 0, and the ring is
                      read back. Prints the peak backlog, the beats dropped and the cycles
                      taken to catch up of every stall.
stall_after_commit    One stream of 27 slots with a 64 KiB ring alone on a memory port,       1.3 us stall right after an arm
                      armed as soon as ``COMMIT_STATUS`` bit 0 reads 0, and a 585-cycle
                      stall of every channel of its port 1,500 to 1,650 cycles after the
                      arm. Eight rounds, two on each port and each with its own stream,
                      whose stalls start at points spread evenly over the 150 cycles. After
                      each round the stream is stopped, checked with ``GAP_COUNT`` and
                      ``DROP_COUNT`` at 0 and disabled.
stall_after_move      As stall_after_commit, in four rounds, with the stream armed 200        1.3 us stall right after a move
                      cycles after its commit was taken, moved to another memory port by a
                      commit of a new ``CFG[2:1]`` 2,000 cycles later, and the new port
                      stalled 1,500 to 1,650 cycles after the hand-over.
flush_lap             Flushes on an 8 KiB ring issued after stalls longer than one lap, from  R4
                      the link and from a register.
flush_backup          One stream at 96 Gb/s whose module sends flushes at its token-bucket    open barriers
                      cap through a 1 us stall. At the end of the stall exactly ten flushes
                      are open, the module has waited for barrier credits, the bulk link
                      kept its rate through the stall, and the module's backlog stayed
                      under 64 beats. After the stream is stopped and checked, it is armed
                      again and its flushes back up behind a stall with the bulk lane
                      quiet. One more flush sent without a credit is logged as a credit
                      overflow of the barrier class and contains the port, and the open
                      flushes and the containment stop complete with an error in
                      ``STREAM_DONE`` and send no message.
withheld_completions  Modules 0 and 1 send flushes at their cap on two ports while module 0   completion messages
                      withholds its control-link credits. Stream 1's flushes all complete
                      and stream 0 keeps its ordering slots full, then its completions
                      follow once the credits return.
no_bresp              The memory never answers one circuit's writes. The timeout is logged    R5
                      as the only entry, the pending stop does not complete as a success,
                      and the memory port is contained as in mem_errors. The stream is
                      Stopped with its record final and ``LAST_ADDR`` 0, as no write was
                      acknowledged.
preempt               Control flits of three classes at every beat position of packets of 1,  corner cases: a control flit
                      2, 3, 5, 16, 63 and 64 beats sent at link rate, a response inside a     preempting the last beat; a stop
                      packet, and a stop inside a packet in the middle of a segment.          while a segment is split
reconfig              Shadow changes of running streams: a new slot count and ring on a full  R3, R6; corner case: shadow
                      port (accepted, the ring taken at the next arm), commits rejected for   reconfiguration while a stream
                      a third circuit, a slot count of 28 and a ring not 4 KiB aligned, and   runs
                      a move of a running stream to another port while the old port stalls,
                      with flushes and a stop during the move. COMMIT_STATUS must show the
                      change pending when read right after the commit.
host_rand             Random bursts from the host and both engines at once, every burst       requester ordering rules, DECERR
                      type, size and alignment, random latency, reordering, interleaving and  above MEM_TOP
                      ready. Bursts above ``MEM_TOP``.
same_id_wr            Same-ID writes to one address against a memory that reorders writes,    R7
                      then a readback.
readout               A 128 KiB ring on one memory port read back by the host. The memory     R8
                      must see 32 read bursts outstanding, and the rate is printed.
tags                  Host and pe0 each hold 32 reads at a slow memory, then pe1 asks for a   R9
                      tag and must get one within three frees.
modreg                Module register reads and writes on every port, idle and under full     target: 24 cycles plus module
                      bulk load with every module sending events at its cap and pe0           time; R2
                      withholding credits. The switch's share of each access is checked.
                      Under the same load, 60 reads are measured with 3 to 6 accesses to
                      random modules queued behind each, started after it, and the host
                      event drain paused so that no switch register read waits ahead.
modreg_pipe           Module accesses outstanding together on both channels, each checked     accesses that meet on one
                      by the model: writes and reads of one register (two writes leave the    register or resource
                      second value), a slow and a fast module (responses in start order), a
                      switch register read behind a module read and a switch register write
                      behind a module write (the write takes effect at its start, a read of
                      it on the other channel returns first, its response waits), three
                      accesses to a module that is contained (SLVERR with data 0, the
                      oldest answered within two cycles of the fence) with one to another
                      module between them, one started in the fence, and a module that
                      drops the response of one of two outstanding accesses (the timeout
                      logged in its window, the port contained, the other access OKAY).
reg_barrier_merge     A sweep first sends a pair of ``CONTROL`` writes of one kind across     register barrier slot return
                      two module flushes sent back to back, at 24 offsets and for stops and
                      flushes in turn, and must merge at least one stop and one flush. The
                      module then sends flushes with a token every cycle while the host
                      writes ``CONTROL`` in pairs back to back (stop, flush, or both, then
                      mostly the same kind again). A pulse accepted with OKAY that leaves no
                      completion of its own was merged, and at least one merge must occur.
                      Afterwards a write asking for a stop and a flush together must be
                      taken twice, so both slots came back.
modreg_events_full    Every module sends host events until the host event store holds its     second design review S2
                      depth and every module's host events wait for credit. Reads and writes
                      of registers of every module then each take at most 24 switch cycles
                      plus module time, with no SLVERR and nothing logged. The store is then
                      drained, and every event sent is read back once, in order per module.
trigger               Runs of triggers, alone and under load. Every trigger word reaches      target: 8 cycles, same cycle at
                      every port exactly 8 cycles after the input, with the event as data.    every port
                      Trigger records with trigger numbers above 16.
errors                Credit overflow of the response and host event classes, every           containment
                      malformed-flit rule, each logged with cause, port, detail and the
                      cycle of the flit, raising ``irq_o[0]``, while a stream on another
                      port runs. After each break the port is reset exactly once, gets
                      ``OpPortUp`` and its credits again. A malformed response ends its
                      register access with SLVERR at the fence, without a timeout. The
                      contained port then carries a stream again, and after a packet of 65
                      beats the clear has closed the packet. A seventeenth credit from an
                      engine and two host bursts that break AXI4 rules are logged and
                      contain their ports too.
contain_stream        A malformed flit on a port whose stream has just sent its last beats,   containment of a running
                      with another stream running. Every beat the port accepted is written    stream
                      and acknowledged, the port is reset once and gets ``OpPortUp``,
                      ``STREAM_DONE`` shows a stop with an error, the stream is Stopped with
                      its record final, an arm is ignored while its entry is disabled, and
                      the other stream's writes and record are checked.
mem_errors            Write responses with an ID outside the switch's space and for a tag     memory port checks,
                      with no write, RLAST set on beat 0 and on beat 2 of a 4-beat read, and  containment of a memory port
                      RLAST clear on its last beat, each logged with cause, port, detail
                      (the memory ID) and the cycle of the response, and the beats after an
                      early RLAST as unknown ID. Each break contains the memory port. The
                      fence rises two cycles after the error and no request or W beat leaves
                      while it is high. ``port_rst_no`` falls once, for exactly
                      ``CONTAIN_RESET`` cycles (64, and 23 once) together with the clear,
                      and the memory model is reset with it. A host read and write held by
                      the memory at the break, and a read that arrives during the fence,
                      complete once with SLVERR. A read with an early RLAST gets the beats
                      up to it with the data from memory and SLVERR for the rest, and one
                      whose last beat lacks RLAST completes normally. A write and a read
                      then succeed on the port. Memory SLVERR on reads and writes is
                      forwarded, not logged and contains nothing. The memory model stores a
                      write that it answers with SLVERR, so the reference takes that write
                      too.
circuit_errors        One stream with flushes at the control cap. One circuit write gets      error responses to circuit
                      SLVERR, and after a new arm one gets DECERR. The model predicts the     writes
                      error bit of every completion message from the covered counts, and
                      the stop that ends each round must set the error bit of
                      ``STREAM_DONE`` with the trigger record final. A third round after
                      another arm has no failed completion.
mod_timeout           A module that never answers and one that answers late: SLVERR after     module timeout
                      ``MOD_TIMEOUT``, the timeout logged and the port contained, so the
                      late answer is lost with the module's reset. Accesses after the
                      containment succeed.
mod_old_tag           A module read held for 2^20 + 1,000 cycles with ``MOD_TIMEOUT`` 0,      module timeout age past the
                      which must stay open, then ``MOD_TIMEOUT`` written to 4096 on the       register's range
                      other channel. The tag's age counts from its open, so the read must
                      end with SLVERR two cycles after the write's response, with the
                      timeout logged in that cycle and the port contained as the model
                      predicts. A following read of the module succeeds.
reset_mid             Global reset in the middle of stream, requester, event and register     reset requirement
                      traffic, then a register read, a host read and a bulk beat in the
                      first cycle after reset, reset values, and a full stream.
dwrr                  Host, pe0 and pe1 saturating at weights 4:2:1 on the bandwidth that     target: 5% share, 2% isolation;
                      eight full-rate circuits leave, over 10,000-cycle windows, with and     R10, S5, S6
                      without refresh-like stalls. Streams 0 and 7 are copied to pe0,
                      streams 2 and 5 to pe1. Then, for three windows each, pe1 withholding
                      R ready, B ready and both, acquisition module 0 withholding control
                      credits, and pe1 withholding the flit credits of both lanes and of the
                      bulk lane only. In the flit-credit phases the memory rate of every
                      stream and the rate of the copies at pe0 must also change by under 2%
                      against the plain windows, and pe1 may receive at most 16 beats in a
                      phase.
dwrr_quantum          ``WEIGHTS`` at 1:1:2 and ``QUANTUM`` at 32 written and read back        register-set weights and
                      before the traffic starts, then the dwrr traffic for two windows,       quantum
                      each share checked against the new weights.
share_design          Host, pe0 and pe1 each keep 40 reads of 16 beats queued over the        target: 5% share; reads
                      pages of the four memory ports in turn, with random IDs 0 to 7, under   held back by their reorder
                      eight 96 Gb/s circuits, two of 27 slots on every port, with a memory    slots
                      latency of 40 to 120 cycles and responses reordered across IDs. The
                      share of each of six 10,000-cycle windows after 1,500 cycles of
                      traffic, counted at the memory AR handshakes, must be within 5% of
                      4:2:1, and every requester must have a read held back in more than
                      9,000 cycles of each window. Per window it prints how each scheduler
                      chose, the bursts charged, the ledger's credits and the cycles of tag
                      and slot waits. Seeds 3 and 9 (see `Known issues`_).
share_weights         The share_design load at weights 1:1:1, 8:1:1, 1:8:1, 1:1:8, 16:4:1     target: 5% share at other
                      and 16:4:1 with ``QUANTUM`` 4, written in turn during the traffic.      weights and quanta
                      Each setting gets 10,000 cycles to settle and then three 10,000-cycle
                      windows, in which each requester's share of the beats at the memory AR
                      handshakes must be within 5% of its weight over the sum of the
                      weights, and every requester must hold a read back in more than 9,000
                      cycles. ``+weights`` and ``+quantum`` select one setting, which a
                      third run does at 255:1:1. Prints every window's shares and errors,
                      the worst window of each setting and the longest wait of each
                      requester's reads from the tag grant to the memory AR. Three runs set
                      ``MEM_TIMEOUT`` to 1,048,575 cycles and a fourth keeps its reset
                      value. Two of the runs fail (see `Known issues`_).
mem_wait_skewed       The share_design load at the reset ``MEM_TIMEOUT`` (16,384 cycles) and  memory tag timers, a memory that
                      ``QUANTUM``, with ``WEIGHTS`` at 1:4:16 (seed 1) or 4:16:1 (seed 2)     answers in time is never
                      before the traffic, for 45,000 cycles. The error log is read whenever   contained
                      ``irq_o[0]`` rises and at least every 50 cycles, and must stay empty.
                      No port reset output may pulse, every read must end with OKAY and the
                      data of the reference, and every stream beat must be written and
                      acknowledged.
mem_wait_slow         Memory port 2 takes AW in 60% and W in 70% of cycles, stalls for 100    as above, with a memory slower
                      cycles every 3,600 and for 450 cycles every 9,000, and answers 17 to    than its circuits
                      176 cycles late. Stream 0 has a 64 KiB ring there and stream 1 a ring
                      there and one on port 3, both at 27 slots and 96 Gb/s, so the port
                      falls behind and gap records are allowed. The requesters send random
                      reads and writes of up to 16 beats while ``WEIGHTS`` is set to random
                      weights of 0 to 8 every 1,000 to 3,000 cycles. A flush of stream 0
                      4,000 cycles before the end of 26,000 cycles must complete with every
                      covered write acknowledged. Checks as in mem_wait_skewed.
mem_wait_unready      With ``MEM_TIMEOUT`` at 1,000, each memory port in turn holds AR, AW    memory tag timer of a memory
                      and W ready low while the host sends one read, then one write. The log  that takes no request
                      must hold cause 4, port 11+m and the ID offered on the port, no
                      earlier than L+1 cycles after the host's handshake and no later than
                      L+64 cycles after the first cycle of the offer. That bound holds
                      whether a tag is timed from its grant or from any later cycle up to
                      its offer. The port must be contained as in mem_errors, the burst ends
                      with SLVERR, and a host write and read on the port then complete with
                      OKAY.
dwrr_read_windows     Eight circuits of 27 slots at 96 Gb/s, two on every memory port, and    target: 5% share
                      host, pe0 and pe1 each keeping 40 reads of 16 beats queued over the
                      pages of the four ports in turn, with random IDs 0 to 7, at the reset
                      ``WEIGHTS`` and ``QUANTUM``. After 1,500 cycles, three 10,000-cycle
                      windows count the read beats of the address handshakes at the memory
                      ports. Each requester's part of a window's beats must be within 5% of
                      the share of its weight, and each requester must hold a read back in
                      over 9,000 cycles of every window. Prints every window's beats and
                      errors, and the errors against the beats that the circuits left.
stats                 Six streams at 96 Gb/s with control flits inside packets, bulk at link  statistics counters, snapshot
                      rate on an idle port, stream 0 copied to pe0 and stream 2 to pe1, pe0   and clear
                      freeing one entry in five cycles for 5,000 cycles so that its reader
                      abandons segments, a memory stall that drops segments while one stream
                      takes a change at every segment boundary, so its queue of segments and
                      runs fills and its link is held back, host and engine bursts with
                      memory SLVERR and DECERR pages and bursts above ``MEM_TOP``, module
                      events at slow bucket rates, module flushes, module register accesses
                      with a stretch of slow host bucket, then a tag phase in which pe1
                      waits for a tag. Both engines return every credit, and the final
                      snapshot waits until each has taken every event and copy sent to it.
                      Each engine must see bulk flits, packets and events, pe0 also abort
                      flits and gap events, and pe1 gap events. No port breaks a rule, so
                      nothing is contained. Snapshots every 800 to 2,000 cycles under load:
                      all groups with clear, some groups, no clear, the clear bit in an
                      unstrobed byte, no group strobed, two captures back to back, a clear
                      of no group and captures with a statistics read offered alongside at
                      every offset, each followed by a read of all 205 registers. Every
                      counter as in `Statistics`_, and every accepted burst became the
                      memory bursts of the specification.
stats_reset           Bulk, events and requester traffic, snapshots, then a global reset in   reset requirement for the
                      mid-traffic, a statistics read and a bulk beat in the first cycle       statistics
                      after it, every register at 0, and traffic and snapshots again,
                      counted from cycle 0 after the reset.
stats_saturate        The host reads SLVERR pages on memory ports 1 to 3 and both engines on  error count kind (E)
                      port 0 until the host ``ERRORS`` and that port's ``READ_ERRORS`` pass
                      65,536. Both must read ``0xffff`` while the other counts go on.
stats_contain         A stream and bulk on two idle ports, with host and engine traffic. A    containment counters,
                      flit inside a packet contains port 6, then port 7, then port 6 again:   ``CONTAIN_RESET``
                      a control flit of class 5, a bulk beat of class 1 and a host event
                      with a stop opcode, the last two on a credit. ``CONTAIN_RESET`` is 64
                      cycles, then 37, then 64, and the port's reset output must be low for
                      exactly that many cycles. The containment and acquisition groups are
                      captured during the fence and the clear, and every group after the
                      bring-up. Every counter as in `Statistics`_, exactly for the contained
                      ports' links up to the fence and from the bring-up, and ``CONTAINED``
                      adding up to the port resets seen.
pe_copy               Three streams at 96 Gb/s copied to the engines, two of them to pe0,     processing copy, S3
                      engines returning credits at once. Every accepted beat reaches its
                      engine once and in order in completed packets, with no abort and no
                      gap event, and the rings read back.
pe_full_rate          Eight streams at 96 Gb/s into memory with the stall profile of the      processing copies at full rate
                      specification, four of them copied, two to each engine, whose credits
                      come back 0 to 3 cycles after each flit. No gap record is accepted,
                      every copy must arrive whole, and each copy's rate at its engine is
                      printed and must be at least 99% of the stream's.
pe_slow               The copies of pe_full_rate without memory stalls. pe0 then frees one    target: 2% isolation for the
                      entry every four cycles with credits late by up to 40 cycles, and then  engines
                      stalls and withholds its credits. Memory rates of all eight streams
                      and the rates of both copies to pe1, over 8,000-cycle windows, must
                      change by under 2% against a window with both engines keeping up.
                      pe0's copies must show abandoned segments and stay consistent.
pe_preempt            Two copies to pe0 with every module sending pe0 events at its cap,      corner cases on the processing
                      until a control flit has been seen after each of beats 1 to 15 of a     link: a control flit before the
                      packet and directly before a last beat, the stream rates changing in    last beat, a stop while a segment
                      turn so that packets take every phase of the calendar. A stop from      is split by preemption; the
                      the module of one stream while its packets are preempted, off a         same on the inbound link of a
                      packet boundary. Then control flits at every beat position of inbound   copied stream
                      packets of 1 to 64 beats of the other stream, and a stop 12 beats
                      into a packet of its copy, 10 beats after an event in the same
                      segment. The other modules send pe0 events while pe0 holds back its
                      control credits, which it returns once the short packet has begun,
                      and pe0 drains one beat in four, so events wait at the link while the
                      short packet waits for credits across free calendar slots. Both
                      copies must arrive whole, each ending with a short packet, and a
                      control flit must fall inside a short packet.
pe_r2                 Four copies, every module sending events to the host, pe0 and pe1 at    R2 with the engines live
                      its cap, and pe0 stalled with its credits withheld. Module register
                      accesses take at most 24 switch cycles plus module time, a flush from
                      every module completes, host events are read back in order, pe1 keeps
                      taking events, and nothing is logged. pe0 then recovers and takes
                      every event in order. With ``+one_copy`` each engine carries one copy.
pe_s3                 Two copied streams on two memory ports. One port stalls three times     S3
                      for 900 to 2,600 cycles, each stall starting at another beat of a
                      segment, so segments are cut short and dropped while the engines keep
                      up. The engine must see no beat of a dropped segment, no stale or
                      skipped beat, and a gap event for every run of undelivered beats. The
                      copy of the other stream must be whole.
pe_babble             Four copies and all eight streams, then every module sending events to  control at its cap against the
                      the host and both engines at its cap. Memory rates of all streams and   processing copies
                      the rates of the copies must change by under 2%, and every copy must
                      be whole. With ``+one_copy`` each engine carries one copy.
pe_withhold           The same with pe0 withholding its credits for 3,000 cycles and every    processing copy best effort,
                      module sending 40 events to each engine. pe1 gets every beat of its     events to the engines
                      stream and no gap event, pe0 gets gap events and its delivered beats
                      in order, every event reaches its engine once and in order per
                      module, and the rings read back.
pe_reconfig           Two copies fill pe0, a third is refused (``RejPortCircuits``) and       processing admission and
                      accepted for pe1. A running copy is moved from pe0 to pe1 and then      hand-over
                      disabled through the registers. The copy must move and end at segment
                      boundaries, the two engines together get every beat up to its end
                      once and in order, and the other copy and the rings are untouched.
====================  ======================================================================  ================================

Each test runs twice in ``make test``: with its first seed in four states, and with its second
seed from a random two-state initial state of the switch (stall_phase then at every phase).

The containment tests run every stream at 96 Gb/s and every requester not broken at a steady load
of one 16-beat burst every 96 cycles, reads and writes in turn, so that a requester that is slowed
down moves fewer beats. Each one checks the whole sequence with the containment model and the
monitors above, the log entry of each break, the credits and ``OpPortUp`` after the clear, and every
beat, response and completion of the other ports.

=========================  ===================================================================  ============================
Test                       Stimulus and checks                                                  Covers
=========================  ===================================================================  ============================
contain_acq_overflow       A response with no request outstanding on a random acquisition       containment of each port
                           port in mid-traffic. Beats, responses and completions of every       kind; target: the others
                           other port checked, and the beats each other stream and requester    undisturbed, under 2%
                           moves in 20,000 cycles before the break and after the sequence
                           compared (under 2%). The port's stream stops after its last beat
                           before the fence with every beat written, and the module answers
                           again after its reset.
contain_acq_malformed      The same with a control flit of class 6, a module register read      as above
                           open at the break (SLVERR with data 0 in the first cycles of the
                           fence), one started in the fence, and a trigger in the fence that
                           reaches the other seven ports in 8 cycles and not this one.
contain_host_axi           A host read across 4 KiB: its open bursts end with SLVERR, bursts    as above
                           offered during the fence wait, the host works again after the
                           clear.
contain_pe0_axi            The same on pe0, whose reset must find no burst open.                as above
contain_mem_timeout        A memory port that stops answering: the timeout is logged in its     as above
                           window, requester bursts open on the port end with SLVERR, its two
                           streams are torn down with ``LAST_ADDR`` at the last acknowledged
                           beat.
contain_mod_timeout        A module that never answers a register read: SLVERR, the timeout     as above
                           logged, and the port contained with its stream.
contain_host_reads         The host holds four reads and a write at every memory port (pe0      corner case: containment
                           and pe1 too) when it breaks. Its bursts end with SLVERR, the         with reads outstanding on
                           memory's later answers reach no requester, the engines' bursts       all four memory ports
                           are correct, and the host reads every port again.
contain_pe0_reads          The same with pe0.                                                   as above
contain_mem_reads          All three requesters hold four reads and a write at every memory     corner case, the other way
                           port when one port gets a read beat of an unknown ID. Bursts on it
                           end with SLVERR, those on the others with their data, its streams
                           are torn down, and every requester reads the port again.
contain_reset_each         All fifteen ports contained one at a time in random order in         reset requirement, per port
                           mid-traffic (a malformed flit, a read or write across 4 KiB, an
                           unknown ID). In the first cycle after each clear: a module register
                           read and the first credit of an acquisition port, a read offered to
                           a host or engine subordinate (taken at the second edge), a host
                           read of the memory port.
contain_second_break       Breaks on an acquisition port, the host and a memory port a few      one port at a time, order
                           cycles apart, and a second break on the fenced acquisition port:
                           four entries, the clears in turn, and one clear only for the
                           fenced port.
contain_acq_after_mem      A memory port fails and its two streams are torn down, then the      a break after a teardown
                           acquisition port of one of them breaks, and must be contained as
                           any other.
contain_acq_with_mem       An acquisition port breaks a few cycles before the memory port of    two breaks on one stream
                           its stream: both contained, the stream stopped with the last
                           position the memory port acknowledged.
contain_port_enable        An acquisition port and pe1 disabled through ``PORT_ENABLE``: no     port enable
                           log entry, both held in their clear with their resets asserted
                           while the host's sequence runs, each cleared for the reset length
                           more once enabled, in turn, and working again.
contain_barrier_wait       A flush waiting behind a memory stall when its acquisition link      a break while a barrier
                           breaks (flush and stop end with an error), then a flush waiting on   waits
                           a stalled memory port when that port breaks.
contain_pe_copy            An engine breaks an AXI4 rule while two streams are copied to it     engine containment with a
                           and one of its packets is on the link. Its link sends no flit in     live copy
                           the fence and no abort flit, its copies are torn down without gap
                           events, a commit of a copy to it in the fence is refused with
                           ``RejBusy``, it gets one ``OpPortUp`` after its clear, no copy
                           reaches it after the bring-up until one is committed again, and
                           that copy then arrives. The other engine's copies arrive whole.
contain_acq_copy           The acquisition port of a copied stream breaks while a packet of     gap events and abort flits
                           the stream is on its engine's link. The packet ends with an abort    of a contained stream
                           flit, the tail of the copy is covered by a gap event, and the other
                           copies arrive whole.
contain_repeat             The host is contained twice, an acquisition port twice with its      repeated containment
                           stream committed and armed again in between, and a second
                           acquisition port breaks during the first one's second sequence and
                           is cleared after it. Each port gets one clear and one ``OpPortUp``
                           per break.
trigger_clear              Acquisition port 6 sends a control flit of class 6 with              trigger numbering across a
                           ``CONTAIN_RESET`` at 600, while triggers come at random intervals    clear
                           of 1 to 40 cycles and one reaches the ports in the first cycle
                           after the clear, placed from the fall of ``port_rst_no[6]``, which
                           must stay low for exactly 600 cycles. Stream 6 is committed and
                           armed again with a post-trigger count of 5, and its module marks
                           the next beat with the number of the last trigger word it took.
                           After three triggers 30 cycles apart with events 0x1000 to 0x1002,
                           ``TRIG_TS`` must read 0x1002, and in three more records with
                           random triggers the event of the word that the module numbered.
trigger_clear_sweep        The same with five containments, one for each offset from -2 to +2   trigger words at the edges
                           cycles. One trigger word reaches the ports at that offset from the   of the fence
                           first cycle of the fence, another at that offset from the first
                           cycle after the clear, and two records follow the clear. A word in
                           the two cycles before the fence or in the second or third cycle
                           after the clear must reach the module, and the monitor checks that
                           none reaches it in the fence or the clear.
contain_silent             The broken side stays silent for the whole sequence: a module that   bounded quiet waits
                           never answers an open register read with ``MOD_TIMEOUT`` at 0 (the
                           read ends with SLVERR at the fence), an engine that returns no
                           credit with a copy on its link, and a memory port that takes no
                           request with ``MEM_TIMEOUT`` at 0 while the host has 20 reads for
                           it. After each, another acquisition port breaks and must be served.
                           Behind the silent memory the host is not cleared, and the other
                           port's clear starts after the host's wait of 4,096 cycles expired
                           and within 1,500 cycles of it. The host is cleared once the memory
                           moves.
contain_pe_open_segment    One stream is copied to an engine, which breaks 1 to 4 beats into a  engine contained with a
                           segment and is cleared before that segment is stored whole. No flit  segment still being
                           and no gap event may reach the engine after its clear, and the test  stored
                           fails unless the segment was still open when the clear ended.
cover_gap_stop             Three streams drop segments behind memory ports stalled for 5,000    gap record ended by a stop
                           cycles, in packets of 64 beats that keep to the segments. Each is
                           stopped at a segment boundary while its run is open: by its module
                           after a flush inside the run, by the post-trigger count of a
                           trigger beat that starts a segment, and by a register with its link
                           quiet. The last gap record of each stream must end at its stop, and
                           the completions, trigger records, counts and rings are checked.
cover_pe_gap_position      Two copies on each engine, which free entries slowly at a new pace   gap events at every packet
                           every 1,000 to 2,000 cycles. In half the phases an engine withholds  position
                           its bulk credits once the credits the switch holds take the packet
                           on its link to a beat position not yet seen, so the other copy
                           falls behind inside that packet. The test runs until a gap event
                           has arrived after each of beats 1 to 15 of a packet of the other
                           stream (at most 150,000 cycles). Every copy must then be consistent
                           with the model and have lost beats.
=========================  ===================================================================  ============================

Multicast tests
~~~~~~~~~~~~~~~

The tests of multicast to several rings (``dv/top/crn_tb_tests_rings.svh``) run in the containment
mode of the testbench, so that each can reset one memory port alone. Each runs with seed 1, with
seed 2 from a random initial state, and with seed 3 and ``+port_reset``. With ``+port_reset`` a
memory port that holds one ring of a multicast stream is contained in mid-traffic by a write
response of an unknown ID, the ring is lost and the stream goes on with its other rings, and the
host offers a read of that port in the first cycle after its clear ends. Every run ends with the
trigger record of every ring, ``RING_STATUS``, the legacy addresses and the counts of each stream,
every ring written beat for beat, and a host readback of the rings of each stream's last entry.

=====================  ===========================================================================  =========================
Test                   Stimulus and checks                                                          Covers
=====================  ===========================================================================  =========================
mc_load                A stream of 27 slots to rings on ports 0 and 1 at 96 Gb/s, a stream of 13    multicast under the
                       slots to all four rings at 0.167 beats a cycle, and single-ring streams on   stream target's load;
                       ports 2 and 3, under the memory stall profile of the specification on each   ring counts 2 and 4,
                       port, shifted by 0, 3,150, 2,250 and 6,750 cycles for ports 0 to 3. The 1    lagging rings served
                       us stalls of ports 0 and 1 then begin at least 3,150 cycles apart, which     oldest first
                       leaves 2,700 cycles after each, more than the 2,400 that two lagging rings
                       of 27 slots need to catch up, and a refresh stall of one of them can fall
                       while the other's ring catches up, so both rings of the first stream lag at
                       once. The host and both engines each keep three reads and three writes of
                       16 beats in flight on every port, each new burst sent to the port with the
                       fewest bursts of its kind, so that together they ask for more than the 64
                       memory tags, every module sends flushes and host events at its cap, and the
                       host keeps six module register accesses outstanding, which must reach the
                       modules at the rate of the host bucket. The use of each memory port is
                       printed, with the cycles in which AW, W, AR and R moved, why W and R stood
                       idle, and, for the cycles in which the port moved no beat, whether W waited
                       inside or at the start of a circuit burst, the memory held a request, only
                       reads were in flight, requester bursts for the port waited in the switch or
                       at a subordinate, or nothing was asked. No gap record is accepted, the
                       module backlog stays under 64 beats, and every stream stops on its
                       post-trigger count.
mc_stall_turn          The streams, requesters and module traffic of mc_load, with the rings of     recovery of two lagging
                       the four-ring stream at 32 KiB and that stream at one beat every 5 cycles,   rings under requester
                       the host keeping two module register reads queued and no refresh stall.      load
                       From cycle 1,000 of the load one memory port stalls for 450 cycles (1 us)
                       every 2,800 cycles, the ports in turn from port 0, or from the port that
                       ``+stall_first`` gives. After 16,000 cycles the streams stop on their
                       post-trigger counts. No gap record or dropped beat is accepted. The
                       occupancy of a stream's segment buffer is taken at the ports as the beats
                       accepted on its link less those its slowest ring has written on W, which
                       exceeds the buffer's own count by the beats in the staging buffers and on
                       their way to W. After every stall of port 0 or 1 the two-ring stream must
                       be back at 20 beats within 2,400 cycles, twice the 1,200 of "Multicast to
                       several rings" in "Careen-SW architecture" for one lagging ring, or within
                       the cycles that ``+bound`` gives. The beats that each memory port moved per
                       unstalled cycle over the last 15,000 cycles of the load are printed. The
                       requirements give no figure for them, so ports 0 and 1 are held to a floor
                       only when ``+min_rate`` gives one. The recovery of the other streams is
                       printed only. The test runs with seeds 1, 3, 8 and 9, seed 2 from a random
                       initial state, and seeds 3, 13 and 20 with ``+stall_first=1``. Seed 9 and
                       seed 3 with ``+stall_first=1`` run again with ``+bound=2124``, seed 20 with
                       ``+stall_first=1`` with ``+min_rate=0.90``, and seed 1 with both, 2,124
                       cycles and 0.90 beats per unstalled cycle being the figures that the block
                       is expected to meet under this load (see the known issues). It never runs
                       with ``+port_reset``.
mc_wrap                Four rings of 4, 8, 16 and 32 KiB and two rings of 8 and 24 KiB. The         wrap on the trigger beat
                       trigger beat is the 512th (383rd) beat after the arm, the last line of       in each ring
                       every ring, and ``RINGm_TRIG`` must be that line in each ring.
mc_long_stall          Two rings at 96 Gb/s. Port 1 stalls for 700 to 1,300 cycles, begun at beats  M1; gap records in a
                       0, 1, 17, 40 and 63 of a segment. Each stall must drop segments, and each    multicast stream
                       ring must hold each segment whole or its gap record, at its own address.
                       No ring may hold whole a segment that another ring holds as a gap record. A
                       single-ring stream beside it loses nothing.
mc_reconfig            A stream of 13 slots, running: a ring added, one removed, one re-based, one  M2, M3, M4; rings added,
                       added with a flush placed while the change waits, a ring removed and added   removed and re-based
                       again on a port stalled for 1,200 cycles (M2), both rings of a 27-slot       while running; a stop and
                       stream moved to ports 2 and 3 during a 450-cycle stall of ports 0 and 1      a flush while a change
                       (M4), and a ring added during a 3,600-cycle stall that drops segments on     waits
                       both sides of the hand-over (M3). In M2 the ring is added again while the
                       removed ring still owes writes on the stalled port, and a flush placed then
                       must complete after the stall. The moved rings of M4 must begin writing
                       before the stall ends, and in M3 the beat before the hand-over and its
                       first beat must both be dropped. Last, a stop while a change waits, the
                       record with the change taken in Stopped, and an arm with the new rings.
mc_contain             Memory port 1 contained while its writes are unanswered and reads of all     M5; lost rings; memory
                       three requesters are held on every port. The streams with a ring there keep  and acquisition port
                       writing their other rings without loss, a flush of each completes with an    contained under a
                       error, and ``RING_STATUS`` names ring 1 lost. The stream stops, its record   multicast stream
                       is checked, and the lost ring takes no write after the port is back. Then
                       port 1 fails while a change onto it waits (``COMMIT_STATUS`` shows
                       ``RejPortDown``), a commit onto it during its clear is rejected with
                       ``RejPortDown``, and after bring-up the ring is added again. Last, the
                       acquisition port of the four-ring stream is contained. A module register
                       read reaches the contained acquisition port in the first cycle after its
                       clear, and its first bulk credit must come in that cycle. With
                       ``+port_reset``, memory port 3 is reset under the streams before that: the
                       four-ring stream loses a second ring, which ``RING_STATUS`` must show, and
                       the single-ring stream of port 3 is torn down.
mc_admission           Exactly 54 read slots accepted (27 slots to two rings, 18 to three), 55, 56  admission of rings
                       and 57 rejected with ``RejReadBudget``, the order of the checks (slot
                       range, ``RejNoRing``, ``RejRing`` for a base, a size and the end of the
                       address space, read budget, ``RejPortDown`` ahead of ``RejPortCircuits``),
                       the circuit limit of memory ports in port order and of a processing port,
                       and a memory port held through ``PORT_ENABLE``: commits onto it rejected
                       with ``RejPortDown``, the ring of a stream there lost, and after its enable
                       rises a host read of the port and commits onto it accepted.
=====================  ===========================================================================  =========================

These tests were written from the specification before the design implemented multicast. When
they were added they had been run only against a trial merge of the unfinished multicast design,
outside ``make test``. There mc_load (seeds 1 and 2), mc_wrap (seeds 1 to 3), mc_long_stall and
mc_reconfig (seeds 1 and 2) and mc_admission (seeds 1 and 2) passed. In mc_load the memory ports
moved about 0.80 beats per unstalled cycle: the circuits leave more of each port than in
stream_eight_flush, and the requesters did not fill it, so this test does not reach the saturated
ports of the stream target. mc_contain, and mc_load, mc_reconfig and mc_admission with
``+port_reset``, failed because the contained memory port was never cleared, which
contain_mem_reads and contain_reset_each showed in the same trial merge with single rings.
mc_long_stall with seed 3 failed an assertion of the design on a gap record issued while its run
was open, during a stall of 1,073 cycles begun at beat 1 of a segment.

With the 1 us stalls of ports 0 and 1 spaced as above, mc_load with seed 3 dropped a segment while
each ring had a staging buffer of two beats, and so did seed 7 of seeds 4 to 7, run by hand. After
the stall of port 0 the read port serves ring 0 first until both rings of the 27-slot stream are
about 90 beats behind. From then on both rings want reads, and whenever the bridges of ports 0 and 1
were both sending bursts of the four-ring stream, the two-beat staging buffers of both rings were
full and the read port of the 27-slot stream stood idle. The lag then took some 4,000 cycles to
clear, and the stall of port 1 that begins 2,700 cycles after the first one ends filled the segment
buffer. Each ring now has four staging entries (see "Multicast to several rings" in the
specification). mc_load passes with seeds 1, 2, 3 and 7, each with and without ``+port_reset``:
seed 1, seed 2 from a random initial state and seed 3 with ``+port_reset`` in ``make test``, the
other six by hand.

Multicast barrier rules
~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the rules B7 to B12 ("Stop and flush barriers" in the specification) has a
directed test (``dv/top/crn_tb_tests_rings_b.svh``) that builds the model's case at the switch's
ports with segments of 64 beats and a buffer of 256, so a beat of the model's case becomes a
segment or a buffer's worth of beats. Every test runs stream 0 alone, with seed 1 and with seed 2
from a random initial state, and ends like the other multicast tests with the record, every ring
written beat for beat and a host readback. The tests have no ``+port_reset`` run: B11 and B12
contain a memory port as their case, and a port reset in the others would take away the stall or
the unanswered writes that their case needs.

=====================  ===========================================================================  =========================
Test                   Stimulus and checks                                                          Covers
=====================  ===========================================================================  =========================
mc_b7_move_floor       One ring on port 0, which stalls while twelve host reads fill its read       B7
                       queue, so its bridge takes no grant. The ring is moved to port 1 inside
                       segment 0 and a flush is placed after beat 63. Port 1 writes segment 1,
                       no circuit request shows on port 0, and the flush must stay open for 1,500
                       cycles. Released, port 0 writes segment 0 and the flush completes with
                       success.
mc_b8_take_over        One ring on port 0, stalled, moved to port 1 inside segment 0. The buffer    B8
                       fills and segments 4 and 5 are dropped. Port 0 then writes segment 0 but
                       withholds every write response. With the link paused after beat 383 the
                       ring is moved back to port 0, which ends the run of segments 4 and 5. Port
                       1 must write its gap record of beats 256 to 383, and a flush is then placed
                       after beat 383. The first response, to the burst of beat 0, is SLVERR: the
                       model's mark is at beat 0 and the flush must complete with an error.
mc_b9_fast_ring        One ring on port 0, which stalls after its first eight beats, moved to port  B9
                       1 at segment 4. Segment 4 finds only the entries that port 0 had read, is
                       admitted and cut short. Port 1 must have written nothing while the run is
                       open, segment 4 ends as a gap record on port 1, and segment 5 is admitted
                       into the entries that the cut gave up.
mc_b10_gap_hand_over   Rings on ports 0 and 1, both stalled after segment 0 until segments 5 to 7   B10
                       are dropped. The ring on port 0 is removed at segment 7 while the run is
                       open. Port 0 must cover exactly beats 0 to 447, and port 1 alone records
                       segment 7.
mc_b11_fence_cancel    Rings on ports 0 and 1, the link paused inside a segment with writes owed    B11
                       on port 1, and a move to port 1 alone committed. Port 1 is contained. The
                       move is dropped with ``RejPortDown``, and ``RING_STATUS`` still shows both
                       rings in force while the link is paused. Two more segments are written to
                       port 0, and after the boundary ``COMMIT_STATUS`` shows nothing pending and
                       ``RING_STATUS`` ring 0 in force and ring 1 lost. A flush and the stop end
                       with an error.
mc_b12_fence_mark      Rings on ports 0 and 1, port 1 withholding its write responses, beat 0 and   B12
                       a flush. Port 0 answers, port 1 is contained, and the flush must complete
                       with an error. ``RING_STATUS`` shows both rings in force at beat 20 and
                       ring 0 alone at beat 80. A later flush waits for port 0 through a stall and
                       ends with an error. Armed again with both rings, port 1 is contained while
                       it owes no write: a flush at the accepted count succeeds and one after 80
                       more beats fails.
=====================  ===========================================================================  =========================

Each test was shown to fail on a copy of the testbench, never of the design, in which the rule was
taken out of the reference model or the expected outcome was that of the counterexample:

=====================  ===========================================================================
Test                   Copy and the check that failed
=====================  ===========================================================================
mc_b7_move_floor       The flush expected complete within 1,500 cycles of the hand-over, as with a
                       floor over the rings in force: the flush did not complete. The flush shown
                       to the model as complete at the hand-over: the model found 64 beats covered
                       and 4 acknowledged. Without the host reads: port 0 showed a circuit request
                       during its stall, so the case needs them.
mc_b8_take_over        The model's error mark put at the first beat of the new ring: the model
                       rejected the completion with an error.
mc_b9_fast_ring        The data of beat 256 written on port 1 ahead of its gap record: the model
                       rejected the gap record. Port 1 expected to write beat 256 at once: the
                       check of the open run failed.
mc_b10_gap_hand_over   The gap record of port 0 carried on to beat 480: the model rejected it as
                       covering beats outside port 0's ring set.
mc_b11_fence_cancel    The model not told that the change was dropped: the model rejected port 0's
                       writes after the hand-over.
mc_b12_fence_mark      The model without the mark of a lost ring and without the beats where the
                       mark is free to fall: the model rejected each completion with an error. The
                       model marking a lost ring only when it owes a write: the model rejected the
                       error of the flush after the 80 beats.
=====================  ===========================================================================

Lost rings and gap runs at a hand-over
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two directed tests (``dv/top/crn_tb_tests_rings_gaps.svh``) compare the record and the gap records
where a ring set changes inside a segment or on a paused boundary, with seed 1 and with seed 2 from
a random initial state.

=====================  ===========================================================================  =========================
Test                   Stimulus and checks                                                          Covers
=====================  ===========================================================================  =========================
mc_lost_mid_segment    Rings on ports 0 and 1. Memory port 1 is contained with the link paused 20   lost ring in force until
                       beats into a segment. ``RING_STATUS`` must show both rings in force and      the next hand-over;
                       ``COMMIT_STATUS`` the entry waiting, also after a trigger beat and 9 more    ``RING_STATUS``,
                       beats in that segment. The stream is stopped there, and the record must      ``RINGm_TRIG``,
                       name ring 1 for the trigger beat and the last beat. Armed again, port 1 is   ``RINGm_LAST``,
                       contained 30 beats into a segment and the link is paused on the next         ``LAST_ADDR`` of a lost
                       boundary, where ring 1 must have left the rings in force and nothing may     ring
                       wait, before the trigger beat. Armed a third time, port 0 is contained and
                       a stop placed at once, so ``LAST_ADDR`` must be the last address that port
                       0 acknowledged.
mc_gap_run_change      Rings on ports 0 and 1. The port of one ring stalls until a segment is       gap run ended by a
                       dropped, the link is paused on the next boundary with the run open, and a    change on a paused
                       change is committed there: ring 0 re-based, ring 1 removed and ring 2        boundary
                       added, then a new post-trigger count with the same rings, then ring 2
                       removed. Each time the ring that does not stall must write the run's gap
                       record, ending on that boundary, while the link is still paused, and the
                       stalled ring must write the same record once released. The added ring
                       writes nothing before the hand-over segment, and the stream must count
                       three gap records.
=====================  ===========================================================================  =========================

Each test was run with seed 1 on a copy of the testbench whose reference model lacks the rule it
checks, and failed: mc_lost_mid_segment when the model takes a lost ring out of the rings in force
and of the ring set of the next beats at once, and mc_gap_run_change when the model rejects a gap
record that ends on a boundary before the beat there is accepted.

Lost-ring marks
~~~~~~~~~~~~~~~

mc_lost_position (``dv/top/crn_tb_tests_rings_lost.svh``) checks where a lost ring marks its
stream while another ring lags. It runs stream 0 alone with rings on memory ports 0 and 1, with
seed 1 and with seed 2 from a random initial state, in the containment mode of the testbench.
Port 0 is held as in mc_b7_move_floor: it stalls while twelve reads of pe0 fill its read queue,
so its bridge takes no grant, and no circuit request may show on it. Port 1 is contained by a
write response of an unknown ID. The link is paused at each flush, so the model and the switch
agree on the beats it covers.

=====  ============================================================================  =====================================
Case   Stimulus                                                                      Expected
=====  ============================================================================  =====================================
1      Both rings write beats 0 to 39. Port 0 is held, port 1 writes and             The model marks beat 140, so the
       acknowledges beats 40 to 139, and a flush covers all 140. Port 1 is           flush succeeds once port 0 has
       contained with nothing outstanding, then port 0 is released.                  acknowledged beats 40 to 139.
                                                                                     ``RING_STATUS`` names ring 1 lost
                                                                                     and the stop gives ``RING1_LAST`` at
                                                                                     beat 139
2      After case 1, beats 140 to 239, written to ring 0 alone, and a flush over     error
       them
3      Armed again, both rings write beats 0 to 39 and port 0 is held. Port 1        The model marks beat 100. The flush
       acknowledges beats up to 99, withholds the responses of beats 100 to 139,     fails once port 0 has acknowledged
       and is contained under a flush over all 140. Then port 0 is released.         beats 40 to 139, and ``RING1_LAST``
                                                                                     is at beat 99
=====  ============================================================================  =====================================

Each flush is checked against the mark that the model gives, and the test also checks that the
mark is the one the case needs, so a model that marked elsewhere would fail it too. Both runs pass.
On the earlier design, which marked a lost ring with nothing outstanding at the stream's issue
floor over all its rings, the flush of case 1 completed with an error in both runs, and cases 2
and 3 passed.

Containment's hand-over
~~~~~~~~~~~~~~~~~~~~~~~

Two directed tests (``dv/top/crn_tb_tests_handover.svh``) check what a stream shows when containment
hands it a new entry close to a change of its own. Each runs stream 0 alone at 18 slots in the
containment mode of the testbench, with seed 1 and with seed 2 from a random initial state. Memory
ports are contained by a write response of an unknown ID, and the expected values come from
"Lost rings and cancelled changes" and from the register description of ``RING_STATUS`` and
``COMMIT_STATUS`` in the specification, with the ring contents from the reference model.

=====================  ===========================================================================  =========================
Test                   Stimulus and checks                                                          Covers
=====================  ===========================================================================  =========================
handover_ring_status   Rings on ports 0 and 1, the link paused before the last beat of a segment,   a fence in the cycle of
                       and a change that adds ring 2 committed there. The link sends that beat      an applied change;
                       and 20 more at link rate while memory port 1 is broken, one cycle later in   ``RING_STATUS[3:0]``
                       each of 14 trials. The fence is read inside the switch and the cycle in
                       which the last beat left the bulk FIFO from its credit. A trial with
                       ``COMMIT_STATUS`` showing ``RejPortDown`` must read ring 0 alone in force
                       once the link pauses. A trial in which the change was taken must read rings
                       0, 1 and 2 in force and ring 1 lost in every poll of ``RING_STATUS`` from
                       the fourth cycle after the fence until the next boundary. In both cases the
                       register must read ring 0 (or rings 0 and 2) in force once that boundary is
                       passed. No trial with a dropped change may have a later fence than one with
                       the change taken. At least one taken change must have its fence one cycle
                       after a dropped one, and that trial has its fence in the cycle of the
                       hand-over. A first run without a fence checks the ordinary hand-over.
handover_second_fence  Rings on ports 0, 1 and 2, the link paused 20 beats into a segment. Port 1   a second fence under an
                       is contained, and ``COMMIT_STATUS`` must read 1, the entry of containment    entry of containment;
                       waiting and the last commit accepted, with rings 0 to 2 in force and ring 1  ``COMMIT_STATUS``
                       lost. Port 3, which holds no ring, is contained and must change neither
                       register. Port 2 is contained while the entry waits, which cancels it:
                       ``COMMIT_STATUS`` must show an entry waiting and the last commit refused
                       with ``RejPortDown``, ``RING_STATUS`` rings 1 and 2 lost, and the stream
                       stays Armed. After the next boundary ring 0 alone is in force, nothing
                       waits and ``RejPortDown`` is still the last result. A flush ends with an
                       error and the stream is stopped and its record checked. A commit of the
                       three rings is then accepted and the stream runs with them.
=====================  ===========================================================================  =========================

Both tests pass with both seeds. In handover_ring_status the trial whose fence comes one cycle
after the last beat of the segment left the bulk FIFO has its fence in the cycle of the hand-over:
the change is taken, ring 2 writes the next segment, and ``RING_STATUS`` reads rings 0, 1 and 2 in
force and ring 1 lost until the next boundary. With the fence one to four cycles before the
hand-over the change is dropped. handover_second_fence requires ``RejPortDown`` for an entry that
containment made and not for a commit of software, which is what "Lost rings and cancelled
changes" gives.

Teardown and token bucket writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four directed tests (``dv/top/crn_tb_tests_teardown.svh``) check a disabled entry taken by a running
stream and writes of the token buckets, with seed 1 and with seed 2 from a random initial state.
The reference model takes a committed entry with ``enable`` clear: a running stream takes it at the
next segment start h, a stop barrier with tag 0 covers the beats before h, every later beat is
discarded and no ring is in force. The bucket tests work out the expected times from the rule of
"Token buckets" in the test. Every bucket case starts from the global reset, so a fault of one case
does not carry over to the next.

=================  ===========================================================================  ======================
Test               Stimulus and checks                                                          Covers
=================  ===========================================================================  ======================
teardown_single    Stream 0 at 27 slots on a random memory port, 16 KiB ring, runs at 5 beats   teardown of a running
                   every 12 cycles. The disabled entry is committed 12 to 48 beats into a       stream by a disabled
                   segment after 2 to 6 segments, and the module keeps sending. Every beat      entry
                   below h must be written once at its ring address and none from h on, the
                   stop must complete with ``OpStopDone`` of tag 0 to the module and the
                   ``STREAM_DONE`` stop bit only once those writes are acknowledged, and the
                   record must be final with ``ACCEPTED`` at h, ``RING_STATUS[3:0]`` 0 and
                   ``DISCARD_COUNT`` as the model counts. An arm must then be ignored. Two new
                   streams are committed on the port, must be accepted, and run, stop and are
                   read back
teardown_ring_set  The same with a ring set on two random memory ports, and two new ring sets   the same for a ring
                   on both ports afterwards                                                     set
bucket_host        The host bucket, with module 0 answering in one cycle. Full at the reset     ``BUCKET`` writes
                   interval: lowered from depth 4 to 2 and 1 before a burst of reads (2 and 1
                   requests from the tokens held), and raised from 1 to 4 at once and two
                   intervals before a burst (1 and 3). Empty, with six reads always queued:
                   ``0xe14`` to ``0x1f6`` (the next three requests 246 cycles apart, the first
                   246 cycles after the last one before the write), ``0x114`` to ``0xe14``
                   (still 20 cycles apart) and ``0x4f6`` to ``0x414`` early in the count (the
                   next request 20 cycles after the last one before the write)
bucket_module      The three empty cases for module 6, which always owes event credits to pe0,  ``BUCKET_ACQ`` writes
                   with the credit pulses of its pe0 event class as the paced events
=================  ===========================================================================  ======================

Each bucket write must take effect at least 3 cycles after a token and at least 4 cycles before
the next, or the test fails as a case not placed. In the runs it took effect 5 to 7 cycles after
one. All eight runs pass on the current design. On the design before the disabled entry ended a
running acquisition and before the bucket kept its tokens, the four tests failed: the rings of a
disabled stream went on writing from h on, and a lowered bucket that was empty gave no request or
credit within a new interval. A raised bucket also gave up to four events at once where it held one
or none. The steps of the teardown tests after the
hand-over were run on a copy of the test in which the stream is stopped on a segment boundary by a
register stop and the disabled entry is committed while it is stopped, and both passed with seed 1.

Eleven more tests (``dv/top/crn_tb_tests_teardown_more.svh``) take the same rule through cases the
two directed tests do not reach, each with seed 1 and with seed 2 from a random initial state. They
use the checks of teardown_single, with the expected hand-over, covered count, completions, record
and ring contents from the reference model, and add the checks below, which come from "Configuration
changes", "Open barriers", "Admission", "Retirement" and "Containment sequence". A disabled entry is
committed 10 to 54 beats into a segment, or with the link quiet, because the model takes the commit
when the module sends a beat and the switch a few beats later, so the two agree on the hand-over only
away from a segment start.

=====================  ======================================================================  ======================
Test                   Stimulus and checks                                                     Covers
=====================  ======================================================================  ======================
teardown_stall         Memory port of stream 0 stalled for 520 cycles, the disabled entry      stop and retirement
                       committed inside the stall, so at least 128 beats are owed at the       behind a backlog
                       hand-over. The stream must be Stopping, its stop still open, and a
                       second new circuit on the port refused with ``RejPortCircuits`` while
                       the writes are owed. Once the stop completes the same commit must be
                       accepted, and both new circuits run and are read back
teardown_post          Stream 0 Triggered at the hand-over, armed again for each case with     post-trigger count at
                       the ring at the same base: the post-trigger stop due one beat before,   the boundary, stops in
                       at and one beat after the hand-over, a module stop sent 0 to 2 cycles   the hand-over, arm
                       after the last beat before it, a register stop with the link quiet      after a teardown
                       just after it, and a module stop with the post-trigger stop at it. The
                       number of ``OpStopDone`` (one, or two with the added stop), the
                       accepted count, and ``TRIG_ADDR`` at base + 64 * 156 for the trigger
                       beat 156 beats after the arm are checked
teardown_pe            Stream 0 copied to a random engine. The copy must end with the last     processing copy
                       beat before the hand-over in whole packets, and the copy to the same
                       engine must be accepted again and run
teardown_pe_hold       The same with the engine withholding its credits from two segments      retiring copy
                       before the hand-over until after it. A commit of the copy to that
                       engine must be refused with ``RejBusy`` while the copy's context
                       retires, and accepted and run after the engine took the copy
teardown_edges         The disabled entry committed with no beat after the arm, with the link  hand-over at once,
                       quiet on a segment start, and quiet mid-segment (Armed and no stop      commit while waiting
                       after 400 cycles, the stop once the link resumes). Then an enabled
                       entry committed while the disabled one waits, which must be refused
                       with ``RejBusy`` and leave it in place. Last, a register stop with the
                       link quiet mid-segment and the port stalled, then the disabled entry
                       and an enabled one: while the stop is open the disabled entry must
                       still be pending and the enabled one refused with ``RejBusy``, and
                       after it an arm must be ignored and a new enabled entry taken
teardown_retiring      Ring set on two ports, the ring on port b removed while port b stalls,  two retiring contexts
                       the disabled entry a segment later. With both contexts retiring a
                       second new ring set on the ports must be refused with
                       ``RejPortCircuits``, and accepted after the stop
teardown_barriers      Module 0 holds back its control-link credits while it sends flushes,    disable stop behind a
                       until no barrier credit comes back for 600 cycles (18 flushes), then    full ordering unit
                       the disabled entry. The stream must be Stopping with its stop open,
                       and once the credits return every flush must complete ahead of the
                       one ``OpStopDone`` of tag 0
teardown_lost          Ring set on two ports, one port contained in mid-traffic, then the      lost ring before the
                       disabled entry. The stop must complete with the error of the lost       disable
                       ring, and two new ring sets must be accepted on both ports and run
teardown_contain_wait  The disabled entry accepted and waiting when the stream's only memory   disable while a
                       port is contained, at least 8 beats before the hand-over. No            containment stop is
                       ``OpStopDone`` may reach the module, the stop must complete with an     due
                       error, the stream be Stopped with its record final, nothing pending,
                       an arm ignored and an enabled entry on another port accepted
teardown_random        Eight streams, two on each port, under random requester traffic and     many streams
                       90% memory ready, each given the disabled entry after a random wait,
                       about half of them enabled and armed again at once and stopped later
teardown_random_sets   The same with four streams, each with a ring set on two neighbouring    many ring sets
                       ports, under refresh-like stalls, every record and ring checked at its
                       stop and again after the stop of a stream armed again
=====================  ======================================================================  ======================

All twenty-two runs pass in the simulator, and under Verilator built and run as ``make coverage``
does. Seeds 3 to 8 of every test (even seeds from a random initial state), run by hand in the
simulator, passed too. teardown_post first failed in the reference model:
the disabled entry of the first case, left waiting by the post-trigger stop one beat before the
segment start, stayed pending in the model and ended the next acquisition at its first segment
start. The model now takes such an entry when the stream has stopped, where it changes no state. The tests do not reach a
register stop in the exact cycle of the hand-over, because the register port cannot place one
there.

The switch at CrnCfgReduced has a testbench of its own (``dv/unit/crn_switch``), with the
acquisition links, trigger, register port and engine links idle. pe0 first reads two lines of
memory port 0 with one ID in consecutive cycles, answered in order 20 cycles after each AR. The
three requesters then read and write all four memory ports with four IDs each, in bursts of up to
64 beats within a page and in pairs of reads of one ID that run from the end of one page into the
next, on lines that no other burst in flight uses. The memory answers after 10 to 80 cycles, first
in order and then reordered across IDs. Every read beat is checked against the testbench's own
copy of memory, which applies the address map of "Host and processing memory access". Seeds 1 and
2 (from a random initial state) run at CrnCfgReduced and fail on the current design, at the first
R beat of the two reads. Seed 3 runs the same test at CrnCfgFull and passes.

Measured figures
----------------

Every figure below was printed by the test named, run under ``make test``, and the result covers
both of its runs (seed 1 in four states, seed 2 from a random initial state). The runs were made
on an earlier text of the design, before the write errors of the ordering unit were held per
stream, the tracker registered the bridges' burst reports, the memory bridge contexts held their
oldest burst in a register, the ledger precomputed its refill bounds and the processing reader
dropped a fenced engine's copy from an open segment. The dwrr, dwrr_quantum and share_design rows
were measured on the design in which reads waiting for reorder slots join the charge rule, with
seeds 3 and 9 for share_design. The README's measured results give the figures of seed 1 on the
committed design for the rows they share.

=============================================  ===========================  ===============================  ============
Figure                                         Target                       Result                           Test
=============================================  ===========================  ===============================  ============
switch cycles of a module register access,     24 cycles plus module time   11 cycles, idle and loaded        modreg
idle and under full bulk and event load
trigger delivery                               8 cycles, same cycle at      8 cycles at every port, 38        trigger
                                               every port                   triggers
beats lost, eight streams at 96 Gb/s with the  none                         none in 130,080 beats checked     stream_eight_flush
stall profile, saturating requesters and                                    per run, 64 stalls, 5,145
control at its cap                                                          flushes completed, 5,136 events
                                                                            delivered to each engine, every
                                                                            module at 1.009 of its bucket
                                                                            rate, in both runs
beats lost, stalls of 450 cycles at every      none                         none in 66 stalls                 stall_phase
phase of a segment (seed 2)
beats lost, stalls of 585 cycles at every      none                         none in 66 stalls, at most 248    stall_phase
phase of a segment (seed 2)                                                 beats held
ring readout rate at 200 cycles of latency     not given                    1.000 beats per cycle             readout
read bursts outstanding on one port at 700     32                           32                                readout
cycles of latency
frees before a third requester gets a tag      3 (the specification: 1)     1                                 tags
share of the leftover bandwidth at 4:2:1 per   within 5%                    host -0.6% to +0.7%, pe0 -1.6%   dwrr
10,000-cycle window, with and without                                       to +1.0%, pe1 -1.3% to +1.0%
refresh-like stalls
other requesters' beats per beat of leftover   under 2%                     pe1 withholding R: -0.2% to      dwrr
while one port withholds ready or credits                                   +0.1%; B: -0.2% to +0.2%; R and
                                                                            B: host and pe0 +15.2% to
                                                                            +16.9%, host part of the two
                                                                            -0.1% and -0.5%; acquisition 0
                                                                            control credits: -0.3% to
                                                                            +0.2%; pe1 withholding flit
                                                                            credits of both lanes: -0.7% to
                                                                            +0.4%, of the bulk lane: -0.3%
                                                                            to +0.1%, memory streams at
                                                                            most 0.07%, pe0's copies at
                                                                            most 0.10%
share of the leftover bandwidth at 1:1:2 and   within 5%                    host -0.4% to +0.7%, pe0 -1.7%   dwrr_quantum
``QUANTUM`` 32 per 10,000-cycle window                                      to +1.4%, pe1 -1.0% to +0.5%
share of the leftover bandwidth at 4:2:1 per   within 5%                    host 1.56%, pe0                  share_design
10,000-cycle window, 16-beat reads with                                     2.64%, pe1 2.64% at most from
responses reordered across IDs                                              the share in either sign
copy rate at the engine, two copies of 96       not given (the test asks    0.4160 to 0.4164 beats per       pe_full_rate
Gb/s per engine, memory stall profile          99% of 0.4167 beats per      cycle, no gap event
                                               cycle)
memory streams and pe1's copies while pe0 is   under 2%                     memory at most 0.06%, pe1's      pe_slow
slow and while it is stalled                                                copies at most 0.39%
memory streams and copies with every module    under 2%                     memory at most 0.06%, copies at  pe_babble
sending events at its cap                                                   most 0.45%
switch cycles of a module register access      24 cycles plus module time   11 cycles                        pe_r2
with pe0 stalled and every module at its
event cap
beats of dropped segments reaching the engine  none                         none, 1,280 and 1,536 beats      pe_s3
                                                                            dropped, 20 and 24 gap events
beats moved by every other requester and       changed by under 2%          requesters -0.96% to +1.44%,     contain_acq_overflow,
stream in 20,000 cycles before a containment                                streams -0.12% to +0.08%         contain_acq_malformed,
and in 20,000 cycles after it                                                                                contain_host_axi,
                                                                                                             contain_pe0_axi,
                                                                                                             contain_mod_timeout,
                                                                                                             contain_mem_timeout
=============================================  ===========================  ===============================  ============

The dwrr figures were traced with probes of the queue heads, the tag grant and the ledger, run
by hand. The earlier masters kept at most four bursts pending in one list, so reads held back by
their outstanding limit stopped the writes too, and the switch was short of requests. With masters
that keep both channels pending, the earlier scheduler missed by up to 10% in a window. Every tag
was then held, mostly by bursts waiting in the queues, and a requester often had no burst at one
port while its next bursts waited for tags. The bursts the others were served there in the
meantime went uncharged. Charging them (see "Requester arbitration" in the specification) brought
every window within 5%, and charging bursts without credit down to the ledger's bound took the
worst window from 2.8% to 1.7% in the same two runs. The tag grant kept the tags in proportion to
the weights (32, 21 and 11) and was not at fault.

The isolation figure then still moved by up to 2.4%, and by up to 2.1% in runs in which no port
withheld anything. The requesters left 0% to 4% of the leftover unused, because one memory port
ran out of requester bursts while the others held every queued one. Bursts taken page after page
in turn reach every port equally often, but their random lengths let the beats queued for one
port drift away from the others', and since every tag was held, the requesters could not send more
to the port that fell behind. The masters now pick the port with the fewest beats so far, and the
requesters then used the leftover to within 0.5% in every window without stalls. Two changes to the
switch that were tried against this drift, a scheduler preference for the deepest queue and a tag
grant that favours bursts for the port with the fewest tags, did not reduce it and were not kept.
Seeds 3 and 6 of the final test, run by hand, met both figures too (shares within 2.7%, isolation
within 0.5%). With the final masters, the scheduler and ledger as they were before the tag wait
joined the charge rule reached 4.2% in a window (seed 1) and missed the isolation figure with 2.3%
(seed 2), against 1.6% and 0.5% now.

Line and branch coverage
------------------------

The simulator counts no line or branch coverage, so ``make coverage`` runs the same testbenches,
reference model and test lists under Verilator 5.052. ``dv/coverage/verilate.sh`` builds each
testbench once per set of defines, with assertions and line and user coverage on, and runs one
test with its seed. The testbench files are built without line coverage
(``dv/coverage/testbench.vlt``), which keeps the build short and leaves their cover groups and
cover properties in place. A run from a random initial state gives every variable without an
initializer a random value, the testbench's too. ``dv/coverage/run.sh`` runs every test and seed of
``make test`` in parallel (``JOBS``), merges the data files with ``verilator_coverage`` and hands the
merged file to ``dv/coverage/report.py``.

Verilator inlines every task that a process calls, so the dispatch tasks of the top-level
testbench start each test in a process of its own (a ``fork`` of one statement). Each test then
becomes a coroutine of its own in the generated C++, and Verilator spreads them over many files
(``--output-groups 0``, ``--output-split-cfuncs 5000``). ``verilate.sh`` compiles a file whose
code is mostly coroutines without optimization (``dv/coverage/coroutines.awk`` picks them, and
``dv/coverage/coroutines.mk`` sets the options), and the rest of the model with Verilator's own
options (``-Os``). None of the C++ options depends on the machine.

The report counts the code points of the shipped RTL only (``rtl/*.sv``, without the macro models
of ``rtl/macro``). A point is hit when any instance of its module hit it. Each file belongs to the
unit whose file name is the shortest prefix of its own (``crn_acq_in_link.sv`` to ``crn_acq_in``),
and every unit and the total must reach 90% of its lines and 90% of its branches. The figures are
taken from the point types of the data file, as Verilator records them:

=============  ================================================================================
Point type     What Verilator places
=============  ================================================================================
line           Each run of statements of a process (``block``), each case item, and each arm of
               an ``if`` ... ``else if`` chain (``elsif``, ``if`` and ``else``)
branch         Both arms of a single ``if``, with or without an ``else`` (an absent ``else`` is
               an arm of its own), and both arms of a conditional operator (``cond_then``,
               ``cond_else``)
=============  ================================================================================

Verilator never marks a point as hit in a branch that returns from a function, so no function of
the RTL returns from inside a branch. Each function writes its result and has one exit, at its end.

The lcov file that ``verilator_coverage --write-info`` writes does not follow these types. It
gives a ``BRDA`` record for every source line that holds more than one point of any type and a
plain ``DA`` record for every other line, and it always gives ``BRH:0``. The report therefore reads the data
file itself and ignores the lcov branch records.

``make coverage`` fails when a run fails, when a data file is missing, when a line of the data or
of the exclusion list is not understood, when a figure is under 90%, when a bin of
``dv/coverage/cover_points.list`` is missing from the data, or when any cover bin of the data is
not hit. A figure or bin named in ``dv/known_issues.list`` (``coverage.UNIT.line``,
``coverage.UNIT.branch`` or ``cover.BIN``) is printed as ``KNOWN`` with its value instead. A run
that fails under Verilator alone is named there as ``verilator.TEST`` or ``verilator.RUN``, so
that ``make test`` still fails on it in the simulator.
Exclusions are kept in ``dv/coverage/exclusions.list``, one rule a line with the file, the text
of the excluded line and the reason. The report finds the line by its text, without the blanks
around it, so an edit elsewhere in the file leaves the rule in place. A text that occurs more than
once in the file also needs an occurrence number or the text of a unique line before it, such as
the label of the enclosing block, and a rule can extend to the next line of a given text.
``make coverage`` fails when a rule's text is not found, when it is found more than once without
either of these, or when a rule matches no coverage point. Reachable logic is never excluded.
The code points not hit are written to ``holes.txt`` and an annotated copy of the sources to
``annotated/`` in the build folder.

Coverage results
~~~~~~~~~~~~~~~~

``make coverage`` on the committed text (``JOBS=8``), on a machine shared with layout runs and
other simulations, built 30 testbenches in 2,624 s and ran the 310 runs of ``make test`` in 5,599 s.
305 passed, and the three share_weights runs that ``dv/known_issues.list`` names failed. The three
listed runs of mc_stall_turn passed under Verilator. Both runs of mod_old_tag were stopped at the
limit of 1,200 s of wall clock for one run, so ``make coverage`` failed. The other 308 runs gave
100% of the line points (1,292 of 1,292) and 99.93% of the branch points (1,343 of 1,344), and hit
all 225 cover bins of ``dv/coverage/cover_points.list``. Both runs of mod_old_tag, of 1,050,055
cycles each, also hit that limit in the ``make coverage`` of a run of ``.ci/run`` with nothing else
on the machine, so the limit of one run is now 2,400 s. The branch point not hit is the else of
``end else if (age_q[k] != AgeMax)`` in ``crn_tracker_mod.sv``, which mod_old_tag alone reaches
(see the exclusions table). Every other unit is at 100%. The 4 rules of
``dv/coverage/exclusions.list`` leave out 1 line and 6 branch points.

The figures below are of earlier texts.

``make coverage`` within a run of ``.ci/run`` on a clean clone of the text of release 1.1, before
its last known-issue entry (``JOBS=8``), built 28 testbenches in 459 s and made all 224 runs, the
160 top-level runs and the 64 unit runs of ``make test``, in 1,731 s, on a machine shared with
layout runs. 223 passed. mc_load with seed 3 and ``+port_reset`` failed under Verilator alone: a
flush completed with an error that the reference model did not expect, as memory port 1 was
contained. The fault was the testbench's (see "Known issues" below). The run stopped before it
wrote coverage data, so the figures are of the other 223 runs.
The run of pe_preempt with seed 1, a listed known failure of ``make test``, passed under
Verilator. The run gave 100% of the line points (1,250 of 1,250) and 100% of the branch points
(1,304 of 1,304), every unit at 100%, and hit all 225 cover bins of
``dv/coverage/cover_points.list``. The 4 rules of ``dv/coverage/exclusions.list`` leave out 1 line
and 6 branch points. The three branch points of ``crn_acq_in_lost.sv`` that an earlier run left
unhit are reached by cases of the acquisition input's unit test.

The figures and tables below are of the earlier text of release 1.0.

``make coverage`` on the committed design (``JOBS=3``) built 28 testbenches and passed all 194
runs, the 130 top-level runs and the 64 unit runs of ``make test``. It took 3,719 s of wall
clock, 1,731 s of it for the builds, on a machine shared with other jobs at a load of 30 to 50.
Every line and branch point is hit except the 1 line and 6 branch points that the 4 rules of
``dv/coverage/exclusions.list`` leave out. Every cover bin of the data is hit, the 211 bins of
``dv/coverage/cover_points.list`` among them. The two runs of mod_old_tag each took 550 s of
processor time and 1,120 s of wall clock, close to the limit of 1,200 s that ``make coverage``
sets for one run, while the simulator runs the test in under 30 s.

Before mod_old_tag and the exclusions, ``make coverage`` with ``JOBS=8`` took 2,130 s (1,020 s of
builds), and within a run of ``.ci/run`` on a clean clone it took 1,160 s (740 s of builds) of the
2,242 s of the whole run. Those runs left the five points of the second table below unhit.

=============  ========================  ========================
Unit           Lines                     Branches
=============  ========================  ========================
crn_acq_in     100.00% (117 of 117)      100.00% (198 of 198)
crn_circuit    100.00% (66 of 66)        100.00% (114 of 114)
crn_contain    100.00% (169 of 169)      100.00% (90 of 90)
crn_ctl_net    100.00% (42 of 42)        100.00% (40 of 40)
crn_fifo       100.00% (15 of 15)        100.00% (30 of 30)
crn_mem_br     100.00% (65 of 65)        100.00% (94 of 94)
crn_order      100.00% (57 of 57)        100.00% (56 of 56)
crn_ram_1r1w   100.00% (8 of 8)          100.00% (8 of 8)
crn_regs       100.00% (151 of 151)      100.00% (112 of 112)
crn_req_br     100.00% (133 of 133)      100.00% (120 of 120)
crn_stats      100.00% (34 of 34)        100.00% (38 of 38)
crn_switch     100.00% (7 of 7)          100.00% (4 of 4)
crn_tracker    100.00% (111 of 111)      100.00% (112 of 112)
crn_xbar       100.00% (139 of 139)      100.00% (158 of 158)
Total          100.00% (1,114 of 1,114)  100.00% (1,174 of 1,174)
=============  ========================  ========================

Of the five points that the earlier runs left unhit, one is reachable and is now hit by
mod_old_tag, and four cannot be reached and are excluded. Each rule of the exclusion list gives
the invariant that keeps its point out. An exclusion covers a whole line, so the rules for the
three branch points also leave out the other arm of their line, which is taken.

================================  ============  ================================================  ====================================================
File                              Point         Code                                              Outcome
================================  ============  ================================================  ====================================================
``crn_contain_seq.sv``            line          ``default: state_d = SeqIdle;``                   excluded, every value of the 2-bit state has an item
``crn_ctl_net.sv``                branch, else  ``if (credit_q[a] != '1)``                        excluded, needs a module with over 255 entries
``crn_regs.sv``                   branch, else  ``if (32'(errlog_count_q) < Cfg.errlog_depth)``   excluded, the log never pushes when full
``crn_tracker_mod.sv``            branch, else  ``end else if (age_q[k] != AgeMax)``              hit by mod_old_tag
``crn_xbar_ledger.sv``            branch, if    ``end else if (next_refill[r] > quantum_q[r])``   excluded, a refill never exceeds the quantum
================================  ============  ================================================  ====================================================

Known issues
------------

``dv/known_issues.list`` names the runs known to fail, each with its reason, and they do not fail
``make test``. It holds three runs of mc_stall_turn and two runs of share_weights, whose figures
below were printed by those runs, each run alone with the simulator.
With seed 2 from a random start, pe1 took 6.01% more than its share in one window at 16:4:1 and
``QUANTUM`` 4, where its share of 19.8 bursts of 16 beats is met only by 19 or 20 bursts. At
255:1:1, pe0 and pe1 are due 26 beats of a window, less than two bursts, and a window holds under
two rounds of 4,112 beats, so they missed by 85% to 1,065%. Seeds 3 to 10 of share_weights, run by
hand and not part of ``make test``, missed 5% in six of eight runs, in five of them at 8:1:1, 1:8:1
or 1:1:8 by up to 12.98% (seed 6 from a random start) and in three at 16:4:1 with ``QUANTUM`` 4 by
5.50% to 6.01%. In the window of 12.98% the host was held back by its reorder slots in 9,543 cycles
and lost 1,040 beats of positive credit at round ends. Under Verilator, whose random sequence
differs, seed 1 at the listed settings gave pe0 and pe1 5.26% above their share in one window at
8:1:1 (run with the build of ``make coverage``), and the list names that run as well.

mc_stall_turn fails with seed 8 and with seed 13 and ``+stall_first=1``. In each, the two-ring
stream held 50 and 59 beats 2,401 cycles after a stall of port 0 and was still above 20 beats when
the next stall ended 2,800 cycles after it, where the bound is 2,400 cycles. With seed 1,
``+bound=2124`` and ``+min_rate=0.90``, the stream came back within 1,202 to 1,726 cycles of every
stall, but ports 0 and 1 moved 0.898 and 0.894 beats per unstalled cycle, below the floor. No run
lost a beat. Of seeds 1 to 24, each with port 0 and with port 1 stalled first, run by hand with
``+bound=2124`` and ``+min_rate=0.90``, 25 of 48 failed, 24 of them on the floor. The two above
also failed on the bound, and seed 22 with ``+stall_first=1`` on one stall of 2,147 cycles. Over the 166 stalls of ports 0 and 1 in those
runs that came back before the next stall, the stream took 1,555 cycles on average, the buffer
peaked at 226 beats, and ports 0 and 1 moved 0.870 to 0.937 beats per unstalled cycle, 0.903 on
average.

share_design with seed 9 from a random start, which missed the share target with pe1 at +5.25% in
one window, passes since an unpaid burst goes to the requester with the most credit after a refill.
dwrr_read_windows with seed 2 from a random start and both runs of mc_lost_last, which failed under
Verilator alone, passed in the last run of ``make coverage``.

The requirement that a stall of 1.3 us is absorbed at full rate is not met with saturating
requester traffic on the stalled port. stall_req with seed 1 (memory port 3) and with seed 2 from a
random start (port 1) dropped no beat in 64 stalls of 585 cycles, with peaks of 261 and 262 beats,
and at 450 cycles (1 us), with seed 1, no stall dropped a beat and the peak was 205 beats. Seeds 7
and 8 at 585 cycles, run by hand, each dropped one whole segment of 64 beats, in the stall of port 2 from cycle 51,725
and of port 1 from cycle 48,189, with 262 beats held. Before the
scheduler's wait held back the requesters only for a context that showed its burst after its last
wait, seed 2 from a random start also dropped one segment, at beat 58. The backlog counts the beats accepted and not yet written, so it can
exceed the 256 beats of the segment buffer by the beats still on their way to it.

The process that runs a test has been seeded from the seed and the test's name since the text of
release 1.1 that added the lost-ring and load tests, so the random sequence of every top-level run
changed once then.

Before the scheduling mends, stall_phase_pair, stall_after_commit, stall_after_move and
dwrr_read_windows failed as follows, and every listed run of them now passes. A 585-cycle stall
(1.3 us) dropped one whole segment in each case, and no 450-cycle stall dropped a beat. With two
96 Gb/s circuits on every port, seeds 1 to 6 at the even phases and seeds 1 to 8 at the odd ones
were run by hand, 64 stalls each, and seed 1 at every phase, 128 stalls. 4 of the 15 runs dropped
one segment of a stream in one stall, with 265 to 281 beats held, where every other 585-cycle stall
held at most 261. A stream armed as soon as its commit was taken dropped a segment in one of eight
stalls with seed 1 and in three with seed 2, and a stream moved to another port in each of the four
stalls of both runs. In dwrr_read_windows, 12 of seeds 1 to 32 gave a requester a share of the read
beats off by 5% or more in at least one of three windows, by up to 11.93% (pe1, seed 14).

Three runs failed on the way and were mended. pe_preempt with seed 1 failed after a monitor
added to the testbench shifted its random sequence: the inbound stop left a short packet of one
beat, which has no beat boundary for a control flit. The test now places the stop 12 beats into
a packet while pe0 events wait. mc_lost_last failed with both seeds on a carry error of the
acquisition input's lost-ring unit, which gave 0 as the last address of a ring lost with its
oldest unacknowledged beat past a multiple of 2^16 above its origin. mc_load with seed 3 and
``+port_reset`` failed as described below.

mc_load with seed 3 and ``+port_reset`` failed under Verilator alone because of the testbench.
Memory port 1 was broken by a write response of an unknown ID in cycle 15,324 and fenced in cycle
15,326, and the memory answered a write of ring 1 of the 27-slot stream in cycle 15,325. The
fenced bridge drops every response from the cycle before the fence ("Fence and clear" under
"Memory manager ports" in the specification), so the ring's oldest outstanding write lay below
beat 6,204 and the flush covering 6,204 beats completed with an error. The memory model had shown
that response to the reference model as an acknowledgement, and the testbench tells the model of
the loss two cycles after the break, so the model marked the stream at beat 6,204 and expected
success. The memory model now shows the reference model no circuit write response from the cycle
after a break that it injects, and the run passes under Verilator when it is run alone. Its entry
in ``dv/known_issues.list`` is gone.

Two other runs once failed under Verilator alone. contain_silent with seed 1 reached a segment that was
still being stored when its engine was fenced, and the reader sent a gap event for it after the
engine's clear. That was a fault of the reader, which kept the copy of an incomplete segment through
the fence. The test contain_pe_open_segment builds the case on purpose and failed in the simulator
too, and the reader now drops the copy in the first fenced cycle. reg_barrier_merge with seed 2
from a random start reached no merge by chance, and now reaches merges by a sweep of offsets.

Cover points
------------

The cover monitor and the engine models hold the cover groups. They watch the switch's ports and
the testbench's own state (the reference model and the containment model over DPI-C), never a
signal inside the switch. Each bin below is listed in ``dv/coverage/cover_points.list``, and
``make coverage`` fails when one of them is missing from the merged data or when any bin of the
data is not hit.

========================  ======================================================================
Cover group               Points
========================  ======================================================================
control flit position     Position inside the bulk packet (between packets, beats 1 to 4, middle,
                          beats 60 to 63) crossed with the five classes
preemption                A control flit directly before the last beat of a packet, a stop inside
                          a packet and a flush inside a packet, each followed by a later beat of
                          that packet. A control flit directly before the last beat of a
                          processing packet, as the engine model took it.
corner cases              A ``COMMIT`` write of a stream that the reference model holds Armed or
                          Triggered while its link carried a bulk beat in the last 32 cycles. A
                          trigger beat that the reference model placed on the last line of its
                          ring, so that the next beat wraps.
containment               Each clear that the containment model accepted, by kind of port
                          (acquisition, pe0, pe1, host, memory, and a port held through
                          ``PORT_ENABLE``). Separately, a break of a requester and of a memory
                          port in a cycle in which every memory port held a read burst that had
                          not returned its last beat.
gap records               Each gap record the reference model accepted, by how its run began (at
                          a segment's first beat, after a barrier inside the segment) and ended
                          (at a segment boundary, at a barrier, at the end of a stopped stream,
                          at the cut of a segment that holds a barrier), and a run longer than one
                          segment
requester arbitration     For host, pe0 and pe1, a memory burst won while another requester
                          waited, and a wait while another requester's burst was issued
requester bursts          Burst type, size and alignment, reads and writes
memory order              A write response out of request order, read data interleaved across IDs
processing link           Position of a control flit inside a bulk packet (between packets, after
                          beats 1 to 15) crossed with its kind (module event, gap event); packet
                          ends (16 beats, short after a stop, aborted), a short packet with a
                          control flit inside it, and a gap event after an aborted packet of its
                          stream or for beats that were never sent
multicast                 The number of rings (1 to 4) in the set of each segment the reference
                          model numbered. A ring added, removed and lost while the stream is Armed
                          or Triggered. A gap record in a set of more than one ring. A trigger
                          beat on the last line of ring 0, 1, 2 and 3, where its set holds more
                          than one ring. The service order of the segment buffer's reader, seen
                          in the circuit writes: a ring writes a beat older than the next beat of
                          another ring of the set (a lagging ring served oldest first), and a ring
                          writes a beat that another ring of the set owes next as well (rings at
                          the same position, which share the reads in round robin)
========================  ======================================================================

The deficit of the arbitration is internal, so the arbitration bins are taken at the memory ports.
A requester waits while a memory burst of an accepted burst, cut as the specification gives, has
not appeared at any memory port. The count is set back whenever the requester has no burst open,
because a burst that the bridge answers itself never reaches memory.

The corner cases of the requirements map to these bins: a control flit before the last beat to the
preemption group (both links), a stop while a segment is split by preemption to the stop inside a
packet and to the short processing packet with a control flit inside it, shadow reconfiguration
while a stream runs and the ring wrap on the trigger beat to the corner cases, reads outstanding on
all four memory ports and every port kind to the containment groups, the gap and abort paths to
the gap record, packet end and gap event groups, and each requester winning and waiting to the
arbitration group.

A gap record is classified when the reference model accepts it, from the beats around its run, so
a run that ends at an applied configuration change counts as one that ends at a segment boundary,
where every change is applied. A gap record ends at the stop only if the segment before the stop
was cut short or dropped. A segment admitted behind a stalled memory port stores beats until the
buffer is full again, so a stop that falls before that point leaves the segment written and the
run ended at its start. cover_gap_stop therefore stops each stream at a segment boundary.

Readings of the specification
-----------------------------

The tests take these readings where the specification leaves room.

* The stall profile of the stream target puts a 450-cycle stall every 9,000 cycles half way
  between two refresh stalls, but 9,000 is not a multiple of the 3,600-cycle refresh period. Each
  long stall starts 1,850 cycles after the refresh stall that begins the refresh period in which
  the 9,000-cycle schedule falls (at cycles 1,850, 12,650, 19,850, 30,650 and so on), so the
  stalls come 9,000 cycles apart on average.
* All four memory ports stall at the same time, and outside the stalls the memory takes every
  request and beat at once.
* A host or engine burst that overlaps one of its own bursts in flight waits, except a write
  behind a write of the same ID, because the specification gives no order between the others.
* A trigger's latency is counted from the clock edge that samples ``trig_valid_i`` to the edge at
  which the module samples the trigger word, so eight registers give 8 cycles.
* A trigger that reaches the ports in the first cycle after an acquisition port's clear may or may
  not be sent to that port. The tests check it only through the port's trigger numbering, which
  must follow the words the module took.
* The switch's share of a module register read is the time from the AR handshake to the R
  handshake, less the time from the module sampling the request to the switch sampling the
  response.
* The shares of the 4:2:1 target are data beats (read and write) that each requester moves at
  the memory ports per window, against weight over the sum of weights times the leftover
  bandwidth. The leftover is counted at the memory models as port cycles outside memory stalls
  less circuit beats. Reads and writes granted before a memory stall can complete together after
  it, so in a window with stalls that count can fall below the beats the requesters moved, and
  the leftover is then taken as those beats.
* Each burst of a requester goes to a new page, so none waits on another in flight. Reads and
  writes walk separate halves of the requester's region, and each burst goes to the next page of
  the memory port with the fewest beats of that requester so far, so every port gets the same
  share of reads and writes. Each requester keeps reads and writes pending on both channels, and
  the switch holds back a burst of every requester in nearly every cycle (the test requires 9,000
  cycles of 10,000).
* A port that withholds ready or credits must not change another requester's beats per beat of
  leftover by 2% or more against the plain windows. Where the withheld share falls free (pe1
  withholding both R and B), the others may gain but must not lose 2% or more, and the host's
  part of the host and pe0 traffic must move by less than 2%.
  When pe1 withholds its flit credits, its own requester traffic is printed and not checked,
  because pe1 is the port that withholds.
* A stream is armed, and stopped or flushed from a register, only while its link is quiet, so the
  model and the switch agree on the first and the last covered beat.
* A commit cannot be decided before a read issued after its write response returns, so that read
  must show the change pending.
* The depth of the host event store behind ``EVENT_COUNT`` is 16, as the register table gives.
* A write response of a fenced subordinate that comes before the burst's last W beat breaks AXI4
  and is reported, whatever its response code.
* A memory response handed over in the two cycles before a memory port's fence may be caught by the
  fence or delivered, a burst taken while its memory port is fenced may end either way, and so
  may a response that a fenced subordinate gives in the first cycle of its fence. Every other
  response of a requester is predicted exactly.
* The containment reset length and the fence are checked at the ports: the fence from the second
  cycle after the offending transfer, the clear from ``port_clear`` and ``port_rst_no``.
* A read whose last beat comes from memory with ``RLAST`` clear has had every beat delivered, since
  the tracker counts the beats of an issued burst by its length, so the error completion of the
  containment adds nothing and the requester gets the burst from memory with OKAY.
* An event of cycle t is captured by a snapshot when t is before S, where S is the first cycle in
  which the write's ``BVALID`` is high, and cycles are counted as the switch samples them (a
  signal high in cycle t is seen at the rising edge that ends it).
* The host event store takes an event while it holds fewer than 16, so a freed host event entry
  is taken within 40 cycles while the events sent less those read stay at 14 or fewer.
* A stream that waits at a segment boundary can take a change before a read issued right after
  the commit's write response, so the statistics test, which commits while a stream waits, does
  not require that read to show the change pending.
* A statistics read whose address is taken in the same cycle as the data and address of a
  ``STATS_SNAPSHOT`` write may be served before the write, answering in the third cycle with the
  old values, or after it, answering in cycle S + 4 or later with the new ones. A read taken after
  the write always shows the new values.
* The block has 205 statistics registers. The 203 counters of the specification do not include the
  ``HOLD`` registers of the ordering and containment units, which read 0.
* A gap event covers a run of undelivered beats, which may span several dropped or abandoned
  segments, as "Gap events" under "Processing egress" gives. The tests therefore require a gap
  event for every run, not one per dropped segment.
* The rates of the processing tests are beats per cycle over windows of 8,000 cycles, compared
  with a window of the same length in which both engines keep up and no module sends events. A
  slow engine frees one bulk entry every four cycles, below the two copies it receives, so its
  copies are abandoned in part.
* A change of the ring set is placed at the first segment start after the commit, and the tests
  commit at beats 16 to 24 of a segment where only a removal places the hand-over, so the commit's
  decision cannot miss that start. The next commit of the same stream waits until a ring has
  written the first beat of the new set.
* The registers of the trigger record of every ring and ``RING_STATUS`` are checked on streams
  with ``CFG`` bit 5 set. A stream with one ring is checked through ``TRIG_ADDR`` and ``LAST_ADDR``
  as before.
* A stream torn down by the containment of its acquisition port has its entry disabled, so its
  ``RING_STATUS[3:0]`` is not compared.
* ``RINGm_TRIG`` and ``RING_STATUS[11:8]`` take the rings of the set in force for the trigger
  beat's segment, a ring lost later included.
* A lost ring's last address is read before the ring is committed again.
* The barriers that a lost ring makes complete with an error are those covering a beat of the ring
  that the memory had not acknowledged at the fence, written or not: its oldest outstanding write
  or, with none outstanding, its own next issue. A removed ring that still retires and owes
  nothing makes none. Every other barrier must complete with success.


One-line mutants
----------------

The mutant table holds one-line faults in the RTL, each with the line's old and new text and the
test that must catch it. The draw script picks the lines of a unit with shuf, half of them from
control logic, and takes each fault from a fixed list of operators. A row is applied to its own copy
of the sources and found by its line number or, when edits above have moved it, by its text, which
is unique in the file when drawn. ``make mutants`` first runs every test of the table on an
unmutated copy, and a row whose test fails there is not counted as killed. A row is killed when its
test fails its checks, an assertion or the cycle watchdog. A build error or a wall-clock time-out is
never a kill. A row that survives must be proved equivalent by eqy (the block of the changed
statement at the unit's sizes, under ``dv/mutants/equiv``) or be waived with a reason, and at most
two rows may be waived.

Every test of the table runs with seed 1. ``make mutants`` of the first 30 rows took 95 s with eight jobs, on a machine shared with other jobs.

=====  ====================  ========  ====================  =================
Row    Module                Class     Test                  Result
=====  ====================  ========  ====================  =================
M01    crn_ctl_net           control   crn_ctl_net           killed
M02    crn_ctl_net_arb       data      crn_ctl_net           killed
M04    crn_regs              control   crn_regs              killed
M06    crn_req_br_wdata      control   crn_req_br            killed
M07    crn_req_br            control   crn_req_br            killed
M08    crn_req_br_wcmd       data      crn_req_br            proved equivalent
M09    crn_req_br            data      crn_req_br            killed
M11    crn_acq_in_stream     control   crn_acq_in            killed
M12    crn_acq_in_stream     data      crn_acq_in            killed
M13    crn_acq_in_link       data      crn_acq_in            killed
M14    crn_circuit           control   crn_circuit           killed
M16    crn_xbar_sched        control   crn_xbar_sched        killed
M17    crn_xbar_sched        data      crn_xbar_sched        killed
M18    crn_xbar_ledger       control   crn_xbar_sched        killed
M19    crn_xbar_queue_bank   control   crn_xbar_queue        killed
M20    crn_xbar_queue_bank   data      crn_xbar_queue        killed
M21    crn_mem_br_ctx        control   crn_mem_br            killed
M23    crn_mem_br_ctx        data      crn_mem_br            waived
M24    crn_order             control   crn_order             killed
M25    crn_order             data      crn_order             killed
M27    crn_contain           data      crn_contain           killed
M28    crn_tracker_mod       control   crn_tracker           killed
M29    crn_tracker_mod       data      crn_tracker           killed
M30    crn_tracker           data      crn_tracker           killed
M31    crn_xbar_pe           control   crn_xbar_pe           killed
M32    crn_xbar_pe           data      crn_xbar_pe           proved equivalent
M33    crn_acq_in_pe         control   crn_acq_in            killed
M34    crn_contain_seq       control   crn_contain           killed
M36    crn_stats             data      regs (top)            killed
M37    crn_acq_in_link       control   crn_acq_in            killed
M38    crn_acq_in_stream     control   crn_acq_in            killed
M39    crn_acq_in_desc       data      crn_acq_in            killed
M40    crn_acq_in_link       data      crn_acq_in            killed
M41    crn_circuit           control   crn_circuit           killed
M42    crn_circuit           data      crn_circuit           killed
M43    crn_order             control   crn_order             killed
M44    crn_order             data      crn_order             killed
M45    crn_regs_mod          control   crn_regs              killed
M46    crn_regs_stream       data      crn_regs              killed
M47    crn_mem_br_ctx        control   crn_mem_br            proved equivalent
M48    crn_mem_br_ctx        data      crn_mem_br            killed
M49    crn_xbar_sched        control   crn_xbar_sched        killed
=====  ====================  ========  ====================  =================

M08 changes a comparison in the merge of write responses whose outcome is the same for equal
responses, and eqy proves it equivalent. M32 sets the RAM build of the two-entry
message fifo in the processing egress, and eqy proves it equivalent to the flop build at the unit's
width, with an unbounded engine from reset. M23 is waived because the reset value of
``burst_ok_q`` cannot be seen, since ``ready_o`` also needs ``fresh_q``, which resets low and
first rises in the cycle that reloads ``burst_ok_q``.

Five rows have left the table because their lines are gone after the containment and statistics
work. M05 (write response of the register block) gained the fence's SLVERR, M10 (data issue of the
descriptor queue) gained the dropped beats, M15 (retiring check of the circuit table) became a
field of a struct, and M22 (read data valid of the memory bridge) is now gated by a different
ready. The reset statement of M26 (open packet of the acquisition containment) is now repeated in
the new clear branch, so its text is no longer unique and the row can no longer be found. Its fault,
applied by hand to the reset statement, was still caught by the unit test of the containment with
seed 1. The M22 run under "Deliberately broken copies" used the line as it was then. Ids are not
reused.

To bring the table back to 30 rows, five were drawn from the units that are new or grew: the
processing egress (M31, M32), the processing input of the acquisition port (M33), the
containment sequencer (M34) and the statistics block (M35), three from control logic, so 15 of
the 30 rows are control. They were committed before any run. The test first named for M35, the
statistics test, fails on the unmutated design with seed 1 (module 6 messages and undelivered
engine events), so the row names the containment statistics test, which catches it.

M35 has left the table since: the statistics read decode now selects its fields by name, so its
line is gone. M36 was drawn from the statistics block in its place, naming the containment
statistics test. That test does not read the unused words of the control group and let the
mutant survive. The register test reads every word of the statistics block and expects SLVERR
on each unused one, and it catches M36, so the row names it.

Twelve rows (M37 to M48) were drawn by the script from the units changed for rings on several
memory ports, four from the acquisition input and two from each of the circuit table, the ordering
unit, the register block and the memory bridge, half from control logic, and committed before any
run. Each names the unit test of its unit. M47 sets the default of the stream select of a memory
bridge context, which every stream number overrides at full size (eight streams, a 3-bit stream
number), and eqy proves it equivalent on the select block taken out at that size. The same proof
with seven streams fails, so it is not vacuous. The table then had 42 rows: 38 killed, 3 proved
equivalent and 1 waived.

M03 (token test of a control bucket) has left the table since, because its line is gone: the bucket
now keeps the tokens it holds rather than those spent. The table has 41 rows, and the results above
are of the runs made before it left.

M49 was not drawn. It drops the shared term from the scheduler's wait for a settling context, so
that a context whose stream has another context waits as a single-ring one does. The unit test of
the schedulers with seed 1 kills it in its case of stall turns with shared streams, where a port
idled while only a shared context would have waited. It was run alone under the mutant runner, on
a copy whose table held only this row, after the unmutated run of the test passed. The table now
has 42 rows.

Deliberately broken copies
--------------------------

These are deliberate test bugs. Each was applied to a copy of the design, never to the product,
using the lines and faults of five rows of the mutant table, and one top-level test was run on the
copy with seed 1. Every run failed.

=====  ==========================  ============  ==========================================================
Row    Fault                       Test          Seen
=====  ==========================  ============  ==========================================================
M12    stream beat counter         stream_one    assertion in the stream unit, wrong trigger address
M07    read chunk ready            host_rand     assertion in the reorder buffer, requesters never done
M01    control link credit         modreg        assertion in the control network (the scoreboard passed)
M22    memory read data valid      readout       assertion in the tracker, cycle watchdog
M25    barrier completion          flush_lap     assertion in the ordering unit, completion with no barrier
=====  ==========================  ============  ==========================================================

The unit tests of the fence and clear were checked the same way. These are deliberate test bugs
too, each applied to a copy and run with seed 1, and every run failed. The rows of the requester
bridge were run against its unit test with the SLVERR completions of the fence.

====================================================  ==============  ========================================
Fault                                                 Unit test       Seen
====================================================  ==============  ========================================
tracker error completion stops one beat short         crn_tracker     port quiet with bursts incomplete
tracker requester clear frees the issued tags         crn_tracker     tags left busy after the clear
instead of the others
tracker lookup not stopped by a memory fence          crn_tracker     assertion, memory data after the fence
tracker issued orphaned tags not timed                crn_tracker     assertion, orphans never time out
tracker orphaned completions end one tag a cycle      crn_tracker     assertion, port quiet late
requester bridge ``ARREADY`` not gated by the fence   crn_req_br      assertion, ready high while fenced
reorder buffer slot table not cleared                 crn_req_br      assertion, quiet falls in the clear
fenced R beat already on offer turned to SLVERR       crn_req_br      R response differs, assertion
fenced B given before the burst's last W beat         crn_req_br      B before all W beats were sent
fenced bridge never retires                           crn_req_br      quiet low after the bound
fenced wait bound one cycle too long                  crn_req_br      quiet low after the bound
reorder slots not completed while fenced              crn_req_br      cycle watchdog
write data queue not emptied while fenced             crn_req_br      cycle watchdog
requester quiet without the write contexts            crn_req_br      quiet with bursts open, assertion
memory bridge read beats not dropped while fenced     crn_mem_br      response passed on while fenced, assertion
circuit write timer off during an acquisition fence   crn_mem_br      acknowledge timeout differs
circuit write bound set by another stream's fence     crn_mem_br      acknowledge timeout differs
stop or flush write not refused without a free slot   crn_regs        pulse without a free slot, assertion
hand-over of a module barrier gives a register slot   crn_acq_in      slot given back that was never taken
write buffer cells of a cleared requester kept        crn_xbar_queue  cell conservation assertion
descriptors of a failed memory port not dropped       crn_acq_in      descriptor offered, assertion
dropped beats offered on the write data path          crn_acq_in      write data beat never issued
drop started at the fence, not at bridge quiet        crn_acq_in      issued count passes the bridge's issues
drop started in the second fence cycle                crn_acq_in      descriptor hidden before bridge quiet
memory failure while stopping not recorded            crn_acq_in      last address of the final record
teardown output shows the highest fenced port         crn_circuit     acknowledge state differs, pair oldest
later failure replaces the last position              crn_acq_in      last address of the final record
packet ended neither by the fence nor by the clear    crn_xbar_pe     assertion ``packet_ends_at_fence``, packet
                                                                      not continued, link not quiet while fenced
port fence raised one cycle after its break           crn_contain     fence differs from the model, assertions
                                                                      ``fence_on_break``, ``fence_rises_on_break``
port fence dropped when its clear starts              crn_contain     fence differs from the model, assertions
                                                                      ``fence_falls_with_clear``, ``clear_only_when_fenced``
====================================================  ==============  ========================================

These faults were run on the design of release 1.0 and were not run again on the design with
rings on several memory ports. Two of them now describe intended behaviour and no longer hold as
faults: a lost ring drops its descriptors from the cycle after the circuit table's pulse, not at
the bridge's quiet (see "Lost rings" in the specification), so the two rows on where the drop
starts are of the earlier design only. The row of the teardown output describes the merged
acknowledge state, which the circuit table no longer has: it gives the state of each ring.

The unit test of the register block with several module accesses outstanding was checked the same
way. These are deliberate test bugs, each applied to a copy of the register block and run with seed
1, and every run failed.

====================================================  ========================================
Fault                                                 Seen
====================================================  ========================================
response matched without its serial number            read data of another access
response matched without its source module            SLVERR where OKAY was due
response given before its access ended                SLVERR where OKAY was due
timeout wins over a fence in the same cycle           timeout reported for a fenced access
withdrawn request sent when it reaches the head       request sent ahead of an older access
request queue room not checked                        assertion, request queue head overwritten
close kept after the tag's timeout                    close of a tag that is not open
timeout reported with another tag's register index    timeout not reported with its index
timeout of an unsent access reported                  assertion ``sent_timeout_reported``, timeout of an
                                                      access that was never sent reported
timeout reported with the closing tag's index         assertion ``report_names_access``, timeout not
                                                      reported with its index
====================================================  ========================================

The same unit test was run with seed 1 against the register block as it was before the changes
that keep a module's quiet free of the accesses held at the port, leave the timeout of an unsent
access unreported and never send a close in the cycle of its tag's timeout. That design failed
with each of the following, and the current one passes all three listed seeds.

=======================================================  ==============================================
Behaviour of the earlier design                          Seen
=======================================================  ==============================================
quiet low while an access to the module is held at the   port not quiet with only an access held at the
port                                                     port, fenced port not quiet while an access to
                                                         it is held at the port
held access started with a tag once the fence fell       access held at the fence took a tag, read and
                                                         write held at the fence sent
timeout of an access never sent reported                 timeout of an access that was never sent
                                                         reported
close sent in the cycle of its tag's timeout pulse       close of a tag in the cycle of its timeout,
                                                         assertion ``close_of_ended_access``
=======================================================  ==============================================

Not covered
-----------

The fence of a timeout is placed only once its entry is read from the log, so the monitor records
what the port shows until then and checks it against the fence afterwards. The containment reset length is programmed to 0 (acting as 1),
37, 48 and 200 in some tests and left at 64 in the others. The register test's writes to
``PORT_ENABLE`` are not followed by the model. The reference model does not follow the
containment stop of a running stream, so contain_stream ends the module's flow before the fault
and does not arm the stream again. The top-level tests of the processing
egress do not check the scheduling rules cycle by cycle (bucket levels, the order of two
contexts, which slots are open to control flits). They check the outcome at the engine and the
rates. No test sends an engine a message of the ordering unit. The scheduling rules are checked by
the unit test of the processing egress (``dv/unit/crn_xbar_pe``), described in "Careen-SW
interface specification" under "Processing egress". A completion seen in ``STREAM_DONE`` is
read by polling, so it is checked against the acknowledged writes at the time of the read, and
only the completion message to the module is checked at the cycle it arrives.

A trigger that an acquisition port counts without sending its word, or sends without counting it,
around the rise of its fence does not show in a trigger record, because the clear that follows
resets the count. There only the words at the port are checked.

A register stop or flush that merges into a waiting one of its kind is not visible at the ports.
reg_barrier_merge counts a merge for every pulse accepted with OKAY that leaves no completion of its
own, so it cannot tell a merge from a pulse that the stream lost, and only the two writes at its end
show that the slots came back. Its sweep reaches merges at fixed offsets, and the test fails when it
reaches no stop merge or no flush merge. The quiet limit of the sequencer is tested behind a silent memory port for the host only, not
for an engine or a held port, and the late response of a module to an access that timed out is never
sent, since the module model drops it for good. The tests of several outstanding module accesses run
at the full size (four module tags) only.

The unit testbenches of ``crn_circuit``, ``crn_ctl_net``, ``crn_fifo``, ``crn_order`` and
``crn_ram_1r1w`` take their own seed from ``+seed=N`` and otherwise use 1. The test runner passes
each listed seed as ``+seed=N``, so the listed seeds differ in the stimulus as well as in the initial
state and the defines.

The ordering unit's testbench fails unless every case it counts is reached, and it runs directed
cases after the random traffic drains. One of them completes with success a barrier whose covered
count is at or below a write that got an error response first, while an older write on another
context of the stream was still owed. The random traffic of the reduced configuration reaches that
case at most a few times per run, and in most seeds not at all, because an error response to a
write of an earlier acquisition no longer marks the stream.
Another directed case hands a context to a second stream while an error response of the first
stream on it still waits for the merge, because another context of the first stream answers an
error in every cycle, and then fails the second stream's first write there. Both streams' flushes
must complete with an error. The environment of the testbench keeps a stream to one context per
memory port, as the circuit table does.

The acquisition input's unit test ends with directed cases of a ring lost at the edges of its
pulse: a burst issued in the first fence cycle, for a ring of a ring set and for the one ring of a
single-ring stream, a removed ring lost while it retires, a beat stored at a lost ring's read
position in the cycle of the pulse, the stop that entered Stopping completed in the cycle of a
pulse, and a cut segment that joins a gap run after a ring of the run was lost. The testbench
times these pulses from the state of the stream stage and the segment buffer and checks there that
each case was reached. The expected addresses come from the ring geometry, as in its other cases.
A last case loses a ring of seven segments with its oldest unacknowledged beat past the next
multiple of 2^16 above its origin. The lost-ring unit sums the distance from the origin 16 bits at
a time, so the carry between those parts is used, and a segment count other than a power of two
makes the remainder depend on every bit of the distance.

Directed cases then take a disabled entry at a segment boundary of a running stream, with one ring
and with a ring set. The stream must place a stop of the post-trigger source that covers the beats
before the boundary, discard every later beat, leave no ring owing beats and ignore an arm until an
enabled entry is taken again. A register stop that reaches the stream in the cycle of that hand-over
must leave after the disable stop. Two more cases hand the disabled entry while containment is about
to stop the stream, in the cycle of a memory teardown at a boundary and in the cycle after a fence
of the acquisition port with eight beats in the bulk FIFO on both sides of a boundary. The
containment stop must then be the only stop, and every beat in the FIFO must be accepted.

The statistics counters whose events happen inside the switch (``SEG_DROPS``, ``GAP_RECORDS``,
``GAP_BEATS``, ``TAG_WAIT``, ``MESSAGES`` and ``HOLD``) are checked against bounds in each period
and against exact totals at the end only, as `Statistics`_ gives. The lower bound of ``TAG_WAIT``
is taken for pe1 in the tag phase only, because elsewhere a requester may wait for a reorder slot
rather than a tag. The unit tests of ``crn_regs`` and ``crn_acq_in`` check those counters cycle by
cycle against their own references. The statistics monitor finds the protocol breaks of the
acquisition links only, so ``CONTAINED`` of a processing or memory port is bounded by the resets of
that port seen during the whole test, and no statistics test contains those ports or the host.
