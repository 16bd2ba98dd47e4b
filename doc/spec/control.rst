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
therefore holds back only the messages addressed to it. The room of each of the ordering unit's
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
the cycle numbered one less than the interval. A write to a bucket register takes effect at once,
and lowering the depth removes the tokens above the new depth. With the reset values a source gets
at most one token every 20 cycles on average, or 5% of a link, after a burst of four.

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
link as a word with ``trig`` set and the 64-bit ``trig_event_i`` as its data, and in the same
cycle on ``acq_trig_valid_o`` and ``acq_trig_ts_o``. Triggers may come in every cycle. The
pipeline has seven shared register stages, and its eighth stage is the output register of each
link, which every link loads from the seventh stage. Only the valid bits are reset, to the same
value at every link, so no state after reset can make the links differ.

A trigger word has priority over a message. A message that would have been loaded into the
link's output register in a trigger cycle stays in its queue, keeps its credit and leaves in the
next cycle without a trigger. A run of triggers holds messages back for as long as it lasts.

Module register access
~~~~~~~~~~~~~~~~~~~~~~

An AXI4-Lite access to the window of module p becomes one control request. crn_regs takes the
address (and, for a write, the data) and then:

#. opens a module tag at crn_tracker (``mod_open_o`` and ``mod_port_o``, granted with
   ``mod_tag_i`` in the cycle of ``mod_ready_i``),
#. sends ``OpRegRead`` or ``OpRegWrite`` with ``src`` 10, ``dst`` p and ``tag``
   {serial number (4 bits), module tag (2 bits)} on ``host_req``, with the register index in
   payload bits 41:32 and the write data in bits 31:0,
#. waits for the outcome below, and answers the access.

==============================================================  ===========  ==================
Outcome                                                         Response     Module tag
==============================================================  ===========  ==================
response with the request's tag from module p, the matching     OKAY         closed
response opcode and the error bit clear
the same, with the error bit set or another response opcode     SLVERR       closed
``mod_timeout_i`` for the tag, also in the cycle of a response  SLVERR       freed by crn_tracker
==============================================================  ===========  ==================

The read data of an OKAY read is the response's payload bits 31:0. On a timeout, crn_regs reports
the module timeout to the containment unit (``err_valid_o``, cause 3, port p, detail the register
index). A request that the network has not yet accepted when its tag times out is withdrawn, so
``host_req_valid_o`` may fall without a handshake in that case only. Any response whose tag or
source does not match the waiting access, or that comes while no access waits, is dropped and
closes nothing. The serial number changes with every access, so a late response to a timed-out
access is dropped even when the next access gets the same module tag.

The switch's own cycles in a read of a module register, with every handshake taken at once, are
listed below. The crn_regs figure is measured by its unit test under ``make test``, and the
crn_ctl_net figures are checked exactly by its unit test.

==============================================================  ==============
Step                                                            Cycles
==============================================================  ==============
crn_regs, address handshake to request accepted by crn_ctl_net  3
crn_ctl_net, request accepted to word on the control link       2
crn_acq_in, response flit to response class valid               its own figure
crn_ctl_net, response class handshake to ``host_rsp_valid_o``   1
crn_regs, ``host_rsp_valid_o`` to R valid                       1
==============================================================  ==============

Waiting can add up to two cycles of link arbitration (one message of each other source ahead),
one cycle per trigger word, and the time until the module returns a message-lane credit, which
is module time. A host that sends requests faster than its bucket refills also waits for
tokens. Bulk traffic shares no queue, arbiter or credit with any of these steps.

Register port behaviour
~~~~~~~~~~~~~~~~~~~~~~~

The register port serves one access at a time, and reads and writes take turns when both wait.
A switch or stream register answers in the second cycle after the address handshake (after the
later of the AW and W handshakes for a write). The ready outputs are registered. They are low
during reset and rise at the first rising edge after reset, so an access presented in the first
cycle after reset is taken at the second edge.

A ``CONTROL`` write whose stop and flush bits ask for more register barriers than the stream has
free slots (see `Open barriers`_) is refused. It is answered with SLVERR at the usual time and
has no effect, its arm bit included, so software writes it again after a completion.

A statistics register answers in the third cycle after the address handshake. A read of a
statistics register that follows a write to ``STATS_SNAPSHOT`` waits until the captured values
can be read, so its ``RVALID`` rises in cycle S + 4 at the earliest, where S is the cycle in which
the write's ``BVALID`` rises.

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
