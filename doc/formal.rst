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
harness registers that stand for a solver's choice (the tracked beat, the watched requester) are
registers without reset that hold their free initial value.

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
acq_in_reassembly       ``crn_acq_in_link``    ``CrnCfgReduced``   bmc, abc bmc3   20 cycles
ctl_net_arb_count3      ``crn_ctl_net_arb``    3 requesters        prove, abc pdr  unbounded
ctl_net_arb_count4      ``crn_ctl_net_arb``    4 requesters        prove, abc pdr  unbounded
ctl_net_arb_count5      ``crn_ctl_net_arb``    5 requesters        prove, abc pdr  unbounded
ctl_net_arb_count8      ``crn_ctl_net_arb``    8 requesters        prove, abc pdr  unbounded
ctl_net_arb_count11     ``crn_ctl_net_arb``    11 requesters       prove, abc pdr  unbounded
stats_counter_wrap      ``crn_stats_counter``  5 bits, wrapping    prove, abc pdr  unbounded
stats_counter_saturate  ``crn_stats_counter``  5 bits, saturating  prove, abc pdr  unbounded
======================  =====================  ==================  ==============  =========

``CrnCfgReduced`` gives 8 bulk credits, 2 barrier credits and 2 credits for each event class.
The arbiter is used with 3, 4, 8 and 11 requesters in ``crn_ctl_net`` at full size, and each of
these counts is proved.

The counter harness adds up the increments offered to the counter, cycle by cycle, in its own
count of the period, which a clear restarts with the increment of the clear's cycle. After every
capture the copy must equal that count of the cycles before the capture, modulo 2^5 for the
wrapping counter and limited to 31 for the saturating one. Snapshots and clears come in any cycle
and increments of 0 to 3 in every cycle. The full-size counters differ only in width.

Results
-------

The results are those of one ``make formal`` run.

======================  ======  ========
Proof                   Result  Run time
======================  ======  ========
acq_in_credit           PASS    10 s
acq_in_reassembly       PASS    177 s
ctl_net_arb_count3      PASS    1 s
ctl_net_arb_count4      PASS    1 s
ctl_net_arb_count5      PASS    1 s
ctl_net_arb_count8      PASS    0 s
ctl_net_arb_count11     PASS    1 s
stats_counter_wrap      PASS    1 s
stats_counter_saturate  PASS    1 s
======================  ======  ========

Each proof was also run against a copy of its unit with one planted fault, and each failed: a bulk
credit of a malformed flit not returned (credit proof), a last beat dropped when its low data bit
is set (reassembly proof, at cycle 7), and a round-robin mask that clears only the winner's own
bit (arbiter proofs at 3, 4 and 5 requesters). The counter proofs failed on a copy that captured
the count without the increment of the capture's cycle and on one that carried that increment
into the new period after a clear, and the saturating proof on a copy that wrapped. These are
deliberate test faults, applied to copies and never to the design.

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

Preemption reassembly
---------------------

The module sends well-formed bulk packets (class 0, first and last in step, at most 64 beats) on
its bulk credits, and control flits of any class, well-formed or not, between any two beats. One
bulk beat is tracked: its number and its tag are chosen by the solver, and no other bulk beat
carries the same tag. The tag is the mark, the trigger identifier and the low 8 data bits. Each
time a beat leaves the receiver, it must carry the tag exactly when it is the tracked beat's turn,
and no more beats can leave than were sent. A lost, duplicated or reordered beat breaks one of the
two. The concurrent assertions ``tracked_beat_in_place`` and ``no_beat_from_nowhere`` in the
harness state the same.

This proof is bounded. An induction proof with abc pdr had not converged after three and a half
minutes with the whole beat as the tag, nor after five minutes with the 8-bit tag, so the check is a bounded model check to a depth of 20
cycles. It covers every trace of up to 20 cycles from reset, which reaches tracked beats up to
about the seventeenth. Each further cycle roughly doubles the run time. The 64-beat packet limit is not reached at that depth, though the pointers of the 8-entry bulk
FIFO wrap twice. The other 504 data bits are not compared, although they take the same path
through the FIFO.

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
