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

========================  ======  ====================================  ===============================================
Port                      Dir     Type                                  Use
========================  ======  ====================================  ===============================================
clk_i                     in      logic                                 clock
rst_ni                    in      logic                                 global reset, asynchronous, active low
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

The outbound processing link carries 512-bit flits on ``pe_data_o`` with ``pe_valid_o`` and the
sideband ``crn_pe_side_t`` (``ctl``, ``first``, ``last``, ``abort``, ``stream``), and takes credit
pulses per lane on ``pe_credit_i``. The processing egress is not built yet, so ``pe_valid_o`` is
held low. When built, bulk packets will be bursts of up to 16 beats of one stream, control flits
will be inserted at any beat boundary, and a packet cut short because the writer needed its buffer
space will end with ``abort``, followed by a gap event. The segments that the engine will receive
are given in "Not yet built" under `Stream path`_, and the credit check of the link in
`Processing link checks`_.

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

.. include:: spec/barriers.rst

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
0x004    VERSION          RO      00010000    major 31:16, minor 15:0
0x008    PORTS            RO      00003248    3:0 acquisition ports, 7:4 memory ports, 11:8 processing ports, 15:12 requesters
0x010    MEM_TOP          RW      10000000    28:0 first page (4 KiB) number that gets DECERR
0x018    WEIGHTS          RW      00010204    7:0 host, 15:8 pe0, 23:16 pe1 DWRR weight (0 acts as 1)
0x01c    QUOTA            RW      08020100    9:0 host, 19:10 pe0, 29:20 pe1 write buffer quota in beats per bank
0x020    MEM_TIMEOUT      RW      00004000    19:0 memory response timeout in cycles, 0 disables
0x024    MOD_TIMEOUT      RW      00001000    19:0 module response timeout in cycles, 0 disables
0x028    BUCKET           RW      00000414    7:0 cycles per control token, 11:8 bucket depth
0x040    IRQ_STATUS       W1C     00000000    0 error logged, 1 stream completion (RO), 2 host event waiting (RO)
0x044    IRQ_ENABLE       RW      00000000    enables of the ``irq_o`` bits
0x050    ERRLOG_COUNT     RO      00000000    entries held
0x054    ERRLOG_ENTRY     RO      00000000    head entry bits 31:0, with its cause, port, dropped count and detail (see `Error log`_)
0x058    ERRLOG_TIME      RO      00000000    head entry bits 63:32, its time. Reading it removes the head entry
0x060    EVENT_COUNT      RO      00000000    host events held, up to 16 (the depth of the host event store)
0x064    EVENT_LO         RO      00000000    head event message bits 31:0
0x068    EVENT_HI         RO      00000000    head event message bits 63:32. Reading it removes the head event
0x070    STREAM_DONE      W1C     00000000    7:0 stop completed, 15:8 flush completed, 23:16 completed with error, per stream
=======  ===============  ======  ==========  ==============================================================

``irq_o[i]`` is ``IRQ_STATUS[i]`` gated by ``IRQ_ENABLE[i]``, and `Register port behaviour`_ gives
when each status bit is set and cleared. The reset value of ``QUOTA`` is 256 beats for the host and
128 beats for each engine, which together fill one 512-beat bank exactly (see
`Cells and quotas`_).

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
0x1c     COMMIT_STATUS    RO      00000000    0 change pending, 1 last commit rejected, 4:2 reject reason (see `Admission`_)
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

``COMMIT_STATUS`` bit 0 reads 1 from the write to ``COMMIT`` until admission has decided, and
then while an accepted change waits for its hand-over, so a read right after a commit never shows
an undecided commit as finished.

States: 0 Idle, 1 Armed, 2 Triggered, 3 Stopping, 4 Stopped. The trigger record fields are
defined in "Trigger and trigger record" under `Stream path`_.

Ring addresses are port-local. A port-local address ``L`` on memory port ``m`` is the global
address ``{L[37:12], m, L[11:0]}`` (see "Address map" under
`Host and processing memory access`_), so the host reads a ring of ``S`` bytes at local base ``B``
on port ``m`` at the global addresses of ``B`` to ``B + S - 1`` on port ``m``, which lie 16 KiB
apart for every 4 KiB of ring.

Module register windows, at ``0x10000 + 0x1000 * p`` for module ``p``: the access to offset
``4 * i`` becomes an ``OpRegRead`` or ``OpRegWrite`` of register index ``i`` to module ``p``,
carried out as given in `Module register access`_. A window write whose strobes are not all set
gets SLVERR and sends no request.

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
