Memory manager ports
--------------------

Each memory port is driven by one instance of ``crn_mem_br``, an AXI4 manager with 512-bit data,
40-bit addresses and 8-bit IDs. It writes the bursts of up to two stream circuits, which it forms
itself from the head descriptors of the streams, and it carries out the requester bursts that the
port scheduler grants. It also keeps the write acknowledge state of each circuit context, which
the ordering unit uses to complete barriers, and times the oldest unacknowledged write of each
context.

AXI4 requests
~~~~~~~~~~~~~

=========  ==========================================================================================
Field      Value
=========  ==========================================================================================
ID         ``{1'b1, 4'b0, s}`` for a circuit write of stream s, ``{2'b00, tag}`` for a requester burst
ADDR       port-local byte address, zero-extended to 40 bits, always 64-byte aligned
LEN        beats minus one, 0 to 15. No burst crosses a 4 KiB boundary
SIZE       6 (64 bytes)
BURST      INCR
CACHE      ``4'b0010`` (normal, non-cacheable, non-bufferable)
LOCK       0
PROT, QOS  0
WSTRB      all ones for circuit writes and gap records, the requester's strobes otherwise
=========  ==========================================================================================

AW and AR requests each leave in the order of their grants. The W bursts follow the order of the AW
requests, and a W burst can start before its AW request has been accepted. W beats can leave at one
per cycle with no gap between bursts. ``RREADY`` and ``BREADY`` are high in every cycle outside
reset. Circuit IDs are never used for reads.

What the memory must do
~~~~~~~~~~~~~~~~~~~~~~~

The memory must follow the AXI4 rules for a subordinate. In particular it returns a write response
only after the AW request and the last W beat of that burst, and it returns the write responses of
one ID in the order of their AW requests. Responses of different IDs may come in any order, and R
beats of different IDs may interleave. The memory may hold back any channel for any time. It must
answer every request, because a circuit write that is never answered stops its stream's barriers
and is reported as a memory timeout.

Circuit bursts
~~~~~~~~~~~~~~

A memory port has two circuit contexts (``ctx_i``), each with a stream number. The head descriptor
of stream s (``desc_valid_i[s]``, ``desc_i[s]``) belongs to the context of stream s when
``desc_i[s].port`` is this port. The bridge registers the head descriptor and the backlog of the
context's stream every cycle, and forms the next burst from the registered copy.

A data descriptor gives a burst of L beats from sequence number ``desc.seq`` at address
``desc.addr``, where L is the least of 16, ``desc.end_seq - desc.seq``, the beats left to the next
4 KiB boundary of ``desc.addr``, and the context's room. L must be at least 1, so a burst can end at
the last beat received. A data descriptor must lie within one 64-beat segment, which is what the
stream unit produces. A gap descriptor gives a one-beat write of its gap record once it is closed,
and never while it is open.

The room of a context is its share of the stream's segment buffer: the beats it has issued and not
yet sent on W may not exceed ``(seg_buf_beats - 64) / mem_ports``, which is 48 beats with
``CrnCfgFull`` and 16 with ``CrnCfgReduced``. Because every port keeps within its share, at most
``seg_buf_beats - 64`` beats of a stream are ever issued and unread, however many ports hold its
writes. When the segment buffer is full, therefore, at least 64 older beats are still waiting to be
issued, so a segment that the stream unit cuts short has never been issued, and a gap that such a
segment rejoins has never been issued either. Up to 32 bursts of a context may be outstanding. A
context with 32 bursts outstanding shows no burst. A circuit that keeps up with its stream issues
short bursts, often one every four to six cycles, so 32 bursts are needed to cover the write
response latency of the memory.

============================  ======================================================================
Output                        Meaning
============================  ======================================================================
``circ_ready_o[c]``           a burst is formed and context c is valid with the stream it was
                              formed for
``circ_len_o[c]``             L of that burst (1 for a gap record)
``circ_backlog_o[c]``         ``backlog_i`` of the context's stream, one cycle late
============================  ======================================================================

Two conditions of the neighbouring units are relied on. The stream unit shows the head
descriptor that follows an issue in the cycle after the ``issue_o`` pulse, and the circuit table
never gives one stream both contexts of a port. Assertions check both.

In cycle t the burst shown describes the head descriptor of cycle t-2. A burst of context c is
held while the scheduler offers it (``grant_valid_i`` with a circuit grant of context c) and
``grant_ready_o`` is low, so it stays ready and keeps its length until it is taken. The other
context goes on forming its bursts in those cycles, so that after its own grant it is ready again
as soon as the port takes grants. After a grant of context c in cycle g, context c shows no burst
in cycles g+1 to g+3, and the burst shown from cycle g+4 on is formed from the descriptor that
followed the issue.

Grants and issue
~~~~~~~~~~~~~~~~

A grant is taken in a cycle in which ``grant_valid_i`` and ``grant_ready_o`` are both high.
``grant_ready_o`` is low in reset and when the AW, AR or W request queue (eight bursts each) has no
room for one more burst beyond the one being issued. It does not depend on ``grant_valid_i``.

A circuit grant of context c in cycle g issues the burst shown in cycle g. In cycle g+1
``issue_o[s]`` is high for the context's stream, with ``issue_beats_o[s]`` = L (1 for a gap, whose
descriptor the stream unit then removes whole), and the AW request and the W burst are queued. The
burst is outstanding for ``ack_o`` from cycle g+2, the cycle in which the stream's issued sequence
number has moved on. A requester grant queues an AR request for a read, or an AW request and a W
burst fed from ``wb_*`` for a write, in cycle g+1. Only circuit grants pulse ``issue_o``, and every
other element of ``issue_beats_o`` is 0.

