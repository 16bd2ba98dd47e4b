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
``lite_req_t`` and ``lite_rsp_t`` (defaults from ``crn_pkg``). The package holds two
configurations, and these fields of ``crn_cfg_t`` are seen at the ports:

=================  =======================================================  ==========  =============
Field              Meaning                                                  CrnCfgFull  CrnCfgReduced
=================  =======================================================  ==========  =============
acq_ports          acquisition ports and streams (A)                        8           2
mem_ports          memory ports (M)                                         4           4
pe_ports           processing ports (P)                                     2           2
req_ports          requesters (host, pe0, pe1)                              3           3
seg_buf_beats      segment buffer of an acquisition port, beats             256         128
bulk_credits       bulk credits of an acquisition link                      8           8
barrier_credits    barrier class credits of an acquisition link             2           2
event_credits      credits of each event class of an acquisition link       4           2
resp_credits       response class FIFO entries of an acquisition port       4           2
cal_slots          calendar slots of a memory port                          64          64
circ_max_slots     slots of one circuit, at most                            27          27
port_max_slots     slots of the circuits of one memory port, at most        54          54
port_max_circuits  circuits of one memory port, at most                     2           2
bucket_beats       largest credit of a circuit credit bucket, beats         256         128
mem_tags           memory tags, which are the memory IDs below it           64          16
req_max_tags       memory tags held by one requester, at most               32          8
rob_slots          reorder slots of a requester                             32          8
wbuf_bank_beats    shared write buffer bank of a memory port, beats         512         64
wbuf_cell_beats    write buffer cell, beats                                 4           4
ctl_queue_depth    messages of a virtual queue of the control network       4           2
event_fifo_depth   host event store, events                                 16          4
errlog_depth       error log entries                                        16          4
trig_stages        trigger latency, cycles                                  8           8
mod_tags           module register accesses outstanding                     4           2
=================  =======================================================  ==========  =============

``PORTS`` reads the first four fields. Blocks, windows and counters of absent ports are unmapped.
The stream registers, module register window, acquisition statistics and control counters of an
acquisition port at or above ``acq_ports`` answer SLVERR. The error log keeps its port numbers,
and ``PORT_ENABLE``, ``BUCKET_ACQ0`` to ``BUCKET_ACQ7``, the containment counters and
``port_rst_no`` keep every bit and register of the full configuration. Figures elsewhere in this
specification are those of ``CrnCfgFull`` where they do not name the configuration, and the
measured targets are those of ``CrnCfgFull``.

In the port table, A, P and M are the numbers of acquisition, processing and memory ports of
``Cfg``. Arrays are packed and indexed by port.

========================  ======  ====================================  ===============================================
Port                      Dir     Type                                  Use
========================  ======  ====================================  ===============================================
clk_i                     in      logic                                 clock
rst_ni                    in      logic                                 global reset, active low
acq_valid_i               in      logic [A-1:0]                         acquisition link flit valid
acq_data_i                in      logic [A-1:0][511:0]                  flit data
acq_side_i                in      crn_acq_side_t [A-1:0]                flit sideband
acq_credit_o              out     crn_acq_credit_t [A-1:0]              credit pulses to the module
acq_ctl_valid_o           out     logic [A-1:0]                         acquisition control link word valid
acq_ctl_o                 out     crn_acq_ctl_t [A-1:0]                 lane (``trig``) and 64-bit word
acq_ctl_credit_i          in      logic [A-1:0]                         message-lane credit pulses from the module
pe_valid_o                out     logic [P-1:0]                         processing link flit valid
pe_data_o                 out     logic [P-1:0][511:0]                  flit data
pe_side_o                 out     crn_pe_side_t [P-1:0]                 flit sideband
pe_credit_i               in      crn_pe_credit_t [P-1:0]               credit pulses from the engine, per lane
host_req_i, host_rsp_o    in/out  sub_req_t, sub_rsp_t                  host AXI4 subordinate
pe_req_i, pe_rsp_o        in/out  sub_req_t [P-1:0], sub_rsp_t [P-1:0]  processing AXI4 subordinates
reg_req_i, reg_rsp_o      in/out  lite_req_t, lite_rsp_t                AXI4-Lite register port
irq_o                     out     logic [2:0]                           interrupts, level, active high
mem_req_o, mem_rsp_i      out/in  mem_req_t [M-1:0], mem_rsp_t [M-1:0]  AXI4 managers to the memory controllers
trig_valid_i              in      logic                                 trigger event valid, no backpressure
trig_event_i              in      logic [63:0]                          trigger event (timestamp)
port_rst_no               out     logic [13:0]                          port resets, active low
========================  ======  ====================================  ===============================================

