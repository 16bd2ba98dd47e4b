Tags, completion routing and timeouts
-------------------------------------

Every memory burst of the host and the processing engines carries a memory tag, and the tracker
(``crn_tracker``) owns the tags. A burst's memory ID is ``{2'b00, tag}``. IDs with bit 7 set carry
circuit writes, which the memory bridges handle themselves, so they never reach the tracker. The
tracker hands out tags to the three requester bridges, records what each tag stands for, steers
read beats and write responses back to the requester that owns the tag, and times every tag whose
burst a memory bridge has taken.
It also hands out the module request tags of the register block.

There are ``mem_tags`` memory tags (64) and a requester holds at most ``req_max_tags`` of them
(32). No tag is reserved for any requester.

Tag requests
~~~~~~~~~~~~

A requester asks for a tag by raising ``tag_req_i`` with ``tag_write_i``, the memory port on
``tag_port_i`` and, for a read, the reorder slot on ``tag_slot_i``. The request and its fields stay
unchanged until ``tag_gnt_o`` is high. ``tag_gnt_o`` is high in the cycle the tag is given, together
with the tag on ``tag_id_o``, and the requester may raise its next request in the next cycle. The
tag is busy from the cycle after the grant, and the tracker records its owner, kind (read or write),
memory port and slot.

A requester is waiting when its request is up and it holds fewer than 32 tags. In every cycle the
waiting requesters are put in order of the ratio of tags held to weight, smallest first, where the
weight of requester r is ``sw_cfg_i.weight[r]`` (register ``WEIGHTS``) and a weight of 0 acts as 1.
Requester a comes before requester b when ``held[a] * weight[b] < held[b] * weight[a]``, and
requesters with equal ratios follow in round-robin order, starting from the requester after the last
one served. The held counts and weights of this comparison are those of the cycle before, because
the products are registered to keep them out of the grant path. The grants of a cycle go to the
first requesters in this order, at most one per requester, and the round-robin pointer then moves
past the last requester granted. At least one tag is granted in every cycle in which a requester
waits and a tag is free. More than one is granted only when the free tags lie in enough of the four
groups of tag numbers 0-15, 16-31, 32-47 and 48-63, because each group offers one free tag per
cycle. Which free tag a requester gets is not specified.

``tag_wait_o[r]`` is high in the cycle after one in which requester r had its request up and got no
tag, whether it was waiting or held 32 tags. The memory-port schedulers use it to charge bursts that
were served while r was held back by the tags (see "Requester arbitration" in the circuits chapter).

When all three requesters saturate, the tags split in proportion to the weights, and a requester
whose part would pass 32 stays at 32 while the others share the rest in proportion. At weights 4:2:1
the host holds 32 tags, pe0 about 21 and pe1 about 11. Equal weights give the same order as fewest
held tags first. Two busy requesters can hold 32 tags each, whatever their weights. A third
requester that starts while all 64 tags are held has a ratio of 0, so it gets the first tag that is
freed. A waiting requester is passed over only in favour of requesters with a smaller ratio, so it
is served at the latest when its own outstanding bursts have completed. Plain round robin of freed
tags was not used, because with three saturating requesters it held the host to half of its 4:2:1
share of the bursts (finding S5 of "Design review"). Fewest held tags first, without the weights,
was not used either, because it gave each requester about 21 tags, too few for the host to keep a
burst waiting at every memory port, and the schedulers can only apply the weights between
requesters that wait there.

The unit test of the tracker (``dv/unit/crn_tracker``, run by ``make test``) checks the order of
every grant against a model of this rule, with weights of 0 to 8 changed during traffic, and checks
that the mean held counts of three saturating requesters at 4:2:1 lie within ``mem_tags / 16`` of
the split above (seed 1: 31.5, 20.9 and 10.9).

Completion routing
~~~~~~~~~~~~~~~~~~

Read beats arrive on ``rd_valid_i[m]`` and ``rd_i[m]``, write responses on ``wr_rsp_valid_i[m]`` and
``wr_rsp_i[m]``, on all four memory ports in the same cycle if they come so. Each is looked up by
its ID in the cycle after it arrives, and the result leaves in the cycle after that.