Write data
~~~~~~~~~~

The W queue holds the source of every queued write burst in grant order, and the burst at its head
supplies one beat per cycle.

==================  ===============================================================================
Burst               Beats
==================  ===============================================================================
circuit data        the beats of ``cdat_*_i[s]``, the write data channel of the stream's ring on
                    this port. A beat is taken with ``cdat_ready_o[s]`` only while the head burst
                    is one of stream s
gap record          one beat built by the bridge with the fields of "Segments and gap records" in
                    "Stream path": stream s, the magic number, ``first_seq`` = ``desc.seq``,
                    ``beats`` = ``desc.end_seq - desc.seq``, ``addr`` = ``desc.addr``, and zero
                    elsewhere. It is written at ``desc.addr``
requester write     the beats of ``wb_*_i`` with their strobes. ``wb_ready_o`` is high only while
                    the head burst is a requester write
==================  ===============================================================================

``WLAST`` is set on the last beat of each burst as counted from its length. ``cdat_last_i`` and
``wb_i.last`` are checked against that count by assertions only.

``cdat_ready_o[s]`` depends on no input of the bridge but ``fence_i``, and in particular not on
``cdat_valid_i``. It can be high in a cycle in which the stream shows no beat, and a beat is taken
only when both are high. The stream unit's read of its segment buffer depends on
this ready in the same cycle (see "Reading the segment buffer" under `Multicast to several
rings`_).

Responses
~~~~~~~~~

Read beats and write responses are registered on arrival, so each takes effect one cycle after its
handshake on the memory port.

===============================================  ====================================================
Response in cycle t                              Outcome
===============================================  ====================================================
R beat with ID bit 7 clear                       ``rd_valid_o`` and ``rd_o`` in cycle t+1
R beat with ID bit 7 set                         dropped
B with ID bit 7 clear                            ``wr_rsp_valid_o`` and ``wr_rsp_o`` in cycle t+1
B with ID ``{1'b1, 4'b0, s}``, a context holds   the oldest outstanding burst of that context is
outstanding bursts of stream s                   acknowledged, and leaves ``ack_o`` in cycle t+2
any other B with ID bit 7 set                    dropped, no state changes
===============================================  ====================================================

A circuit write that gets SLVERR or DECERR is acknowledged like one that gets OKAY, and ``error`` of
its context's ``ack_o`` is set for one cycle, so that the ordering unit completes the barriers that
cover it with an error (see "Acknowledged floor" under `Stop and flush barriers`_). The protocol
checker does not count such a response as a protocol break. The dropped responses are reported by
the protocol checker as unknown ID or unexpected B (see "Errors and containment").

