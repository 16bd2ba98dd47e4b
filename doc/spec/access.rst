Host and processing memory access
---------------------------------

The host and the two processing engines each reach the four memory ports through an AXI4
subordinate with 512-bit data and 40-bit global byte addresses. The ID width is that of the
``sub_req_t`` type (six bits with the package defaults). Every accepted burst is routed by address,
cut into memory bursts, and answered on R or B in AXI4 order for its ID. One instance of
``crn_req_br`` serves each requester.

Address map
~~~~~~~~~~~

Global address bits 13:12 select the memory port, so consecutive 4 KiB pages go to ports 0, 1, 2, 3
in turn. The port-local address is the global address with those two bits removed,
``local = {global[39:14], global[11:0]}``. A burst whose page number (``addr[39:12]``) is at or
above ``MEM_TOP`` is answered with DECERR and makes no memory access. A legal burst never leaves its
page, so the whole burst is on one memory port and is checked once, at its start address.

Bursts
~~~~~~

INCR, WRAP and FIXED bursts of every size from 1 to 64 bytes are carried out, narrow and
unaligned, with byte strobes. ``AxLOCK``, ``AxCACHE``, ``AxPROT`` and ``AxQOS`` are not used. An
exclusive access is performed as a normal access and answered OKAY, which tells the master that the
exclusive access failed. ``WLAST`` is not used, and the length in AW decides which W beats belong to a
burst. ``WSTRB`` is used as given, so a strobe outside the byte lanes of a narrow transfer writes
that byte.

The bridge waits for a burst's AW before it takes the burst's W beats. W beats that arrive before
their AW are held by the master.

Memory bursts
~~~~~~~~~~~~~

Every AXI burst becomes memory bursts of full 64-byte beats, INCR, at most 16 beats long and never
crossing a 4 KiB boundary, with one strobe per byte. Transfers that fall in the same 64-byte beat are
packed into one memory beat. A write beat carries the merged strobes of its transfers, and a read
beat is fetched once and serves every transfer in it.

======  ======================================================================================
Burst   Memory bursts
======  ======================================================================================
INCR    The beats from the first to the last addressed beat, cut into runs of 16 beats from the
        first beat on. The last run holds the remainder.
WRAP    When the wrap region is 64 bytes or less, one memory burst of one beat. Otherwise one
        burst from the start address to the top of the wrap region and, unless the start is the
        region's base, one burst from the base up to the beat before the start address. When the
        start address is not beat aligned, both bursts contain the start address's beat, each
        with its own bytes.
FIXED   One memory burst of one beat. In a write, transfers that strobe the same byte are merged
        in order, so the last one wins. In a read, every transfer returns the same beat.
======  ======================================================================================

Every memory burst takes a memory tag from the tracker, and a read burst also takes one of the
requester's 32 reorder slots. A requester can therefore have up to 32 read bursts outstanding on a
single memory port. Returning read beats are written into the reorder bank of their memory port at
the rate they arrive, on all four ports at once.

Read data
~~~~~~~~~

Read data returns in request order for each AXI ID. Bursts of different IDs can pass each other, and
their beats can interleave at the boundaries of memory bursts. A memory burst is returned only once
all of its beats have arrived. The addressed byte lanes of each R beat carry the addressed bytes, and
the other lanes are not specified. ``RRESP`` of each beat is the response of the memory beat that
holds it, so a memory SLVERR or DECERR is forwarded beat by beat.

Write responses
~~~~~~~~~~~~~~~

A write burst gets one B response when every one of its memory bursts has been acknowledged. The
response is the highest of the memory responses by code (DECERR, then SLVERR, then OKAY). B
responses of one AXI ID come in request order. The order between IDs is free. The present design
returns them in acceptance order.

Ordering
~~~~~~~~

==========================================================  =============================================
Requests that meet                                          Outcome
==========================================================  =============================================
reads of one AXI ID                                         returned in request order
reads of different AXI IDs                                  no order, may interleave between memory bursts
writes of one AXI ID to overlapping bytes                   take effect in request order
writes of one AXI ID, responses                             in request order
writes of different AXI IDs to one address                  no order, the memory's order decides
a read and a write to one address, any IDs                  no order
==========================================================  =============================================