==============================  =======================================================================
Response in cycle c             Outcome
==============================  =======================================================================
read beat, busy read tag of     ``rob_valid_o[r][m]`` in cycle c+2 for owner r, with the tag's slot on
port m                          ``rob_slot_o``, the beat's data and response, and its index in the burst
                                on ``rob_beat_o`` (0 for the first beat). A beat with ``last`` set frees
                                the tag, which can be granted again from cycle c+2
write response, busy write tag  ``bresp_valid_o[r][m]`` in cycle c+2 for owner r, with the tag on
of port m                       ``bresp_tag_o`` and the response on ``bresp_resp_o``. The tag is freed and
                                can be granted again from cycle c+2
any other response              dropped with no effect on any tag
==============================  =======================================================================

A response is dropped when bit 7 or bit 6 of its ID is set, when the tag is not busy, when the tag
is busy with the other kind, or when the tag was issued to another memory port. The protocol
checker of the containment unit reports such responses (see "Errors and containment"). The beat
index counts the beats that reached the tag since its grant. For each requester and memory port at
most one read beat and one write response are delivered per cycle, and they are always taken.

Once a memory bridge has reported the burst as issued (see "Containment" below), the tracker knows
its length, and a memory that breaks the ``RLAST`` rule cannot reach another burst's reorder slot.
A beat with ``last`` set frees the tag only when its index is the burst's last. An early
``last`` is delivered and ends the burst without freeing the tag. Once the burst's last index has
been delivered, or the burst has ended early, later beats of the tag are dropped with no effect,
as the protocol checker reports them as unknown ID. The tag of such a burst stays busy until the port is contained, or
until its timer reports it. A tag that was never reported issued follows ``RLAST`` alone.

Memory tag timers
~~~~~~~~~~~~~~~~~

A tag is timed from its issue report, the cycle in which its memory bridge takes the burst for the
memory (``issue_valid_i`` without ``issue_drop_i``, see "Containment" below). Only the memory's part
of the wait is counted. A busy tag that is not issued waits in a requester bridge, a virtual output
queue or a scheduler, and is not timed however long the weights or the port's other traffic keep it
there. A memory that takes no request is still found, because the bursts its bridge has taken fill
the bridge's queues toward the memory and time out. With ``L`` the value of ``sw_cfg_i.mem_timeout``
(register ``MEM_TIMEOUT``), a tag still busy ``L`` cycles after its issue report is reported once as
a memory timeout. ``L`` = 0 disables the timers.

The timers share one cycle counter and a scan that reads one tag per cycle in increasing order,
wrapping after the last tag. In the n-th cycle after reset (n = 0 in the cycle that ends at the
first rising edge with ``rst_ni`` high) the scan reads tag n mod 64. A tag read in cycle n that is
busy, issued by a report in cycle i before n and not yet reported, still busy in cycle n+1, and has
n+1-i >= ``L``, is reported in cycle n+2. The resolution is therefore one scan of 64 cycles: a tag
reported issued in cycle i is reported as a timeout in a cycle from i+L+1 to i+L+64, or from i+3 to
i+66 when ``L`` is 1. A change of ``MEM_TIMEOUT`` applies from the cycle it is seen, to the tags
already issued as well, so after a change in cycle s a tag that has reached the new limit is
reported by cycle s+64. Ages are kept in 21 bits, one more than the register, so a tag that reaches
the limit is always seen before its age wraps.

