Design review
=============

The plan was reviewed before design work began, and again later by reading it against the
requirements. Each finding below gives the failing case, its severity, the fix now in the design
and the test or run that covers it. A row whose test has not landed says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - Segment slots freed only when all 64 beats are read strand up to 63 beats, so a 1 us stall
       that starts with a few beats across a segment boundary drops a segment.
     - critical
     - One 256-beat circular buffer freed beat by beat. A segment is admitted when its first beat
       finds space, and a segment cut short by a full buffer is discarded whole.
     - top-level stall_phase: 1 us stalls at every fourth beat of a segment pass, a 1.3 us stall
       that starts with about 20 beats unwritten drops a segment (known issue). Unit test
       crn_acq_in covers drops and rollback
   * - R2
     - One control credit pool per acquisition link lets an event for a congested engine block a
       register response and a flush until a healthy port times out.
     - critical
     - Separately credited classes (response, barrier, events per destination). Responses are
       exempt from the token bucket and their credit comes with the request.
     - top-level modreg: every module at its event cap, pe0 withholding credits, 11 switch cycles
       per register access. top-level pe_r2: the same with both engines live and pe0 stalled,
       11 switch cycles per register access, a flush from every module completing within 145
       cycles, host and pe1 events flowing and nothing logged
   * - R3
     - Moving a running stream to another memory port strands its backlog on the old port or
       completes a flush early.
     - critical
     - Descriptors carry their port, the old context keeps its slots until its last write is
       acknowledged, and a barrier waits for every port holding the stream's writes.
     - top-level reconfig: a move of a running stream while the old port stalls, with flushes and
       a stop during the move
   * - R4
     - Barriers compared on ring positions complete at once after a stall longer than one lap.
     - major
     - Free-running sequence numbers for accepted, issued and acknowledged beats. Barriers compare
       those.
     - top-level flush_lap, and the barrier models (make model)
   * - R5
     - Circuit writes had no response timer, so a lost write response hangs a stop forever.
     - major
     - An age timer on each circuit context's oldest unacknowledged burst reports a memory
       response timeout, and the pending barrier completes with an error.
     - top-level no_bresp, unit tests crn_mem_br and crn_order; top-level contain_barrier_wait
       breaks a memory port while a flush waits on it, which must complete with an error (fails,
       see the known issues)
   * - R6
     - Admission double-counted a change that keeps a stream on its port, rejecting any
       reconfiguration at full load.
     - major
     - A same-port change counts once, with the larger slot count.
     - top-level reconfig (a new slot count on a full port accepted), unit test crn_circuit
   * - R7
     - Two same-ID writes to one address become different memory IDs and the memory may complete
       them in either order.
     - major
     - A write waits while an earlier unacknowledged write of the same requester and AXI ID
       overlaps it.
     - top-level same_id_wr, unit test crn_req_br
   * - R8
     - Eight reorder slots per memory port limited a ring readout from one port to half rate.
     - major
     - Every reorder bank holds all 32 slots of its requester.
     - top-level readout: 32 bursts outstanding on one port, 1.000 beats per cycle at 200 cycles
       of latency
   * - R9
     - Fixed tag reservations capped two busy requesters at 48 tags.
     - major
     - No reservation, 32 tags per requester at most.
     - top-level tags (the third requester gets a tag after one free), unit test crn_tracker
   * - R10
     - Independent DWRR rounds on the four memory ports add their errors and miss the 5% share.
     - major
     - One deficit ledger per requester shared by the four schedulers.
     - unit test crn_xbar_sched (worst window 4.2% over 100 seeds, and the closed-loop tags
       cases); top-level dwrr (every window within 5%)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S1
     - Sequence numbers only as wide as the buffer plus the writes in flight wrap during a long
       gap, so a flush issued after a 6 us stall looks already acknowledged and completes with
       stored beats unwritten. Long post-trigger counts alias the same way.
     - critical
     - Accepted, issued, acknowledged and covered sequence numbers are 64 bits and never wrap.
     - unit test crn_acq_in (a flush after 2,744 beats dropped into one gap covers all of them),
       unit test crn_order (sequence jumps of 2^32 and across bit 63), write pipeline model with a
       4-bit counter shows the early completion (make model)
   * - S2
     - A module's register response to the host queues behind an event for the host that waits for
       software, and software waits for the register read, so the read times out and a healthy
       module is contained.
     - critical
     - Responses and host events from a module travel in separate queues to the register block.
       Responses are always accepted, so they never wait behind an event.
     - top-level modreg_events_full: with the host event store full and every module's host
       events held back, register accesses to every module take 11 switch cycles; the events
       then drain in order, and the containment monitor fails the test on any port clear that
       no break caused
   * - S3
     - Discarding a partial segment already sent to a processing engine leaves the processing
       reader ahead of the write position.
     - major
     - The processing reader takes only completely stored segments, plus the last partial one after
       a stop, and every dropped or abandoned beat of a copied segment is covered by exactly one
       gap event.
     - top-level pe_s3: stalls that drop segments part way through while pe0 keeps up, with no
       beat of a dropped segment at the engine and a gap event for every run (1,280 and 1,536
       beats dropped, 20 and 24 gap events). Unit test
       crn_xbar_pe: every sent beat must belong to a completely stored copied segment, under
       memory stalls that cut and drop segments; a copy of the reader that took a segment still
       being stored failed at once. Top-level pe_copy and pe_withhold
   * - S4
     - The trigger mark is only a flag, so the trigger record can pair one trigger's beat with
       another trigger's timestamp.
     - major
     - The module numbers its triggers from reset and sends the number modulo 16 with the mark.
       The stream keeps the last 16 timestamps under the same number and records the matching one.
     - unit test crn_acq_in: a second trigger before the marked beat, a trigger just before arming,
       and more than 16 triggers from reset; top-level trigger checks records with trigger numbers
       above 16
   * - S5
     - Round-robin grants of freed tags hold the host to half the bursts at weights 4:2:1, below its
       share, when three requesters saturate.
     - major
     - A freed tag goes to the waiting requester that holds the fewest tags for its weight, so the
       host can hold up to 32 at 4:2:1 and the engines share the rest.
     - unit test crn_tracker (tags held in proportion to the weights); top-level dwrr (every window
       within 5%)
   * - S6
     - A requester served alone on one port builds debt in the shared ledger that starves it on
       another port.
     - major
     - Charge the ledger only for bursts served while another requester waits at that port, limit
       the debt, and serve a head that has waited a fixed number of rounds. A requester held back
       by the tags that used the port within the last 1,023 cycles also counts as waiting there.
     - unit test crn_xbar_sched: pe1 alone on port 1 for 450,000 cycles, then on port 0, gets its
       share there within 3.9%

