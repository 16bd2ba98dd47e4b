Circuit configuration and admission
-----------------------------------

The circuit table (``crn_circuit``) holds the configuration of every stream's circuit and the two
circuit contexts of every memory port and every processing port. A stream's entry
(``crn_circ_entry_t``) is committed by the register block, checked by admission against the
resources of the memory port of every ring in ``ring_mask`` and, with ``pe_enable`` set, of its
processing port, and handed to the stream unit, which takes it at its next segment boundary. Each
ring is one circuit context on its port. The contexts follow the hand-over, and each port's
calendar follows its contexts.

Commits
~~~~~~~

A commit is a one-cycle pulse on ``commit_i[s]`` with the entry on ``commit_entry_i[s]``.
``commit_busy_o[s]`` rises in the cycle after the commit. It falls in the cycle in which
``commit_done_o[s]`` shows a rejection, or, for an accepted commit, in the cycle after the stream
takes the entry. A commit made while ``commit_busy_o[s]`` is high is rejected with ``RejBusy`` in
the next cycle and leaves the earlier change as it was.

Any other commit waits for admission, which takes two cycles. In every cycle one waiting commit is
picked, in round-robin order of stream number starting after the stream picked last, and the
commit picked in the cycle before is decided. The pick passes over a stream whose ``commit_i`` is
high in that cycle and the stream being decided. A picked commit whose stream's ``commit_i`` is
high in the cycle of its decision is not decided then and waits to be picked again.
``commit_done_o[s]`` is high for one cycle in the cycle after the decision, 3 to ``acq_ports`` + 2
cycles after the commit unless the stream commits again meanwhile, and ``commit_reject_o[s]``
gives its reason (``RejNone`` for an accepted commit) from that cycle until the stream's next
decision. A rejected commit leaves the stream's entry, contexts and calendars untouched.

Admission
~~~~~~~~~

An entry with ``enable`` = 0 takes no port resources and is always accepted. For an enabled entry
the checks below are made in order, and the first that fails gives the reason.

=====  ===========================================================================  ======================
Order  Condition for acceptance                                                     Reason if not met
=====  ===========================================================================  ======================
1      ``slots`` from 1 to ``circ_max_slots`` (27)                                  ``RejSlotRange`` (1)
2      ``ring_mask`` is not 0, and has exactly one bit set when ``ring_set`` is     ``RejNoRing`` (7)
       clear
3      for every ring m of ``ring_mask``: ``ring_base[m][11:0]`` and                ``RejRing`` (4)
       ``ring_size[m][11:0]`` are 0, ``ring_size[m]`` is not 0, and
       ``ring_base[m] + ring_size[m]`` is at most 2^38, the size of the port-local
       address space
4      ``slots`` times the number of rings, plus ``slots`` with ``pe_enable`` set,  ``RejReadBudget`` (6)
       is at most ``port_max_slots`` (54)
5      no memory port of ``ring_mask`` is fenced by containment                     ``RejPortDown`` (8)
6      for every ring m, in port order: the contexts of other streams on port m,    ``RejPortCircuits`` (2)
       plus one, are at most ``port_max_circuits`` (2)
7      for every ring m, in port order: the reserved slots of the other streams'    ``RejPortSlots`` (3)
       contexts on port m, plus the stream's own count, are at most
       ``port_max_slots`` (54)
8      with ``pe_enable`` set, for the processing port ``pe_port``: the stream has  ``RejBusy`` (5), then
       no retiring context there and the port is not fenced, then checks 6 and      as for 6 and 7
       7
=====  ===========================================================================  ======================

Checks 6 and 7 are made for the rings in port order, and within a port check 6 before check 7, so
the first failing ring of the lowest-numbered port gives the reason. Every check of an entry is
made in the decision cycle against the table and the fences of that cycle. A memory port stays
fenced from the fence of its containment until it is brought up, so check 5 also rejects a ring on
a port in its clear (finding M5 of "Design review"). A stream's retiring context on a memory port
does not reject a commit there, because the new ring takes the context over (see `Retirement`_).
A processing port has the same limits as a memory port, and a stream's circuit on it has the same
slot count as its rings. With ``pe_enable`` clear the entry takes nothing on any processing port.
A rejected commit reserves nothing on any port.

The stream's own count on a port is the larger of its current and its new slot count when it
already has a live or retiring context there, and the new slot count otherwise. Every context in
use counts its reserved slots: a live context its slot count, or the larger of the old and new
counts while a change on the same port waits for hand-over, a retiring context its slot count
until it is freed, or the larger of its slot count and the new one while a change that takes it
over waits, and a context reserved for an added ring or an enable its new slot count. A change
that keeps a stream on a full port is therefore accepted (finding R6 of "Design review"). With
``CrnCfgFull`` two circuits of at most 27 slots always fit in 54, so ``RejPortSlots`` cannot
occur. It occurs with configurations that give a port fewer slots.

