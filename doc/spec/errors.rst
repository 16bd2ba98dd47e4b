Errors and containment
----------------------

The containment unit (``crn_contain``) watches the ports of the switch and checks the protocol that
each device must keep. It sees the acquisition links, the processing links, the three AXI4
subordinates and the four AXI4 managers as inputs only and never changes a transfer. Every protocol
break it finds, and every timeout reported by another unit, is written to the error log with its
cause, its port and a detail field, and each entry written raises ``IRQ_STATUS[0]``. SLVERR and
DECERR responses from memory are forwarded to the requester and are not protocol breaks.

A protocol break or timeout also starts the containment of its port, which isolates the port,
completes what is outstanding for it, resets it and brings it back up while the other fourteen
ports keep running (see `Containment sequence`_).

Error log
~~~~~~~~~

The log holds ``errlog_depth`` entries (16). The register block shows the oldest entry in
``ERRLOG_ENTRY`` (bits 31:0) and ``ERRLOG_TIME`` (bits 63:32), and reading ``ERRLOG_TIME``
removes it.

======  ===========  ==================================================================================
Bits    Field        Meaning
======  ===========  ==================================================================================
63:32   time         cycle of the error, counted from the end of the global reset, low 32 bits
31:28   cause        see the cause table
27:24   port         port number: acquisition 0 to 7, processing 8 and 9, host 10, memory 11 to 14
23:16   dropped      errors dropped since the previous entry was written, saturating at 255
15:0    detail       cause specific, see below
======  ===========  ==================================================================================

The cycle that ends with the first rising edge of ``clk_i`` after ``rst_ni`` rises is cycle 0. The
time of an entry is the cycle in which the offending transfer was on the port, or in which the
reporting unit signalled the timeout. It wraps after 2^32 cycles (9.5 s). An error of cycle t is
in the log, with ``errlog_valid_o`` set, in cycle t+3 at the earliest.

Errors come from 39 sources in the full configuration, each of which can report at most one error
per cycle:

===========================  ===========  ==========================================================
Source                       Count        Errors
===========================  ===========  ==========================================================
acquisition link             1 per port   credit overflow, malformed flit
processing link              2 per port   credit overflow, one source per lane
AXI4 subordinate             3 per port   AXI4 protocol, one source each for AW, W and AR
memory manager               2 per port   R channel (unknown ID, wrong RLAST), B channel (unknown ID,
                                          unexpected B)
memory tag timer             1            memory timeout, reported by the tracker
module request timer         1            module timeout of a sent request, reported by the register
                                          block
circuit write timer          2 per port   memory timeout, one source per circuit context
===========================  ===========  ==========================================================

The log takes one entry per cycle. A source's error waits in a register of its own until the log
takes it, and the waiting sources are served in round robin. Entries of one source are therefore
logged in the order of their cycles, while errors of different sources may be logged in any order.
When the log is full, every source still holds one waiting error. An error of a source whose error
is still waiting is dropped and counted, and the count goes into the ``dropped`` field of the next
entry written. An entry counts the errors dropped before the cycle in which it is written, so a
drop in the same cycle goes into the entry after it.

Causes
~~~~~~

=====  ====================  ===========  ==============================================================
Cause  Name                  Ports        Detail (bits 15:0)
=====  ====================  ===========  ==============================================================
1      credit overflow       acq, pe      lane or class: 0 bulk, 1 barrier, 2 event to the host, 3 event
                                          to pe0, 4 event to pe1, 5 response, 6 processing control lane
2      malformed flit        acq          rule number, see `Acquisition link checks`_
3      module timeout        acq          module register index
4      memory timeout        mem          memory ID: the tag for a tag timeout, 0x80 + stream for a
                                          circuit write timeout
5      unknown ID            mem          memory ID, bit 8 set for a write response
6      wrong RLAST           mem          memory ID, bit 8 set when RLAST came before the last beat
7      unexpected B          mem          memory ID
8      AXI4 protocol         host, pe     9:8 channel (0 AW, 1 W, 2 AR), 7:0 rule number, see
                                          `AXI4 subordinate checks`_
=====  ====================  ===========  ==============================================================