Third review
------------

This review covers port containment, the processing egress and the reworked barrier path, read
against the requirements and the specification. Every fix below is in the design.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - T1
     - Module 1 withholds its control-link credits, so a completion of stream 1 is offered and
       waits. The single offer blocks every other stream's completion message, stream 2's eight
       ordering slots stay held, and its post-trigger stop waits in the port, so stream 2 stays in
       Stopping for as long as module 1 withholds.
     - critical
     - The control network gives the ordering unit the room of each of its destination queues,
       and the unit offers in round robin only streams whose queue has room, passing over for one
       cycle the stream of the message just offered. An offered message is taken at once, so a
       withholding module holds only its own stream's slots and messages.
     - top-level withheld_completions (module 0 withholds while stream 1's flushes at their cap
       complete), unit test crn_order (directed case of withheld credits); both fail on the unit
       before the fix
   * - T2
     - pe0 breaks while stream 0, copied to it, is Armed at beat 10 of a segment and its module
       sends no bulk beat. The entry without the copy waits for a segment boundary, so pe0's
       context never retires, port 8 never reports quiet, and every later containment waits for
       the sequencer.
     - critical
     - Real in the circuit table, whose engine quiet waited for every context on the engine.
       Contexts of a fenced engine now leave its calendar at the fence and are freed by its clear,
       as for a failed memory port, and the table ties the engine's quiet high. The reader's side
       (abandoning the copy to a fenced engine) is the processing egress's.
     - ``dv/unit/crn_circuit`` directed step "a fenced engine" (seeds 1 to 3), and the
       assertions ``fenced_engine_freed``, ``fenced_engine_off_calendar`` and
       ``fenced_engine_quiet``
   * - T3
     - Acquisition port 0 breaks while stream 0 is copied to a healthy pe0 that withholds bulk
       credits. The stopped stream's writer never needs the space, so the reader keeps its segment,
       the pe0 context never retires and port 0 never reports quiet.
     - critical
     - The reader abandons every copied segment while the stream's acquisition port is fenced,
       with gap events to engines that are not fenced, and a waiting gap event no longer holds the
       stream's processing contexts then, so they retire.
     - ``crn_xbar_pe`` unit test, teardown case (pe0 holds back both lanes, stream 0 stops and
       its acquisition port is fenced). The earlier reader fails it.
   * - T4
     - Stream 0's copy moves from pe1 to pe0 for segment S-1 and back to pe1 from S. S-1 is
       abandoned and its gap event waits, S is dropped by the writer or abandoned meanwhile and
       joins the run, and the one event goes to pe0. pe1 receives S+1 right after S-2 with no gap
       event, so it splices samples without knowing.
     - critical
     - Runs and gap events are kept per stream and engine. A loss for one engine joins only that
       engine's waiting event, and packets wait only for the event of their own engine.
     - ``crn_xbar_pe`` unit test, whose coverage check is now per engine. The earlier reader fails
       it with seed 1 in its final check (a pe0 beat that no gap event to pe0 covers).
   * - T5
     - pe0 withholds its control-lane credits while a gap event of stream 0 for pe0 waits, or its
       bulk credits while the event waits behind an abort flit. The stream's packets to pe1 also
       wait, so pe1 gets nothing from stream 0 for as long as pe0
       withholds, against the 2% isolation target.
     - major
     - The gap event per stream and engine of T4. A stream's packets wait only for the gap event
       of their own engine.
     - ``crn_xbar_pe`` unit test, isolation case (pe0 holds back both lanes while it owes stream 0
       a gap event, and the copy moves to pe1). The earlier reader sends no packet of stream 0 to
       pe1 in 4,000 cycles, the fixed one 91.
   * - T6
     - Memory port 1 times out and the sequencer takes it. The host then breaks a rule while its
       tag 40, issued on port 1, waits for its error completion. The tracker never completes to a
       fenced requester, and nothing says that orphaning ends the wait, so port 1's tracker quiet
       waits for the host, whose sequence waits for port 1.
     - critical
     - Not a deadlock in the design. The tracker already let the error completion of an orphaned
       tag finish without a beat, one tag per cycle behind the port's other waiting tags, so port
       1 became quiet. The rule is now stated in the specification, and orphaning ends a pending
       error completion at once, so a memory port is quiet in the cycle after the requester's
       fence. The tag stays busy until the port's clear.
     - unit test crn_tracker, two directed rounds that fence a memory port with six reads of one
       requester issued and fence the requester in the next cycle. The port must be quiet in the
       next cycle. The previous design passes the same rounds with a bound of 128 cycles and
       fails the one-cycle bound. Assertions quiet_never_waits_on_fenced_requester and
       orphan_owes_nothing
   * - T7
     - Stream 0 has an accepted move from port 0 to port 1, with a context reserved on port 1,
       when port 1 fails. The teardown does not say that a reserved context counts, and if it
       does not, the change is applied during the fence, the stream's writes queue for a port whose contexts the clear
       then frees, and the stream never writes again.
     - critical
     - Not real as written in the circuit table, which counted a reserved context as a context
       on the failed port and so tore the stream down (stopped, although its old port was
       healthy). The reserved context now drops the waiting change at the fence, the stream keeps
       its entry in force and its circuit on the old port, and the change is reported with
       ``RejPortDown`` (``RejBusy`` before multicast). A stream that takes the change in the
       first cycle of the fence is torn down.
     - ``dv/unit/crn_circuit`` directed step "a move whose target port fails" (seeds 1 to 3),
       and the assertions ``no_reservation_on_failed_port`` and ``cancel_keeps_entry``
   * - T8
     - Stream 0 moves from port 0 to port 1, and a timeout on port 1 stops it with an error while
       port 0 still owes a write. After port 1's bring-up the stream is committed to port 2 and
       armed, and port 0 then answers the old write with SLVERR. Every barrier of the new
       acquisition completes with an error until the next arm.
     - major
     - The ordering unit records the stream's accepted count at each arm, and an error response
       marks the stream only when the burst's first sequence number is at or above it.
     - unit test crn_order, directed re-arm case (an old port's SLVERR after the arm leaves the
       flush clean, an error of the new acquisition still marks it), which fails on the unit before
       the fix
   * - T9
     - A 1 us stall starts, and by cycle 120 module 0's flushes at its cap fill the ordering
       unit and the port. The host writes flushes to ``CONTROL`` at cycles 130, 150 and 170. The
       third waits to be placed, so the stream takes no bulk beat from cycle 170 to past 450 and
       the link is held back for about 270 cycles, while the segment buffer has room.
     - major
     - The register port counts each stream's two register barrier slots, which the stream gives
       back at each hand-over, and refuses with SLVERR a ``CONTROL`` stop or flush that finds no
       free slot, so the third flush no longer holds the bulk path.
     - crn_regs unit test, refused control writes; crn_acq_in unit test, register slots given
       back
   * - T10
     - ``MEM_TIMEOUT`` is 0, which disables the circuit write timer, and memory port 1 holds back
       the B of stream 3's writes. Acquisition port 3 breaks, and its quiet waits for the stream's
       retiring context on port 1 and its descriptor queue, so the sequencer is held for as long
       as the memory withholds.
     - major
     - While the acquisition port of a context's stream is fenced and ``MEM_TIMEOUT`` is 0, the
       context's write timer runs with a bound of 2^20 cycles, and its timeout contains the memory
       port, which releases the acquisition port's quiet.
     - crn_mem_br unit test, containment bound phase
   * - T11
     - The host is the only requester on memory port 2 when it breaks a rule, and port 2 then stops
       taking AR requests. The host's issued tags there become orphaned and are no longer timed,
       so port 2 is never contained, the host's queued bursts there are never granted, and the
       host's quiet, and with it the sequencer, waits for the memory.
     - major
     - Issued orphaned tags stay timed. Their timeout is reported as a memory timeout of their
       port, which contains the port, and the port's clear frees them. No completion goes to the
       requester, and a tag that is orphaned and then held by its port's fence is not timed.
     - unit test crn_tracker, two directed rounds in which a fenced requester's issued bursts on
       one port are never answered. Each must time out once on that port, and the port's fence
       and clear free them. The previous design reports no timeout and fails. Assertion
       issued_tag_timed


