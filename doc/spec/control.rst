Control network
---------------

Control messages travel on a 64-bit network of their own, between the acquisition modules, the
processing engines, the register block (crn_regs), the ordering unit (crn_order) and the
containment unit (crn_contain). No control message waits on a bulk buffer or a memory port. Every
message has one source, one class and one destination, and messages that share all three are
delivered in the order in which they were sent. Messages that differ in any of them have no order.

Sources and destinations
~~~~~~~~~~~~~~~~~~~~~~~~

===============================  ======================  ======================================  ==============
Source and class                 Destination             Queue                                   Paced
===============================  ======================  ======================================  ==============
module s, response               crn_regs                response class FIFO of port s           no
module s, event to the host      crn_regs event queue    host event class FIFO of port s         port s bucket
module s, event to engine q      processing egress q     engine q event class FIFO of port s     port s bucket
module s, barrier                crn_order (directly)    barrier class FIFO of port s            port s bucket
crn_regs, module request         control link p          virtual queue for node p                host bucket
crn_order, completion            control link or engine  virtual queue for the destination       no
crn_contain, notice              control link or engine  virtual queue for the destination       no
===============================  ======================  ======================================  ==============

The class FIFOs of an acquisition port sit in crn_acq_in and serve as the virtual queues of that
port's messages. Barrier messages go from crn_acq_in to crn_order without entering the network.

The register block, the ordering unit and the containment unit each have one virtual queue per
destination node (the eight acquisition modules and both engines), ``ctl_queue_depth`` messages
deep (4). A source is ready when the queue of its message's destination has room and, for the
register block, when the host bucket holds a token. A destination that stops taking messages
therefore holds back only the messages of the ordering and containment units that are addressed
to it. The register block sends its requests in the order in which their accesses started (see
`Module register access`_), so a request whose queue is full also holds back its later requests
to other nodes. Its live accesses alone never fill a queue, because it holds at most
``mod_tags`` of them and ``mod_tags`` is not above ``ctl_queue_depth``, which an assertion
checks. A queue for module p is full only while it still holds requests of accesses that timed
out, and the containment of module p that follows the timeout drops them. The room of each of the ordering unit's
queues is also given to the ordering unit, which offers a message only when its queue has room
(see `Completion`_). A message addressed to any other node is
accepted and dropped. The sources never send one, and an assertion checks this.

Delivery
~~~~~~~~

==========================  ==========================================  ============================
Destination                 Candidates, served in round robin           Condition to send
==========================  ==========================================  ============================
control link a              queues of the three sources for node a      a message-lane credit, and
                                                                        no trigger word this cycle
crn_regs responses          response classes of the eight ports         none, one per cycle
crn_regs host events        host event classes of the eight ports       ``host_event_ready_i``
processing egress q         engine q event classes of the eight ports   ``pe_ctl_ready_i[q]``
                            and the three queues for engine q
==========================  ==========================================  ============================

Every destination has an output register. A message taken from a queue or class in cycle t is
on the destination's port in cycle t+1. A module request accepted on ``host_req`` in cycle t is
therefore on the control link in cycle t+2 when no other message is ahead of it, and a response
taken from a response class in cycle t reaches crn_regs (``host_rsp_valid_o``) in cycle t+1.

The switch holds no message-lane credits after reset. Each pulse on ``acq_ctl_credit_i`` adds one
credit, and each message word sent uses one. Trigger words use none. The count saturates at 255,
so a module may advertise at most 255 receive entries.

Token buckets
~~~~~~~~~~~~~

Each acquisition port has a token bucket, and so does the host, each with its own timer and its
own register (``BUCKET_ACQ0`` to ``BUCKET_ACQ7`` for the modules, ``BUCKET`` for the host). A
bucket's timer adds one token to it every ``[7:0]`` cycles of its register, and the bucket holds
at most ``[11:8]`` tokens. Zero in either field acts as 1. Every bucket is full after reset. Each
timer counts from the first cycle after reset (cycle 0), so its first token is added at the end of
the cycle numbered one less than the interval. A write to a bucket register is in force from the
cycle after its start (see `Register port behaviour`_). In that cycle a lower depth removes the
tokens above it, and a higher depth keeps the tokens held, to which the timer then adds one per
interval up to the new depth. A write does not restart the timer. It adds a token at the end of
every cycle in which its count plus one is at least the interval in force, and then counts from
zero. With the reset values a source gets at most one token every 20 cycles on average, or 5% of a
link, after a burst of four.