The memory and module timeouts are measured by the tracker, the memory bridges and the register
block. A circuit write timeout is logged once, in the cycle its timeout flag rises.

Acquisition link checks
~~~~~~~~~~~~~~~~~~~~~~~

The checker keeps its own count of the credits that the module holds on each lane and class. Every
count is 0 after reset. A credit pulse on ``acq_credit_o`` adds one, and so does every module
request (``OpRegRead`` or ``OpRegWrite`` with ``trig`` clear) sent on the port's control link, for
the response class. A credit returned in the same cycle as a flit of its lane or class may be spent
by that flit. The counts saturate at 255.

Each flit is checked in this order, and gives at most one error:

1. A control flit whose class is 5, 6 or 7 is malformed (rule 2). It uses no credit.
2. A flit of a lane or class whose count is 0 is a credit overflow, with the lane or class as
   detail. It uses no credit and is not checked further.
3. Otherwise the flit uses one credit, and a flit that breaks a rule below is malformed, with the
   lowest rule number it breaks as detail.

=====  =====================================================================================
Rule   Malformed flit
=====  =====================================================================================
1      bulk beat with a class other than 0
2      control flit with a class above 4
3      control flit without ``first``
4      control flit without ``last``
5      control flit with ``mark``
6      bulk beat with ``first`` inside an open packet
7      bulk beat without ``first`` outside a packet
8      bulk beat without ``first`` in an open packet that already holds 64 beats
9      control message whose opcode does not belong to its class (response: ``OpRegReadResp``,
       ``OpRegWriteResp``, barrier: ``OpStop``, ``OpFlush``, events: ``OpEvent``)
=====  =====================================================================================

A packet is open from a beat with ``first`` until a beat with ``last``. Only a bulk beat that uses a
credit and breaks no rule moves the packet on, so a dropped beat leaves the packet as it was. A
packet that reaches 64 beats without ``last`` therefore stays open, and every later bulk beat of the
port breaks rule 6 or 8 until the port is reset.

Processing link checks
~~~~~~~~~~~~~~~~~~~~~~

An engine advertises at most 16 credits per lane. The checker counts the credits that the switch
holds on each lane, from 0 after reset, adding one per pulse on ``pe_credit_i`` and taking one per
flit sent on ``pe_valid_o``. A pulse that arrives while 16 credits are held, with no flit of that
lane in the same cycle, is a credit overflow and is not counted. Its detail is 0 for the bulk lane
and 6 for the control lane.

AXI4 subordinate checks
~~~~~~~~~~~~~~~~~~~~~~~

The checks apply to what the host and the engines drive on their subordinates. An address is checked
in the cycle of its handshake, a W beat in the cycle of its handshake, and the valid and payload
rules in every cycle. The payload of rule 12 is every field of the channel, including the W data,
strobes and ``WLAST``. A channel reports at most one error per cycle, with the lowest rule number
broken in that cycle.

=====  =========  ====================================================================================
Rule   Channel    Break
=====  =========  ====================================================================================
1      AW, AR     INCR burst that crosses a 4 KiB boundary
2      AW, AR     WRAP burst whose length is not 2, 4, 8 or 16
3      AW, AR     WRAP burst whose address is not aligned to its transfer size
4      AW, AR     transfer size above 64 bytes
5      AW, AR     burst type 3 (reserved)
6      AW, AR     FIXED burst longer than 16 beats
7      AW, AR     exclusive access whose length is not 1, 2, 4, 8 or 16, whose byte count is above 128,
                  or whose address is not aligned to its byte count
8      AW, AR     ``AxCACHE[1]`` clear with ``AxCACHE[3:2]`` not 0
9      W          ``WLAST`` on a beat before the last beat of the burst
10     W          ``WLAST`` clear on the last beat of the burst
11     AW, W, AR  valid cleared while it was waiting for ready
12     AW, W, AR  payload changed while valid was waiting for ready
=====  =========  ====================================================================================