``rst_ni`` may be asserted asynchronously. Its release must be synchronous to ``clk_i``, within
the input budget (see "Constraints" in "Careen-SW timing"), because no synchronizer follows it.

``port_rst_no`` bits 7:0 go to acquisition modules 0 to 7, bits 9:8 to processing engines 0 and 1,
and bits 13:10 to memory controllers 0 to 3. Interrupt ``irq_o[0]`` signals errors, ``irq_o[1]``
stream completions and ``irq_o[2]`` host events (see `Registers`_).

Link formats
------------

Acquisition flits
~~~~~~~~~~~~~~~~~

The inbound acquisition link carries at most one flit per cycle. A flit is 512 data bits on
``acq_data_i`` plus the sideband ``crn_acq_side_t``:

==========  =====  ==============================================================================
Field       Bits   Meaning
==========  =====  ==============================================================================
ctl         1      0 bulk lane, 1 control lane
cls         3      control class: 0 response, 1 barrier, 2 event to host, 3 event to pe0,
                   4 event to pe1
first       1      first beat of a bulk packet
last        1      last beat of a bulk packet
mark        1      bulk beat carries the trigger mark
trig_id     4      on a marked beat, the trigger number modulo 16 of the trigger being marked
==========  =====  ==============================================================================

A control flit holds one control message in data bits 63:0. The rules that every flit must keep,
and the error each break is logged with, are listed in `Acquisition link checks`_. How the port
receives flits, returns credits and drops a flit that breaks a rule is given in
`Acquisition link`_.

Acquisition control link
~~~~~~~~~~~~~~~~~~~~~~~~

The outbound control link carries one 64-bit word per cycle on ``acq_ctl_o.data`` with
``acq_ctl_valid_o``. A word with ``acq_ctl_o.trig`` set is a trigger word, and its data is the
trigger event. The module must take every trigger word. Every other word is a control message,
sent only against a message-lane credit. The module returns one credit as a pulse on
``acq_ctl_credit_i`` for every free entry of its receive queue. The credit count and the priority
of trigger words are given in `Delivery`_ and `Trigger broadcast`_.

Processing link
~~~~~~~~~~~~~~~

The outbound processing link carries at most one flit per cycle, 512 data bits on ``pe_data_o``
with ``pe_valid_o`` and the sideband ``crn_pe_side_t``:

==========  =====  ==============================================================================
Field       Bits   Meaning
==========  =====  ==============================================================================
ctl         1      0 bulk lane, 1 control lane
first       1      bulk: first flit of a packet. Control: always 1
last        1      bulk: last flit of a packet. Control: always 1
abort       1      bulk: the packet is abandoned, set only together with ``last``. Control: 0
stream      3      bulk: stream number of the packet. Control: 0
==========  =====  ==============================================================================

A bulk flit carries one beat of the stream in its data bits, except an abort flit (``abort``
set), whose data bits are 0 and which carries no beat. A control flit holds one control message
in data bits 63:0, and bits 511:64 are 0. The engine returns one credit pulse per lane on
``pe_credit_i`` for every receive entry it frees. Packets, credits and the order of flits are
given in `Processing egress`_, and the credit check of the link in `Processing link checks`_.

Control messages
~~~~~~~~~~~~~~~~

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
0x18     OpPortUp          notice      none
=======  ================  ==========  ================================================================