The read budget bounds the slot count of every entry, also of a single ring. With ``CrnCfgFull``
a single ring with a processing copy needs at most 2 * 27 = 54 slots, so it never fails check 4.
With fewer slots per port, a copied stream is limited to half of ``port_max_slots``.

Hand-over
~~~~~~~~~

From the cycle ``commit_done_o[s]`` shows an acceptance, ``entry_pending_o[s]`` is high and
``entry_next_o[s]`` holds the entry. The rules below apply to each memory port, where the entry has
a ring on port m when it is enabled and ``ring_mask[m]`` is set, and separately to the processing
port, where an entry with ``pe_enable`` clear counts as a disabled one. At its acceptance an entry
reserves at once the lowest-numbered free context of every port where it adds a ring (or a copy),
which admission counts but ``ctx_o`` (``pe_ctx_o``) does not show yet. On a port where the stream
keeps its ring, the reserved count of its context rises to the larger of the two slot counts. On a
memory port where the stream's context retires, the context is taken over and its reserved count
rises in the same way.

The stream unit takes the entry with a pulse on ``entry_apply_i[s]`` at its next segment boundary,
or at once when the stream is idle. A disabled entry also waits while a containment stop of the
stream is due (see "Configuration changes" in the stream path section). In the next cycle ``entry_pending_o[s]`` and
``commit_busy_o[s]`` are low and the contexts of every port have changed:

========================================  =====================================================
Ring on port m, old entry to new entry    Context of port m in the cycle after the hand-over
========================================  =====================================================
in both entries                           live, with the new slot count
added, no context of the stream there     the reserved context is live, with the new slot count
added, the stream's context retiring      the same context is live, with the new slot count
there (takeover)
removed                                   the live context is retiring
in neither entry                          unchanged, a retiring context goes on retiring
========================================  =====================================================

A move of a single ring from port a to port b is the removal of the ring on a and the addition of
one on b, and an enable or a disable adds or removes every ring of the entry. The processing port
follows the same rows, without the takeover. A stream never holds two contexts of one port.

``entry_next_o[s]`` keeps the entry after the hand-over, so it shows the stream's active entry
until the next acceptance, or until containment hands the stream another entry (see `Teardown
output`_). After reset no stream holds a context, nothing is pending and ``entry_next_o`` is all
zero, a disabled entry. A pulse on ``entry_apply_i[s]`` while nothing is pending is not allowed.

Retirement
~~~~~~~~~~

A retiring context keeps its slot count, its calendar slots, its admission count and its credit
bucket, so the old port can write out the stream's backlog there (finding R3 of "Design
review"). Context ``c`` of port ``m``, retiring for stream ``s``, is freed once
``acq_port_busy_i[s][m]`` and ``ack_i[m][c].pending`` have both been low for four consecutive
cycles, and it is free from the cycle after the fourth. A retiring context of processing port
``q`` is freed in the same way once ``pe_port_busy_i[s][q]`` has been low for four consecutive
cycles. The stream's processing reader holds that flag high while it holds a copied segment,
a dropped run, a packet or a gap event for port ``q``. The four cycles cover the gap between the
stream unit removing a descriptor and the memory bridge showing its burst as pending, which
"Memory manager ports" gives as two cycles. A unit that drives these inputs must show a burst
still in flight as pending no later than three cycles after the stream's port busy flag falls.

A ring added on a memory port where the stream's removed ring still retires takes that context
over (finding M2 of "Design review"). The ring is counted once, as a change on the same port, and
its writes keep the stream's one circuit ID on the port. From the acceptance to the hand-over the
context stays retiring in ``ctx_o``, with its old slot count and calendar slots, and it is not
freed, also when the acceptance falls in the cycle in which it would have been. At the hand-over
it is live. If the change is cancelled or replaced by containment before the hand-over, the
context retires again and counts its four quiet cycles from the cycle after.

While its context on a processing port is retiring, a stream cannot be committed to that port
again (``RejBusy``), but it can be committed to the other engine or lose its copy. Software tears
a circuit down by committing a disabled entry. Containment tears circuits down as "Containment
sequence" states, and the clear of a failed memory port or a fenced engine frees that port's
contexts.

Teardown output
~~~~~~~~~~~~~~~

The table tells each stream unit when a memory port fails under one of the stream's contexts.
Ring m of stream s is lost in cycle t when, in cycle t, ``mem_fence_i[m]`` is high and port m
holds a live or retiring context of s, and this was not the case in cycle t-1. The outputs are
registered and show cycle t in cycle t+1.

Stream s is torn down in cycle t when its acquisition port is fenced in cycle t
(``stream_fence_i[s]``) or its last ring is lost. For an active entry with ``ring_set`` clear,
the last ring is lost in every cycle in which a fenced memory port holds a live or retiring context
of s, as for a single-ring stream of release 1.0. With ``ring_set`` set, it is lost from a cycle
in which a ring of s is lost and s has no live context on an unfenced memory port, and for as long
as a fenced port then still holds a context of s. The teardown is a condition of each cycle. It
holds for as long as such a fence lasts and ends with it, or with the clear that frees the
contexts. The teardown of "Containment sequence" (entry disabled, a pending change handed over with
``enable`` cleared, barriers ended with an error) starts once, in the first cycle of the condition, and commits of s are rejected
with ``RejBusy`` in every cycle in which it holds.