The length in AW decides which W beats belong to a burst, in AW order. A beat that breaks rule 9 or
10 ends its burst there, and the next beat starts the next burst. W beats may come before their AW.
Such a burst ends at its ``WLAST``, or after 256 beats, and is checked against its AW length when
the AW arrives. Its error carries the time of the AW. The checker follows up to 8 write addresses
whose data has not ended, and up to 4 write bursts whose address has not come, and assertions check
that neither limit is passed. Write data whose address never comes, write strobes outside the byte
lanes of a narrow transfer, and the channels driven by the switch are not checked. The clear of
a port by containment empties both lists, so write data of a burst whose address came before the
clear counts as data ahead of its address.

Memory port checks
~~~~~~~~~~~~~~~~~~

The checks apply to what the memory controller returns. The switch uses memory IDs below
``mem_tags`` (64) for tags and ``0x80 + s`` for the circuit writes of stream s. It issues at most one
burst per tag at a time, reads only with tags, and reads at most 16 beats per burst, and assertions
check this.

=============================================================  ===================================
Response                                                       Error
=============================================================  ===================================
R beat with an ID that has no read outstanding                 unknown ID (5), detail the ID
R beat with ``RLAST`` set before the burst's last beat         wrong RLAST (6), detail bit 8 set
R beat with ``RLAST`` clear on the burst's last beat           wrong RLAST (6), detail bit 8 clear
B with an ID outside the switch's ID space                     unknown ID (5), detail bit 8 set
B with a tag or circuit ID that has no write outstanding       unexpected B (7)
=============================================================  ===================================

A read is outstanding from its AR handshake until its last beat. A beat with wrong ``RLAST`` ends
the burst, so later beats of that ID are reported as unknown ID. A write is outstanding from its AW
handshake until its B. Every R beat and every B that breaks no rule is taken as the response it
claims to be.

Containment sequence
~~~~~~~~~~~~~~~~~~~~

Every protocol break and every timeout starts the containment of the port it is logged against.
Containment has four phases, which every port passes through in this order: fence, quiet, clear
and bring-up. The fence begins at once for every broken port, while the later phases run for one
port at a time. The other ports keep running throughout.

========  ====================================================================================
Phase     Port p
========  ====================================================================================
fence     ``fence[p]`` is high. The port takes no transfer and returns no credit, and flits,
          requests and responses arriving on it are dropped. What is outstanding for the port
          is completed or torn down
quiet     ``fence[p]`` is high and the sequencer waits for ``port_quiet[p]``
clear     ``fence[p]``, ``port_clear[p]`` and the port's reset output are asserted for the
          containment reset length
bring-up  ``fence[p]`` and ``port_clear[p]`` are low. The port advertises its credits as after
          the global reset, from cycle q + N + 1 (see `Sequencer`_), one pulse a cycle on each
          credited lane and class, and an acquisition module or engine is sent ``OpPortUp``
========  ====================================================================================

Sequencer
^^^^^^^^^

An error with time t starts the containment of its port unless ``fence[p]`` is already high in
cycle t + 1. ``fence[p]`` then rises in cycle t + 2, and the port waits for the sequencer. Every
error is logged as described above, including the errors of a port in containment, which start
nothing more. The start does not depend on the log, so an error dropped from a full log still
starts the containment of its port. Errors of several ports in one cycle fence all of them.

The sequencer serves one waiting port at a time. When it is free in a cycle, it takes the port
waiting in that cycle that comes first in the order following the port it served last, from 14
back to 0. After the global reset the order starts at port 0. The sequencer is free from cycle 0.
With port p taken in cycle c and N the containment reset length (``CONTAIN_RESET``, 64 after
reset, 0 acts as 1), the sequence runs as follows:

================  ===================================================================================
Cycle             Port p
================  ===================================================================================
c                 taken, and no longer waiting. ``fence[p]`` stays high
c + 1 to q        waits for ``port_quiet[p]``, where q is the first cycle from c + 1 on with
                  ``port_quiet[p]`` high
q + 1 to q + N    ``port_clear[p]`` and the reset output asserted, ``fence[p]`` high. N is the value
                  that ``CONTAIN_RESET`` holds in cycle q, and a later write does not change it
q + N + 1 to u    ``fence[p]`` and ``port_clear[p]`` low. For an acquisition port or an engine,
                  ``OpPortUp`` (source 12, destination p, tag 0, payload 0) is offered to the control
                  network, and u is the cycle in which the network takes it. For the host and a
                  memory port, u = q + N + 1
