Careen-SW formal proofs
=======================

Three properties of the requirements' verification and sign-off section are proved with
SymbiYosys at small sizes: credit conservation on the acquisition link, preemption reassembly of
bulk beats, and the service bound of the round-robin arbiter. A fourth proof shows that a
statistics counter neither loses nor counts twice an event across its snapshots and clears. Each proof is a small harness in
``formal/<name>/`` that instantiates one unit, constrains its inputs with ``assume`` and checks
the property with immediate assertions, because the formal front end takes no implication or
sequence operators. The same property is written as concurrent SVA, in the unit or in the harness
outside ``FORMAL``, for simulation.

``make formal`` runs every ``formal/*/*.sby`` file and every task in it, prints one line per proof
with its result, mode, engine, depth and run time, and fails when any proof fails, errors or ends
undecided. The build folder is ``$(BUILD_DIR)/formal``.

Every harness holds reset low in the first cycle only and keeps the link idle during it. The
harness registers that stand for a solver's choice (the tracked beat's tag, the watched requester,
the receive entries of an engine or a module) are registers without reset that hold their free
initial value.

The two harnesses of ``crn_acq_in_link`` hold the port's fence and clear low and never take a
containment barrier, so they prove credit conservation and reassembly outside containment only.
The clear resets the credits that the module holds, so conservation across a containment is not a
property of the link alone. The fenced link is checked in simulation by its assertions and the
unit and top-level containment tests.

Proofs
------

======================  =====================  ==================  ==============  =========
Proof                   Unit                   Size                Mode, engine    Depth
======================  =====================  ==================  ==============  =========
acq_in_credit           ``crn_acq_in_link``    ``CrnCfgReduced``   prove, abc pdr  unbounded
acq_in_reassembly       ``crn_acq_in_link``    ``CrnCfgReduced``   prove, smtbmc   unbounded
ctl_net_arb_count3      ``crn_ctl_net_arb``    3 requesters        prove, abc pdr  unbounded
ctl_net_arb_count4      ``crn_ctl_net_arb``    4 requesters        prove, abc pdr  unbounded
ctl_net_arb_count5      ``crn_ctl_net_arb``    5 requesters        prove, abc pdr  unbounded
ctl_net_arb_count8      ``crn_ctl_net_arb``    8 requesters        prove, abc pdr  unbounded
ctl_net_arb_count11     ``crn_ctl_net_arb``    11 requesters       prove, abc pdr  unbounded
ctl_net_credit          ``crn_ctl_net``        ``CrnCfgFull``      prove, smtbmc   unbounded
stats_counter_wrap      ``crn_stats_counter``  5 bits, wrapping    prove, abc pdr  unbounded
stats_counter_saturate  ``crn_stats_counter``  5 bits, saturating  prove, abc pdr  unbounded
xbar_pe_credit          ``crn_xbar_pe``        ``CrnCfgFull``      prove, smtbmc   unbounded
======================  =====================  ==================  ==============  =========

``CrnCfgReduced`` gives 8 bulk credits, 2 barrier credits and 2 credits for each event class.
The smtbmc proofs are k-inductions of depth 2 with the bitwuzla solver.
The arbiter is used with 3, 4, 8 and 11 requesters in ``crn_ctl_net`` at full size, and each of
these counts is proved.

The counter harness adds up the increments offered to the counter, cycle by cycle, in its own
count of the period, which a clear restarts with the increment of the clear's cycle. After every
capture the copy must equal that count of the cycles before the capture, modulo 2^5 for the
wrapping counter and limited to 31 for the saturating one. Snapshots and clears come in any cycle
and increments of 0 to 3 in every cycle. The full-size counters differ only in width.

Results
-------

The results are those of one ``make formal`` run, on a machine that ran other jobs at the same
time (load average about 67 on 8 cores), so the times are longer than on an idle core. The whole
run took about 130 s.

======================  ======  ========
Proof                   Result  Run time
======================  ======  ========
acq_in_credit           PASS    21 s
acq_in_reassembly       PASS    68 s
ctl_net_arb_count3      PASS    1 s
ctl_net_arb_count4      PASS    2 s
ctl_net_arb_count5      PASS    1 s
ctl_net_arb_count8      PASS    2 s
ctl_net_arb_count11     PASS    2 s
ctl_net_credit          PASS    24 s
stats_counter_wrap      PASS    2 s
stats_counter_saturate  PASS    2 s
xbar_pe_credit          PASS    3 s
======================  ======  ========

Each proof was also run against a copy of its unit with one planted fault, and each failed: a bulk
credit of a malformed flit not returned (credit proof), a last beat dropped when its low data bit
is set (reassembly proof, at cycle 7), and a round-robin mask that clears only the winner's own
bit (arbiter proofs at 3, 4 and 5 requesters). The counter proofs failed on a copy that captured
the count without the increment of the capture's cycle and on one that carried that increment
into the new period after a clear, and the saturating proof on a copy that wrapped. These are
deliberate test faults, applied to copies and never to the design.

Deliberate test faults
----------------------

The faults below are deliberate test bugs. ``formal/planted.sh BUILD_DIR`` applies each one to a
copy of the RTL under ``BUILD_DIR/formal/planted``, never to the design, and checks the proof's
property on the copy as a bounded run of 20 cycles. The run leaves out the invariants that make
the property inductive (harness parameter ``Strengthen`` cleared), so a failure is a trace from
reset that breaks the property itself. The script fails unless every copy fails. It is not part
of ``make formal``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Old text
     - New text
     - Proof
     - Result
   * - ``crn_acq_in_link``
     - ``assign in_bulk = in_valid_q && !in_side_q.ctl;``
     - ``assign in_bulk = in_valid_q;``
     - acq_in_reassembly
     - fails at step 5, ``tracked_beat_in_place`` and ``no_beat_from_nowhere``
   * - ``crn_acq_in_link``
     - ``assign bulk_push   = bulk_used && !bulk_bad;``
     - ``assign bulk_push   = bulk_used && !bulk_bad && !(in_side_q.last && in_data_q[0]);``
     - acq_in_reassembly
     - fails at step 7, ``tracked_beat_in_place``
   * - ``crn_xbar_pe``
     - ``assign abort_flit = pkt_active_q && pkt_abort_q && (pkt_sent_q != '0) && bulk_open;``
     - ``assign abort_flit = pkt_active_q && pkt_abort_q && (pkt_sent_q != '0) && run && !send_ctl;``
     - xbar_pe_credit
     - fails at step 6, ``flit_has_entry`` and ``credits_conserved``
   * - ``crn_ctl_net``
     - ``end else if (!acq_ctl_credit_i[a] && link_send[a]) begin``
     - ``end else if (link_send[a]) begin``
     - ctl_net_credit
     - fails at step 4, ``credits_conserved``

The first fault takes a control flit into the bulk lane, the second drops a last beat whose low
data bit is set, the third sends an abort flit without a bulk credit, and the fourth loses a
credit pulse that arrives in the cycle of a message word.

Credit conservation
-------------------

For each credited class of the acquisition link (bulk, barrier and the three event classes) the
harness counts the credits that the module holds from the ports alone: every credit pulse adds
one and every flit of the class sent subtracts one. The module is assumed to send only on a held
credit. Flits are otherwise free: any data, sideband and class, malformed ones included, at any
cycle. The switch side is free within its own rules, so a pace grant only answers a pace request
and a barrier leaves only when due.

At every cycle the held credits, plus a flit of the class in the input register, plus the entries
in the class's FIFO, plus the credits owed but not yet returned, must equal the class's credit
count. The owed credits of a paced class are the reset advertisement not yet sent, the owed count
and a grant in flight. The FIFO counts and owed counts are read from inside the receiver. The unit
carries the same sums, over its own held counters, as the concurrent assertions
``bulk_credits_conserved``, ``barrier_credits_conserved`` and ``event_credits_conserved``. The
harness's own form, over the credits seen at the ports, is the concurrent assertion
``credits_conserved`` in the harness.

Left out: the response class, which carries no link credit, and a reset after the first cycle.

Credit conservation on the processing link
------------------------------------------

The harness of ``crn_xbar_pe`` at full size (eight streams, two circuit contexts) models the
engine. For each lane, bulk and control, the engine has a number of receive entries chosen by the
solver, from 0 to the 16 that the specification allows, held in a register without reset. The
engine owes the credit of every entry from reset, returns a credit pulse in any cycle in which it
owes one, and frees a held entry in any cycle. Every flit on the link takes an entry of its lane,
the abort flit included. The other inputs (circuit contexts, calendar slots, the readers' packets,
beats and aborts, gap events and network messages) are free in every cycle.

At every cycle the switch's credits of the lane, plus a flit of the lane on the link, plus the
entries that the engine holds, plus the credits that it owes, must equal its entries
(``credits_conserved``). A flit may arrive only while the engine has an entry whose credit it
has returned and that no earlier flit has taken (``flit_has_entry``). A flit sent without a
credit, or a pulse counted twice or not at all, breaks one of the two. The switch's credits are
read from inside the unit and everything else at its ports. Each count staying within the
engine's entries (``counts_bounded``) makes the sum inductive.

Left out: the fence and the clear, held low. While fenced the link counts no credit pulse, and
the clear sets its credits to 0 while the engine is reset and advertises again, so the sum is
not a property of the link alone across a containment. A pulse above 16 credits, which breaks the
engine's rule, is not offered.

Credit conservation on the control links
----------------------------------------

The harness of ``crn_ctl_net`` at full size checks all eight outbound control links to the
acquisition modules. Each link has one credited lane, the message lane, and trigger words use no
credit, as the Delivery part of the specification's control network section gives. Each module has a
number of receive entries chosen by the solver, from 0 to the 255 that the switch's count holds,
owes their credits from reset, returns a credit pulse in any cycle in which it owes one and frees a
held entry in any cycle. A message word takes an entry, a trigger word does not. The other inputs
are free in every cycle: messages of the three virtual queue sources to any node, the acquisition
ports' responses, events and pace requests, the readies of the engines and the host, triggers and
the bucket settings.

On every link, at every cycle, the switch's credits, plus a message word on the link, plus the
entries that the module holds, plus the credits that it owes, must equal its entries
(``credits_conserved``), and a message word may arrive only while the module has an entry whose
credit it has returned and that no earlier word has taken (``word_has_entry``). The switch's
credits are read from inside the unit. Each count staying within the module's entries
(``counts_bounded``) makes the sum inductive. The eight links share the trigger pipeline and the
virtual queues' sources, so they are proved together rather than as one link.

Left out: the fences and clears of the acquisition ports and the engines' fences, held low. The
clear sets the link's credits to 0 while the module is reset and advertises again, so the sum is not
a property of the network alone across a containment. The credits that crn_acq_in returns to the
modules, paced by the token buckets, are proved by acq_in_credit.

Preemption reassembly
---------------------

The module sends well-formed bulk packets (class 0, first and last in step, at most 64 beats) on its
bulk credits, and control flits of any class, well-formed or not, between any two beats. One bulk
beat is tracked, the one sent in the first cycle in which the solver raises the harness input
``pick_i``, so any beat of a stream of any length can be the tracked one. Its tag is chosen by the
solver, and no other bulk beat carries the same tag. The tag is the whole beat, its 512 data bits,
its mark and its trigger identifier. The harness counts the beats in the link from the ports and
notes, when the tracked beat is sent, how many of them are ahead of it. Each time a beat leaves the
receiver, it must carry the tag exactly when no beat is left ahead of the tracked one, and no beat
may leave an empty link. A lost, duplicated or reordered beat breaks one of the two. The concurrent
assertions ``tracked_beat_in_place`` and ``no_beat_from_nowhere`` in the harness state the same.

The property alone is not inductive, so the harness also asserts the state of the link that every
trace from reset keeps, and the induction step assumes it in the cycles before:

- the receiver holds the module's bulk credits plus one for a bulk beat in its input register,
  and its held credits, owed credits and stored beats add up to the 8 bulk credits,
- the data and sideband FIFOs have the same count and pointers, and each write pointer is the read
  pointer plus the count,
- the module's packet state is the receiver's, advanced by a bulk beat in the input register,
  and that beat is well framed against the receiver's state,
- the beats in the link are the stored beats plus a beat in the input register, and a tracked beat
  not yet delivered is one of them,
- each stored beat, and a bulk beat in the input register, carries the tag exactly when it is the
  tracked beat, found by its distance from the read pointer.

These are read from inside ``crn_acq_in_link`` and its two bulk FIFOs. The concurrent assertion
``link_state_inductive`` in the harness states them for simulation. With these invariants the
proof is unbounded. With yices as the solver the induction step had not finished after ten
minutes, and abc pdr on an earlier form of the invariants had not converged after twelve, so the
solver is bitwuzla. The
bulk path has 8 credits in ``CrnCfgReduced`` as in ``CrnCfgFull``, so it is proved at full size.

Left out: the fence and clear (see above), and a reset after the first cycle.

Round-robin service bound
-------------------------

A requester chosen by the solver raises its request and keeps it up until it is served. Every
other request and the take input are free. The harness counts the grants that go to others while
the watched request waits. The watched requester must be served within ``Count`` grants, so at
most ``Count - 1`` grants go to others while it waits. The concurrent assertion
``served_within_count`` in the harness states the same.

Left out: the tag grant of ``crn_tracker_grant``, whose order also depends on held counts and
weights.

Statistics counters
-------------------

The harness of ``crn_stats_counter`` is described under `Proofs`_. Its assertion
``capture_exact`` is the concurrent form. In simulation the same rule is checked for all 203
counters at full width by the unit test of ``crn_regs``, whose reference counts the events of the
statistics specification cycle by cycle and compares every captured value it reads.

Left out: the 32-bit and 16-bit widths, which only move the top, and the taps that feed the
counters.

Simulation of the harness assertions
------------------------------------

The concurrent assertions in the harnesses are written for simulation, but no testbench drives a
harness yet, so they have not run in the simulator. The unit's own conservation assertions run in
the unit tests of ``crn_acq_in``.

The sums of the processing link and the control links are also asserted in the unit testbenches,
over their engine and module models: ``bulk_credits_conserved`` and ``ctl_credits_conserved`` in
that of ``crn_xbar_pe``, and ``link_credits_conserved`` in that of ``crn_ctl_net``. They run with
every seed of those tests. The processing link's sums are not checked from a fence until its
clear, because a credit pulse that meets the fence is not counted.