A module answers a request with the matching response opcode, the request's tag and ``dst`` 10,
on the response class. The switch sends requests from node 10 (see `Module register access`_),
completions from node 11 (see `Completion`_) and notices from node 12 (see
`Containment sequence`_).

.. include:: spec/stream.rst

.. include:: spec/rings.rst

.. include:: spec/barriers.rst

.. include:: spec/processing.rst

.. include:: spec/circuits.rst

.. include:: spec/access.rst

.. include:: spec/tags.rst

.. include:: spec/memory.rst

.. include:: spec/control.rst

Registers
---------

The AXI4-Lite port has 32-bit data. Registers are 32 bits wide at 4-byte aligned addresses. An
access to an unmapped address gets SLVERR. Reset values are given in hexadecimal. RW registers
read back what was written, W1C bits clear where 1 is written, and RO writes are ignored with
OKAY. Byte strobes, unused bits and answer times are given in `Register port behaviour`_. A C
header with these offsets is in ``sw/crn_regs.h``.

Switch registers:

=======  ===============  ======  ==========  ==============================================================
Offset   Name             Access  Reset       Fields
=======  ===============  ======  ==========  ==============================================================
0x000    ID               RO      43524e53    identification
0x004    VERSION          RO      00010001    major 31:16, minor 15:0 of the register map
0x008    PORTS            RO      00003248    3:0 acquisition ports, 7:4 memory ports, 11:8 processing ports, 15:12 requesters
0x010    MEM_TOP          RW      10000000    28:0 first page (4 KiB) number that gets DECERR
0x018    WEIGHTS          RW      00010204    7:0 host, 15:8 pe0, 23:16 pe1 DWRR weight (0 acts as 1)
0x01c    QUOTA            RW      08020100    9:0 host, 19:10 pe0, 29:20 pe1 write buffer quota in beats per bank
0x020    MEM_TIMEOUT      RW      00004000    19:0 memory response timeout in cycles, 0 disables
0x024    MOD_TIMEOUT      RW      00001000    19:0 module response timeout in cycles, 0 disables
0x028    BUCKET           RW      00000414    host token bucket: 7:0 cycles per token, 11:8 depth
0x02c    QUANTUM          RW      00000010    7:0 DWRR quantum in beats per unit of weight (0 acts as 16)
0x030    CONTAIN_RESET    RW      00000040    15:0 cycles for which containment holds a port in reset
0x034    PORT_ENABLE      RW      00007fff    14:0 enable of each port, numbered as in the error log
0x040    IRQ_STATUS       W1C     00000000    0 error logged, 1 stream completion (RO), 2 host event waiting (RO)
0x044    IRQ_ENABLE       RW      00000000    enables of the ``irq_o`` bits
0x050    ERRLOG_COUNT     RO      00000000    entries held
0x054    ERRLOG_ENTRY     RO      00000000    head entry bits 31:0, with its cause, port, dropped count and detail (see `Error log`_)
0x058    ERRLOG_TIME      RO      00000000    head entry bits 63:32, its time. Reading it removes the head entry
0x060    EVENT_COUNT      RO      00000000    host events held, up to 16 (the depth of the host event store)
0x064    EVENT_LO         RO      00000000    head event message bits 31:0
0x068    EVENT_HI         RO      00000000    head event message bits 63:32. Reading it removes the head event
0x070    STREAM_DONE      W1C     00000000    7:0 stop completed, 15:8 flush completed, 23:16 completed with error, per stream
0x078    STATS_SNAPSHOT   WO      -           5:0 statistics groups to capture, 8 clear the captured groups
0x080    BUCKET_ACQ0      RW      00000414    token bucket of module 0: 7:0 cycles per token, 11:8 depth
0x084    BUCKET_ACQ1      RW      00000414    token bucket of module 1, as ``BUCKET_ACQ0``
0x088    BUCKET_ACQ2      RW      00000414    token bucket of module 2, as ``BUCKET_ACQ0``
0x08c    BUCKET_ACQ3      RW      00000414    token bucket of module 3, as ``BUCKET_ACQ0``
0x090    BUCKET_ACQ4      RW      00000414    token bucket of module 4, as ``BUCKET_ACQ0``
0x094    BUCKET_ACQ5      RW      00000414    token bucket of module 5, as ``BUCKET_ACQ0``
0x098    BUCKET_ACQ6      RW      00000414    token bucket of module 6, as ``BUCKET_ACQ0``
0x09c    BUCKET_ACQ7      RW      00000414    token bucket of module 7, as ``BUCKET_ACQ0``
=======  ===============  ======  ==========  ==============================================================