================  ===================================================================================

The sequence ends in cycle u, and the sequencer is free again from cycle u + 1.

The wait for ``port_quiet[p]`` is bounded by the quiet limit, ``ContainQuietCycles`` (4096 cycles,
a constant of the package). If ``port_quiet[p]`` is low in every cycle from c + 1 to
c + 4096, the wait expires in cycle c + 4096. Port p is then waiting again from cycle c + 4097
and the sequencer is free from that cycle, so it takes the next waiting port in its order, and p
only after every other port that waits. Nothing of p is cleared or reset on the expiry.
``fence[p]`` stays high throughout, and a held port stays held with its clear and reset output
asserted. What had not gone quiet carries on under the fence and ends exactly once, as it would
have without the expiry. When p is taken again in a later cycle c', its wait starts afresh and
is bounded again from c' + 1. The expiry is not logged. It is reached only while a unit waits for a
memory port or a device (see `Quiet waits`_), and it keeps a port whose quiet does not come from
holding up the containment of the other ports.

Each reset output is driven straight from a flop. ``port_rst_no`` of port p falls in cycle
q + 1, the first cycle of ``port_clear[p]``, and rises in cycle q + N + 1, the cycle after its
last, so it is low in exactly the cycles in which ``port_clear[p]`` is high and never falls
outside its own port's clear. Every bit is high while ``rst_ni`` is low and in cycle 0, so the
reset outputs carry only the containment clear, and the devices take the global reset from their
own reset input.

A device sees its reset output high first at the rising edge that ends cycle q + N + 1, so it can
raise a valid toward the switch in cycle q + N + 2 at the earliest, as AXI4 requires after a
reset. The switch's side of the port leaves the clear one cycle earlier, in q + N + 1, so no
transfer of the device meets logic of the switch in reset. On memory port m the switch keeps ``AWVALID``, ``WVALID`` and ``ARVALID`` low in
every cycle of the clear and in cycle q + N + 1, so its first request after the clear is shown
in cycle q + N + 2 at the earliest.

=================  ======  ===============================
Port               p       Reset output
=================  ======  ===============================
acquisition a      0-7     ``port_rst_no[a]``
processing q       8, 9    ``port_rst_no[8+q]``
host               10      none
memory m           11-14   ``port_rst_no[10+m]``
=================  ======  ===============================

Every port can be disabled with its bit of ``PORT_ENABLE``. A port
whose enable is low in a cycle in which ``fence[p]`` is low waits from the next cycle, like a
broken port but without a log entry. If the enable is low in cycle q + N, the last cycle of the
clear, the port is held instead of brought up: from q + N + 1 it stays fenced and cleared, with
its reset output asserted, the sequence has ended in q + N, and the sequencer is free from
q + N + 1. A held port whose enable is high in a cycle in which it is neither waiting nor taken
waits from the next cycle. When it is taken, its clear continues without a gap for N more cycles
after its quiet cycle q, and it is then brought up as above.

Units
^^^^^

Every unit takes the fence and the clear of the ports it serves and reports, per port, that it
holds nothing more for it. The reports are ANDed into ``port_quiet``. During the clear the logic
behind the port returns synchronously to its reset state, except where the table says otherwise,
and its ports are quiet. The protocol checker of the port is cleared as well, so it reports no
error of the port while the clear lasts.

==================  =============================================================================
Port                Fence, quiet and clear
==================  =============================================================================
acquisition a       Flits arriving from the first cycle of the fence are dropped without changing
                    any state of the port, no credit is returned and no token requested, and the
                    responses and events already received are not passed on. The beats already in
                    the bulk FIFO and the barrier messages already received are handed to the
                    stream. The stream then places the containment barrier (``BarContain``), a
                    stop after every bulk beat received before the fence. The circuit table
                    disables the stream's entry (see below). Module register accesses to window a
                    complete with SLVERR, messages for node a are dropped by the control network
                    and no trigger word is sent to the port. The port is quiet when the
                    containment barrier has completed, the descriptor queue is empty (the queue
                    of a failed memory port is drained by the stream, see below), no circuit
                    context of the stream is in use except on a fenced memory port or engine, no
                    register access to the module is open and the control network holds no
                    message for the module. The clear resets the link receiver with its FIFOs, framing,
                    credits and pacing, the port's trigger count, and the count of control-link
                    credits held for the module. The stream keeps its state, its sequence
                    numbers, its counts and its trigger record