Fourth review
-------------

This review covers several module register accesses outstanding at the register port, and the
containment sequencer's quiet limit, its port resets from flops and the circuit table's teardown
output, read against the requirements and the specification. Every fix below is in the design.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - U1
     - ``MOD_TIMEOUT`` is 0 and module 1 never answers four reads. Four switch register reads
       wait behind them, so the read channel has eight accesses started and a read of module 0
       is held at the port. Module 0 breaks, but its quiet waits for the held read, which starts
       only once module 1 answers, so port 0 is retaken every 4,096 cycles and never reset. The
       same follows from a host that holds ``RREADY`` or ``BREADY`` low.
     - major
     - A module's quiet counts only the accesses that hold a module tag. A held window access
       that sees its module's fence ends with SLVERR without a tag when it starts, even after
       the module is brought up again.
     - unit test crn_regs, accesses held at a fenced module's port on both channels, with the
       fence dropped before they start. The previous design fails it
   * - U2
     - ``BUCKET`` gives one token in 255 cycles and ``MOD_TIMEOUT`` is 200. The third of three
       reads to module 3 waits for a token past its tag's timeout, and the timeout is reported,
       so module 3 is contained and its stream torn down although the request never left.
     - major
     - An access whose tag times out before its request is sent ends with SLVERR and is not
       reported.
     - unit test crn_regs, reads and writes held by the network until their timeout, and the
       random runs with a slow network. The previous design fails it
   * - U3
     - ``MOD_TIMEOUT`` is lowered so that four open tags of module 2 expire together and are
       reported one per cycle. Tag 3's response ends its access before its pulse. The text let the
       pulse report a timeout of the answered access, end a new access given tag 3, or, with
       ``MOD_TIMEOUT`` set to 0 before the pulse, leave tag 3 held for ever.
     - major
     - A pulse applies only to the access that held the tag in the cycle before it, and ends
       nothing when that access has ended. The tracker takes a close up to the cycle in which the
       tag is picked for its pulse, so every tag is freed once by its close or its pulse, and the
       register block sends no close in the cycle of its tag's pulse.
     - unit test crn_regs, module answers around the timeout with ``MOD_TIMEOUT`` rewritten, 0
       included, under traffic. It counts the pulses that meet an answered access, and the
       previous design fails it by a close in the cycle of its tag's pulse
   * - U4
     - Stream 0 moves from memory port 0 to port 1. Its retiring context on port 0 has beats 1000
       to 1099 unacknowledged, its live context on port 1 has beats 1100 to 1199 acknowledged, and
       1,200 beats are issued. Ports 0 and 1 fail in the same cycle, or two cycles apart before the
       record is final. The teardown output shows the state of the higher-numbered port, and a
       later failure replaces the position, so ``LAST_ADDR`` claims beat 1199 although port 0
       dropped the B responses of beats 1000 to 1099.
     - major
     - The teardown output merges the failed contexts of the stream and shows the lowest oldest
       unacknowledged sequence number among them. The stream keeps the lowest position of every
       failure since its arm until the record is final, so a later failure never raises it.
     - unit test crn_circuit, directed pairs of failed ports with the older beats on the lower and
       on the higher port, failing in one cycle and two cycles apart in either order. Unit test
       crn_acq_in, two failures two cycles apart with the older position first and last. The
       previous design fails both