========================  =========================================================================
Output                    Meaning in cycle t+1
========================  =========================================================================
``mem_stop_o[s]``         stream s was torn down for a lost ring in cycle t and was not torn down in
                          cycle t-1. The stream places its containment stop
``ring_lost_o[s][m]``     ring m of stream s was lost in cycle t, whether stream s was torn down
                          before or not. A ``mem_stop_o[s]`` pulse comes with at least one, except
                          when stream s takes an entry with ``ring_set`` clear in cycle t-1 while
                          a fenced port holds a context of s that it lost earlier
``ring_ack_o[s][m]``      the acknowledge state ``ack_i[m][c]`` in cycle t of the live or retiring
                          context c of stream s on port m, when ``mem_fence_i[m]`` was high in cycle
                          t, and all zero otherwise
========================  =========================================================================

A removed ring that still retires is lost with its port like a ring in force, so the stream can
end the barriers that cover its writes, but with ``ring_set`` set it stops the stream only when
no ring in force is left. The stream takes the last acknowledged position of every lost ring from
``ring_lost_o`` and ``ring_ack_o`` (see "Containment sequence"), so a memory port that fails after
the stream's own acquisition port was fenced, or after another memory port of the stream failed,
still sets it.

Lost rings and cancelled changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Containment hands a stream a new entry, with ``entry_pending_o[s]`` high, in these cases, taken
in the first cycle of each and shown from the next:

======================================  =============================================================
Case in cycle t                         ``entry_next_o[s]`` from cycle t+1
======================================  =============================================================
teardown starts                         the entry below, with ``enable`` cleared
a live context of s is on a fenced      the entry below, with ``ring_mask[m]`` cleared for every
memory port m, and s is not torn        such port and for every port that lost a live context of s
down                                    since s last took an entry
the copy of s goes to a fenced          the entry below, with ``pe_enable`` cleared
engine
======================================  =============================================================

The entry below is the pending entry, or the active entry when the pending change is cancelled in
the same cycle. A pending change is cancelled in cycle t when it places a ring on a memory port
whose ``mem_fence_i`` is high in cycle t and the stream does not take it in that cycle
(finding M5). This holds for a change of any stream, including one that keeps, re-bases or adds
the ring, and a takeover. Its reservations are freed and the raised reserved counts are back at the
slot counts from cycle t+1. ``commit_done_o[s]`` is high in cycle t+1 with ``commit_reject_o[s]``
= ``RejPortDown``, which ``COMMIT_STATUS`` reports as the result of the last commit. When none of
the cases of the table applies as well, ``entry_pending_o[s]`` is low from cycle t+1 and
``entry_next_o[s]`` shows the active entry. A commit made in cycle t is rejected as busy, and its
result is the one ``RejPortDown`` pulse. A change that the stream takes in the first cycle of the
fence is not cancelled, and its ring on the failed port is lost in the next cycle.

In the first cycle of any case of the table, and in the first cycle in which a live context of s
is on a fenced memory port, a commit of s that waits for admission is rejected with ``RejBusy``,
and so is a commit made in that cycle. A commit whose ring is on a port fenced when it is decided is rejected with
``RejPortDown`` by admission, as ``commit_done_o`` shows in the usual cycle.

Contexts
~~~~~~~~

=============  ==================================================================================
Field          Meaning of ``ctx_o[m][c]``
=============  ==================================================================================
valid          the context is live or retiring
retiring       the context is retiring
stream         the stream that owns the context, meaningful only while valid
slots          the live slot count, meaningful only while valid
=============  ==================================================================================

``pe_ctx_o[q][c]`` shows the contexts of processing port ``q`` in the same way, and
``pe_cal_valid_o[q]`` and ``pe_cal_ctx_o[q]`` its calendar, built by the same rules as a memory
port's calendar (see `Calendars`_).

Calendars and egress scheduling
-------------------------------

Each memory port has one scheduler (``crn_xbar_sched``) in the crossbar. It grants the port to the
circuits by their calendar slots and to the host and the processing engines by deficit-weighted
round robin. The four schedulers share one deficit ledger per requester (``crn_xbar_ledger``).

Calendars
~~~~~~~~~

A memory port's calendar has 64 slots. In the n-th cycle after reset (n = 0 in the cycle that ends
at the first rising edge with ``rst_ni`` high) every port is at slot n mod 64, except during a build
(below).
``cal_valid_o[m]`` is high when the slot is owned by a context of port m that is valid in that
cycle, and ``cal_ctx_o[m]`` then names the context. Free slots show ``cal_valid_o[m]`` low.