processing q        The engine's link sends no flit and its AXI4 subordinate takes no transfer.
                    Open bursts of the subordinate complete with SLVERR. The processing copies to
                    the engine are torn down, so the circuit table disables the copy in the entry
                    of every stream copied to the engine (see `Processing egress`_), while the
                    streams keep writing memory. The engine's contexts leave its calendar at the
                    fence and are freed by its clear. The port is quiet when the link has no
                    packet in progress and no gap event waiting and no burst of the subordinate is
                    outstanding. The clear resets the link's credit counts, credit buckets and
                    packet state. Messages for node 8 + q
                    waiting in the control network's queues are dropped, so a port-up notice never
                    waits behind an older one that the engine did not take
host                The AXI4 subordinate takes no transfer, and open bursts complete with SLVERR.
                    The host has no reset output and is not sent a notice
memory m            The bridge starts no new request or W burst. A request or W beat already
                    shown is held until it is taken, and a W burst that the memory has begun or
                    whose AW it has taken is finished with beats that write nothing (Memory
                    manager ports, Fence and clear). A circuit burst granted in the first fence
                    cycle is issued to its stream in the second, and a grant taken later, of a
                    burst that was on offer, is dropped without an issue, so the bridge issues
                    nothing to a stream after the cycle in which the stream loses its ring on
                    port m. The responses that the memory still owes are taken and dropped until
                    the clear, during which the manager port shows no valid and no ready.
                    Requester bursts routed to port m, open or arriving during the fence,
                    complete with SLVERR. Their tags stay held until the memory answers or the
                    clear. The ring on port m of every stream with a live or retiring circuit
                    context there is lost. A stream without a ring set, and a stream whose last
                    ring that was, is torn down (see "Teardown output"), and a stream with rings
                    on other ports keeps writing them (see "Lost rings" under
                    `Multicast to several rings`_). Every change that waits for hand-over and
                    places a ring on port m is cancelled (see below). The clear resets the bridge
                    and frees the port's held tags
==================  =============================================================================

An acquisition stream that is torn down is handled as follows:

* Its entry in force is disabled. A commit of the stream waiting for admission is rejected with
  ``RejBusy``, an accepted change that waits for hand-over is dropped and its reserved context
  freed, and commits made while the stream is torn down, or that target a fenced memory port,
  are rejected with ``RejBusy``. A live context on a healthy port becomes retiring and leaves the
  calendar once its writes are acknowledged, as for a disable. A context on a failed memory port
  leaves the calendar at the fence and is freed by the port's clear.
* Its barriers complete with an error (see "Stop and flush barriers"). While its acquisition port
  is fenced, no completion message is sent to the module, but the ``STREAM_DONE`` bits are set.
* After the containment of an acquisition port the stream is Stopped, or Idle if it was idle, with
  its trigger record final. After the teardown for a failed memory port, the stream is stopped by
  a containment stop placed after the beats accepted before the stop reaches the stream. Like
  every containment stop, it completes with an error and sends no message.
* The stream stays disabled until software commits an enabled entry again, and must then be armed.

A stream whose accepted change waits for hand-over with its reserved context on a failed memory
port is not torn down. In the cycle after the fence rises, the change is dropped, its reserved
contexts are free, a raised reserved count is back at the slot count, the pending flag is low and
``commit_done_o[s]`` shows ``RejBusy``, so ``COMMIT_STATUS`` reports the change as refused. The
stream keeps its entry in force and its circuit on the old port. If the stream takes the change in
the first cycle of the fence, its context on the failed port is live from the next cycle and the
stream is torn down.