Multicast review
----------------

This review covers multicast of one stream to several rings. It read the requirements and the
plan with its section on multicast and worked cases through it. The covering tests are top-level
tests of ``make test`` unless a row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - M1
     - A 27-slot stream has rings on mem0 and mem1, and mem1 stops for 1.4 us. The buffer fills 28
       beats into segment 4, which the mem0 ring has already written. Segment 4 becomes a gap, and
       the mem0 ring holds a gap record with data of a dropped segment behind it.
     - critical
     - A ring writes a beat of the segment still being received only while the free space of the
       buffer covers the rest of that segment.
     - mc_long_stall: stalls beyond 1.3 us on one ring's port at several phases of a segment,
       every ring holding the whole segment or its gap record
   * - M2
     - A ring removed while its port stalls is added back with a new base before the old ring
       has drained. Two contexts of the stream on one port share its ID, so acknowledgements go
       to the wrong context and a flush completes early.
     - critical
     - A ring added where a removed ring of the stream still retires takes that context over as a
       change on the same port, counted once with the larger slot count.
     - mc_reconfig: a ring removed and added back on a stalled port, with a flush covering the
       old ring's last beats. Unit test crn_circuit: takeover of a retiring context
   * - M3
     - A stream on mem0 drops segment 4 in a stall, and a commit adds a mem1 ring at segment 5.
       Segments 5 and 6 are dropped too and merged into the earlier gap, so the mem1 ring gets no
       gap record and holds stale memory.
     - major
     - Gap descriptors merge only within one ring set, and every hand-over opens a new
       descriptor.
     - mc_reconfig: a ring added during a long stall that drops segments on both sides of the
       hand-over
   * - M4
     - Both rings of a stream move while their old ports stall. Four readers share the read port
       in turn, the draining rings fall further behind and the buffer overflows into segments of
       the new rings.
     - major
     - The read port serves the ring whose next beat is oldest first, round robin among equals,
       and a ring whose bridge cannot take a beat takes no read cycle.
     - mc_reconfig: both rings of a stream moved during a 1 us stall of their ports, no beat lost
   * - M5
     - A re-base of the mem1 ring waits for its hand-over when mem1 is contained, and the
       hand-over brings the ring back onto a port in reset.
     - major
     - Fencing a memory port cancels every pending change that places a ring on it, and
       admission rejects a ring on a port that is fenced or not yet brought up.
     - mc_contain: containment of a port while a change onto it is pending, and a commit onto it
       during its bring-up. Unit test crn_circuit: cancellation and ``RejPortDown``