A port's bucket paces the credit returns of its barrier class and its three event classes.
crn_acq_in holds ``pace_req_o[k]`` high while it owes class k a credit (k is 0 for barriers, 1 for
events to the host, 2 and 3 for events to pe0 and pe1). crn_ctl_net grants at most one class of a
port per cycle, in round robin over the four, in the same cycle as the request and only while the
port's bucket holds a token. Each grant spends one token and lets crn_acq_in return one credit.
The host bucket gates ``host_req_ready_o`` and spends one token per accepted request. Responses
are never paced, because the request that caused each one was already charged. The ordering and
containment units are not paced either.

Trigger broadcast
~~~~~~~~~~~~~~~~~

A trigger sampled on ``trig_valid_i`` in cycle t appears in cycle t+8 on every acquisition control
link as a word with ``trig`` set and the 64-bit ``trig_event_i`` as its data. Triggers may come in
every cycle. The pipeline has seven shared register stages, and its eighth stage is the output
register of each link, which every link loads from the seventh stage at the end of cycle t+7. A
link whose fence is high in cycle t+7 loads no word, and a link whose fence rises in cycle t+8
withholds the word it loaded, so a port is sent the word only when its fence is low in both
cycles. Only the valid bits are reset, to the same value at every link, so no state after reset
can make the links differ.

The trigger bit of link a's output register is also ``acq_trig_sent_o[a]``, on which port a counts
its triggers (see "Trigger and trigger record"), and the word's timestamp is on ``acq_trig_ts_o``
in the same cycle.

A trigger word has priority over a message. A message that would have been loaded into the
link's output register in a trigger cycle stays in its queue, keeps its credit and leaves in the
next cycle without a trigger. A run of triggers holds messages back for as long as it lasts.

Module register access
~~~~~~~~~~~~~~~~~~~~~~

An AXI4-Lite access to the window of module p becomes one control request. The register port
holds up to ``mod_tags`` module accesses outstanding (4, and 2 at the reduced size), one per
module tag, so that the host can keep the control network busy up to its token bucket. An access
to the window of module p starts as given in `Register port behaviour`_, and in its start cycle
crn_regs:

#. opens a module tag at crn_tracker (``mod_open_o`` and ``mod_port_o``). ``mod_open_o`` is raised
   only in a cycle with ``mod_ready_i`` high, and the tag is the one on ``mod_tag_i``,
#. places the request in the request queue, which holds ``mod_tags`` entries and sends them in the
   order in which their accesses started.

The request at the head of the queue is offered on ``host_req`` from the cycle after its start, as
``OpRegRead`` or ``OpRegWrite`` with ``src`` 10, ``dst`` p and ``tag`` {serial number (4 bits),
module tag (2 bits)}, with the register index in payload bits 41:32 and the write data in bits
31:0. The serial number of a module tag counts the accesses that were given that tag, from 0 after
reset, and wraps from 15 to 0. An access is sent in the cycle of its handshake on ``host_req``.
It then waits for one of the outcomes below, and it ends in the cycle of that outcome.

==============================================================  ===========  ==================
Outcome in cycle c                                              Response     Module tag
==============================================================  ===========  ==================
``fence_i[p]`` high                                             SLVERR       closed, see below
``mod_timeout_i`` for the tag, ``fence_i[p]`` low               SLVERR       freed by crn_tracker
response from module p with the tag (serial number and          OKAY         closed, see below
module tag) of a sent access, the matching response opcode
and the error bit clear, and neither a fence nor a timeout
the same, with the error bit set or another response opcode     SLVERR       closed, see below
==============================================================  ===========  ==================

The fence and the timeout end an access whether it has been sent or still waits in the request
queue. The fence wins over a timeout and a response in the same cycle, and the timeout wins over
a response. Each access therefore ends exactly once. The read data of an OKAY read is the
response's payload bits 31:0, and a module read that ends with SLVERR returns 0. An access that
ends in cycle c is answered on its channel from cycle c+1, in its turn (see `Register port
behaviour`_).

A timeout pulse in cycle c is for the access that held the tag in cycle c-1, and it ends that
access only if the access has not ended before cycle c. A pulse for a tag whose access has already
ended, by its response or by the fence, ends nothing and is not reported, whether the close of
the tag has been sent or not. An access that is given the tag in cycle c itself is not affected
by the pulse.

When a timeout ends an access that has been sent, crn_regs reports the module timeout to the
containment unit in cycle c+1 (``err_valid_o``, cause 3, port p, detail the register index), which
then contains port p. crn_tracker reports at most one timeout per cycle, so at most one report is
made per cycle. An access whose tag times out before its request is sent ends with SLVERR and is
not reported, because its request never reached the module. This is also the case when the
request waited for the host bucket or for room in the control network. An access ended by the
fence is not reported.

