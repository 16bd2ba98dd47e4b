Careen-SW interface specification
=================================

Careen-SW connects eight acquisition modules, four memory controllers, a host and two processing
engines. Every port is synchronous to ``clk_i`` (450 MHz). One 512-bit beat per cycle is
230.4 Gb/s. This document specifies everything seen at the ports and in the registers. The
microarchitecture is described in "Careen-SW microarchitecture".

Top-level ports
---------------

The top module is ``crn_switch``. Its parameters are ``Cfg`` (``crn_pkg::crn_cfg_t``, default
``CrnCfgFull``) and the AXI types ``sub_req_t``, ``sub_rsp_t``, ``mem_req_t``, ``mem_rsp_t``,
``lite_req_t`` and ``lite_rsp_t`` (defaults from ``crn_pkg``). In the table, A = 8 acquisition
ports, P = 2 processing ports and M = 4 memory ports. Arrays are packed and indexed by port.

========================  =====  ===================================  ===============================================
Port                      Dir    Type                                 Use
========================  =====  ===================================  ===============================================
clk_i                     in     logic                                clock
rst_ni                    in     logic                                global reset, asynchronous, active low
acq_valid_i               in     logic [A-1:0]                        acquisition link flit valid
acq_data_i                in     logic [A-1:0][511:0]                 flit data
acq_side_i                in     crn_acq_side_t [A-1:0]               flit sideband
acq_credit_o              out    crn_acq_credit_t [A-1:0]             credit pulses to the module
acq_ctl_valid_o           out    logic [A-1:0]                        acquisition control link word valid
acq_ctl_o                 out    crn_acq_ctl_t [A-1:0]                lane (``trig``) and 64-bit word
acq_ctl_credit_i          in     logic [A-1:0]                        message-lane credit pulses from the module
pe_valid_o                out    logic [P-1:0]                        processing link flit valid
pe_data_o                 out    logic [P-1:0][511:0]                 flit data
pe_side_o                 out    crn_pe_side_t [P-1:0]                flit sideband
pe_credit_i               in     crn_pe_credit_t [P-1:0]              credit pulses from the engine, per lane
host_req_i, host_rsp_o    in/out sub_req_t, sub_rsp_t                 host AXI4 subordinate
pe_req_i, pe_rsp_o        in/out sub_req_t [P-1:0], sub_rsp_t [P-1:0] processing AXI4 subordinates
reg_req_i, reg_rsp_o      in/out lite_req_t, lite_rsp_t               AXI4-Lite register port
irq_o                     out    logic [2:0]                          interrupts, level, active high
mem_req_o, mem_rsp_i      out/in mem_req_t [M-1:0], mem_rsp_t [M-1:0] AXI4 managers to the memory controllers
trig_valid_i              in     logic                                trigger event valid, no backpressure
trig_event_i              in     logic [63:0]                         trigger event (timestamp)
port_rst_no               out    logic [13:0]                         port resets, active low
========================  =====  ===================================  ===============================================

``port_rst_no`` bits 7:0 go to acquisition modules 0 to 7, bits 9:8 to processing engines 0 and 1,
and bits 13:10 to memory controllers 0 to 3. Interrupt ``irq_o[0]`` signals errors, ``irq_o[1]``
stream completions and ``irq_o[2]`` host events (see `Registers`_).

Ports are numbered for the error log and for containment: acquisition ports 0 to 7, processing
ports 8 and 9, the host 10 and memory ports 11 to 14.

Acquisition link
----------------

The inbound link carries one flit per cycle at most. A flit is 512 data bits on ``acq_data_i``
plus the sideband ``crn_acq_side_t``:

==========  =====  ==============================================================================
Field       Bits   Meaning
==========  =====  ==============================================================================
ctl         1      0 bulk lane, 1 control lane
cls         3      control class: 0 response, 1 barrier, 2 event to host, 3 event to pe0,
                   4 event to pe1. Must be 0 on the bulk lane