With ``n0`` and ``n1`` the slot counts of contexts 0 and 1 (0 for a context that is not valid),
context 0 owns slot ``i`` when ``floor((i+1) * n0 / 64) > floor(i * n0 / 64)``. Context 1 owns the
k-th slot (counted from 0) that context 0 leaves free when
``floor((k+1) * n1 / F) > floor(k * n1 / F)``, with ``F = 64 - n0``. Each context therefore owns
exactly its slot count, spread evenly. With two circuits of 27 slots, context 0 owns slots 2, 4,
7, 9 and so on, context 1 owns slots 1, 3, 6, 8 and so on, and successive slots of either context
are 2 or 3 apart.

A calendar is built without a divide by two accumulator walks, one slot per cycle, into a shadow
copy, which then replaces the calendar in use. When ``n0`` or ``n1`` changes in cycle t, the build
walks slot k of the new calendar in cycle t+1+k, for k from 0 to 63, and the port shows that slot
in that cycle in place of slot n mod 64. When both counts then hold through cycle t+64, the new
calendar is in use from cycle t+65. A further change during the build starts the walk again at
slot 0. New counts therefore take effect in the cycle after the change, and each context owns
exactly its slot count in the 64 cycles of a build. Where a build starts and where it ends, two
slots of one context can be nearer or further apart than in the calendar itself.

A circuit that is started, or moved to another port, gains credit from the cycle after its
hand-over. A calendar that took effect only once built would give it no slot for 65 cycles, in
which a stream at 96 Gb/s brings about 27 beats. Only the surplus of 27 slots over 96 Gb/s, 0.005
beats a cycle, would work off that backlog, and for thousands of cycles the segment buffer could not
absorb a 1.3 us stall.

Circuit credit
~~~~~~~~~~~~~~

Each context has a signed credit bucket. It gains one beat at the end of every cycle in which
``cal_valid_i`` names the context, up to ``bucket_beats`` (256), loses the burst length when a
burst of the context is granted, and is cleared to 0 while the context is not valid. A circuit is
eligible when its context is valid, ``circ_ready_i`` is high, ``circ_len_i`` is at least 1 and the
bucket plus a margin of 4 beats is at least ``circ_len_i``, so the bucket never falls below -4. A
slot whose context is not eligible goes to the requesters.

The margin keeps the reader lag of a stream short. A stream at 96 Gb/s brings 0.417 beats per
cycle against the 0.422 of 27 slots, and beats become visible to burst formation a few cycles
after they arrive, so without the margin the bucket stays one or two beats behind the formed burst
until the burst reaches 16 beats. The lag then swings up to about 19 beats, more than the 12 that a
1.3 us stall leaves in a 256-beat segment buffer. A circuit can never take more than its slots plus
4 beats over any interval, so its reserved bandwidth and the requesters' share are kept.

Grants
~~~~~~

A scheduler offers one burst at a time on ``grant_valid_o`` and ``grant_o``, and an offer stays
unchanged until ``grant_ready_i`` is high. After a grant of L beats taken in cycle g the next offer
comes in cycle g+L at the earliest, so every burst costs the port its length in cycles, read or
write. A scheduler offers a burst in every cycle in which it is free and has an eligible circuit
or a requester head, except while it waits for a circuit (below), so the port is idle with work
waiting only for those cycles.

Eligible circuits go first. When both are eligible, the one with the larger ``circ_backlog_i`` goes
first, and equal backlogs alternate, starting with context 0 after reset. A circuit grant has
``grant_o.circuit`` = 1 and ``grant_o.ctx`` = c, and costs ``circ_len_i[c]`` beats. A requester
grant has ``grant_o.circuit`` = 0 and the head command in ``grant_o.cmd``, costs ``cmd.len + 1``
beats, and pops the head with ``pop_o`` in the cycle the grant is taken.

The memory bridge shows no burst of a context in the three cycles after its grant. A context c
settles in a cycle t from g+1 to g+3 after its grant in cycle g while ``circ_backlog_i[c]`` was at
least 16 beats and larger than that of the other context in cycle t-1, the bucket of c plus the
margin is at least 16 beats in cycle t, and c was the only valid context of its stream on the four
memory ports in cycle t-1. While c settles, the scheduler offers no burst of the other context. It
also offers no requester burst, unless ``circ_ready_i[c]`` was low in cycle g'+4 after the last
earlier grant g' of c for which c settled in cycle g'+3. Until such a grant after reset the
requesters are held back too. The scheduler thus waits for c, and a short burst, such as one that
ends a segment or one offered before a stall and held through it, costs the larger backlog its
burst length and at most three idle cycles, and not a turn of the other circuit or of a requester
of up to 16 cycles. The contexts of a stream with several rings, and the live and retiring
contexts of a stream during a move, share the read port of its segment buffer, so such a context
often shows no burst right after the window, and it never settles. The backlogs and the contexts
are compared a cycle early, so that the rule is formed from registers and its compares stay off
the path to the grant. Below a backlog of 16 beats a context is keeping up with its stream and does
not settle, so in steady flow the requesters lose no cycles to the rule.