Acknowledge state
~~~~~~~~~~~~~~~~~

``ack_o[c]`` (``crn_ack_state_t``) describes the bursts that context c has issued and that have not
been acknowledged. A context keeps the stream of the bursts it holds, and a write response is
matched against that stream, not against ``ctx_i``.

============  ==========================================================================================
Field         Value
============  ==========================================================================================
pending       at least one burst is outstanding. A burst counts from the cycle after its ``issue_o``
              pulse up to the cycle after the handshake of its write response
oldest        first sequence number of the oldest outstanding burst (for a gap record, its
              ``first_seq``). 0 while pending is clear
timeout       set when the oldest outstanding burst has waited too long, as below, and held until
              the global reset
error         the write response that acknowledges the oldest outstanding burst, taken on the
              memory port in the cycle before, has SLVERR or DECERR. Set for that one cycle, in
              which ``pending`` and ``oldest`` still show the burst
============  ==========================================================================================

With ``T = MEM_TIMEOUT`` (``sw_cfg_i.mem_timeout``) not zero, a burst issued in cycle i (``issue_o``
high in cycle i) whose write response is not taken by the end of cycle i+T times out, and
``timeout`` is set from cycle i+T+3. Equivalently, ``timeout`` rises in the cycle after any cycle x
in which ``pending`` is set with an ``oldest`` burst issued in cycle x-T-2 or earlier. ``T`` = 0
disables the timer. Ages are counted modulo 2^21 cycles. If ``MEM_TIMEOUT`` is changed from 0 to a
limit while a burst has been outstanding for more than 2^21 cycles, that burst can be timed up to
2^21 cycles late. The containment unit logs a circuit write timeout in the cycle ``timeout`` rises.

The containment of an acquisition port waits for the circuit writes of its stream, so a memory
that withholds B would otherwise hold up the sequencer for good. When ``MEM_TIMEOUT`` is 0, T is
therefore 2^20 in every cycle x for which ``acq_fence_i[s]`` was high in cycle x-1, with s the
stream of the context's outstanding bursts. An oldest burst whose age modulo 2^21 is above 2^20
when the fence rises times out in the second cycle after the rise, and a context with bursts
outstanding times out within 2^20 + 3 cycles of the rise in every case. A nonzero
``MEM_TIMEOUT`` is used as it is. The timeout then contains the memory port, which releases the
acquisition port's quiet.

The ordering unit takes a stream's acknowledged floor as the lesser of its issued sequence number
and the ``oldest`` of every pending context of that stream, on every port. ``pending`` is set in the
same cycle as the issued sequence number moves past the burst, so the floor never passes an
unacknowledged write.

Reset
~~~~~

While ``rst_ni`` is low, ``grant_ready_o``, ``circ_ready_o``, ``issue_o``, ``cdat_ready_o``,
``wb_ready_o``, ``rd_valid_o``, ``wr_rsp_valid_o``, every valid on the memory port, ``RREADY`` and
``BREADY`` are low, and ``ack_o`` shows nothing pending and no timeout. From the first rising edge
after ``rst_ni`` rises the bridge takes a grant, an R beat or a B in the first cycle. Bursts queued
or outstanding at the reset are forgotten, and responses to them that arrive later are dropped or
passed on as in the response table.

Fence and clear
~~~~~~~~~~~~~~~

Each bridge has ``fence_i``, ``clear_i`` and ``quiet_o`` for its memory port (containment port
11 + m), ``req_fence_i`` with the fences of the three requesters, and ``acq_fence_i`` with the
fences of the acquisition ports, which only set the timer's bound as above.

==============================  ===================================================================
Memory port fenced, cycle f on  Behaviour
==============================  ===================================================================
AW and AR channels              no request is started from cycle f. A request shown in cycle f-1
                                and not taken stays shown with the same payload until the memory
                                takes it or the clear begins. The requests behind it are discarded