first       1      first beat of a bulk packet. Must be 1 on a control flit
last        1      last beat of a bulk packet. Must be 1 on a control flit
mark        1      bulk beat carries the trigger mark. Must be 0 on a control flit
trig_id     4      on a marked beat, the trigger number modulo 16 of the trigger being marked
==========  =====  ==============================================================================

A bulk packet holds 1 to 64 beats. A control flit holds one control message in data bits 63:0,
and it may be sent between any two beats of a bulk packet, including before the packet's last
beat. The packet then continues with its next bulk beat. Every bulk beat is one beat of the
stream, whatever packet it belongs to.

Credits are counted per lane and class. The module may send a flit only while it holds a credit of
that lane or class, and the switch returns a credit as a one-cycle pulse on the matching field of
``acq_credit_o`` when it frees the entry. After the global reset, and after a reset of the port,
the module holds no credits and the switch advertises the full counts by returning them as pulses
from the first cycle after the reset ends, one pulse per cycle on each lane and class.

==============  =========  ==================================================================
Lane or class   Credits    Returned
==============  =========  ==================================================================
bulk            8          when the beat leaves the link FIFO, unpaced
barrier         2          paced by the module's token bucket
event to host   4          paced by the module's token bucket, when crn_regs takes the event
event to pe0    4          paced by the module's token bucket
event to pe1    4          paced by the module's token bucket
response        none       one response credit is granted with every request sent to the module
==============  =========  ==================================================================

A flit sent without a credit is a credit overflow. A response without an outstanding request is a
credit overflow of the response class. A flit that breaks any rule of the sideband table above, a
bulk beat with ``first`` set inside an open packet, a bulk beat without ``first`` outside a packet,
a packet of more than 64 beats, or a control message whose opcode does not belong to its class is
malformed. Both are protocol breaks of the acquisition port (see `Errors`_). The flit is dropped.

Acquisition control link
------------------------

The outbound control link carries one 64-bit word per cycle on ``acq_ctl_o.data`` with
``acq_ctl_valid_o``. ``acq_ctl_o.trig`` set marks a trigger word. Trigger words are never refused
by the module and use no credit. A message word (``trig`` clear) uses one message-lane credit. The
switch holds no message-lane credits after reset until the module returns them as pulses on
``acq_ctl_credit_i``, one per free entry of its receive queue.

Processing link
---------------

The outbound processing link carries 512-bit flits with ``crn_pe_side_t`` (``ctl``, ``first``,
``last``, ``abort``, ``stream``) and takes credit pulses per lane on ``pe_credit_i``. The
processing egress is not built yet, so ``pe_valid_o`` is held low. When built, bulk packets will be
bursts of up to 16 beats of one stream, control flits will be inserted at any beat boundary, and a
packet cut short because the writer needed its buffer space will end with ``abort``, followed by a
gap event. The processing reader will take only completely stored segments, plus the last partial
segment after a stop, and the engine will get a gap event for every dropped segment.

Control messages
----------------

A control message is one 64-bit word (``crn_ctl_msg_t``):

=========  ======  ====================================================================
Field      Bits    Meaning
=========  ======  ====================================================================
opcode     63:58   see the opcode table
src        57:54   source node
dst        53:50   destination node
tag        49:44   request tag, echoed by the response or completion
payload    43:0    opcode specific
=========  ======  ====================================================================

Nodes are the acquisition modules 0 to 7, pe0 (8), pe1 (9), the host registers (10), the ordering
unit (11) and the containment unit (12).

=======  ================  ==========  ================================================================
Opcode   Name              Class       Payload
=======  ================  ==========  ================================================================
0x01     OpRegRead         request     41:32 module register index
0x02     OpRegWrite        request     41:32 module register index, 31:0 data
0x03     OpRegReadResp     response    32 error, 31:0 data
0x04     OpRegWriteResp    response    32 error
0x08     OpEvent           event       43:0 event data, meaning defined by the module
0x09     OpGapEvent        event       to a processing engine: 43:0 first dropped sequence number, low bits
0x10     OpStop            barrier     none
0x11     OpFlush           barrier     none
0x12     OpStopDone        completion  0 error
0x13     OpFlushDone       completion  0 error
0x18     OpPortUp          notice      none. Sent by the containment unit when a port is back up
=======  ================  ==========  ================================================================