The scheduler relies on two conditions of its neighbours, and assertions check both. The queue
keeps a head valid and unchanged until it is popped. The memory bridge keeps ``circ_ready_i`` and
``circ_len_i`` of an offered context unchanged until the grant is taken, and the circuit table
keeps that context valid.

Requester arbitration
~~~~~~~~~~~~~~~~~~~~~

Each requester r has a quantum Q of ``weight * QUANTUM`` beats, where a weight of 0 acts as 1 and
a ``QUANTUM`` of 0 acts as 16, so Q is 1 to 65,025 beats. It also has a signed credit in the shared
ledger, 0 after reset. The ledger registers the weights and ``QUANTUM`` of ``sw_cfg_i``, forms
their products and the debt bounds in three register stages, and uses a change on ``sw_cfg_i`` in
cycle t from cycle t + 3 on. In the first three cycles after reset every quantum is 16 beats.

A requester is backlogged at a port while its head there is valid and for 4 cycles after a pop
there, which covers the queue replacing its head. A port is contended while at least two requesters are backlogged there and it is not
stalled, and it is stalled once ``grant_ready_i`` has been low for 16 consecutive cycles.

A round ends in a cycle in which at least one port is contended and no contended port has a
backlogged requester with positive credit. Every credit then becomes the lesser of credit plus
quantum and the quantum, and the new credit already counts for the choices of that cycle.

Heads age in steps of their requester. A requester whose quantum is 16 beats or more takes one
step at every round end. One with a smaller quantum adds its quantum to a remainder at every round
end and takes a step when the remainder reaches 16 beats, which leaves 16 less in it. The remainder
is 0 after reset and after a clear of the requester. A head's age is the number of steps of its
requester since it became the head, and a head that has taken 16 steps is aged. Without the
remainder, a requester with a quantum of a few beats would see its heads aged after 16 short rounds,
before its credit could pay for them, and aged heads are served in turn and not by weight.

A requester shows credit at a port when its credit is positive. A requester with 16 beats of credit
or less shows it to one port only, and to no port while a charge on its credit is on its way. That
port is the first from a pointer that advances by one port every cycle among the ports that are free
in that cycle and where the requester is backlogged, or the port at the pointer when there is none.
A port is free in a cycle when it has no offer waiting from an earlier cycle, at least L cycles have
passed since its last grant of L beats, and no context of the port meets the conditions of
settling (see `Grants`_). A port with a settling context thus counts as busy, also in a cycle in
which it offers a requester burst or that circuit instead, and a free port with a requester head
offers a burst. Two ports spend the same last burst of credit only when one of them has no other
choice.

Each port keeps the requester it served last in a pointer. The pointer is requester 0 after reset,
takes the requester of every requester burst that the port offers, and moves on by one requester
at a round end in which the port offers no requester burst, so that a new round starts after it at
every port. When a port offers a requester burst it takes the first of these that exists:

#. an aged head, starting after the requester it served last;
#. a requester that shows credit, starting with the one it served last, which keeps the port on
   one requester while its credit lasts (in the cycle a round ends, starting after it);
#. a requester with positive credit, in the same order;
#. a head whose credit plus quantum, as they stood in the cycle before, no other head at the port
   exceeds, starting after the requester it served last.