W channel                       no W burst is started from cycle f, but every W burst that the
                                memory has begun, or whose AW it has taken, is finished while the
                                memory takes beats. The beats already queued toward the memory
                                (at most two) are sent as they are, and the rest of the burst is
                                made of beats with ``WSTRB`` all low and zero data, with ``WLAST``
                                on the burst's last beat. A beat shown in cycle f-1 is held as
                                above. Every other beat is discarded
R and B channels                ``RREADY`` and ``BREADY`` stay high, and every R beat and B taken
                                from cycle f-1 on is dropped (no ``rd_valid_o``,
                                ``wr_rsp_valid_o`` or acknowledge)
grants                          still taken. ``grant_ready_o`` waits only for room in the W queue,
                                since no request is queued. A requester burst is dropped and
                                reported to the tracker. A circuit grant taken in cycle f is
                                issued as usual in cycle f+1 and never sent. A circuit grant taken
                                from cycle f+1 on is dropped: it is not issued to the stream and
                                queues no W burst
circuit bursts                  ``circ_ready_o`` is low from cycle f+1, except for a context whose
                                burst was offered by the scheduler in the cycle before and not yet
                                taken. That burst stays shown until its grant is taken, and the
                                grant is then dropped
write data                      the W queue keeps taking the beats of every queued burst from
                                ``cdat`` or ``wb`` in order and drops them, so the stream units and
                                the write buffer see their data taken as usual
``ack_o``                       frozen: ``pending`` and ``oldest`` keep the last acknowledged
                                position, and ``timeout`` does not rise. A circuit burst issued
                                while nothing is outstanding shows ``pending`` with its own first
                                sequence number, which leaves the position unchanged
==============================  ===================================================================

The held requests and the finishing W beats follow the AXI4 rule that a valid stays high with
its payload until the handshake. They do not delay ``quiet_o``, so a memory that has stopped
taking them cannot hold up the containment. Whatever is still held toward the memory when the
clear begins is discarded, which is legal because the memory controller is reset with the clear
(``port_rst_no``). The beats that finish a burst write no byte instead of carrying the burst's
own data, because the W queue drains the stream units and the write buffer at their own pace and
must not wait for the memory. The writes they finish are completed with error or belong to a
torn-down circuit, so their contents are never relied on.

During every cycle of the clear the manager port is quiet: ``AWVALID``, ``WVALID``, ``ARVALID``,
``RREADY`` and ``BREADY`` are low. The bridge's queues toward the memory, its count of W beats
owed and its record of held transfers return to their reset state.

A requester burst granted while the burst's requester is fenced (``req_fence_i``) is dropped in
the same way on a port that is not fenced: no AR or AW request is made, its write data is taken
from ``wb`` and dropped, and the drop is reported to the tracker.

Every requester grant is reported to the tracker in the cycle it is taken, on
``tag_issue_valid_o`` with ``tag_issue_o`` (the tag), ``tag_issue_len_o`` (the command's
``len``) and ``tag_issue_drop_o``, which is set when the grant is dropped. A burst taken in the
cycle before the fence rises is issued, and is then discarded by the fence. The tracker completes
it with error.

``quiet_o`` is high while ``fence_i`` has been high since the cycle before, every W burst queued
before the fence and every circuit burst granted since has had all its beats taken, and no circuit
burst is on offer or waiting to be issued. A circuit burst granted in the first fence cycle
therefore holds ``quiet_o`` low until its stream has delivered its beats, so the clear never leaves
issued beats in a stream unit. A stream unit must keep presenting every beat issued to it. A
burst on offer is waited for only until its grant is taken, because that grant is dropped: the
stream loses its ring on the port in cycle f+1 and shows no descriptor there from cycle f+2 (see
"Lost rings" under `Multicast to several rings`_), so it takes an issue from the bridge at the
latest in cycle f+1. A requester burst dropped by an earlier fence and still queued is not waited
for.

``clear_i`` returns the circuit contexts to their reset state: ``ack_o`` shows nothing pending and
no timeout from the cycle after the first clear cycle, and the contexts show no burst while the
fence is high. The W queue is not cleared, because the beats of requester bursts granted during the fence
may still be coming from the write buffer. Those bursts are marked dropped when they are queued, so their
beats are taken and discarded after the fence falls. From the first cycle after the fence falls
the bridge takes grants and sends requests as after the global reset.