A request that has not been sent when its access ends is withdrawn. If it is at the head of the
queue, ``host_req_valid_o`` falls in cycle c without a handshake, which happens in this case
only, and the entry leaves the queue at the end of cycle c. A withdrawn entry further back leaves
the queue when it reaches the head, in a cycle in which ``host_req_valid_o`` is low. A response is
dropped and closes nothing when its tag, serial number or source does not match an access that
has been sent and has not ended. A late response to an access that timed out never ends another
access. Its report fences module p a few cycles later (see "Containment sequence"), and the link
then drops the module's messages until the module has been reset. In the cycles before the fence,
a later access with the same module tag has another serial number.

The closes of tags are sent on ``mod_close_o`` and ``mod_close_tag_o`` one per cycle, the lowest
tag first, from the cycle after the access ended. A close is never sent in the cycle of a timeout
pulse for its tag or later. The pulse has already freed the tag at crn_tracker, which may hand it
to a new access in that same cycle, so the close is dropped. This also applies to an access that
the fence ends in the cycle of its tag's pulse: it ends by the fence and is not reported, and its
tag is freed by the pulse and not closed. A tag is free for a new access only once crn_tracker
has freed it, and crn_tracker frees every tag exactly once, by its close or by its pulse (see
"Module request tags").

The request queue sends every module request in the order in which the accesses started, also
to different modules. The control network keeps the order of messages from one source to one
destination, so a module sees the requests of the register port in the order in which their
accesses started. A request for a module whose virtual queue is full, or that waits for a token of
the host bucket, holds back the requests behind it. The outcomes where accesses meet are listed
below, for accesses A and B where A started first.

======================================================  =============================================
Case                                                    Outcome
======================================================  =============================================
A and B to the same module register, or to different    the module receives A's request before B's.
registers of one module                                 A write A followed by a read B returns the
                                                        value written by A, if the module handles its
                                                        requests in order, which is the module's part.
                                                        Two writes leave B's value
A and B to different modules                            A's request is sent first. The module
                                                        responses may come in either order, and each
                                                        access ends with its own response
A a module access, B a switch, stream or statistics     B takes effect (a write) or samples its value
register access                                         (a read) in its own start cycle, as if A were
                                                        not outstanding. Whether B's write takes
                                                        effect before or after A's at the module is
                                                        free. B's response waits behind A's when both
                                                        are on one channel
A times out, B outstanding to the same module           A ends with SLVERR and is reported. B ends
                                                        with its response, or with SLVERR when the
                                                        containment started by A's report fences
                                                        the module
A outstanding, module p fenced in cycle c               every access to module p that has a tag ends
                                                        with SLVERR in cycle c, sent or not. Accesses
                                                        to other modules are not affected
an access to the window of a module whose fence is      the access ends with SLVERR in its start
high in its start cycle, or in a cycle in which the     cycle, also when the module has been brought
access was held                                         up again since. It takes no module tag, sends
                                                        no request and waits for no free tag
every module tag in use, or the request queue full      a new module access does not start until a
                                                        tag is free and the queue has room, and the
                                                        later accesses of its channel wait behind it.
                                                        The other channel goes on
======================================================  =============================================

``quiet_o[p]`` is low while an access to module p holds a module tag. It does not depend on the
accesses held at the port, nor on the host taking responses. An access held at the port while
``fence_i[p]`` is high is marked, and when it starts, as soon as its channel has room (see
`Register port behaviour`_), it ends with SLVERR without a tag, whatever the fence is by then.
The containment of a module therefore never waits for a free tag, for room on a channel or for
the host.

A write to ``MOD_TIMEOUT`` applies to the tags already open, and a write to ``BUCKET`` to the
requests already queued, both from the cycle after the write starts, as for every switch
register (see `Register port behaviour`_). The timeout pulses that follow such a write are given
in "Module request tags". A ``PORT_ENABLE`` write that disables an
acquisition port starts its containment, and the fence then ends the port's accesses as above.

The switch's own cycles in a read of a module register, with every handshake taken at once and
no older access waiting, are listed below. The crn_regs figure is measured by its unit test under
``make test``, and the crn_ctl_net figures are checked exactly by its unit test.

==============================================================  ==============
Step                                                            Cycles
==============================================================  ==============
crn_regs, address handshake to request accepted by crn_ctl_net  2
crn_ctl_net, request accepted to word on the control link       2
crn_acq_in, response flit to response class valid               2
crn_ctl_net, response class handshake to ``host_rsp_valid_o``   1
crn_regs, ``host_rsp_valid_o`` to R valid                       1
switch share, address handshake to ``RVALID`` less module time  8
==============================================================  ==============

Module time is the cycles from the request word on the control link to the response flit on the
acquisition link.