A burst is charged to its requester's credit when it is first offered, and only if another
requester waits at that port at that time. Another requester waits at a port while it is backlogged
there, and also while ``held_i`` shows it held back and it was backlogged at that port within the
last 1,023 cycles. A requester is held back in the cycle after one in which it asked the tracker for
a tag and got none, or had a read waiting for a reorder slot. A burst of a requester with positive credit is charged in full.
A burst of a requester without credit is charged down to a debt of ``max(Q, 68)`` beats at most,
where ``Q`` is the quantum, and not at all when the credit is already below that. A requester served alone on a port that no
other requester has used recently is therefore never charged there (finding S6 of "Design
review"). An aged head goes first, which bounds the wait of every head on a port
that offers requester bursts.

The tag wait is part of the rule because the requesters hold at most 64 tags between them. When
all three saturate, every tag is held, mostly by bursts waiting in the queues, and each requester
spreads its bursts over the ports by address. A requester then often has no burst at one port
while its next bursts wait for tags that the others hold. Without the tag wait, the bursts served
there in the meantime went uncharged, so the port's leftover went to whichever requester happened
to be queued, and at 4:2:1 with sequential pages this moved the shares by up to 10% in a
10,000-cycle window. Bursts without credit are charged down to the ledger's own bound, not to one
quantum, because pe1's quantum of 16 beats (weight 1 at the reset ``QUANTUM``) let it keep about a
fifth of its beats uncharged after refresh-like stalls.

The last choice follows the credits because a burst served without credit puts its requester in
debt, and the same debt is a larger part of a small quantum. The ledger compares every credit plus
quantum with the others in each cycle and registers the order, so the ports use the order of the
previous cycle. With these bursts taken in turn, pe1's credit fell from 16 to -32 beats across one
window of share_design (seed 9 from a random initial state), three of its 16-beat quanta, and pe1
received 5.25% more than its share, 144 of its 1,008 beats by this choice and none by it for the
host. Taken by credit, they go mostly to the requester that the next refill leaves furthest ahead,
which in saturation is the one with the larger quantum.

The reorder slots join the tags in the rule for the same reason. A read keeps its slot until its
data has gone to the requester in AXI ID order, so with reads reordered across IDs a saturating
requester often waits for slots while tags are free. Without the slot wait, the bursts served in
the meantime again went uncharged, and the top-level test share_design missed 5% in 13 of 16 runs
of seeds 1 to 16, run by hand.

A charge reaches the ledger two cycles after the offer. It is registered at the port and summed
over the four ports into the credit register in the next cycle. Bursts offered on credit on
several ports within those two cycles are all charged in full, which can take a credit at most
4 * 17 = 68 beats below zero. A credit therefore stays between ``-max(Q, 68)`` and ``Q``. A
change of the quantum brings it back into those bounds in the first cycle that uses the new
quantum, and the next round end refills by the new quantum. The ledger holds 17-bit credits, which
cover -65,025 to 65,025 beats, and assertions check the width and that the bounds hold without
clamping while the quantum stays unchanged.

Because the four ports share the ledger, a requester's share is kept over all ports together, so
the error of a window stays near one burst in total and not one burst per port (finding R10 of
"Design review").

The shares follow the weights alone. ``QUANTUM`` sets how many beats a round moves, which is the
sum of the three quanta in saturation, and so how long a port stays with one requester and how
long a head may wait before it is aged. Within a window, a requester receives its quantum per round
plus its credit at the start less its credit at the end, less what round ends take from a positive
credit. A window therefore keeps the shares to within 5% when it holds about 60 rounds or more and
no requester's credit moves by three of its quanta or more across it. With circuits on every port
and weights 4:2:1, 60 rounds take a 10,000-cycle window up to a ``QUANTUM`` of 16, and a window of
``QUANTUM`` * 625 cycles above it. At weights 4:2:1 a 10,000-cycle window keeps each share within
5% up to a ``QUANTUM`` of 16.

.. _scheduler measured results:

Measured results
~~~~~~~~~~~~~~~~

The unit test of the schedulers (``dv/unit/crn_xbar_sched``, run by ``make test`` with seed 1, seed
2 from a random initial state, and seed 3 with ``CrnCfgReduced``) drives the four schedulers and
the ledger with models of the queues, the memory bridges and the calendars. A requester burst is
16 beats, or in the weights and stop cases with probability one in four a random length of 1 to
16. A circuit at 96 Gb/s receives 5 beats every 12 cycles. The worst window is the largest over
the three runs. The share error is (measured share - w / sum of w) / (w / sum of w), for
the data beats granted to each requester in each 10,000-cycle window. The target is within 5%
(Careen-SW requirements, measured targets).

==================================  ============================================================  ============
Case                                Traffic                                                       Worst window
==================================  ============================================================  ============
weights                             host, pe0 and pe1 saturate all four ports at 4:2:1, no        0.32%
                                    circuits, 3 windows
weights, circuits                   the same with two 96 Gb/s circuits of 27 slots on every       1.66%
                                    port, 4 windows
weights, circuits, refresh          the same with ``grant_ready_i`` low for 100 cycles every      2.60%
                                    3,600 cycles, 900 cycles apart from port to port
weights, circuits, refresh          the same with the stalls on all ports at once                 2.84%
together
quantum 4                           the circuits case at ``QUANTUM`` 4, 3 windows                 1.26%
quantum 0                           the circuits case at ``QUANTUM`` 0, which acts as 16,         2.37%
                                    3 windows
quantum 64                          the circuits case at ``QUANTUM`` 64, 3 windows of 40,000      1.08%
                                    cycles
quantum 255                         the circuits case at ``QUANTUM`` 255, 2 windows of 160,000    1.35%
                                    cycles
quantum 3                           the circuits case at ``QUANTUM`` 3, 3 windows                 1.25%
quantum 1                           the circuits case at ``QUANTUM`` 1, 3 windows                 1.44%
quantum 2, weights 1:1:2            the circuits case at weights 1:1:2 and ``QUANTUM`` 2,         0.98%
                                    3 windows
stop                                the circuits case, then pe0 stops, 3 windows of host and      1.81%
                                    pe1 at 4:1
debt                                two full circuits on every port, host saturates port 0,       3.85%
                                    pe1 alone saturates port 1 for 450,000 cycles (1 ms), then
                                    pe1 also reads port 0, 4 windows of pe1 at one fifth of
                                    port 0's leftover bandwidth
tags                                the circuits case with each requester held to 32, 21 and 11   1.45%
                                    tags, its next burst going to the next port when a tag
                                    returns 40 to 120 cycles after its grant, and ``held_i``
                                    high, 4 windows
tags, refresh                       the same with the stalls on all ports at once                 3.34%
==================================  ============================================================  ============

Two further cases check circuits after long stalls and no shares. In stall turns, two circuits at
96 Gb/s on every port and no requesters meet eight stalls of every port, 9,029 cycles apart, so
that each falls 29 cycles later in a segment than the one before. Each stall lasts as long as a
stream at 96 Gb/s takes to fill the segment buffer up to 12 beats, 585 cycles (1.3 us) with
``CrnCfgFull`` and 278 with ``CrnCfgReduced``. In stall turns with requesters, the host and both
engines also saturate every port at 4:2:1, and the stalls leave 68 beats, 451 cycles (1 us) with
``CrnCfgFull`` and 144 with ``CrnCfgReduced``. The bridge model of these cases shows a burst as
soon as a beat is in and none in the three cycles after a grant, as the bridge does. Every
circuit backlog must stay within the segment buffer, and some port must have held a context back.
In stall turns with sparse bursts, the case with requesters is run again with stalls that leave
half the segment buffer and a bridge model that also shows no burst in 30% of cycles at random, as
a context of a stream with several rings does. There some requester burst must have been offered
while a context settled. Its backlogs are held to the test's general limit of 256 beats and not
to the segment buffer, because the missed cycles are the model's and not the scheduler's.

In stall turns with shared streams, the sparse case is run again with context 0 of ports 0 and 1
on one stream and both contexts of port 2 on another. Context 1 of ports 0 and 1 and both contexts
of port 3 keep a stream of their own, and only the shared contexts miss cycles. The test computes
the flag of a stream with another valid context from the contexts it drove in the cycle before,
and its model of the rule lets no such context settle, so the checks above fail when a shared
context holds back the other context or the requesters, or idles the port. Some burst must also
have been offered while a shared context would have settled as a single-ring context, and some
single-ring context beside a shared one must have held work back. Its backlogs are held to the
general limit of 256 beats too. A copy of the scheduler without the shared term, run by hand with
seed 1, idled ports 1 and 2 while only a shared context would have settled, and offered requester
bursts on ports 0 to 2 while a circuit was eligible.

==========================  =========================  ==========================
Case                        Backlog peak, seeds 1, 2   Backlog peak, seed 3
==========================  =========================  ==========================
stall turns                 252 of 256 beats           124 of 128 beats
stall turns, requesters     200 of 256 beats           74 of 128 beats
stall turns, sparse bursts  174 beats                  127 beats
stall turns, shared         182 beats                  97 beats
==========================  =========================  ==========================

The scheduler without the wait for a circuit, run by hand with the same test at seed 1, offered
the other circuit while the larger backlog formed its next burst after nearly every stall. With
the requesters and 585-cycle stalls, run by hand at seed 1, the peak was 257 beats. A requester
burst offered just before a stall is held through it and goes first after it, which a circuit
can wait out only with more than 12 beats of the buffer left.

The quantum cases also count the round ends of each window. The beats moved per round must be
within 10% of the sum of the three quanta, computed in the test from the weights and
``QUANTUM`` (from 7 to 1,785 beats), and were within 1.3%. In every cycle the test also
compares the quantum of each requester in the ledger with weight times ``QUANTUM`` as set three
cycles earlier, and the random phases draw ``QUANTUM`` from 0, 16, 1 to 64 and 1 to 255. A copy
of the ledger with the fixed 16 beats per unit of weight, run by hand with the same test, failed
the round check at ``QUANTUM`` 4, 64 and 255. At ``QUANTUM`` 64 a 10,000-cycle window missed 5%
(pe1 at -6.66%, seed 1, run by hand), which is why that case uses longer windows. Before heads
aged in steps, when they aged one step per round at any quantum, pe1 got 8% to 14% more than its
share at ``QUANTUM`` 3, about 48% more at 2 and about twice its share at 1 (seed 1, run by hand).

The tags cases model the closed loop of the top level, where every tag is held and each
requester always waits for one. With ``held_i`` tied low, as before the tag wait joined the
charge rule, the same cases missed by up to 11.4% (run by hand, seed 1).

In the stop case the data beats granted to the host and to pe1 over three windows after pe0 stops
must each be no more than 2% below those of three windows before, so a gain from pe0's freed share
passes, and the host's part of the two must move by less than 2%. The host and pe1 each gained
about 40% as pe0's share fell free, and the
host's part of the two moved from 0.8003 to 0.7995 (seed 1). In the debt case pe1 receives about
21 bursts per window on port 0, so one burst is 4.8% of its share. A copy of the scheduler that
charged every burst, run by hand, gave pe1 under 2% of port 0's leftover bandwidth in that case.

The test also checks, in every cycle, that no burst is offered early or withdrawn, that a port
idles with work waiting only while a context settles, that it then offers neither the other
circuit nor, unless the rule lets them go, a requester burst, that
circuits go first and only with the credit of a bucket reference model, that the backlog rule and
the alternation between two eligible circuits hold,
that every grant pops the head it names, and that an aged head is served first, with the age
steps of a model of the rule above. Beside
the schedulers it runs ``crn_xbar`` with its queue under random requester bursts, circuit bursts
and ready on both sides, and checks that every burst is granted once on its port, in queue order
per requester, with its write data on ``wb`` in grant order. There the streams of both contexts
of every port are drawn anew every 500 cycles, the second context valid half the time and without
bursts, and in every cycle each scheduler in the crossbar must see the shared flag that the test
computes from the contexts of the cycle before. Copies of the crossbar with the stream compare
inverted and with the flag taken before its register, run by hand with seed 1, failed that check
in the first two cycles after reset. Circuit
backlogs stayed at or below 70 beats. The longest wait of a head was about 3,500 cycles at
``QUANTUM`` 16 and below, 4,242 cycles at ``QUANTUM`` 64 and 8,409 cycles at ``QUANTUM`` 255. A sweep of seeds 4 to 23 with the
simulator, run by hand and not part of ``make test``, passed every check, with a worst window of
4.47% (weights, circuits, refresh together, seed 10) and 4.37% (tags, refresh, seed 16). The same
sweep of the design and test from before ``QUANTUM`` was read gave 3.85% (debt) and 3.82%
(weights, circuits, refresh together, seed 10). The two designs differ at the reset ``QUANTUM``
only in the first three cycles after reset, where every quantum is 16 beats, so the runs part
there and the difference is one of the sample. A
sweep of 100 seeds under Verilator was run before the tag wait joined the charge rule and has not
been repeated.

The top-level test share_design (``make test``, seed 3, and seed 9 from a random initial state)
closes the loop through the whole switch. Host, pe0 and pe1 each keep 40 reads of 16 beats queued
over the pages of the four memory ports in turn, with random IDs 0 to 7, under two 96 Gb/s
circuits on every port, at the reset ``WEIGHTS`` and ``QUANTUM``, with a memory latency of 40 to
120 cycles and responses reordered across IDs. It counts the beats of the AR handshakes at the
memory ports in six 10,000-cycle windows, and every window must keep each share within 5%. The
worst window of each requester was:

======  ======  ======  ======
Seed    host    pe0     pe1
======  ======  ======  ======
3       1.56%   2.64%   2.64%
9       1.43%   1.91%   2.64%
======  ======  ======  ======

The unit test of the circuit table (``dv/unit/crn_circuit``, seeds 1 and 2, and seed 3 from a random
initial state) compares the table cycle by cycle with a reference model of the rules above,
including every context field, every calendar slot, the handed entry and every teardown output, in
``CrnCfgFull``, ``CrnCfgReduced`` and a configuration with 40 slots per port, with random commits
of single rings and ring sets, hand-overs, stream busy flags and acknowledge states, fences and
clears of streams, memory ports and engines, resets under traffic and a commit in the first cycle
after reset. Every reject reason must occur in every configuration that can give it. Apart from
the model, the test counts the slots that a context owns in the 64 cycles after it becomes valid
and expects its slot count whenever nothing else on the port changes in that time. Directed
steps hold a stream copied to an engine short of its segment boundary while the engine is fenced,
and check that the engine is quiet and off its calendar at once and that its clear frees the
contexts (finding T2 of "Design review"). They fence the target port of a move that waits for
hand-over, and check that the stream keeps its entry and its circuit on the old port and that the
change is reported with ``RejPortDown`` (findings T7 and M5). For ring sets they check each entry
check in its order, a read budget of exactly 54 slots accepted and 55 rejected in ``CrnCfgFull``,
a ring on a fenced port and on a port in its clear, the per-port checks in port order, a removed
ring taken over while it retires and counted once, a takeover dropped by a cancel, a re-base and
an added ring cancelled at the fence of their port, a ring set that keeps its other rings when one
is lost, and a stream stopped when its last ring is lost.

The test was checked against the faults below. These are deliberate test bugs, each applied by
hand to a copy of the table and run with seed 1, and every run failed with the first error shown.

=====================================================  ==========================================
Fault                                                  Seen
=====================================================  ==========================================
a cancelled change reported with ``RejBusy``           reason differs
a takeover in the cycle of the retirement frees the    context differs
context
a read budget of exactly ``port_max_slots`` refused    reason differs
the ring just lost kept in the handed entry            next entry differs
every lost ring stops a ring set                       teardown stop differs
a taken-over context retires                           context differs
no ``RejPortDown`` at admission                        reason differs
the per-port checks in descending port order           reason differs
``ring_ack_o`` taken from context 0 of the port        acknowledge state differs
the old calendar shown until a build completes         calendar valid differs
=====================================================  ==========================================