The ordering unit sees the acknowledged floor of a stream on the failed port stop at the last
acknowledged position during the fence, and the port's contexts pending nothing after the clear.
A barrier that covers writes on the failed port must therefore be completed with error by the
ordering unit when it sees the fence, before the clear.

The unit test fences the bridge in mid-traffic with circuit and requester bursts queued and
outstanding, while the memory keeps answering with tag and circuit IDs and the scheduler model
offers requester grants. Two of its three fences follow a stall of every memory channel, so that
requests and W beats are on show when the fence rises. In every cycle, fenced or not, it checks
that a request or W beat shown and not taken stays shown with its payload until the clear, that
the fence starts no AW or AR request and sends W beats only of bursts owed to the memory, that at
most two of those beats carry data and the others write nothing, that AW lengths and W bursts
pair up, and that no valid or ready is shown during the clear. It waits for the owed bursts to
finish before the clear and checks that none is left open when the clear begins. In every fenced
cycle it checks that no response leaves the bridge, that ``ack_o`` stays as it was in the first
fence cycle although ``MEM_TIMEOUT`` is then set to 1, that no circuit burst other than one on
offer is shown from the second fence cycle, that every grant is reported dropped with its tag and length and its write
data is taken, that the beats owed by the streams are taken, and that ``quiet_o`` rises and stays
high. After the clear it checks that nothing is pending, then runs circuit and requester traffic
with every check of the unit test. A fenced requester's grants on a working port are checked the
same way. Before each fence that follows a stall, a circuit burst is left on offer behind a full W
queue, and the test checks that it stays shown through the fence and that its grant, once taken,
is dropped without an issue to its stream. The stream models withdraw their descriptors from the
third fence cycle, as the stream units do. Directed cases grant a circuit burst with nothing else queued in the cycle
before the fence and in its first cycle, and offer none in the second, where the test checks that
no burst is shown. In each case it checks that ``quiet_o`` stays low while the burst is granted or
queued, that every beat issued for it is taken before ``quiet_o`` rises and none while it is high,
and that no issued beat is left with the stream after the clear.

Ordering
~~~~~~~~

================================================  ===============================================
Requests that meet                                Outcome
================================================  ===============================================
two bursts of one stream                          AW and W in issue order, one memory ID
circuit and requester bursts on one port          AW, AR and W each in grant order
a W beat and its AW request                       no order
write responses of different IDs                  no order, taken as they come
a circuit write and a host read of its address    no order
================================================  ===============================================

Verification
~~~~~~~~~~~~

The unit test ``dv/unit/crn_mem_br`` drives the bridge with models of the stream units
(descriptors with segment admission, cut-short segments, gap merging and moves between ports, and
the write data stream), of the scheduler (random grants held until taken), of the write buffer, and
of a memory with random latency, reordering across IDs, interleaved reads, long stalls of every
channel, error responses, stray IDs and a response that never comes. It checks every AW, AR and W
beat against bursts computed from the descriptors and the grants, every routed response, the
acknowledge state in every cycle, the exact timeout cycle across a sweep of limits, and that every
accepted beat of the port is written once or covered by exactly one gap record. In one directed
step the scheduler model offers only context 0 while full queues in a stall hold the grants back,
and the stream of context 1 starts to send. Context 1 must show a burst within 200 cycles. With
``MEM_TIMEOUT`` at 0 and one stream's B withheld, it fences another stream's acquisition port for
2^20 + 200 cycles, where no timeout may rise, and then the stream's own, where the timeout must
rise in the exact cycle.

==========================================================  ====================  ==========
Figure                                                      Result                Measured by
==========================================================  ====================  ==========
W rate of a stream of 16-beat requester writes              1.0 beat per cycle    make test
==========================================================  ====================  ==========

Every ready of the memory model is held high for that run, and the test fails below 0.99 beats per
cycle. The 4 KiB limit of a data burst cannot be seen at the ports, because a data descriptor never
crosses a segment, so the unit test cannot tell it apart from its removal.