Waiting can add up to two cycles of link arbitration (one message of each other source ahead),
one cycle per trigger word, one cycle per response of another port that crn_ctl_net takes ahead
of this one, and the time until the module returns a message-lane credit, which is module time.
A host that sends requests faster than its bucket refills also waits for tokens. The responses
of the eight ports are taken in round robin, so the response of an access that started later can
go first when both are valid in one cycle. Apart from that, accesses that start later never
lengthen these steps, because the request queue and the response order only hold back younger
accesses. Bulk traffic shares no queue, arbiter or credit with any of these steps.

Register port behaviour
~~~~~~~~~~~~~~~~~~~~~~~

Each channel holds one access after its address handshake (after both the AW and the W handshake
for a write), and its ready output is low while the held access has not started. An access is
waiting in cycle c when it is held from an earlier cycle and has not started. A waiting access can
start in cycle c when:

* fewer than ``2 * mod_tags`` accesses of its channel (8, and 4 at the reduced size) have started
  and not yet had their response taken with an R or B handshake before cycle c,
* for a read of a statistics register, it was already waiting in cycle c-1 and the captured
  values can be read (see below),
* for an access to the window of a module whose fence is low in cycle c and was low in every
  cycle in which the access was held, and which for a write has every strobe set, a module tag is
  free (``mod_ready_i``) and the request queue holds fewer than ``mod_tags`` entries.

At most one access starts in a cycle. When a read and a write can both start, the one of the
other kind than the access that started last goes first, and a read goes first after reset. The
order of accesses is the order of their starts. AXI4-Lite sets no order between reads and writes,
so a read whose AR handshake follows the B handshake of a write starts after that write, while a
read and a write that wait together start in the turn given here.

A switch, stream or statistics register takes effect (a write) or samples its value (a read) in
the start cycle of its access, and so do the removal of the head entry by a read of
``ERRLOG_TIME`` or ``EVENT_HI`` and the snapshot of a ``STATS_SNAPSHOT`` write. A write taking
effect in cycle s means that the register holds the new value from cycle s+1, and every unit that
uses the setting sees it from cycle s+1. Such an access ends in its start cycle, as does a window
write whose strobes are not all set (SLVERR, no request) and a window access whose module's fence
is high in its start cycle or was high while it was held (SLVERR, no tag and no request). A module access ends as given in `Module register access`_.

R responses are given in the order in which the reads started, and B responses in the order in
which the writes started, each access answered exactly once. The response of an access that ended
in cycle c is valid from cycle c+1 when every older response of its channel has been taken before
c+1, and otherwise from the cycle after the R or B handshake of the older response before it. A
switch or stream register therefore answers in the second cycle after the address handshake when
nothing waits ahead of it. The ready outputs are registered, so a channel takes a new access at
the earliest in the second cycle after its previous handshake. They are low during reset and rise
at the first rising edge after reset, so an access presented in the first cycle after reset is
taken at the second edge.

A ``CONTROL`` write whose stop and flush bits ask for more register barriers than the stream has
free slots (see `Open barriers`_) is refused. It is answered with SLVERR at the usual time and
has no effect, its arm bit included, so software writes it again after a completion.

A statistics register answers in the third cycle after the address handshake when nothing waits
ahead of it. A read of a statistics register that starts after a write to ``STATS_SNAPSHOT`` waits
until the captured values can be read, so it starts in cycle S + 3 at the earliest and its
``RVALID`` rises in cycle S + 4 at the earliest, where S is the cycle after the start of the
write.

Address bits 1:0 are ignored. Writes to switch and stream registers honour the byte strobes, and
``COMMIT`` and ``CONTROL`` act only on bits of strobed bytes. Bits outside the fields of the
register table read as 0 and ignore writes, and the write-only registers read as 0.

Bit 0 of ``IRQ_STATUS`` is set by every pulse of the containment unit's log interrupt and cleared
by writing 1. Bits 1 and 2 follow ``STREAM_DONE`` and ``EVENT_COUNT`` and ignore writes. A set
and a clear of a W1C bit in the same cycle leave it set. ``irq_o`` follows ``IRQ_STATUS`` and
``IRQ_ENABLE`` one cycle later.

``ERRLOG_COUNT`` counts the log interrupt pulses, one per entry the containment unit logs, less
the entries removed, up to ``errlog_depth`` (16). ``ERRLOG_ENTRY``, ``ERRLOG_TIME``, ``EVENT_LO``
and ``EVENT_HI`` read as 0 when nothing is held, and a read of ``ERRLOG_TIME`` or ``EVENT_HI``
then removes nothing. The two halves of a 64-bit value (``TRIG_TS``, ``ACCEPTED``) are read by
separate accesses and are not captured together.