The switch sends requests with ``src`` 10 and a tag of its own, completions with ``src`` 11 and
the tag of the barrier message they complete (0 for a barrier that came from a register or the
post-trigger count). A module answers a request with the matching response opcode, the request's
tag and ``dst`` 10, on the response class. Messages of one source, class and destination are
delivered in order. There is no order between classes.

Stream lifecycle
----------------

Stream ``s`` comes from acquisition port ``s``. It is configured through its registers and a
commit, then armed. While armed, every bulk beat is accepted and written to the stream's ring in
its memory port, in order. The first beat marked after arming is the trigger beat. Its ring
address and the timestamp of the trigger it marks go into the trigger record, and the
post-trigger count starts. After the trigger beat and ``POST_COUNT`` further beats, the stream
stops by itself. A stop can also come from the module's barrier class or from a register. The
stop completes when the memory has acknowledged every covered write, and the trigger record is
then final. A flush completes the same way but does not stop the stream. Arming again starts a new
acquisition at the ring base.

======================  ========================================================================
State                   Bulk beats
======================  ========================================================================
Idle                    discarded and counted in ``DISCARD_COUNT``
Armed, Triggered        accepted and written to the ring, or dropped in whole segments with a gap record
Stopping, Stopped       discarded and counted in ``DISCARD_COUNT``
======================  ========================================================================

Every stream numbers its accepted beats with a 64-bit sequence number that starts at 0 at reset
and never restarts. Beats dropped in whole segments are accepted and numbered. Discarded beats are
not. The ring write position starts at the ring base on arming and advances one beat (64 bytes) per
accepted beat, wrapping from ``base + size - 64`` to ``base``. A segment is one 4 KiB-aligned
piece of the ring (64 beats). The details of segment admission, gap records, the trigger record and
barriers are given in the stream path section below.

Address map
-----------

Host and processing AXI4 addresses are global 40-bit byte addresses. Bits 13:12 select the memory
port (4 KiB interleave). The port-local address is the global address with those two bits removed:
``local = {global[39:14], global[11:0]}``, and a port-local address ``L`` on port ``m`` is the
global address ``{L[37:12], m, L[11:0]}``. Rings are programmed in port-local addresses, so a ring
of ``S`` bytes at local base ``B`` on port ``m`` is read by the host at the global addresses of
``B`` to ``B + S - 1`` on port ``m``, which are 16 KiB apart for every 4 KiB of ring. A global
address whose page number (bits 39:12) is at or above ``MEM_TOP`` gets DECERR. The memory side
uses port-local addresses, INCR bursts of at most 16 beats of 64 bytes that never cross 4 KiB, and
8-bit IDs: IDs with bit 7 set carry the circuit writes of stream ``ID[2:0]``, IDs with bit 7 clear
carry host and processing bursts under a tag number.

Registers
---------

The AXI4-Lite port has 32-bit data. Registers are 32 bits wide at 4-byte aligned addresses and
take full-word accesses. An access to an unmapped address gets SLVERR. Reset values are given in
hexadecimal. RW registers read back what was written, W1C bits clear where 1 is written, and RO
writes are ignored with OKAY. A C header with these offsets is in ``sw/crn_regs.h``.

Switch registers:

=======  ===============  ======  ==========  ==============================================================
Offset   Name             Access  Reset       Fields
=======  ===============  ======  ==========  ==============================================================
0x000    ID               RO      43524e53    identification
0x004    VERSION          RO      00010000    major 31:16, minor 15:0
0x008    PORTS            RO      00003248    3:0 acquisition ports, 7:4 memory ports, 11:8 processing ports, 15:12 requesters
0x010    MEM_TOP          RW      10000000    28:0 first page (4 KiB) number that gets DECERR
0x018    WEIGHTS          RW      00010204    7:0 host, 15:8 pe0, 23:16 pe1 DWRR weight (0 acts as 1)
0x01c    QUOTA            RW      08020100    9:0 host, 19:10 pe0, 29:20 pe1 write buffer quota in beats per bank
0x020    MEM_TIMEOUT      RW      00004000    19:0 memory response timeout in cycles, 0 disables
0x024    MOD_TIMEOUT      RW      00001000    19:0 module response timeout in cycles, 0 disables
0x028    BUCKET           RW      00000414    7:0 cycles per control token, 11:8 bucket depth
0x040    IRQ_STATUS       W1C     00000000    0 error logged, 1 stream completion, 2 host event waiting (RO)
0x044    IRQ_ENABLE       RW      00000000    enables of the ``irq_o`` bits
0x050    ERRLOG_COUNT     RO      00000000    entries held
0x054    ERRLOG_ENTRY     RO      00000000    head entry: 31:28 cause, 27:24 port, 23:0 detail
0x058    ERRLOG_TIME      RO      00000000    head entry time (cycle counter, low 32 bits). Reading it removes the head entry
0x060    EVENT_COUNT      RO      00000000    host events held
0x064    EVENT_LO         RO      00000000    head event message bits 31:0
0x068    EVENT_HI         RO      00000000    head event message bits 63:32. Reading it removes the head event
0x070    STREAM_DONE      W1C     00000000    7:0 stop completed, 15:8 flush completed, 23:16 completed with error, per stream
=======  ===============  ======  ==========  ==============================================================

``irq_o[i]`` is ``IRQ_STATUS[i] & IRQ_ENABLE[i]``. Bit 0 of ``IRQ_STATUS`` is set when an entry is
logged, bit 1 while any bit of ``STREAM_DONE`` is set, bit 2 while ``EVENT_COUNT`` is not zero. The
default QUOTA gives the host 256 beats and each engine 128 beats of every 512-beat bank, so the
three quotas together never exceed a bank and a requester that stops draining cannot take space
from the others.

Stream registers, at ``0x1000 + 0x100 * s``:

=======  ===============  ======  ==========  ==============================================================
Offset   Name             Access  Reset       Fields
=======  ===============  ======  ==========  ==============================================================
0x00     CFG              RW      00000000    0 enable, 2:1 memory port, 3 processing copy, 4 processing port, 12:8 slots
0x04     RING_BASE_LO     RW      00000000    port-local ring base bits 31:0 (11:0 must be 0)
0x08     RING_BASE_HI     RW      00000000    5:0 ring base bits 37:32
0x0c     RING_SIZE_LO     RW      00000000    ring size in bytes bits 31:0 (11:0 must be 0)
0x10     RING_SIZE_HI     RW      00000000    5:0 ring size bits 37:32
0x14     POST_COUNT       RW      00000000    beats written after the trigger beat
0x18     COMMIT           WO      -           write 1 to bit 0 to commit the five registers above
0x1c     COMMIT_STATUS    RO      00000000    0 change pending, 1 last commit rejected, 4:2 reject reason
0x20     CONTROL          WO      -           0 arm, 1 stop, 2 flush (write 1)
0x24     STATUS           RO      00000000    2:0 state, 3 trigger record final, 4 trigger beat seen
0x28     TRIG_TS_LO       RO      00000000    trigger timestamp bits 31:0
0x2c     TRIG_TS_HI       RO      00000000    trigger timestamp bits 63:32
0x30     TRIG_ADDR_LO     RO      00000000    port-local ring address of the trigger beat, bits 31:0
0x34     TRIG_ADDR_HI     RO      00000000    bits 37:32
0x38     LAST_ADDR_LO     RO      00000000    port-local ring address of the last covered beat, bits 31:0
0x3c     LAST_ADDR_HI     RO      00000000    bits 37:32
0x40     GAP_COUNT        RO      00000000    gap records since arming
0x44     DROP_COUNT       RO      00000000    beats dropped in whole segments since arming
0x48     ACCEPTED_LO      RO      00000000    accepted sequence number bits 31:0
0x4c     ACCEPTED_HI      RO      00000000    bits 63:32
0x50     DISCARD_COUNT    RO      00000000    beats discarded while idle, stopping or stopped
=======  ===============  ======  ==========  ==============================================================