Writes of one ID take effect in order because a memory write burst is held back while an earlier,
unacknowledged memory write burst of the same requester and AXI ID overlaps it. Overlap is decided
on whole beats of one page of one memory port. The held burst waits for the memory's write response
to the earlier one, so back-to-back writes to one address cost one memory round trip each. Writes of
one ID to different addresses are not held back. The two memory bursts of a WRAP write whose start
is not beat aligned share a beat, so the second waits for the first.

Errors
~~~~~~

=====================================================  ===========  =====================================
Case                                                   Response     Memory access
=====================================================  ===========  =====================================
INCR burst crossing a 4 KiB boundary                   SLVERR       none
WRAP burst of a length other than 2, 4, 8 or 16 beats  SLVERR       none
WRAP burst with a start address not aligned to size    SLVERR       none
size above 64 bytes, reserved burst type               SLVERR       none
page number at or above ``MEM_TOP``                    DECERR       none
memory SLVERR or DECERR                                forwarded    made
=====================================================  ===========  =====================================

The first five rows are answered by the bridge itself. A read gets ``ARLEN + 1`` beats with zero
data, the error response on every beat and ``RLAST`` on the last. A write takes all ``AWLEN + 1`` W
beats, discards them and gets one B. Such a burst keeps its place in the order of its ID. A burst
that breaks an AXI4 rule is also reported by the protocol checker. The SLVERR rows take precedence
over DECERR. A FIXED burst of more than 16 beats breaks an AXI4 rule but is carried out normally.

Interfaces to the tracker and the crossbar
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tag_req_o`` asks for a memory tag for the next memory burst, with ``tag_write_o``, the memory port
on ``tag_port_o`` and, for a read, the reorder slot on ``tag_slot_o`` (0 for a write). The request
and its fields stay unchanged until ``tag_gnt_i``. A grant completes the request in the cycle it is
given, with the tag on ``tag_id_i``, and the next request may follow in the next cycle. Reads and
writes take turns at the request when both wait.

``slot_wait_o`` is high in the cycle after one in which a read memory burst waited for a reorder
slot and the bridge was neither fenced nor cleared. The memory-port schedulers take it as a tag wait (see "Requester arbitration" in the circuits
chapter).

A read command is pushed on ``voq`` as soon as it has its slot and tag. Every data beat of a write
memory burst is pushed on ``wdat`` before its command is pushed on ``voq``, with the memory port in
``wdat_port_o``. Read and write commands take turns on ``voq`` when both wait. Read beats on
``rob_*_i`` and write responses on ``bresp_*_i`` are always taken.

Reset
~~~~~

While ``rst_ni`` is low, every ready and valid output of the bridge is low. The AW and AR ready
outputs rise at the first rising clock edge after ``rst_ni`` rises. A burst offered in the first
cycle after the reset is therefore taken at the second edge and then carried out normally. A reset
ends every outstanding burst without a response. Memory writes that were in flight may or may not
have reached the memory, and a later access sees the memory as the memory left it.

Fence and clear
~~~~~~~~~~~~~~~

Each bridge has ``fence_i``, ``clear_i`` and ``quiet_o`` for its requester (containment port 10
for the host, 8 for pe0 and 9 for pe1). The device behind a fenced subordinate is about to be
reset. The bridge takes no new burst from it, and every burst it has accepted ends at the
subordinate with SLVERR. A burst is open from its AW or AR handshake until its last R beat or its
B is taken. With f the first cycle in which ``fence_i`` is high, the channels behave as follows.

=========  ======================================================================================
Channel    From cycle f
=========  ======================================================================================
AW, AR     ``AWREADY`` and ``ARREADY`` are low
R          the beats not yet taken of every open read burst are driven with ``RRESP`` SLVERR and
           zero data, in the order in which the bridge returns beats in normal operation (request
           order for each AXI ID, interleaving between IDs at memory burst boundaries), with
           ``RLAST`` on the last beat of each burst. Beats taken before cycle f stay as they were