The report is a one-cycle pulse on ``err_valid_o`` with ``err_o`` = {cause 4 (memory timeout), port
11 + m for the tag's memory port m, detail = the tag, which equals the memory ID}. The tracker
reports at most one timeout per cycle. A reported tag stays busy and owned, so it is not granted
again. If its response arrives later, the response is delivered and frees the tag as usual. The
timeout also contains the memory port, whose clear frees the tags still held for it (see
`Containment sequence`_).

``tag_busy_o[t]`` is high while tag t is busy, from the cycle after its grant up to the cycle in
which its final response is looked up (c+1 for a response in cycle c). ``tag_owner_o[t]`` gives its
owner while it is busy.

The unit test of the tracker reports most bursts issued 2 to 22 cycles after their grant, and in
its random phases 2% of them more than ``L`` + ``mem_tags`` cycles after it. It checks
``err_valid_o`` in every cycle against a model of the scan.

Module request tags
~~~~~~~~~~~~~~~~~~~

The register block opens a module request tag for every access to the window of a module that is
not fenced, and holds up to ``mod_tags`` of them at once (4, and 2 at the reduced size).

================================  ==================================================================
Signal                            Meaning
================================  ==================================================================
``mod_open_i``, ``mod_ready_o``   open a tag, valid and ready. ``mod_ready_o`` is high while a tag is
                                  free, and the tag opened in a handshake is on ``mod_tag_o``. The
                                  register block raises ``mod_open_i`` only while ``mod_ready_o`` is
                                  high, at most once per cycle
``mod_port_i``                    module port of the request. The tracker does not use it, since the
                                  register block reports module timeouts itself
``mod_close_i``                   pulse: the access of tag ``mod_close_tag_i`` ended by its response
                                  or by the fence of its module, and the tag is free from the next
                                  cycle. A close of a tag that is not open is ignored. The register
                                  block never closes a tag in the cycle of its timeout pulse
``mod_timeout_o``                 pulse: tag ``mod_timeout_tag_o`` timed out and is free from this cycle
================================  ==================================================================

The tag opened is the first free tag at or after the one following the tag opened last, so a tag
that was just closed or timed out is handed out again as late as possible. This lowers the chance
that a late response after a timeout matches a new request, although the register block must still
drop it by its own bookkeeping.

With ``L`` the value of ``sw_cfg_i.mod_timeout`` (register ``MOD_TIMEOUT``) in a cycle, a tag
opened in cycle o is expired in a cycle x when it is still open in x, has no close in x, ``L`` is
not 0 and x is at least o+L. In every cycle the lowest expired tag is freed and reported on
``mod_timeout_o`` in the next cycle, and the other tags stay open. A tag with no close is
therefore reported in cycle o+L+1 at the earliest, and when several tags expire together the
lowest is reported first and the others one per cycle after it, each still open until the cycle
before its pulse.

Expiry is decided afresh in every cycle with the ``L`` of that cycle, and the age of a tag always
counts from its open. A change of ``MOD_TIMEOUT`` is in force from the cycle after the write
starts, and it applies to the open tags, including those that wait for their pulse. A tag that
waits for its pulse when ``L`` is raised above its age, or set to 0, is not reported then and stays
open until its close or until it expires under a later ``L``. A lowered ``L`` can make several tags
expire in one cycle. ``L`` = 0 disables the module timers, and an open tag then waits for its
close.

A close frees an open tag in every cycle up to the one in which the tag is picked for its pulse,
and the pulse is then not sent. A close in the cycle of the pulse finds the tag free and is
ignored, also when the tag is opened again in that cycle. A later close would free whichever
access holds the tag by then, and the register block sends none. Every opened tag is therefore freed exactly once,
by its close or by its pulse, whatever ``L`` does in between, and no tag can stay held while its
access has ended.

Tracker reset
~~~~~~~~~~~~~

Reset frees every memory and module tag, puts both round-robin pointers at requester 0 and tag 0,
and restarts the scan at tag 0. Responses that are in the tracker's pipeline are dropped, and a
response that arrives after the reset for a tag granted before it finds the tag free and is
dropped. A request that is up in the first cycle after the reset is granted in that cycle.

Containment
~~~~~~~~~~~

The tracker takes part in the containment of a memory port and of a requester (see "Errors and
containment"). It has ``mem_fence_i``, ``mem_clear_i`` and ``mem_quiet_o`` for the four memory
ports, and ``req_fence_i``, ``req_clear_i`` and ``req_quiet_o`` for the three requesters. The
memory bridge of port m reports every requester grant it takes, in the cycle it takes it.

====================  ================================================================================
Signal                Meaning
====================  ================================================================================
``issue_valid_i[m]``  the bridge of port m took the requester burst with tag ``issue_tag_i[m]`` and
                      length ``issue_len_i[m]`` (beats minus one)
``issue_drop_i[m]``   with ``issue_valid_i[m]``: the bridge dropped the burst without a memory access,
                      because the port or the burst's requester is fenced
====================  ================================================================================

A tag is issued when its burst is reported without ``issue_drop_i``. A tag that is busy and not
issued is a burst that waits in a requester bridge, in a virtual output queue or in a scheduler.
The outcomes below give each burst exactly one completion. An error completion of a read delivers
every beat not yet delivered, from the tag's beat index up to the burst's last beat, with SLVERR
and zero data, in the same form as a looked-up beat. An error completion of a write is one response
on ``bresp_*`` with SLVERR.

==========================================  ==========================================================
Case                                        Outcome
==========================================  ==========================================================
port m fenced, tag busy on port m, issued   error completion, or none if the tag is orphaned. The
                                            tag stays busy until the port is cleared
burst of port m reported dropped            error completion, then the tag is freed
response on port m while fenced             dropped, no effect on any tag
response for a tag waiting to be freed      dropped, no effect on any tag
port m cleared                              every issued busy tag of port m is freed
requester r fenced                          tags of r are not granted, ``rob_valid_o[r]`` and
                                            ``bresp_valid_o[r]`` stay low, and every busy tag of r
                                            becomes orphaned. An error completion that a tag of r
                                            waits for, or has begun, ends at once
response for an orphaned tag                frees the tag as usual and is not delivered
orphaned tag reported dropped               freed, no completion
requester r cleared                         every busy tag of r that is not issued is freed
==========================================  ==========================================================

A tag is marked for an error completion at the end of every cycle in which its port's fence is high,
and at the end of the cycle of its drop report. From the cycle after that, each port delivers one
error beat or response per cycle, on its own lane of the outputs, from the lowest tag of the port
that waits. A beat chosen in cycle c is on the outputs in cycle c+1. A port's responses that were
already in the lookup pipeline when the fence rose are delivered normally and count as delivered
beats. The fence stops the lookup of the port's responses from the cycle in which it is high.

Tags freed by a clear or after an error completion are freed one per cycle for the whole tracker,
lowest tag first, from the cycle after they qualify. An orphaned tag that is issued on a port that
is later cleared is freed by that clear. A tag that waits for an error completion, or is held
after it, is not timed, nor is a tag that was never issued, orphaned or not. An orphaned tag that
was issued stays timed, because a memory that never answers it would otherwise hold it busy forever,
and the queued bursts of other tags for that port would never be granted. Its timeout is reported
and contains the memory port as for any other tag, and the port's clear frees it.

A held tag is freed by the memory's answer only where the answer is still looked up. The answers
of a fenced memory port are dropped, so the issued tags of that port are freed by the port's clear
and never by a late answer, and the memory port is therefore quiet before its tags are free. The
memory ports of a fenced requester keep working, so an orphaned tag whose burst was issued is
freed by its answer as usual, and one whose burst was never issued is freed by its drop report or
by the requester's clear.

``mem_quiet_o[m]`` is high in a cycle when ``mem_fence_i[m]`` was high in the cycle before and no
issued tag of port m waits for an error completion, so the error completions of the bursts that the
port held at the fence have all left. Bursts that reach the bridge later, while the fence is high,
are dropped and completed with error as they come. ``req_quiet_o[r]`` is high in a cycle when
``req_fence_i[r]`` was high in the cycle before. The tracker never drives a completion to a fenced
requester, so a tag of r that waits for an error completion no longer waits from the cycle after
``req_fence_i[r]`` is first high. The quiet of a memory port therefore never waits for a fenced
requester, and a requester that breaks a rule while the containment of one of its memory ports is
in progress cannot hold that containment.

The unit test of the tracker fences each memory port in turn, and one at random once more, with
reads and writes outstanding on all four ports, some reads partly answered, and bursts that are
issued later on the other ports or dropped on the fenced one. The fenced memory goes on answering,
and the answers must be dropped. It then fences each requester with bursts issued, dropped and
never reported, answers the issued ones, and keeps a request of the fenced requester up, which
must be granted in the first cycle after the clear. A model of every tag checks that each read
beat index arrives once and in order, with memory data only for the beats the memory sent before
the fence and SLVERR with zero data for the rest, that each write gets one response, that a tag
is freed only when its rule allows and is free in the end, that held tags are still busy when
``mem_quiet_o`` rises, that a fenced requester sees no beat, response or grant, and that no
timeout is reported. Three directed cases follow. In the first, a memory port is fenced with six
reads of one requester issued on it, and the requester is fenced in the next cycle while most of
their error beats still wait. The port must be quiet in the cycle after the requester's fence, and
the tags must stay busy until its clear. In the second, a requester has bursts issued on a memory
port that never answers, and more waiting, when it is fenced. Each issued burst must be reported
once as a memory timeout of that port, no other timeout may be reported, and the port's fence and
clear must free them. In the third, run on memory port 3 and on one at random, four reads and two
writes wait for three times ``L`` before they are reported issued, one at a time and 0 to 2 ×
``mem_tags`` cycles apart, and none may time out while it waits. The memory answers every second burst at once. Each
of the others must be reported in the cycle that the scan gives from its issue report, within
i+L+1 to i+L+64, and the port's fence and clear must then complete and free them.

Shared write buffer and quotas
------------------------------

Host and engine bursts wait in the crossbar (``crn_xbar``) until a memory-port scheduler grants them.
Its queue part (``crn_xbar_queue``) holds twelve virtual output queues of burst commands, one per
requester and memory port, and the shared write buffer, which stores the write data of those bursts.
The buffer has one bank per memory port, ``wbuf_bank_beats`` beats each (512, so 128 KiB in all). A
write burst becomes schedulable only when all of its data is in the bank of its memory port, and
its data leaves the bank in the order in which the schedulers grant the bursts.

Burst commands
~~~~~~~~~~~~~~

A requester pushes a command (``crn_mem_cmd_t``) on ``voq_valid_i``, ``voq_cmd_i`` and
``voq_ready_o``, with its memory port on ``voq_port_i``. Each queue holds ``req_max_tags``
commands (32), as many as the requester can have tags, so ``voq_ready_o`` only falls when a
requester pushes commands without tags. ``voq_ready_o`` is that of the queue named by
``voq_port_i``. The command's ``requester`` field must be the requester's own number.

Every queue is in order. ``head_valid_o[m][r]`` and ``head_cmd_o[m][r]`` show the oldest command of
requester r for port m, and ``pop_i[m][r]`` removes it in the cycle the scheduler grants it. At most
one head of a port is popped per cycle, and only a valid head.

================  ========================================================================================
Head              Valid
================  ========================================================================================
read              from the cycle after it was pushed or after the head before it was popped
write             as for a read, and once every beat of the burst is stored in the bank and fewer than 8
                  popped write bursts of the port wait to start streaming
================  ========================================================================================

A valid head stays valid until it is popped. The one exception is a write head while 8 popped
write bursts of its port wait to start, which comes after the pop of another write of the same port
and ends as the bank streams.

Write data
~~~~~~~~~~

Write data arrives on ``wdat_valid_i``, ``wdat_i`` (``crn_w_t``) and ``wdat_ready_o``, with the
memory port on ``wdat_port_i``. A requester pushes every beat of a burst before it pushes the
burst's command, and ``last`` marks the burst's final beat. The bank pairs data bursts and write
commands in order for each requester and port, so the n-th data burst of requester r for port m
belongs to its n-th write command for port m, and that command's ``len`` must match the beats.
A requester must not hold back a command whose data it has pushed, because the buffer may wait for
that command's data to leave.

Every requester has an input stage of two beats, so ``wdat_ready_o`` depends only on how full that
stage is. Each bank writes one beat per cycle. When several requesters have a beat for the same
bank, the bank takes them in round-robin order, so three requesters writing into one bank get a
third of its beats each. A beat that its bank cannot take holds the beats behind it in the input
stage, whichever bank they are for.

Cells and quotas
~~~~~~~~~~~~~~~~

A bank is managed in cells of ``wbuf_cell_beats`` beats (4), 128 cells per bank. The beats of one
requester for one bank fill its cells in arrival order, so consecutive bursts share cells and no
beat of a cell is wasted. A cell is given back once its last beat has been read out for
streaming. A requester therefore holds at most one partly filled cell per bank when its data has
left, and that cell stays held until the requester's next beats fill it.

The quota of requester r is ``sw_cfg_i.quota[r]`` beats per bank (register ``QUOTA``). It is
counted in whole cells held, the partly filled and partly read ones included. A requester takes a
new cell only while it holds fewer cells than its limit:

=================================  =======================================================================
Quota value q                      Limit in cells per bank
=================================  =======================================================================
0                                  no quota, all 128 cells
1 to 19                            5 cells (20 beats)
20 to 511                          q / 4, rounded down
512 and more                       all 128 cells
=================================  =======================================================================

Five cells are the most that one burst of 16 beats can touch when it starts in the last beat of a
cell, so a quota can never stop a burst half stored with no way forward. A requester also waits
when the bank has no free cell. While a requester waits for a cell, its beat for that bank stays in
its input stage, the stage fills, and ``wdat_ready_o`` falls. It has then taken at most two beats
beyond its quota. The other requesters, and the requester's own beats for other banks that are
already stored, are not held back. A quota change applies at once, and a requester above its new
limit takes no new cell until it is below.

Quotas isolate the requesters only when the limits of the three add up to 128 cells or less. The
reset value of ``QUOTA`` (256, 128 and 128 beats) adds up to exactly one bank. With larger limits
one requester can fill a bank and hold the others back until the bank drains. Each bank has more cells than three
requesters can hold in partly stored bursts (3 x 5), so the buffer always makes progress as long as
the schedulers pop the stored writes and ``wb_ready_i`` rises.

Streaming
~~~~~~~~~

When a write head is popped, the bank streams its beats on ``wb_valid_o[m]``, ``wb_o[m]`` and
``wb_ready_i[m]``, one beat per cycle while ``wb_ready_i[m]`` is high. Bursts leave in the order in
which they were popped, back to back, and the read latency of the bank is hidden by a three-beat
output buffer. The ``last`` flag of each beat is set from the command's length.

Write buffer reset
~~~~~~~~~~~~~~~~~~

Reset empties every queue and the input stages, returns every cell to its bank and puts the
round-robin pointers at requester 0. Data and commands taken before the reset are lost. The first
push after the reset is taken normally.

Requester fence and clear
~~~~~~~~~~~~~~~~~~~~~~~~~

The queue part has ``req_fence_i``, ``req_clear_i`` and ``req_quiet_o`` for the three requesters.
The fence of requester r changes nothing in the queues, because the memory bridges drop every
burst of a fenced requester that the schedulers grant, and its write data streams from the bank and
is dropped there. Its commands therefore leave the queues at the schedulers' pace, and its cells are
given back as the data streams out. A requester bridge that is fenced pushes nothing, so a burst
whose data it had begun to push stays in the bank without a command.

``req_quiet_o[r]`` is high while every queue of r is empty and no popped write burst of r waits
to stream or is streaming in any bank. ``req_clear_i[r]`` then returns requester r to its reset
state in every bank. Every cell that r holds, including the cells of data without a command, is
given back, r counts no cells against its quota, holds no stored burst, and its input stage is
emptied. While ``req_clear_i[r]`` is high, ``voq_ready_o[r]`` and ``wdat_ready_o[r]`` are low
and the banks take no beat of r. The first push after the clear is taken normally.

The unit test of the queue part fences each requester in mid-traffic, often in the middle of a
burst's data, lets the scheduler model pop its commands as usual, checks that ``req_quiet_o``
rises only once its queues are empty, that a push offered during the clear is not taken, and
that the requester carries on afterwards. A quota check of requester 0 after its clear counts on
every cell it held being back.

Measured
~~~~~~~~

==========================================================  ======================  ==========
Figure                                                      Result                  Measured by
==========================================================  ======================  ==========
``wb`` rate, three requesters writing into one bank         1.0 beat per cycle      make test
``wb`` rate, one requester per bank on three banks at once  1.0 beat per cycle      make test
share of one bank, three requesters writing into it         a third each            make test
beats taken beyond the quota before ``wdat_ready_o`` falls  2                       make test
==========================================================  ======================  ==========

The figures come from the unit test of ``crn_xbar_queue`` with 16-beat write bursts, every ready
high and pops paced at one burst per 16 cycles, as the memory-port scheduler does. The test fails
below 0.97 beats per cycle over 2,000 cycles, and outside 30% to 37% for each requester's share.
