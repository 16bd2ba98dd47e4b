Errors and containment
----------------------

The containment unit (``crn_contain``) watches the ports of the switch and checks the protocol that
each device must keep. It sees the acquisition links, the processing links, the three AXI4
subordinates and the four AXI4 managers as inputs only and never changes a transfer. Every protocol
break it finds, and every timeout reported by another unit, is written to the error log with its
cause, its port and a detail field, and each entry written raises ``IRQ_STATUS[0]``. SLVERR and
DECERR responses from memory are forwarded to the requester and are not protocol breaks.

The containment sequence, which isolates and resets the port that broke the protocol, is not built
yet. Until it is, a protocol break is logged and signalled, ``port_rst_no`` stays high, and the port
keeps running. The rule it will follow is given at the end of this section.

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
module request timer         1            module timeout, reported by the register block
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
lanes of a narrow transfer, and the channels driven by the switch are not checked.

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

This sequence is not built. When it is built, a protocol break or timeout on port p starts it, and
the other fourteen ports keep running throughout.

1. Fence. From the cycle after the error is detected, port p takes no transfer and returns no
   credit. Flits, AXI4 requests and responses arriving on it are dropped.
2. Tear down. For an acquisition port, its stream is stopped and its circuit leaves its calendar.
   For a memory port, every circuit on it is torn down. Accepted beats of a torn-down stream are
   written or covered by a closing gap record, except when the memory port itself failed, in which
   case the last acknowledged ring position is reported in the trigger record.
3. Complete. Every request outstanding for port p completes with SLVERR: requester bursts on a
   failed memory port, module register accesses to a failed acquisition port, and every open burst
   of a failed host or engine subordinate. Barriers waiting on the port complete with error.
4. Drain. Responses that a failed memory still owes are taken and dropped. Their tags stay held until
   the memory answers or the memory port is reset.
5. Reset. ``port_clear_o[p]`` clears the logic behind the port, and the port's reset output resets
   the device, both for a programmed number of cycles. The reset output is ``port_rst_no[p]`` for
   an acquisition or processing port and ``port_rst_no[p-1]`` for a memory port. The host has
   none.
6. Bring-up. The port's credits are advertised again as after the global reset, and an acquisition
   module or engine is sent ``OpPortUp`` from node 12.

One port is contained at a time, and a break on another port waits until the sequence in progress
has ended. The error log entry is written when the break is detected, before the sequence starts.