W          beats of open write bursts are taken and discarded until each burst has had its
           ``AWLEN + 1`` beats. A beat whose AW was not taken before cycle f is never taken, as in
           normal operation, because the bridge takes W beats only behind an accepted AW
B          one response with ``BRESP`` SLVERR for each open write burst, once all its W beats
           have been taken, in acceptance order
=========  ======================================================================================

A beat or response whose valid was high in cycle f-1 without being taken keeps its payload, as the
protocol requires, and is SLVERR only if it was already. Every later beat and response is SLVERR.
The responses of the memory side play no part. From cycle f ``tag_req_o``, ``voq_valid_o`` and
``wdat_valid_o`` are low, and read beats, write responses and tag grants offered to the bridge are
ignored. Tags that the bridge holds are orphaned in the tracker, queued memory bursts are granted as
usual and dropped by the memory bridges, and the part of a write's data already pushed is released
by the write buffer at the clear, so every tag, reorder slot, write buffer cell and unit of quota
comes back exactly once.

The wait for the device is bounded. With L the value of ``MEM_TIMEOUT`` (``sw_cfg_i.mem_timeout``),
or 2^20 when it is 0, the bridge counts from cycle f+1 the cycles in which a burst is open and no
R beat, B or W beat is transferred. A transfer restarts the count. When the count reaches L in a
cycle, every burst still open is retired without a further response. From the next cycle
``RVALID``, ``BVALID`` and ``WREADY`` are low until the clear ends. A ``MEM_TIMEOUT`` of 0 does not
disable the bound, because the containment of the port must end.

``quiet_o`` is high in a cycle c after f when ``fence_i`` was high in cycle c-1 and no burst is
open or the open bursts have been retired. After a last completion taken in cycle c-1, it is
therefore high from cycle c. It stays high until the clear ends, and while it is high ``RVALID``,
``BVALID`` and ``WREADY`` are low.

While ``clear_i`` is high the bridge returns synchronously to its reset state, and every ready and
valid output is low, as in reset. In the first cycle after ``clear_i`` falls the outputs are still
as in reset, and ``AWREADY`` and ``ARREADY`` rise at the rising edge that ends that cycle, so a
burst offered in that cycle is taken at the second edge, as after the global reset. The clear of a
requester also resets the requester's deficit in the memory-port schedulers.

The unit test of the bridge fences it 20 times in mid-traffic. Before each fence it waits up to
4,000 cycles for reads outstanding on every memory port and an accepted write not yet answered, and
in two fences of three it then waits for a beat or a response on offer and not taken. A model of
every burst expects the remaining beats of each open read with SLVERR, zero data and the right
``RLAST`` in ID order, one SLVERR response for each open write after all its W beats, and the
offered beat or response unchanged. It checks that no AW, AR or early W beat is taken, and checks
``quiet_o`` in every fenced cycle against the bound computed from the transfers it saw. The master
takes the responses at random rates with ``MEM_TIMEOUT`` from 200 to 599, where nothing may be
retired, or holds R ready low, B ready low or W back with ``MEM_TIMEOUT`` from 1 to 200, where
reads and writes must be retired at least once in the run. In a fifth kind of fence
``MEM_TIMEOUT`` is 0 and the master holds both ready signals low for 3,000 cycles before it takes
the responses, so nothing may be retired. The bound of 2^20 cycles itself is not reached in
simulation. After a clear of 1 to 4 cycles a read and a
write are offered in the first cycle, must not be taken in that cycle, and are then checked like
every other burst.

Measured
~~~~~~~~

==================================================================  ===================  ==========
Figure                                                              Result               Measured by
==================================================================  ===================  ==========
read bursts outstanding on one memory port, 16-beat ring readout    32                   make test
R rate of that readout at 200 cycles of memory latency              1.0 beat per cycle   make test
W rate of a stream of 16-beat writes over all four ports            1.0 beat per cycle   make test
==================================================================  ===================  ==========

The figures come from the requester bridge's unit test, with every ready held high. Its memory
model serves the bursts of one port in order for these runs, and the test fails below 0.99 beats
per cycle.