Accepted beats of a torn-down stream are written, or covered by a closing gap record, by the memory
port that holds them, unless that port failed. The writes queued for a failed memory port are
dropped by the stream itself, as for every lost ring (see "Lost rings" under
`Multicast to several rings`_). With the fence rising in cycle f, the stream takes the loss in
cycle f + 1, and from cycle f + 2 it shows no descriptor for the port, neither of its queue nor of
the segments and runs that it queues later. The bridge issues no burst to the stream after cycle f + 1, because it drops
a grant taken from cycle f + 1 on. The bursts issued up to cycle f + 1 are still sent on the ring's
write data channel, with undefined data. The stream removes an entry that no ring still owes from
the head of its queue once it is closed, one entry a cycle, and its beats leave the segment buffer
without being offered on the write data path. The open entry at the tail is closed by the
containment stop. A port stays lost to the stream after its fence ends, until the stream next
applies an entry, so that beats taken before the containment stop reaches the stream are dropped
even when the fence is short. The dropped beats count as issued, so the stream's issued count
reaches its accepted count.

A stream with a ring set that keeps a ring on a healthy port is not torn down when memory port m
fails, and loses only its ring on m. That ring holds no buffer entry from the cycle of the loss
and leaves the descriptor sets in the cycle after it, as above, so the other rings lose no beat
to it. The bursts that bridge m issued for the ring up to the cycle of the loss still owe their
beats, and the stream's reader of that ring delivers them from the segment buffer while the
stream keeps writing its other rings. A burst that bridge m had on offer at the fence owes none,
because its grant is dropped. The fenced bridge writes nothing with them, so their content
does not matter once their buffer entries have been freed. The quiet of port m therefore waits
for at most the bursts in the bridge's queues, whose beats arrive at the read rate left to the
ring, and never for the descriptors or the barriers of the stream.

A stream that is armed, triggered or stopping when a memory port holding one of its
contexts fails reports the last acknowledged ring position in ``LAST_ADDR`` instead of the last
accepted beat. Each failure under the stream (a pulse of ``ring_lost_o[s][m]`` for any m, with
``ring_ack_o[s]``, see "Teardown output") gives a
position, taken in the cycle in which the fence of the memory port rises: the lowest oldest
unacknowledged sequence number among the stream's live and retiring contexts on fenced memory
ports that have writes outstanding, and the stream's issued count when none has. Ports that fail
in the same cycle give one position. The record uses F, the lowest position of every failure since
the stream was last armed, so a port that fails later, up to the cycle in which the record becomes
final, can lower F and never raises it. ``LAST_ADDR`` is then the ring address of the beat
numbered F - 1, or 0 when F is not above the sequence number of the first beat accepted after the
arm. The address is computed one bit a cycle, and ``STATUS.3`` (record final) rises only once it
is in place, at most 70 cycles after the last fence. The rule holds whatever stop the stream is
in, including the containment stop of its own acquisition port, because the record is not final
until that stop completes. A record that is already final keeps its ``LAST_ADDR``.

For example, stream s moving from memory port 0 to port 1 has beats 1000 to 1099 outstanding on
its retiring context on port 0, and beats 1100 to 1199 acknowledged on its live context on port 1,
with an issued count of 1200. Whether ports 0 and 1 fail in the same cycle, or one of them fails
two cycles after the other, F is 1000 and ``LAST_ADDR`` is the address of beat 999.

The quiet report of a port never waits for another port's sequence. Each condition depends only
on units that keep running while other ports are fenced or cleared, or on a port that the fence
has already taken out of the condition:

=============  ==================================================================================
Port           What its quiet waits for
=============  ==================================================================================
acquisition a  The containment barrier, which completes with acknowledgements of healthy memory
               ports or with an error once a memory port of the stream is fenced. The descriptor
               queue, drained by the healthy ports' bridges and, for a failed memory port, by the
               stream from the cycle after it lost its ring there. The beats of the bursts issued
               to a lost ring, which the fenced bridge takes. The stream's contexts on healthy
               memory ports. The register block and the control network, which end or drop the
               module's traffic at the fence
memory m       The write bursts that the bridge queued before the fence or for a circuit grant of
               the first fence cycle, whose beats come from the segment buffers, which neither the
               fence nor the clear of an acquisition port stops, and from the shared write buffer.
               A stream that keeps writing its other rings delivers the beats of its lost ring's
               bursts as above