``irq_o[i]`` is ``IRQ_STATUS[i]`` gated by ``IRQ_ENABLE[i]``, and `Register port behaviour`_ gives
when each status bit is set and cleared. The reset value of ``QUOTA`` is 256 beats for the host and
128 beats for each engine, which together fill one 512-beat bank exactly (see
`Cells and quotas`_).

The token buckets of the eight modules and of the host are set one by one (``BUCKET_ACQ0`` to
``BUCKET_ACQ7`` and ``BUCKET``), and their use is given in `Token buckets`_. The quantum of
requester r is ``weight[r] * QUANTUM`` beats (see `Requester arbitration`_). A write to
``WEIGHTS`` or ``QUANTUM`` is used by the schedulers from the third cycle after its ``BVALID``
rises, and a write in the middle of a round changes the refills from the next round end on.
``CONTAIN_RESET`` and ``PORT_ENABLE`` are read by the containment sequence, where a port whose
enable is clear is held out of service (see `Containment sequence`_). ``STATS_SNAPSHOT`` is described in
`Statistics`_.

Stream registers, at ``0x1000 + 0x100 * s``:

=======  ===============  ======  ==========  ==============================================================
Offset   Name             Access  Reset       Fields
=======  ===============  ======  ==========  ==============================================================
0x00     CFG              RW      00000000    0 enable, 2:1 memory port, 3 processing copy, 4 processing port, 5 ring set, 12:8 slots
0x04     RING_BASE_LO     RW      00000000    port-local ring base bits 31:0 (11:0 must be 0)
0x08     RING_BASE_HI     RW      00000000    5:0 ring base bits 37:32
0x0c     RING_SIZE_LO     RW      00000000    ring size in bytes bits 31:0 (11:0 must be 0)
0x10     RING_SIZE_HI     RW      00000000    5:0 ring size bits 37:32
0x14     POST_COUNT       RW      00000000    beats written after the trigger beat
0x18     COMMIT           WO      -           write 1 to bit 0 to commit the configuration (see below)
0x1c     COMMIT_STATUS    RO      00000000    0 change pending, 1 last commit rejected, 5:2 reject reason (see `Admission`_)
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
0x50     DISCARD_COUNT    RO      00000000    beats discarded while idle, stopping or stopped, from the global reset. The arm does not clear it
0x58     RING_MASK        RW      00000000    3:0 a ring on memory port m (bit m), used with ``CFG`` bit 5
0x5c     RING_STATUS      RO      00000000    3:0 rings in force, 7:4 rings lost since the arm, 11:8 rings
                                                holding the trigger beat, 15:12 rings of the last covered beat
0x60     RING0_BASE_LO    RW      00000000    ring on memory port 0: base bits 31:0 (11:0 must be 0)
0x64     RING0_BASE_HI    RW      00000000    5:0 base bits 37:32
0x68     RING0_SIZE_LO    RW      00000000    size in bytes bits 31:0 (11:0 must be 0)
0x6c     RING0_SIZE_HI    RW      00000000    5:0 size bits 37:32
0x70     RING1_BASE_LO    RW      00000000    ring on memory port 1, as ``RING0_BASE_LO`` to ``RING0_SIZE_HI``
 to
0x9c     RING3_SIZE_HI    RW      00000000    ring on memory port 3, ``0x60 + 0x10 * m + 0xc``
0xa0     RING0_TRIG_LO    RO      00000000    ring on memory port 0: ring address of the trigger beat, bits 31:0
0xa4     RING0_TRIG_HI    RO      00000000    bits 37:32
0xa8     RING0_LAST_LO    RO      00000000    ring on memory port 0: ring address of the last covered beat, bits 31:0
0xac     RING0_LAST_HI    RO      00000000    bits 37:32
0xb0     RING1_TRIG_LO    RO      00000000    ring on memory port 1, as ``RING0_TRIG_LO`` to ``RING0_LAST_HI``
 to
