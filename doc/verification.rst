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
seeds every random choice of the testbench and the model. A cycle watchdog (``+max_cycles=N``
overrides each test's own limit) ends a run that hangs. A run ends with the line
``TEST PASSED <name> seed=<n>`` only when every check passed, at least one check ran and the
scoreboard is empty. Otherwise it ends with ``$fatal``. The tests of ``dv/top/tests.list`` run
under ``make test``, some of them a second time from a random initial state of the design.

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
                                  words answered after a programmable module time. Counts trigger
                                  words and marks the next beat with the trigger number modulo 16.
                                  Sends events and flushes at its token-bucket cap, or single
                                  barrier messages, when asked. Fault knobs for flits without credit
                                  and for every malformed-flit rule.
memory controller          4      AXI4 subordinate over a sparse byte memory. Random latency, write
                                  responses reordered across IDs, read data interleaved across IDs,
                                  random ready, refresh-like stalls and stall windows of any length.
                                  Fault knobs for a write response that never comes, an unknown ID and
                                  a wrong RLAST. Checks the AXI4 rules of the manager side and the
                                  memory burst format of the specification.
AXI4 manager               3      Host, pe0 and pe1. Random INCR, WRAP and FIXED bursts of every size,
                                  aligned and unaligned, with random strobes, IDs and ready. A burst
                                  that overlaps one in flight waits, except writes of the same ID,
                                  whose order the switch must keep. Every read byte is checked.
register manager           1      AXI4-Lite accesses one at a time, with offsets taken from the
                                  software header through the C side, so the header is tested.
trigger source             1      Timestamped trigger events, single or in runs.
processing engine          2      Receive queues of 16 entries per lane, whose credits are advertised
                                  after reset and returned per freed entry after a random delay.
                                  Knobs free bulk entries at a fraction of the link rate, stall the
                                  engine, or withhold the credits of either lane. Checks every flit
                                  against a held credit, the sideband rules of bulk, abort and control
                                  flits, and that packets of different streams never interleave.
                                  Records every beat and control message with its cycle and its
                                  position inside the packet it interrupts.
cover monitor              1      Cover groups over the switch's ports.
=========================  =====  ========================================================================

Every bulk beat describes itself: its first word is the module's send number, the second holds a
tag, the stream number and a hash, and the rest is derived from the hash. A beat written in the
wrong place is reported by stream and send number.

Reference model and scoreboard
------------------------------

The model follows each stream through the stream states of the specification from the flits the
modules send, in link order, and from the register controls. It numbers the accepted beats,
records the ring address of each, places every barrier with its covered count, and keeps the
trigger record. The memory models report every write beat. A write with a circuit ID is compared
with the model's next beat of that stream: port, ring address and all 512 data bits. A gap record
in its place is checked instead and accepted only when it is consistent:

* its first sequence number is the next beat to be written, and its address field and its write
  address are the ring address of that beat,
* it starts a segment, or continues a dropped segment after a barrier,
* it ends at a segment boundary, at a barrier or at the end of a stopped stream,
* no data beat of a segment follows a gap record inside that segment,
* the tests whose stall profile allows no loss accept no gap record at all.

Which segments are dropped depends on timing, so the model takes the drops from the gap records
and checks them as above. A stream moved to another memory port is followed in the same way: its
first write on the new port must start a segment accepted after the commit, and from that beat on
the new port holds the stream's writes. The writes and write responses of each port are checked
in order. Every write response of a circuit acknowledges the beats that its burst covered.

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
module sent on that class. Where a test expects a copy to be whole, it also requires no gap
event and no undelivered beat.

Requester reads are checked byte by byte against a reference of the global address space, updated
by each write when its response returns, with the address map of the specification
(``local = {global[39:14], global[11:0]}``, port ``global[13:12]``). Ring lines hold what the model
predicted for them. Lines of dropped segments are not checked on readback, and the readback
reports how many it skipped.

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
                      software header, and the containment and processing counters read 0
                      after a snapshot.
stream_eight          All eight streams at 96 Gb/s, two circuits of 27 slots per memory       target: no lost beat at 96 Gb/s;
                      port, the memory stall profile of the specification, host and           ring wrap on the trigger beat
                      processing traffic saturating every port, events at their cap. No gap
                      record is accepted. Each trigger beat falls on the ring's last
                      address.
stream_eight_flush    The same with every module also sending flushes at its token-bucket     target: control at its cap
                      cap, sharing the bucket with its events.
stall_phase           One circuit per memory port. Stalls of 450 and 585 cycles started at    R1
                      every fourth beat of a segment (seed 1) or at every beat (seed 2,
                      ``+phase_step=1``), and a 450-cycle stall followed by a refresh-like
                      stall. A gap record is an error, and checking goes on behind it.
long_stall            A stall longer than the buffer absorbs. Gap records checked for         gap records
                      consistency, counters and readback, and a second stream on another
                      port unaffected.
flush_lap             Flushes on an 8 KiB ring issued after stalls longer than one lap, from  R4
                      the link and from a register.
no_bresp              The memory never answers one circuit's writes. The timeout is logged    R5
                      and the pending stop does not complete as a success.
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
modreg_events_full    Every module sends host events until the host event store holds its     second design review S2
                      depth and every module's host events wait for credit. Reads and writes
                      of registers of every module then each take at most 24 switch cycles
                      plus module time, with no SLVERR and nothing logged. The store is then
                      drained, and every event sent is read back once, in order per module.
trigger               Runs of triggers, alone and under load. Every trigger word reaches      target: 8 cycles, same cycle at
                      every port exactly 8 cycles after the input, with the event as data.    every port
                      Trigger records with trigger numbers above 16.
errors                Credit overflow of the response and host event classes, every           containment (logging part)
                      malformed-flit rule, each logged with cause, port, detail and the
                      cycle of the flit, raising ``irq_o[0]``, while a stream on another
                      port runs. The faulty port then still carries a stream. A seventeenth
                      credit from an engine and two host bursts that break AXI4 rules are
                      logged too.
mem_errors            Write responses with an ID outside the switch's space and for a tag     memory port checks
                      with no write, an early RLAST, each logged with cause, port and
                      detail. Memory SLVERR on reads and writes is forwarded and not logged.
mod_timeout           A module that never answers and one that answers late: SLVERR after     module timeout
                      ``MOD_TIMEOUT``, the timeout logged, the late answer dropped.
reset_mid             Global reset in the middle of stream, requester, event and register     reset requirement
                      traffic, then a register read, a host read and a bulk beat in the
                      first cycle after reset, reset values, and a full stream.
dwrr                  Host, pe0 and pe1 saturating at weights 4:2:1 on the bandwidth that     target: 5% share, 2% isolation;
                      eight full-rate circuits leave, over 10,000-cycle windows, with and     R10
                      without refresh-like stalls, then pe1 withholding ready.
pe_copy               Three streams at 96 Gb/s copied to the engines, two of them to pe0,     processing copy, S3
                      engines returning credits at once. Every accepted beat reaches its
                      engine once and in order in completed packets, with no abort and no
                      gap event, and the rings read back.
pe_full_rate          Eight streams at 96 Gb/s into memory with the stall profile of the      processing copies at full rate
                      specification, four of them copied, two to each engine, whose credits
                      come back 0 to 3 cycles after each flit. No gap record is accepted,
                      every copy must arrive whole, and each copy's rate at its engine is
                      printed and must be at least 99% of the stream's.
pe_slow               The copies of pe_full_rate without memory stalls. pe0 then frees one entry   target: 2% isolation for the
                      every four cycles with credits late by up to 40 cycles, and then        engines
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
                      packets of 1 to 64 beats of the other stream, and a stop after an
                      event inside a 40-beat packet. Both copies must arrive whole, each
                      ending with a short packet, and a control flit must fall inside a
                      short packet.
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
                      accepted for pe1. A running copy is moved from pe0 to pe1 and then     hand-over
                      disabled through the registers. The copy must move and end at segment
                      boundaries, the two engines together get every beat up to its end
                      once and in order, and the other copy and the rings are untouched.
====================  ======================================================================  ================================

Each test runs twice in ``make test``: with its first seed in four states, and with its second
seed from a random two-state initial state of the switch (stall_phase then at every phase).

Measured figures
----------------

Every figure below was printed by the test named, run under ``make test``, and the result covers
both of its runs (seed 1 in four states, seed 2 from a random initial state).

=============================================  ===========================  ===============================  ============
Figure                                         Target                       Result                           Test
=============================================  ===========================  ===============================  ============
switch cycles of a module register access,     24 cycles plus module time   12 cycles, idle and loaded        modreg
idle and under full bulk and event load
trigger delivery                               8 cycles, same cycle at      8 cycles at every port, 38        trigger
                                               every port                   triggers
beats lost, eight streams at 96 Gb/s with the  none                         none                              stream_eight
stall profile and saturating requesters
beats lost, stalls of 450 cycles at every      none                         none in 66 stalls                 stall_phase
phase of a segment (seed 2)
beats lost, stalls of 585 cycles at every      none                         none in 66 stalls, at most 248    stall_phase
phase of a segment (seed 2)                                                 beats held
ring readout rate at 200 cycles of latency     not given                    1.000 beats per cycle             readout
read bursts outstanding on one port at 700     32                           32                                readout
cycles of latency
frees before a third requester gets a tag      3 (the specification: 1)     1                                 tags
share of the leftover bandwidth at 4:2:1 per   within 5%                    host -5.2% to +2.5%, pe0 -4.3%    dwrr
10,000-cycle window, with and without                                       to +4.2%, pe1 -6.8% to +12.6%
refresh-like stalls                                                         (see known issues)
host and pe0 while pe1 withholds ready         neither lowered by 2% or     host +12.9% and +12.4%, pe0       dwrr
                                               more, their ratio moved by   +21.7% and +24.8%, host part of
                                               under 2%                     the two from 0.663 to 0.646 and
                                                                            from 0.662 to 0.638 (see known
                                                                            issues)
copy rate at the engine, two copies of 96 Gb/s  not given (the test asks    0.4160 to 0.4164 beats per       pe_full_rate
per engine, memory stall profile               99% of 0.4167 beats per      cycle, no gap event
                                               cycle)
memory streams and pe1's copies while pe0 is   under 2%                     memory at most 0.06%, pe1's      pe_slow
slow and while it is stalled                                                copies at most 0.39%
memory streams and copies with every module    under 2%                     memory at most 0.06%, copies at  pe_babble
sending events at its cap                                                   most 0.45%
switch cycles of a module register access      24 cycles plus module time   12 cycles                        pe_r2
with pe0 stalled and every module at its event
cap
beats of dropped segments reaching the engine  none                         none, 1,280 and 1,536 beats      pe_s3
                                                                            dropped, 20 and 24 gap events
=============================================  ===========================  ===============================  ============

Known issues
------------

These tests fail and are listed in ``dv/known_issues.list``, so they do not fail ``make test``.

====================  =========================================================================================
Test                  Issue
====================  =========================================================================================
stream_eight_flush    With every module sending flushes at its token-bucket cap beside its events, the
                      acquisition ports hold the bulk links back, and the modules' backlog passes 64 beats
                      eight times per module in the first 5,000 cycles, during the 1 us stall and outside
                      it. A flush that cannot enter the ordering unit's queue of four per stream waits in
                      its place among the bulk beats, so the beats behind it wait too. The modules model
                      an acquisition front end that cannot wait, and the testbench allows each of them 64
                      beats of backlog.
dwrr                  Some 10,000-cycle windows miss the 5% share target, pe1 by up to 12.6% and the host by
                      up to 5.2%, with and without refresh-like stalls. While pe1 withholds ready the host's
                      part of the host and pe0 traffic falls by 2.6% and 3.6%.
====================  =========================================================================================

Cover points
------------

========================  ======================================================================
Cover group               Points
========================  ======================================================================
control flit position     Position inside the bulk packet (between packets, beats 1 to 4, middle,
                          beats 60 to 63) crossed with the five classes
preemption                A control flit directly before the last beat of a packet, a barrier
                          inside a packet
requester bursts          Burst type, size and alignment, reads and writes
memory order              A write response out of request order, read data interleaved across IDs
processing link           Position of a control flit inside a bulk packet (between packets, after
                          beats 1 to 15) crossed with its kind (module event, gap event); packet
                          ends (16 beats, short after a stop, aborted), and a short packet with a
                          control flit inside it
========================  ======================================================================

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
* The switch's share of a module register read is the time from the AR handshake to the R
  handshake, less the time from the module sampling the request to the switch sampling the
  response.
* The shares of the 4:2:1 target are data beats (read and write) that each requester moves at
  the memory ports per window, against weight over the sum of weights. Each burst of a requester goes
  to a new page, so none waits on another in flight. A requester that
  withholds ready must not lower the throughput of either other requester by 2% or more, and the
  host's part of the two must move by less than 2%. Their throughput rises when the withheld
  share falls free, and that rise is not counted as a change.
* A stream is armed, and stopped or flushed from a register, only while its link is quiet, so the
  model and the switch agree on the first and the last covered beat.
* A commit cannot be decided before a read issued after its write response returns, so that read
  must show the change pending.
* The depth of the host event store behind ``EVENT_COUNT`` is 16, as the register table gives.
* A gap event covers a run of undelivered beats, which may span several dropped or abandoned
  segments, as "Gap events" under "Processing egress" gives. The tests therefore require a gap
  event for every run, not one per dropped segment.
* The rates of the processing tests are beats per cycle over windows of 8,000 cycles, compared
  with a window of the same length in which both engines keep up and no module sends events. A
  slow engine frees one bulk entry every four cycles, below the two copies it receives, so its
  copies are abandoned in part.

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

Not covered
-----------

The containment sequence and the port resets are not built, so no test covers them. A protocol
break is only checked to be logged and ``port_rst_no`` is checked to stay high. The requirement's
corner case of containment with reads outstanding on all four memory ports waits for containment,
and so does the fencing of a processing port. The top-level tests of the processing egress do not
check the scheduling rules cycle by cycle (bucket levels, the order of two contexts, which slots
are open to control flits). They check the outcome at the engine and the rates. The engine model
does not follow a port reset of its engine, and no test sends an engine a message of the ordering
or containment unit. The scheduling
rules are checked by the unit test of the processing egress (``dv/unit/crn_xbar_pe``), described
in "Careen-SW interface specification" under "Processing egress". A completion seen in ``STREAM_DONE`` is
read by polling, so it is checked against the acknowledged writes at the time of the read, and
only the completion message to the module is checked at the cycle it arrives.

No top-level test yet compares the statistics counters with the model's own count of the same
events. The ``regs`` test checks their reset values and addresses only, and the unit tests of
``crn_regs`` and ``crn_acq_in`` check the counting, the snapshot and the clear against their own
references.