States: 0 Idle, 1 Armed, 2 Triggered, 3 Stopping, 4 Stopped. Reject reasons: 1 slot count out of
range, 2 too many circuits on the port, 3 too many slots on the port, 4 ring base or size not valid,
5 previous change still pending.

Module register windows, at ``0x10000 + 0x1000 * p`` for module ``p``: the access to offset ``4 * i``
becomes an ``OpRegRead`` or ``OpRegWrite`` of register index ``i`` to module ``p``, and completes
when the response returns. The read data is the response's data. A response with its error bit
set, or no response within ``MOD_TIMEOUT`` cycles, completes the access with SLVERR. A late
response after a timeout is dropped. The write strobes must be all set.

Errors
------

A protocol break is logged with its cause, port and detail, and sets ``IRQ_STATUS[0]``.

======  ====================  ==========  ================================================================
Cause   Name                  Ports       Detail (bits 23:0)
======  ====================  ==========  ================================================================
1       credit overflow       acq, pe     lane or class (0 bulk, 1 barrier, 2 event host, 3 event pe0, 4 event pe1, 5 response)
2       malformed flit        acq         rule broken (see the acquisition link section)
3       module timeout        acq         module register index
4       memory timeout        mem         memory ID
5       unknown ID            mem         memory ID, bit 8 set for a write response
6       wrong RLAST           mem         memory ID
7       unexpected B          mem         memory ID
8       AXI4 protocol         host, pe    rule broken
======  ====================  ==========  ================================================================

SLVERR and DECERR responses from memory are forwarded to the requester and are not protocol
breaks. The containment sequence (fence, tear down circuits, complete outstanding requests with
SLVERR, drain, clear and reset the port, re-advertise credits, log) is not built yet. Until it is,
a protocol break is logged and signalled, ``port_rst_no`` stays high, and the port keeps running.

Reset
-----

The global reset clears every control state: configurations return to their reset values, streams
to Idle, queues empty, tags free, sequence numbers to 0, and no credit is held by either side.
While ``rst_ni`` is low, every ready and valid output is low and no credit is returned. From the
first rising edge after ``rst_ni`` rises, every port accepts transfers: the first AXI4 or AXI4-Lite
access is taken normally, register reads return reset values, and credits are advertised as
described for each link. A port reset, applied by containment, will clear the logic behind one port
in the same way while the others run; it is not built yet.

Ordering
--------

=====================================================  ==============================================
Requests that meet                                     Outcome
=====================================================  ==============================================
beats of one stream                                    written in ring order under one memory ID
stop or flush and earlier bulk beats of the stream     completes after every covered write and gap record is acknowledged
stop and later bulk beats of the stream                later beats discarded and counted
control messages of one source, class and destination  delivered in order
a response and an event of one module                  no order (separate classes)
reads of one requester and AXI ID                      returned in request order
writes of one requester and AXI ID                     responses in request order, overlapping data takes effect in order
reads and writes of different IDs or requesters        no order
a read and a write of one requester and AXI ID         no order between the read and write channels
host or engine access to a ring being written          no order against the circuit's writes
two requesters writing one address                     no order, the memory's order decides
a commit and the stream's running segment              change takes effect at the next segment boundary
a trigger word and a message on one control link       trigger word first, message waits a cycle
=====================================================  ==============================================

Measured targets and their traffic
----------------------------------

Memory stall profile for the stream target: the memory model stalls every channel (no ready on AW,
W or AR, and no B or R) for 100 cycles every 3,600 cycles (refresh-like), and for 450 cycles
(1 us) once every 9,000 cycles, starting half way between two refresh stalls. Latency is random
between 40 and 120 cycles, and responses are reordered across IDs.