processing q   The engine's control queues, emptied at the fence, and the requester's bursts as
               for the host. Not its circuit contexts, which leave the calendar at the fence and
               are freed by its clear
host           The requester's open bursts, which the memory ports answer or end with SLVERR at
               their own fence, and its queued bursts, which the memory ports' schedulers keep
               granting, fenced or not
=============  ==================================================================================

Quiet waits
^^^^^^^^^^^

Every term of ``port_quiet`` is bounded, by the fence itself or by a timer of the switch, so no
quiet wait depends on a device that has stopped answering. The table lists, for each port kind,
what a term can wait on beyond the units of the switch, and what ends the wait. ``MEM_TIMEOUT``
is L below, and the module timer (``MOD_TIMEOUT``) bounds none of them.

=============  ========================================  ================================================
Port           Term and what it can wait on              What ends the wait
=============  ========================================  ================================================
acquisition a  Register block, a module that never       The fence. Every access to the module that
               answers a register access                 holds a module tag ends with SLVERR in the
                                                         first cycle of the fence, also when
                                                         ``MOD_TIMEOUT`` is 0. ``quiet_o[a]`` waits
                                                         only for these tags. It does not wait for the
                                                         host to take responses, nor for an access held
                                                         at the port that has not started, also when
                                                         it is held behind a full response queue. Such
                                                         an access ends with SLVERR in its start cycle
acquisition a  Control network, a module that returns    The fence. Messages for the module are taken
               no control-link credit                    from the queues and dropped
acquisition a  Containment barrier, circuit contexts     The circuit write timer of the memory port, T =
               and ordering unit, a memory that never    L, or 2^20 while the acquisition port is fenced
               acknowledges a circuit write              when L is 0. Its timeout fences the memory port,
                                                         and the barrier completes with an error
acquisition a  Descriptor queue, a memory that takes no  The same timer, which runs from each burst's
               AW or W                                   issue, so the stream's bursts ahead of the
                                                         queue in the bridge time out
memory m       Owed W bursts, a memory that takes no W   Nothing to wait for. A fenced bridge takes owed
                                                         beats from the segment buffers and the shared
                                                         write buffer and drops them, one a cycle
memory m       Tags with an error completion pending     Nothing to wait for. The tracker's completion
                                                         engine ends them without the memory
processing q   Link packet, gap events and control       The fence. The packet ends at the fence and
               queues, an engine that returns no credit  the queues are emptied
processing q,  Requester bridge, a device that takes no  The bridge's wait limit, L or 2^20 when L is 0,
host           response or sends no W data               which retires the open bursts (see `Host and
                                                         processing memory access`_)
processing q,  Queued bursts, a memory port that takes   The memory tag timer, L from the tag's grant.
host           no AR or AW                               Its timeout fences the memory port, which then
                                                         grants and drops the queued bursts
=============  ========================================  ================================================

With ``MEM_TIMEOUT`` at 0 the memory tag timers are off and the circuit write timers run only for
the bursts of a stream whose acquisition port is fenced. A memory port that takes no request can
then hold a quiet wait without bound. This is the case for the host or an engine whose bursts are
queued for that port, and for an acquisition port whose descriptors wait behind bursts of other
streams or requesters there. The wait ends when the memory moves. The quiet limit lets the
sequencer serve every other port in the meantime, and the waiting port is taken again after each
of them.

Every request outstanding for a contained port completes exactly once. Every module register
access to the port that holds a module tag, whether its request waits in the register block's
request queue or has been sent, ends with SLVERR (read data 0) in the first cycle of the fence.
Its tag is closed, or freed instead by a timeout pulse of the tag in that cycle. An access to the
port that is held at the register port in a cycle in which the port is fenced, or that starts
while it is fenced, takes no tag, is not sent and ends with SLVERR in its start cycle, even when
the port has been brought up by then. The port's quiet waits for neither such an access nor the
host taking responses. Each is answered in its turn on its channel, from the cycle after it ended
(see "Register port behaviour"). No module timeout is logged for either, and a response that the
module sends later is ignored.