0xdc     RING3_LAST_HI    RO      00000000    ring on memory port 3, ``0xa0 + 0x10 * m + 0xc``
=======  ===============  ======  ==========  ==============================================================

A commit takes ``CFG``, ``POST_COUNT`` and the rings. With ``CFG`` bit 5 clear the stream has one
ring, on memory port ``CFG[2:1]``, with ``RING_BASE`` and ``RING_SIZE`` at ``0x04`` to ``0x10``,
and keeps the rules of a single ring given in `Stream path`_. With bit 5 set the stream has the
rings of ``RING_MASK``, each with the base and size of its port at ``0x60 + 0x10 * m``, and follows
`Multicast to several rings`_. ``CFG[2:1]`` and ``0x04`` to ``0x10`` are then not used, and the
pairs of ports outside the mask are not used in the other mode.

``COMMIT_STATUS`` bit 0 reads 1 from the write to ``COMMIT`` until admission has decided, and
then while an accepted change waits for its hand-over, so a read right after a commit never shows
an undecided commit as finished. It also reads 1 after a memory port that holds a ring of the
stream is fenced, until the stream's next segment boundary, because containment hands the stream
an entry without that ring, which waits for the hand-over like a change (see "Lost rings and
cancelled changes" under "Circuit configuration and admission").

``RING_STATUS[3:0]`` shows the rings of the entry in force, and reads 0 while that entry is
disabled. An accepted change that waits for its hand-over does not show there until it has been
taken, and a lost ring leaves the field when the circuit table removes it from the entry.

States: 0 Idle, 1 Armed, 2 Triggered, 3 Stopping, 4 Stopped. The trigger record fields are
defined in "Trigger and trigger record" under `Stream path`_ and, for every ring, in "Trigger
record of every ring" under `Multicast to several rings`_. ``TRIG_ADDR`` gives the address in the
lowest-numbered ring of ``RING_STATUS[11:8]`` and ``LAST_ADDR`` the address in the
lowest-numbered ring of ``RING_STATUS[15:12]``, each 0 when its mask is empty, so a stream with one
ring reads them as before.

Ring addresses are port-local. A port-local address ``L`` on memory port ``m`` is the global
address ``{L[37:12], m, L[11:0]}`` (see "Address map" under
`Host and processing memory access`_), so the host reads a ring of ``S`` bytes at local base ``B``
on port ``m`` at the global addresses of ``B`` to ``B + S - 1`` on port ``m``, which lie 16 KiB
apart for every 4 KiB of ring.

Module register windows, at ``0x10000 + 0x1000 * p`` for module ``p``: the access to offset
``4 * i`` becomes an ``OpRegRead`` or ``OpRegWrite`` of register index ``i`` to module ``p``,
carried out as given in `Module register access`_. A window write whose strobes are not all set
gets SLVERR and sends no request.

Statistics
~~~~~~~~~~

The switch counts events of its ports in 203 counters, in six groups. Software reads a consistent
set through captured copies: a write to ``STATS_SNAPSHOT`` copies every counter of the selected
groups into its register in one cycle, and reads return these copies. The counters run all the
time and are never read directly.

A write to ``STATS_SNAPSHOT`` selects group g with bit g, and bit 8 asks for a clear. Only bits of
strobed bytes act. Let S be the cycle after the start of the write (see `Register port behaviour`_), which is the
cycle in which its ``BVALID`` rises when no older write response is owed. The register of each
counter of a selected group then holds the number of its events whose counting cycle (given in the
tables below) is before S, since the last clear of the group or the global reset. With bit 8 set,
the counters of the selected groups restart from 0 at the same time, and events whose counting
cycle is S or later are counted in the new period. Every event is therefore counted in exactly one
period, including events of the cycles around the write. Groups that are not selected keep
counting and keep their registers. A write with no group bit set does nothing.

A statistics register reads the value captured by the last snapshot of its group, and 0 before the
first. A read that the register port starts after a snapshot write returns the new values, because
it waits until they are captured (see `Register port behaviour`_). Writes to statistics registers
are ignored with OKAY. Every other address of the block from ``0x2000`` to ``0x2fff`` gets
SLVERR. The global reset clears every counter and register. A port reset by containment clears
neither.

=====  ===========  ======================================  ==============================================
Bit    Group        Registers of instance i                 Instances
=====  ===========  ======================================  ==============================================
0      acquisition  ``0x2000 + 0x40 * i``, 12 registers     acquisition ports 0 to 7
1      memory       ``0x2200 + 0x40 * i``, 11 registers     memory ports 0 to 3
2      requester    ``0x2400 + 0x40 * i``, 6 registers      0 host, 1 pe0, 2 pe1
3      processing   ``0x2600 + 0x40 * i``, 5 registers      processing links 0 and 1
4      control      ``0x2800 + 0x8 * i``, 2 registers       0 to 7 modules, 8 host, 9 ordering unit,
                                                            10 containment unit
5      containment  ``0x2a00 + 0x4 * i``, 1 register        ports 0 to 14, numbered as in the error log
=====  ===========  ======================================  ==============================================

Counters are of three kinds. A count (C) is 32 bits and wraps, so software that samples a group at
least once a second can take the increase as a difference modulo 2^32, since no count grows by
more than two in a cycle on average. A cycle count (Y) is 32 bits and stays at ``0xffffffff``
once reached. An error count (E) is 16 bits and stays at ``0xffff`` once reached, and bits 31:16
read as 0. Errors and containments are rare, so 16 bits keep their area down without losing
information that software needs.

Acquisition port i, for a flit on its link in cycle t. A flit counts whatever the state of the
stream.

=======  ==============  ====  ===================================================================  ========
Offset   Name            Kind  Event                                                                Counted
=======  ==============  ====  ===================================================================  ========
0x00     BULK_BEATS      C     bulk flit that used a credit and broke no rule (see `Checks`_), so    t+2
                               it entered the bulk FIFO
0x04     PACKETS         C     such a bulk flit with ``last`` set                                   t+2
0x08     CTL_RESP        C     response-class flit that broke no rule and found room in its FIFO    t+2
0x0c     CTL_BARRIER     C     barrier-class flit that used a credit and broke no rule              t+2
0x10     CTL_EVENT_HOST  C     event-to-host flit that used a credit and broke no rule              t+2
0x14     CTL_EVENT_PE0   C     event-to-pe0 flit that used a credit and broke no rule               t+2
0x18     CTL_EVENT_PE1   C     event-to-pe1 flit that used a credit and broke no rule               t+2
0x1c     PREEMPTIONS     C     control flit counted at 0x08 to 0x18 that arrived while a packet     t+2
                               was open
0x20     NO_CREDIT       Y     cycle t, from cycle 0 on, in which the bulk credit pulses of cycles   t+2
                               s to t, less the bulk flits of cycles s to t - 1 that used a
                               credit, are 0, so the module cannot send a bulk flit. s is the
                               later of cycle 0 and the first cycle of the port's last clear by
                               containment up to t
0x24     SEG_DROPS       C     segment dropped whole or cut short, once per segment                 below
0x28     GAP_RECORDS     C     gap record begun (as ``GAP_COUNT``)                                  below
0x2c     GAP_BEATS       C     beat covered by a gap record (as ``DROP_COUNT``)                     below
=======  ==============  ====  ===================================================================  ========

A packet is open, for ``PREEMPTIONS``, from a flit counted in ``BULK_BEATS`` with ``first`` set
until one with ``last`` set, the same framing as the checks use. A flit uses a bulk credit as given
in `Checks`_: it arrives while the module holds a credit, counting a pulse of the same cycle.

The last three counters count events of the stream stage, which takes each beat from the bulk
FIFO when the stream can accept it. Their counting cycle is the cycle after that take, and at the
earliest t+3. A segment dropped whole counts in ``SEG_DROPS`` and ``GAP_BEATS`` with its first
beat and then adds one to ``GAP_BEATS`` per beat. A segment cut short counts once in ``SEG_DROPS``
with the beat that found the buffer full, which adds that beat and the beats given up to
``GAP_BEATS`` at once. ``GAP_RECORDS`` counts a record when its run begins. After the traffic of a
stream has ended, ``GAP_RECORDS`` and ``GAP_BEATS`` summed since the arm equal ``GAP_COUNT`` and
``DROP_COUNT``, which the arm clears and these do not.

Memory port i, for a handshake on its AXI4 manager in cycle t, counted in cycle t:

=======  ==============  ====  ======================================================================
Offset   Name            Kind  Event
=======  ==============  ====  ======================================================================
0x00     BURSTS_CIRCUIT  C     AW handshake with ID bit 7 set (circuit write or gap record)
0x04     BURSTS_HOST     C     AW or AR handshake whose ID is a tag held by the host
0x08     BURSTS_PE0      C     the same for pe0
0x0c     BURSTS_PE1      C     the same for pe1
0x10     BEATS_CIRCUIT   C     ``AWLEN + 1`` of each handshake counted in ``BURSTS_CIRCUIT``
0x14     BEATS_HOST      C     ``AxLEN + 1`` of each handshake counted in ``BURSTS_HOST``
0x18     BEATS_PE0       C     the same for pe0
0x1c     BEATS_PE1       C     the same for pe1
0x20     STALL_CYCLES    Y     cycle in which ``AWVALID``, ``WVALID`` or ``ARVALID`` is high and its
                               ready is low, counted once however many channels wait
0x24     WRITE_ERRORS    E     B handshake with ``BRESP`` SLVERR or DECERR, any ID
0x28     READ_ERRORS     E     R handshake with ``RRESP`` SLVERR or DECERR, any ID, one per beat
=======  ==============  ====  ======================================================================

An AW and an AR handshake of the same source in one cycle count as two bursts. The owner of a tag
is the requester that it was granted to (see `Tag requests`_). The port shows only the tag.

Requester i, for a handshake on its AXI4 subordinate in cycle t, counted in cycle t:

=======  ==============  ====  ======================================================================
Offset   Name            Kind  Event
=======  ==============  ====  ======================================================================
0x00     READ_BURSTS     C     AR handshake
0x04     READ_BEATS      C     ``ARLEN + 1`` of each AR handshake
0x08     WRITE_BURSTS    C     AW handshake
0x0c     WRITE_BEATS     C     ``AWLEN + 1`` of each AW handshake
0x10     TAG_WAIT        Y     cycle in which the requester's bridge asks the tracker for a tag and
                               is not granted one in that cycle (``tag_req_o`` high and
                               ``tag_gnt_i`` low), counted in that cycle
0x14     ERRORS          E     B handshake with ``BRESP`` SLVERR or DECERR, and R handshake with
                               ``RRESP`` SLVERR or DECERR, one per beat
=======  ==============  ====  ======================================================================

Processing link i, for a flit on ``pe_valid_o[i]`` in cycle t, counted in cycle t.

=======  ==============  ====  ======================================================================
Offset   Name            Kind  Event
=======  ==============  ====  ======================================================================
0x00     BEATS           C     bulk flit (``ctl`` clear)
0x04     PACKETS         C     bulk flit with ``last`` set
0x08     EVENTS          C     control flit whose opcode (data bits 63:58) is ``OpEvent``
0x0c     ABORTS          C     bulk flit with ``abort`` set
0x10     GAP_EVENTS      C     control flit whose opcode is ``OpGapEvent``
=======  ==============  ====  ======================================================================

Control source i, counted in the cycle of the event:

=======  ==============  ====  ======================================================================
Offset   Name            Kind  Event
=======  ==============  ====  ======================================================================
0x0      MESSAGES        C     module i: a response or an event of port i taken by the control
                               network from its class FIFO, or a barrier message of port i handed
                               to the ordering unit (up to five in a cycle). Host: a module request
                               accepted by the network. Ordering unit: a completion accepted by the
                               network. Containment unit: a notice accepted by the network
0x4      HOLD            Y     module i: cycle in which the port asks for a token for a credit it
                               owes (``pace_req_o`` of crn_acq_in not 0) and its bucket holds
                               none. Host: cycle in which crn_regs offers a module request and the
                               host bucket holds none. The ordering and containment units are not
                               paced, and their ``HOLD`` reads 0
=======  ==============  ====  ======================================================================

A module's message leaves its class FIFO when its destination takes it, so ``MESSAGES`` of module
i follows ``CTL_RESP`` to ``CTL_EVENT_PE1`` of acquisition port i by the messages still queued,
and equals their sum once the queues are empty.

Containment port i: ``CONTAINED`` (offset 0x0, kind E) counts the containment sequences started on
the port, in the cycle in which the sequence raises its fence, whether it was started by an error
or by clearing the port's enable. The return of a held port to service is not counted.

.. include:: spec/errors.rst

Reset
-----

The global reset clears every control state: configurations return to their reset values, streams
to Idle, queues empty, tags free, sequence numbers to 0, and no credit is held by either side.
While ``rst_ni`` is low, every ready and valid output is low and no credit is returned. The ready
outputs are registered. They rise at the first rising edge of ``clk_i`` after ``rst_ni`` rises, so
an access offered in the first cycle after the reset is taken at the second edge. This holds for
the AXI4 and AXI4-Lite subordinates and for the read data and write responses of the memory
ports. Inputs without a ready (flits, credit pulses and ``trig_valid_i``) are sampled at every
rising edge from the first one on. Register reads return reset values, and credits are advertised
as given in "Credits" under `Acquisition link`_ and in `Delivery`_.

What each unit clears, and what happens to transfers under way at the reset, is given in
`Tracker reset`_, `Write buffer reset`_ and the "Reset" subsections of
`Host and processing memory access`_ and `Memory manager ports`_. The clear of a port by
containment returns the logic behind that one port to its reset state while the others run (see
`Containment sequence`_).

Ordering
--------

Where requests meet on one address or resource, the outcome is given in the section of the unit
that owns it:

=====================================================  ===========================================================
Requests that meet                                     Outcome given in
=====================================================  ===========================================================
beats of one stream                                    "Segments and gap records" under `Stream path`_, and
                                                       "Ordering" under `Memory manager ports`_
stop or flush and the bulk beats of its stream         "Barriers" under `Stream path`_, and `Completion`_
completions of one stream and of different streams     `Completion`_
a commit and the stream's running segment              "Configuration changes" under `Stream path`_, and
                                                       `Commits`_
control messages of one source, class and destination  `Control network`_
bulk and control flits of one processing link          "Order" under `Processing egress`_
a trigger word and a message on one control link       `Trigger broadcast`_
reads and writes of one requester                      "Ordering" under `Host and processing memory access`_
circuit and requester bursts on one memory port        "Ordering" under `Memory manager ports`_
requests for memory tags                               `Tag requests`_
write data of several requesters for one bank          "Write data" under `Shared write buffer and quotas`_
errors of one source and of different sources          `Error log`_
=====================================================  ===========================================================

Requests of different requesters, or of a requester and a stream, meet as follows:

=====================================================  ==============================================
Requests that meet                                     Outcome
=====================================================  ==============================================
reads and writes of different requesters               no order
two requesters writing one address                     no order, the memory's order decides
host or engine access to a ring being written          no order against the circuit's writes
=====================================================  ==============================================

Measured targets and their traffic
----------------------------------

Memory stall profile for the stream target: the memory model stalls every channel (no ready on AW,
W or AR, and no B or R) for 100 cycles every 3,600 cycles (refresh-like), and for 450 cycles
(1 us) once every 9,000 cycles, starting half way between two refresh stalls. Latency is random
between 40 and 120 cycles, and responses are reordered across IDs.
