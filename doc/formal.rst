Careen-SW formal proofs
=======================

The properties of the requirements' verification and sign-off section that simulation misses
most easily are proved with SymbiYosys at small sizes: credit conservation on the acquisition
link, the processing link and the acquisition control links, in normal operation and across a
containment of the port, preemption reassembly of bulk beats, the service bound of the
round-robin arbiter, flush ordering, also of a stream written to two rings, the reads and frees of
the segment buffer with two rings, exclusive ownership of memory tags, and the read order of one
AXI ID in the reorder buffer. Same-ID write ordering is checked to a
bounded depth. A further proof shows that a statistics counter neither loses nor counts twice an
event across its snapshots and clears. Each proof is a small harness in ``formal/<name>/`` that
instantiates one unit, constrains its inputs with ``assume`` and checks the property with
immediate assertions, because the formal front end takes no implication or sequence operators.
The same property is written as concurrent SVA, in the unit or in the harness outside
``FORMAL``, for simulation. Models that several harnesses share, with their assertions, are
placed in ``formal/common``.

``make formal`` runs every ``formal/*/*.sby`` file and every task in it, prints one line per proof
with its result, mode, engine, depth and run time, and fails when any proof fails, errors or ends
undecided. The build folder is ``$(BUILD_DIR)/formal``.

Every harness holds reset low in the first cycle only and keeps the link idle during it. The
harness registers that stand for a solver's choice (the tracked beat's tag, the watched requester,
the receive entries of an engine or a module) are registers without reset that hold their free
initial value.

The credit and reassembly harnesses of ``crn_acq_in_link``, and the credit harnesses of
``crn_xbar_pe`` and ``crn_ctl_net``, hold the port's fence and clear low. Three further harnesses
take the fence and the clear through the containment sequence and reset the module or engine with
the clear, so that conservation is proved across a containment as well (see
`Credit conservation across a containment`_). Reassembly across a containment is checked in
simulation only, by the link's assertions and the unit and top-level containment tests.

Proofs
------

======================  =====================  ==================  ==============  =========
Proof                   Unit                   Size                Mode, engine    Depth
======================  =====================  ==================  ==============  =========
acq_in_contain_bulk     ``crn_acq_in_link``    ``CrnCfgReduced``   prove, abc pdr  unbounded
acq_in_contain_barrier  ``crn_acq_in_link``    ``CrnCfgReduced``   prove, abc pdr  unbounded
acq_in_contain_events   ``crn_acq_in_link``    ``CrnCfgReduced``   prove, abc pdr  unbounded
acq_in_credit           ``crn_acq_in_link``    ``CrnCfgReduced``   prove, abc pdr  unbounded
acq_in_reassembly       ``crn_acq_in_link``    ``CrnCfgReduced``   prove, smtbmc   unbounded
ctl_net_arb_count3      ``crn_ctl_net_arb``    3 requesters        prove, abc pdr  unbounded
ctl_net_arb_count4      ``crn_ctl_net_arb``    4 requesters        prove, abc pdr  unbounded
ctl_net_arb_count5      ``crn_ctl_net_arb``    5 requesters        prove, abc pdr  unbounded
ctl_net_arb_count8      ``crn_ctl_net_arb``    8 requesters        prove, abc pdr  unbounded
ctl_net_arb_count11     ``crn_ctl_net_arb``    11 requesters       prove, abc pdr  unbounded
ctl_net_contain         ``crn_ctl_net``        ``CrnCfgFull``      prove, smtbmc   unbounded
ctl_net_credit          ``crn_ctl_net``        ``CrnCfgFull``      prove, smtbmc   unbounded
stats_counter_wrap      ``crn_stats_counter``  5 bits, wrapping    prove, abc pdr  unbounded
stats_counter_saturate  ``crn_stats_counter``  5 bits, saturating  prove, abc pdr  unbounded
xbar_pe_contain         ``crn_xbar_pe``        ``CrnCfgFull``      prove, smtbmc   unbounded
xbar_pe_credit          ``crn_xbar_pe``        ``CrnCfgFull``      prove, smtbmc   unbounded
======================  =====================  ==================  ==============  =========

``CrnCfgReduced`` gives 8 bulk credits, 2 barrier credits and 2 credits for each event class.
The three tasks of ``acq_in_contain`` check the bulk lane, the barrier class and the three event
classes, each task on the whole link.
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

The results are those of the ``make formal`` run of one ``.ci/run`` on a clean clone of the
committed text, in which all 26 proofs passed, on a machine that ran layout and synthesis jobs at
the same time, so the times are longer than on an idle core. The run times add up to 762 s.

======================  ======  ========
Proof                   Result  Run time
======================  ======  ========
acq_in_contain_bulk     PASS    81 s
acq_in_contain_barrier  PASS    17 s
acq_in_contain_events   PASS    48 s
acq_in_credit           PASS    15 s
acq_in_reassembly       PASS    60 s
acq_in_segbuf_beats8    PASS    75 s
acq_in_segbuf_beats16   PASS    174 s
ctl_net_arb_count3      PASS    1 s
ctl_net_arb_count4      PASS    1 s
ctl_net_arb_count5      PASS    1 s
ctl_net_arb_count8      PASS    1 s
ctl_net_arb_count11     PASS    2 s
ctl_net_contain         PASS    101 s
ctl_net_credit          PASS    11 s
order_flush_streams1    PASS    9 s
order_flush_streams2    PASS    23 s
order_flush_rings2      PASS    23 s
order_flush_changes2    PASS    35 s
req_br_rob              PASS    24 s
req_br_wcmd             PASS    18 s
stats_counter_wrap      PASS    1 s
stats_counter_saturate  PASS    1 s
tracker_tags_reqs2      PASS    13 s
tracker_tags_reqs3      PASS    20 s
xbar_pe_contain         PASS    4 s
xbar_pe_credit          PASS    3 s
======================  ======  ========

Each proof was also run against a copy of its unit with one planted fault, and each failed: a bulk
credit of a malformed flit not returned (credit proof), a last beat dropped when its low data bit
is set (reassembly proof, at cycle 7), and a round-robin mask that clears only the winner's own
bit (arbiter proofs at 3, 4 and 5 requesters). The counter proofs failed on a copy that captured
the count without the increment of the capture's cycle and on one that carried that increment
into the new period after a clear, and the saturating proof on a copy that wrapped. These are
deliberate test faults, applied to copies and never to the design. The faults of the containment
proofs are given in the table below.

Deliberate test faults
----------------------

The faults below are deliberate test bugs. ``formal/planted.sh BUILD_DIR`` applies each one to a
copy of the RTL under ``BUILD_DIR/formal/planted``, never to the design, and checks the proof's
property on the copy as a bounded run of 20 cycles. The run leaves out the invariants that make
the property inductive (harness parameter ``Strengthen`` cleared), so a failure is a trace from
reset that breaks the property itself. A proof run with abc pdr is checked with abc bmc3, and for a
proof with tasks the script names the task. The script fails unless every copy fails. It is not
part of ``make formal``.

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
     - fails at step 6, ``arrival_has_entry`` and ``credits_conserved``
   * - ``crn_ctl_net``
     - ``end else if (!acq_ctl_credit_i[a] && link_send[a]) begin``
     - ``end else if (link_send[a]) begin``
     - ctl_net_credit
     - fails at step 4, ``credits_conserved``
   * - ``crn_order``
     - ``loss_seq_q[slot] <= slot_pending_q[slot] ? slot_oldest_q[slot] :``
     - ``loss_seq_q[slot] <= 1'b0 ? slot_oldest_q[slot] :``
     - order_flush_rings2
     - fails at step 9, ``rings_lost_write_completes_with_error`` and ``rings_error_by_rule``
   * - ``crn_acq_in_segbuf``
     - ``owing[ring] = (hold_i[ring] || unread_o[ring]) && !gone_q[ring] && !lost_i[ring];``
     - ``owing[ring] = unread_o[ring] && !gone_q[ring] && !lost_i[ring];``
     - acq_in_segbuf_beats8
     - fails at step 10, ``write_after_live_reads``
   * - ``crn_acq_in_segbuf``
     - ``gone_q <= (gone_q | lost_i) & ~take_i;``
     - ``gone_q <= gone_q | lost_i;``
     - acq_in_segbuf_beats8
     - fails at step 5, ``filler_only_when_lost``
   * - ``crn_acq_in_link``
     - ``paced_advert[index] = run_q && !fence_i && (paced_advert_q[index] != '0);``
     - ``paced_advert[index] = run_q && !fence_i && !fence_q && (paced_advert_q[index] != '0);``
     - acq_in_contain_barrier
     - fails at step 4, ``readvertised_in_full``
   * - ``crn_acq_in_link``
     - ``assign bulk_pulse = run_q && !fence_i && (bulk_owed_q != '0);``
     - ``assign bulk_pulse = run_q && (bulk_owed_q != '0);``
     - acq_in_contain_bulk
     - fails at step 3, ``no_credit_while_fenced``
   * - ``crn_acq_in_link``
     - ``bulk_owed_q <= BulkCredits;`` in the clear branch
     - ``bulk_owed_q <= bulk_owed_q + BulkCredits;``
     - acq_in_contain_bulk
     - fails at step 4, ``readvertised_in_full``, ``full_count_after_bring_up``,
       ``owed_only_since_bring_up`` and ``credits_conserved``
   * - ``crn_acq_in_link``
     - ``paced_grant_q <= paced_take | (paced_grant_q & {PacedClasses{fence_i}});``
     - ``paced_grant_q <= paced_take;``
     - acq_in_contain_events
     - fails at step 7, ``credits_conserved``
   * - ``crn_xbar_pe``
     - ``link_credit_i.bulk && run && !((bulk_credit_q == CreditMax) && !send_bulk);``
     - ``link_credit_i.bulk && !((bulk_credit_q == CreditMax) && !send_bulk);``
     - xbar_pe_contain
     - fails at step 3, ``fenced_pulse_not_counted`` and ``credits_conserved``
   * - ``crn_xbar_pe``
     - ``bulk_credit_q <= '0;`` in the clear branch
     - ``bulk_credit_q <= bulk_credit_q;``
     - xbar_pe_contain
     - fails at step 5, ``cleared_to_zero`` and ``credits_conserved``
   * - ``crn_xbar_pe``
     - ``CreditMax = CreditBits'(LinkCredits);``
     - ``CreditMax = CreditBits'(LinkCredits - 1);``
     - xbar_pe_contain
     - fails at step 18, ``credits_conserved``
   * - ``crn_xbar_pe``
     - ``assign link_valid_o = valid_q && !fence_i;``
     - ``assign link_valid_o = valid_q;``
     - xbar_pe_contain
     - fails at step 4, ``arrival_has_entry`` and ``credits_conserved``
   * - ``crn_ctl_net``
     - ``credit_q[a]     <= '0;`` in the clear branch
     - ``credit_q[a]     <= credit_q[a];``
     - ctl_net_contain
     - fails at step 4, ``cleared_to_zero`` and ``credits_conserved``
   * - ``crn_ctl_net``
     - ``if (credit_q[a] != '1) begin``
     - ``if (credit_q[a] < CreditBits'(8)) begin``
     - ctl_net_contain
     - fails at step 11, ``credits_conserved``
   * - ``crn_ctl_net``
     - ``if (acq_ctl_credit_i[a] && !link_send[a]) begin``
     - ``if (acq_ctl_credit_i[a] && !link_send[a] && !fence_i[a]) begin``
     - ctl_net_contain
     - fails at step 3, ``credits_conserved``
   * - ``crn_order``
     - ``complete_error[stream] = lost_q[stream] || (contain_q[stream] != '0);``
     - ``complete_error[stream] = lost_q[stream];``
     - order_flush_changes2
     - fails at step 5, ``contained_barriers_fail_at_once``
   * - ``crn_order``
     - ``if (!loss_merge[stream] && loss_valid_q[slot] &&``
     - ``if (loss_valid_q[slot] &&``
     - order_flush_changes2
     - fails at step 9, ``rings_error_by_rule``
   * - ``crn_order``
     - ``slot_lost_q <= slot_lost;``
     - ``slot_lost_q <= slot_lost | slot_lost_q;``
     - order_flush_changes2
     - fails at step 13, ``rings_error_by_rule``
   * - ``crn_order``
     - ``slot_reached[slot][stream] = (slot_oldest_q[slot] >= head_covered_q[stream]);``
     - ``slot_reached[slot][stream] = (slot_oldest_q[slot] + 1 >= head_covered_q[stream]);``
     - order_flush_changes2
     - fails at step 7, ``rings_complete_after_ring_writes``
   * - ``crn_order``
     - ``issued_ok_q[stream] <= (issued_q[stream] >= head_covered_q[stream]);``
     - ``issued_ok_q[stream] <= 1'b1;``
     - order_flush_changes2
     - fails at step 7, ``rings_lost_write_completes_with_error`` and ``rings_error_by_rule``
   * - ``crn_order``
     - ``entry_q[stream][tail_q[stream]].flush <= barrier_i[stream].flush;``
     - ``entry_q[stream][tail_q[stream]].flush <= barrier_i[stream].flush || (barrier_i[stream].source == BarContain);``
     - order_flush_changes2
     - fails at step 5, ``rings_complete_in_order``
   * - ``crn_order``
     - ``stop_done_o[stream]  <= complete[stream] && !entry_q[stream][eval_q[stream]].flush;``
     - ``stop_done_o[stream]  <= !entry_q[stream][eval_q[stream]].flush;``
     - order_flush_changes2
     - fails at step 3, ``rings_complete_open_barrier``
   * - ``crn_order``
     - ``!arm_i[slot_stream_q[slot]]) begin``
     - ``1'b1) begin``
     - order_flush_changes2
     - fails at step 9, ``rings_error_by_rule``
   * - ``crn_order``
     - ``end else if (loss_take[slot] || (loss_valid_q[slot] && arm_i[loss_stream_q[slot]])) begin``
     - ``end else if (loss_take[slot]) begin``
     - order_flush_changes2
     - fails at step 10, ``rings_error_by_rule``

The first fault takes a control flit into the bulk lane, the second drops a last beat whose low
data bit is set, the third sends an abort flit without a bulk credit, and the fourth loses a
credit pulse that arrives in the cycle of a message word. The fifth marks a lost ring always at
its issue position, even where the ring still waits for an older write. The sixth lets the
writer pass a ring that holds descriptors but has nothing issued, and the seventh keeps the staged
beats of a lost ring. A fault names the task of its proof where the proof has several
(``rings2``, ``beats8``), and only that task is run.

The faults of the containment proofs follow, in the order of the table. The link starts the
advertisement one cycle after the fence falls. It returns the bulk credits of beats taken before
the fence while fenced. The clear keeps the bulk credits owed before the fence on top of the
advertisement. A grant taken as the fence rises loses its credit. The processing link counts
credit pulses while fenced, keeps its bulk credits across the clear, stops counting at 15 credits
and shows the flit decided before the fence in the fence's first cycle, which the specification
drops. The control link keeps its credits across the clear, stops counting at 8 credits, and drops
a credit pulse that arrives while fenced. The last one is not seen outside the switch, because the
clear discards the count, but it breaks the count that the specification gives. The faults that
stop the count early are the ones that break the full count after bring-up. The bounded run ends
at the sum, which fails in the same cycle or earlier, so ``full_count_after_bring_up`` is not seen
failing here. On the control links it failed at step 11 on a copy with the short count from which
``credits_conserved`` was removed, a run by hand, and it fails in simulation (see `Simulation of
the harness assertions`_). With a multi-line old text the table gives the line that changes.

The faults of ``order_flush_changes2`` come last. The first leaves a containment stop without
effect on the barriers ahead of it. The second lets the unit merge the losses of both ports in one
cycle, so the loss of port 1 overwrites the lower mark of port 0. The third keeps a port marked as
lost after its context is freed, so a ring added again there and lost a second time is never
marked. The fourth takes a burst one below the covered count as acknowledged, the fifth ignores
the issued count, the sixth completes a containment stop as a flush, and the seventh raises the
stop output without a completion. The last two keep a loss shown before an arm across it, the
eighth the loss that the unit samples in the arm's cycle and the ninth one that waits in its slot
behind the loss of port 0. The second and third are reached only by the losses of both
rings and by a ring added again, which ``order_flush_rings2`` never has. A bounded run stops at the
first step that fails and names the checks failing there, so the fifth fault is not seen failing
``rings_complete_after_ring_writes``, which it breaks too. On a copy of the harness with that
check alone, a run by hand, it failed that check at step 7.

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

Left out: the response class, which carries no link credit, a reset after the first cycle, and
the fence and clear, held low, which ``acq_in_contain`` adds.

Credit conservation on the processing link
------------------------------------------

The harness of ``crn_xbar_pe`` at full size (eight streams, two circuit contexts) models the engine
with the receiver model ``formal/common/crn_credit_receiver.sv``, which the harnesses of the control
links and both containment harnesses of these links share. For each lane, bulk and control, the
engine has a number of receive entries chosen by the solver, from 0 to the 16 that the specification
allows, held in a register without reset. The engine owes the credit of every entry from reset,
returns a credit pulse in any cycle in which it owes one, and frees a held entry in any cycle. The
model passes a pulse or a free on only when it owes a credit or holds an entry, so no assumption is
needed for them. Every flit on the link takes an entry of its lane, the abort flit included. The
other inputs (circuit contexts, calendar slots, the readers' packets, beats and aborts, gap events
and network messages) are free in every cycle.

At every cycle the switch's credits of the lane, plus a flit of the lane on the link, plus the
entries that the engine holds, plus the credits that it owes, must equal its entries
(``credits_conserved``). A flit may arrive only while the engine has an entry whose credit it
has returned and that no earlier flit has taken (``arrival_has_entry``). A flit sent without a
credit, or a pulse counted twice or not at all, breaks one of the two. The switch's credits are
read from inside the unit and everything else at its ports. Each count staying within the
engine's entries (``counts_bounded``) makes the sum inductive.

Left out: the fence and the clear, held low, which ``xbar_pe_contain`` adds (see
`Credit conservation across a containment`_). A pulse above 16 credits, which breaks the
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
credit it has returned and that no earlier word has taken (``arrival_has_entry``). The switch's
credits are read from inside the unit. Each count staying within the module's entries
(``counts_bounded``) makes the sum inductive. The eight links share the trigger pipeline and the
virtual queues' sources, so they are proved together rather than as one link.

Left out: the fences and clears of the acquisition ports and the engines' fences, held low, which
``ctl_net_contain`` adds (see `Credit conservation across a containment`_). The credits that
crn_acq_in returns to the modules, paced by the token buckets, are proved by acq_in_credit.

Credit conservation across a containment
----------------------------------------

Three harnesses check the credited links through the containment of their port:
``acq_in_contain`` the acquisition link of ``crn_acq_in_link``, ``xbar_pe_contain`` the processing
link of ``crn_xbar_pe`` and ``ctl_net_contain`` the eight control links of ``crn_ctl_net``. Each
keeps the inputs, the device model and the counts of the harness of its unit above, and adds the
fence, the clear and the reset of the device. The sequence of fence and clear comes from one
module, ``formal/common/crn_containment_driver.sv``, in all three. The processing and control
link harnesses use the receiver model of their credit harnesses, whose ``Contained`` parameter adds
the checks of the full count after bring-up and of the count after a clear.

The fence and the clear follow the order of "Containment sequence" in "Errors and containment".
The harness builds them from three free inputs, so no assumption is needed. The fence rises in
any cycle, the clear starts in any later cycle of the fence and lasts one cycle or more, and the
fence falls together with the clear. A fence may last without end, as for a port held out of
service or a quiet wait that expires, and it may rise again in any cycle of the bring-up, the
first included. This allows more than the specification, whose clear starts two cycles after the
fence at the earliest. The port's reset output is low in exactly the cycles of the clear, so the
device model is reset with the clear. The engine and the modules of the control links return no
credit in those cycles, while the acquisition module may still send flits there, which the fence
drops. In every other cycle, fenced or not, the device behaves as in normal operation. On the
control links every port has a sequence of its own, and the engines' fences are free.

On the acquisition link the module sends any flit in any cycle, also while fenced and also without
a credit. A flit uses a credit when the module holds one, counting a pulse of the same cycle, and
any other flit is an overflow that the switch drops. The switch side keeps its own rules: a pace
grant answers a request and a barrier is freed only once placed. A barrier may leave the link
whenever one is stored, due or not, which allows more than the stream does. For each class with a
full count of C credits the harness counts, from the ports, the module's credits, a flit in the
input register that used one, the credits that the module spent on flits that the fence dropped,
the part of the advertisement still to come (the first C pulses after the reset or the last clear)
and the flits that used a credit since then, up to C. The clear writes off the dropped flits'
credits.

On the processing link and the control links the engine or module model of the harness above
takes a new number of receive entries at each clear, from a free input, up to 16 for an engine and
255 for a module. The credits that the processing link writes off are those of the pulses that it
ignores while fenced and of the flit that the fence drops in its first cycle, which the harness
reads from the unit's output register. The control link counts pulses while fenced and sends the
word already in its output register, so it writes off nothing before the clear.

.. list-table::
   :header-rows: 1

   * - Property
     - Acquisition link
     - Processing link
     - Control links
   * - The full count after bring-up
     - ``readvertised_in_full``: while the fence is low, a pulse in every cycle from the first
       after the reset or the clear until C pulses have been sent. ``full_count_after_bring_up``:
       outside the fence, when the switch holds and owes nothing of the class, the module holds C
     - ``full_count_after_bring_up``: outside the fence, when the engine holds and owes nothing
       and no flit is on the link, the switch holds the credit of every entry
     - ``full_count_after_bring_up``, as for the processing link
   * - No credit for a flit taken before the fence
     - ``no_credit_while_fenced``: no pulse while fenced. ``owed_only_since_bring_up``: the
       credits that the switch holds or owes beyond the advertisement (a flit in the input
       register, stored entries, owed and granted credits) never exceed the flits that used a
       credit since the last clear
     - ``fenced_pulse_not_counted``: the count does not rise in a fenced cycle.
       ``cleared_to_zero``: no credit in the cycle after a clear cycle
     - ``cleared_to_zero``: the pulses counted while fenced end with the clear
   * - No credit lost or counted twice
     - ``credits_conserved``: the module's credits, a flit in the input register, the stored
       entries, the owed credits (advertisement and grants included) and the credits written off
       add up to C
     - ``credits_conserved``: the switch's credits, a flit on the link or dropped, the engine's
       entries, its owed credits and the credits written off add up to its entries.
       ``arrival_has_entry`` as above, with the written-off credits
     - ``credits_conserved`` and ``arrival_has_entry`` as above

The assertions are immediate ones in the proof and concurrent ones, under the same names, for
simulation. The acquisition link's proof needs no invariant. Checking every class in one run took
162 s here, so the proof is split into three tasks, each of which checks the classes it names on
the whole link. Barriers that leave only when due bring the link's bulk counters into the proof.
In that form one run of every class took 292 s, and the barrier task alone was stopped after 290 s
without a result. The other two proofs are k-inductions of depth 2 with bitwuzla, whose
``counts_bounded`` also holds the written-off credits within the entries, allows them only while
fenced and ties the harness's own registers to the sequence.

Left out: a reset after the first cycle other than the clear, the response class of the
acquisition link, and reassembly across a containment. The proofs take the fence, the clear and
the device's reset at the unit's ports. How ``crn_contain`` drives them is checked in simulation
only, by the containment model of the top-level tests, which checks every clear on ``port_clear``
and ``port_rst_no`` against the fence (see "Containment model" in "Careen-SW top-level
verification"). The event classes have 2 credits here and 4 at full size.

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

The concurrent assertions in the normal-operation harnesses of the acquisition link, the arbiter
and the counters are written for simulation, but no testbench drives those harnesses, so they have
not run in the simulator. The unit's own conservation assertions run in the unit tests of
``crn_acq_in``. The harnesses of flush ordering, tag ownership and the reorder buffer, and the
three containment harnesses, are driven with random inputs by the unit test ``crn_formal_props``
under ``make test``, so their concurrent assertions run there. The credit harnesses of the
processing and control links are not driven either, but their receiver model and its assertions
run there inside the containment harnesses.

The testbench drives the containment harnesses with a fence rising in 1% of the cycles, a clear
starting in 10% of the fenced cycles and ending in 20% of its cycles, and the device's entries
drawn anew at each clear. It keeps the inputs within the units' own rules, which their assertions
check in simulation: a bulk beat leaves the acquisition link only while no barrier is due and a
barrier only when due, and a message for the processing link or the control network is held until
taken, the latter for a known node. The test fails unless each link went through at least 20
bring-ups (100 over the eight control links) and reached the full count after one. Seeds 1 and 2
gave 362 and 348 bring-ups of the acquisition link, 377 and 346 of the processing link, and
2,916 and 2,747 of the control links. The unit's own sums ``bulk_credits_conserved``,
``barrier_credits_conserved`` and ``event_credits_conserved`` also held across every containment
there. Each fault of ``acq_in_contain``, ``xbar_pe_contain`` and ``ctl_net_contain`` in the table
of deliberate test faults above, applied by hand to a copy, made seed 1 of the test fail through
the harness's assertions, ``full_count_after_bring_up`` of the processing link among them (faults
pe_credit_kept_by_clear and pe_count_short). Those runs were made before the processing and control
link harnesses shared the receiver model. With the shared model, the faults
pe_credit_kept_by_clear and ctl_credit_kept_by_clear were run again, and each made seed 1 fail
through the model's ``cleared_to_zero``, ``full_count_after_bring_up`` and ``credits_conserved``.
The other faults were not run again in simulation. These were runs by hand, and the script that
applies the faults runs the proofs only.

The sums of the processing link and the control links are also asserted in the unit testbenches,
over their engine and module models: ``bulk_credits_conserved`` and ``ctl_credits_conserved`` in
that of ``crn_xbar_pe``, and ``link_credits_conserved`` in that of ``crn_ctl_net``. They run with
every seed of those tests. The processing link's sums are not checked from a fence until its
clear, because a credit pulse that meets the fence is not counted.

Flush ordering, tag ownership and read order
--------------------------------------------

Four further harnesses check the ordering rule of "Stop and flush barriers", the tag rules of
"Tags, completion routing and timeouts", and the read order and the write order of one AXI ID. They follow the pattern
above, with one difference. The proofs of ``crn_order`` and ``crn_req_br_rob`` are k-induction
proofs, and each harness carries, besides its checks, invariants that tie the unit's queues and
pipeline registers to the harness's own record. The invariants are asserted like the checks, so
they are proved as well and can only strengthen the induction, never assume a result. The
harnesses build their stimulus from free inputs and legalize it themselves, with few ``assume``
statements, so that a random testbench can drive them too.

=====================  ===================  ====================================  ===================  =========
Proof                  Unit                 Size                                  Mode, engine         Depth
=====================  ===================  ====================================  ===================  =========
order_flush_streams1   ``crn_order``        1 stream, 2 contexts, 3-bit beats     prove, k-induction   unbounded
order_flush_streams2   ``crn_order``        2 streams, 2 contexts, 3-bit beats    prove, k-induction   unbounded
tracker_tags_reqs2     ``crn_tracker``      4 tags, 2 requesters, 2 ports         prove, abc pdr       unbounded
tracker_tags_reqs3     ``crn_tracker``      4 tags, 3 requesters, 2 ports         prove, abc pdr       unbounded
req_br_rob             ``crn_req_br_rob``   4 slots, 2 ports, 2-bit IDs           prove, k-induction   unbounded
req_br_wcmd            ``crn_req_br_wcmd``  4 tags, 2 bursts, 2 ports, 1-bit IDs  bmc, abc bmc3        12 cycles
=====================  ===================  ====================================  ===================  =========

The k-induction proofs use the smtbmc engine with bitwuzla, at an induction depth of 6 cycles for
``crn_order`` and 4 for the reorder buffer. The sizes are the smallest at which the cases of each
rule meet. Two contexts let a stream move between memory ports and let the error responses of
two contexts meet in the unit's merge, and two streams share the contexts and the merge. Four
tags is the least the tag search allows (one per group), and with two or three requesters two
bursts can ask for one freed tag. Four reorder slots hold two tracked bursts of one ID with
others of any ID between them. The unit's own widths are kept, so ``crn_order`` compares 64-bit
sequence numbers, while the harness numbers the beats of each stream from 0 to 7.

Flush ordering
~~~~~~~~~~~~~~

The harness of ``crn_order`` plays the acquisition port and the memory bridge. Each stream
accepts beats, up to sequence number 7, and places stops and flushes in order of their covered
counts, each covering at most the beats accepted so far and at least the accepted count at the
last arm. Each memory context belongs to one stream, holds up to two bursts of one or two beats in
issue order and answers them in that order with OKAY, SLVERR or DECERR. A burst counts as issued
in the cycle it is formed, as the unit expects. An arm comes only while the unit holds no barrier
of the stream and none waits in the port. The completion messages may wait for room, and the
stream fence is free. The issue position of each stream's ring on each port is free between the
stream's issued and accepted counts, with a free flag of beats owed, since the unit uses it only
for a stream with a ring set.

One barrier of each stream is watched, chosen by the solver at its hand-over, and one beat of
each stream is watched, its number chosen by the solver. Every completion must name a barrier
that the unit holds. When the watched barrier completes it must be its turn, it must be of its
own kind (stop or flush), the burst that holds the watched beat must have been acknowledged if
the beat is below the covered count, and the error flag must be set exactly when the lowest
errored burst since the arm starts below the covered count. A burst below the accepted count at
the arm belongs to the acquisition before and marks nothing. Because the beat and the barrier are
free, the checks hold for every beat and every barrier. The concurrent assertions
``completes_open_barrier``, ``completes_in_order``, ``completes_after_covered_writes``,
``error_from_covered_writes`` and ``invariants_hold`` in the harness state the same.

The unit holds the error responses of each stream per memory port until the merge takes them, one
port per stream and cycle. The harness hands a context to another stream in any cycle in which the
context holds no burst, also while the unit still holds an error of the old owner. The harness's
contexts answer in issue order, and each port has one context, so the two input rules that the
unit relies on (see `Write errors`_ below) hold by construction.

Left out: memory response timeouts, the fence of a failed memory port and the containment
barrier, which complete a barrier with an error at once by rule, the content of the completion
messages, and streams that accept more than 7 beats. The proof covers every trace of any length
in which each stream accepts at most 7 beats.

Write errors
~~~~~~~~~~~~

The unit's assertions ``one_context_per_port`` and ``error_port_in_order`` check the two input rules
in every simulation that contains the unit: two valid contexts of one memory port never name the
same stream, and an error response that arrives while an earlier one of the same stream and port
waits is never for an earlier burst, unless the waiting one is older than the stream's last arm.

Tag ownership
~~~~~~~~~~~~~

The harness of ``crn_tracker`` raises tag requests that stay up with their fields until granted,
each naming the requester's count of its grants as the reorder slot, so the open bursts of a
requester have distinct slots. The memory side is free, including responses with any ID, on any
port, with any ``RLAST``, which covers a memory that breaks the protocol. The memory bridges
report each granted burst at most once, on the tag's own port, and not after a clear of its owner
or its port. Each memory port and requester goes through containment in the order fence, clear
and bring-up, and the clear starts only once the tracker reports the port quiet. The memory and
module timers are off and the weights are equal, because a timeout only reports a tag, which stays
busy and owned, and the weights only order the grants.

One tag is watched, chosen by the solver. It must be granted to one requester at a time and only
while it is free, be busy from the cycle after its grant until it is freed, and be freed only in
the cycle in which its completion reaches its owner (a write response with its tag, or a read
beat with its slot, on its port) or after containment of its owner or its port or a drop of its
burst. A write completion with its tag must go to its owner on its port, once for each grant. The
concurrent assertions ``tag_one_owner``, ``tag_busy_as_granted``, ``tag_freed_with_cause`` and
``tag_write_done_once`` in the harness state the same.

Left out: that every granted tag is freed in the end, which depends on the memory and is bounded
by the timers and containment, a count of read beats per grant, because a read's last beat is not
visible at the tracker's ports, the module request tags and the timers.

Read order of one ID
~~~~~~~~~~~~~~~~~~~~

The harness of ``crn_req_br_rob`` allocates bursts of one or two full-width beats of any ID,
some with an allocation error (SLVERR). Each memory beat comes from the slot's own port, in burst
order, and only for a slot that still waits for it. The output is stalled at random. Two bursts of
one ID chosen by the solver are tracked: a first one, and a later one allocated while beats of the
first are still due. Their memory beats carry EXOKAY and DECERR and every other beat OKAY, so the
response code names the burst at the output. A beat of the later burst may leave only after every
beat of the first, the first's beats leave only while they are due, and the last of them carries
``RLAST`` as allocated. The concurrent assertion ``same_id_in_order`` in the harness states the
same.

The reorder banks are cut out of the proof, so their read data is free, because the property does
not depend on data. Left out: narrow transfers, ``drop_i`` and ``clear_i`` (containment), and the
data.

Write order of one ID
~~~~~~~~~~~~~~~~~~~~~

The harness of ``crn_req_br_wcmd`` offers chunks of AXI write bursts of one ID bit, each of one or
two memory bursts of one or two beats, on two pages and the first four beats of a page, with the
data of a chunk done ahead of its command. An AXI burst stays within one page, so its memory
bursts share a memory port. Tags are granted while free, commands are taken at random, and the
memory answers a command it has taken with a write response on its port, in any order. The
harness records the ID, port, page and beats of each tag. With ``req_max_tags`` set to 2, two AXI
bursts can be open at once. A command may reach the memory only if no write of the same ID that
the memory has taken and not yet answered overlaps it on the same port and page. The concurrent
assertion ``same_id_overlap_waits`` in the harness states the same.

This check is bounded. An induction proof with abc pdr had not converged after four minutes, and
no invariants were written for it, so the check is a bounded model check to a depth of 12 cycles,
which takes 41 s here and 170 s at a depth of 13. At that depth a chunk can be taken, granted,
sent and answered, and a second overlapping chunk of the same ID can reach the command queue, so
the first hazard is within reach, but longer sequences of writes are not. Left out: the order of
the B responses, ``drop_i`` and ``clear_i``, and addresses beyond the first four beats of two
pages.

Simulation of these harnesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit test ``crn_formal_props`` (``make test``, seeds 1 and 2) drives these four harnesses and
the harnesses of ``order_flush_rings2``, ``order_flush_changes2`` and the segment buffer in `Two
rings`_ below with random inputs for 40,000 cycles, so their concurrent assertions and invariants
run in the simulator together with the units' own assertions. The ordering harnesses run with
8-bit beat numbers there, the single-ring one with two streams and the ring change one with two
contexts per port, and all three are reset every 1,500 cycles because their beat numbers stop at
the top. The segment buffer harness
runs with 16 beats. The test fails if the watched completions, the frees of the watched tag, the
beats of a later tracked burst, a write held back by an overlapping one, the watched completions
with two rings and one of them after a lost write, the watched beats of the segment buffer, a
write held back by a full buffer or a filler beat of a lost ring were not reached. The two-ring
ordering harness gets a change pending in a tenth of the cycles, never in the first cycle after
its reset.

Deliberate test faults
~~~~~~~~~~~~~~~~~~~~~~

Each proof was also run against a copy of its unit with one planted fault. These are deliberate
test bugs, applied to copies in the build folder and never to the design.

===================  =========  ================================================  =================================  ====================  =============
Unit                 Signal     Old text                                          New text                           Proof                 Result
===================  =========  ================================================  =================================  ====================  =============
``crn_order``        floor_ok   ``!head_fresh_q[stream] && !error_busy[stream]``  ``!error_busy[stream]``            order_flush_streams1  fails, step 6
``crn_tracker``      wr_hit     ``(port_q[t] == MemPortBits'(m));``               ``1'b1;``                          tracker_tags_reqs2    fails, step 5
``crn_req_br_rob``   wait_row   ``(slot_q[t].id == alloc_id_i)``                  ``(slot_q[t].id != alloc_id_i)``   req_br_rob            fails, step 9
``crn_req_br_wcmd``  grant_pop  ``grant_valid && !hazard && cmd_push_ready``      ``grant_valid && cmd_push_ready``  req_br_wcmd           fails, step 7
===================  =========  ================================================  =================================  ====================  =============

On a faulty copy the tracker proof and the bounded write-order check end with a counterexample. The two k-induction proofs end
undecided there, because their base case reaches only 6 and 4 cycles and the faulty unit breaks
the invariants, so each fault was also run as a bounded check (abc bmc3) of the harness's checks,
which fails at the step given: ``completes_after_covered_writes`` for ``crn_order``, and
``same_id_in_order`` for the reorder buffer. The random test ``crn_formal_props`` fails on each
of the four copies through the same assertions.

Findings
~~~~~~~~

The ordering proof found one fault in ``crn_order``, which is fixed. A stream is armed while two
of its contexts each owe a write of the previous acquisition. Both answer SLVERR in the same
cycle. The merge takes the first context and the second one's error waits. In the next cycle the
second context answers a write of the new acquisition with SLVERR. The unit kept the waiting error
and dropped the new one, then discarded the waiting one as older than the arm, so a flush that
covered the new write completed with success. A waiting error below the arm now gives way to a
new one. The directed case ``directed_rearm_error_held`` of the unit test of ``crn_order`` fails
on the unit before the fix and passes after it. On the unit before the fix the proof ends
undecided and a bounded check of the harness's checks fails ``error_from_covered_writes`` at step
11. The random test ``crn_formal_props`` does not reach this case.

The ordering unit used to hold one error response per context, and the proof held only with a
harness that gave a context to another stream once the unit held no error of it. Without that
restriction the proof found a trace in which one context of a stream answers an error in every
cycle, so that the merge keeps taking it and the error of the stream's other context waits. That
other context then passes to a second stream and answers an error for it, and the unit dropped the
second stream's error. The directed case ``directed_handover_error`` of the unit test of
``crn_order`` drives that case with the circuit table's retirement timing (four idle cycles, then
a cycle reserved) and a run of 24 error responses. On the unit before the fix it fails
``error_slot_in_order`` and completes the second stream's flush with success, on every listed
seed. Whether the memory bridge can answer a context's errors back to back for the length of a
hand-over and a new stream's first write was not shown at the top level. The unit now holds the
errors per stream and memory port, the harness hands contexts over freely, and both
``order_flush`` proofs pass (19 s and 46 s, each run on its own after the results above).

Two rings
---------

Two harnesses check the rules of "Multicast to several rings" that belong to one unit each: the
barriers of a stream with two rings in ``crn_order``, proved with its rings fixed and across ring
changes, and the reads and frees of the segment buffer in ``crn_acq_in_segbuf``, which holds the
read position of every ring and the free position. All are k-induction proofs with invariants,
like the ordering proofs above.

=====================  =====================  ===================================  ==================  =========
Proof                  Unit                   Size                                 Mode, engine        Depth
=====================  =====================  ===================================  ==================  =========
order_flush_rings2     ``crn_order``          1 stream, 2 rings on 2 ports,        prove, k-induction  unbounded
                                              3-bit beats, no ring added
order_flush_changes2   ``crn_order``          1 stream, 2 rings on 2 ports,        prove, k-induction  unbounded
                                              2 contexts per port, 3-bit beats
acq_in_segbuf_beats8   ``crn_acq_in_segbuf``  8 beats, 2 rings                     prove, k-induction  unbounded
acq_in_segbuf_beats16  ``crn_acq_in_segbuf``  16 beats, 2 rings                    prove, k-induction  unbounded
=====================  =====================  ===================================  ==================  =========

The induction depth is 6 cycles for both ``crn_order`` proofs and 3 for the segment buffer, with
bitwuzla.
abc pdr on the segment buffer harness, before its invariants were written, had not converged
after about ten minutes, so that proof is a k-induction too.
The segment buffer takes its size from ``seg_buf_beats`` and its rings from ``mem_ports``, so it is
proved at 8 and 16 beats with two rings and otherwise at its own widths, 512 data bits included.
The segment length of the specification (64 beats) enters only the room output, which the proof
does not use.

Flush ordering with two rings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness plays the acquisition port and one stream with ``ring_set`` set and a ring on each of
two memory ports, each with one context that holds up to two bursts of one or two beats and
answers them in order with OKAY, SLVERR or DECERR. Each ring forms its own bursts of the accepted
beats, so the two contexts are acknowledged independently, and the issued count that the unit
sees is the lowest issue position of the rings that still write. Barriers, arms, the messages'
room and the stream fence are driven as in `Flush ordering`_. The ring set input of the unit is
held high, and the change-pending input is free except in the first cycle after reset, in which it
is low, so the unit takes the ring set of the entry in force in that cycle and a pending change
keeps a ring set. At most one ring changes, in one of these ways, at any cycle:

- it is removed at a beat chosen by the solver between its issue position and the accepted count,
  forms no beat from there on, still retires its bursts, and its context may then be freed,
- it is lost with its port, shown as the fence of the memory port or as a response timeout of its
  context, and forms and is answered no more. Its context may be freed afterwards,
- a removed ring is lost while it retires.

The other ring keeps writing. In the first cycle in which a loss is shown, the issued count still
counts the lost ring, because the unit takes the ring's mark from that cycle's inputs. In the
switch the ring leaves the issue floor of ``crn_acq_in`` three cycles after the fence reaches the
ordering unit (read from the RTL of ``crn_circuit`` and ``crn_acq_in_desc``, not proved). An arm
waits three cycles after a loss is shown, and a containment barrier is handed over as a module
barrier.

The issue position of each ring (``ring_issue_i``) is free within bounds. A ring in force and a
removed ring below its end owe beats, and the solver may show any other ring as owing too. The
position is chosen by the solver at or above the issued count and the ring's oldest outstanding
burst, and at or below the ring's own issue position while it owes beats, or the accepted count
when it owes none. The upper bound keeps the position at or below the first beat that the ring
has not formed, which ``crn_acq_in`` gives exactly, so a proof with the bound holds for the value
that the switch gives.

The harness is the one of `Ring changes with two rings`_ (``crn_order_rings_prop``) with its
parameter ``Changes`` cleared, which takes out the changes that this proof leaves out, and one
context per port. Every trace of this proof is therefore a trace of that harness with one context
per port, and the checks are the same.

One beat and one barrier are watched as in `Flush ordering`_. When the watched barrier completes,
it must be its turn and of its kind, and on every ring that writes the watched beat and is not
lost, the burst holding the beat must have been acknowledged if the beat is covered. If the beat
is covered and a ring lost since the last arm writes it without having had it acknowledged, the
error flag must be set. The error flag must also equal the rule of "Completion" under "Stop and
flush barriers": a write error since the arm below the covered count, or a lost-ring mark below
it, where the mark is the lost ring's oldest burst not acknowledged or, without one, its issue
position if it owes beats, all as the unit's inputs show them in the first cycle of the loss. A
lost ring with neither gives no mark. The concurrent assertions of the harness, named in `Ring
changes with two rings`_, state the same.

Left out: a pending change that clears ``ring_set``, more than one stream, an arm in the three
cycles after a loss, and everything left out of `Flush ordering`_. A ring added at a hand-over,
the takeover of a retiring context by an added ring, the loss of both rings, a lost ring added
again and a lost ring counted in the issued count for longer than the first cycle of the loss are
left out here and proved in `Ring changes with two rings`_.

Ring changes with two rings
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness of ``order_flush_changes2``, with ``Changes`` set, extends the one above with the changes of "Ring
addressing", "Admission of rings" and "Lost rings" under "Multicast to several rings". Each port
has two contexts, of which the stream holds at most one, context 0 from reset and the one that the
solver picks when a ring is added on a port where the stream holds none. The stream starts with a
ring on both ports, and the changes below come at any cycle, in any order and on both rings in one
cycle, within these rules:

- A ring is added at a hand-over beat h chosen by the solver, at or above the issued count, the
  covered count of every barrier placed so far and the last beat that the port formed for the
  stream, and at most the accepted count. On a port where the stream holds no context the ring
  gets a new context. On a port where the stream's removed ring still retires, the added ring
  takes over that context, as finding M2 of "Design review" requires. The one context then
  forms the removed ring's bursts up to its end first and the new ring's from h on, holds up to
  two bursts of either and answers them in order, with one circuit ID and one acknowledge state.
- A ring in force is removed at a beat e between its issue position and the accepted count, only
  while the other ring is in force and writes every beat from e on, or is added in the same cycle
  from e or below (a move). The stream therefore has a ring in force until it loses its last
  one.
- Any valid context is lost with its port, shown as the fence of the port or as a response timeout
  of the context, whether its ring is in force, removed and retiring, or taken over. Both rings can
  be lost in one cycle or one after the other. When no ring is left in force the stream is torn
  down.
- A lost ring's context is freed in any cycle, its port is brought up in any cycle from the fourth
  after the loss once the context is free and the ring has left the issued count, and the fence
  then falls. Only then can the ring be added again, as an added ring.
- A containment stop (``BarContain``) is handed over like any other barrier, at any cycle and
  always as a stop, which covers the containment stop that a torn-down stream places and the one
  of the acquisition port's own containment.

The issued count is the lowest issue position of the rings that still write, as in `Flush ordering
with two rings`_. A taken-over context counts at the removed ring's issue position until its last
burst there is formed and then at h. A lost ring counts in the first cycle in which its loss is
shown and leaves the count in any later cycle chosen by the solver, because the issue floor can
take up to 17 cycles to pass the segments that only the lost ring owed ("Issue floor" under
"Multicast to several rings"). An arm can come in any cycle in which the stream has no barrier
queued, also in the cycles right after a loss.

The checks of `Flush ordering with two rings`_ hold with these changes, for every ring whose
context writes the watched beat: the removed ring below its end, the added ring from h on and a
taken-over context in both ranges. A ring lost since the last arm while it owed the watched beat
requires the error flag. The error flag must equal the rule of "Completion" under "Stop and flush
barriers", where the lost-ring mark is the lowest of every loss shown since the arm that gives a
mark, the arm's own cycle included, and a containment stop queued at or behind the watched barrier makes it an error. The unit counts a containment stop
from the cycle after its hand-over, and so does the harness. While a containment stop fails the
watched barrier, the wait for its covered writes is waived. Also, from the second cycle after a
containment stop is handed over until it completes, a barrier must complete with an error in every
cycle, which is "at once" in the sense of the table of "Completion". The concurrent assertions
``rings_complete_after_ring_writes``, ``rings_lost_write_completes_with_error``,
``rings_error_by_rule``, ``rings_complete_in_order``, ``rings_complete_open_barrier``,
``contained_barriers_fail_at_once`` and the five ``rings_*_inductive`` invariants in the harness
state the same.

The invariants follow those of `Flush ordering with two rings`_ and add a harness copy of the
unit's loss merge, which takes one loss a cycle and the lower port first, so a loss of port 1
shown in the same cycle as one of port 0 is merged a cycle later, unless the loss of port 0 gives
no mark and so is not merged. The copy also follows which
losses an arm drops: a loss shown before the arm and not yet merged leaves both the unit's slots
and the harness's mark. They also tie the unit's count of containment stops to the stops in its
queue and place the last stop owed at once.

An arm in the cycle after a loss is the case that the unit once got wrong. The context of ring 0
shows a response timeout with no write outstanding and an issue position of 0, so the loss's mark
is 0. The stream is armed in the next cycle at accepted count 2, and a stop with covered count 2
follows. The unit merged the loss two cycles after it was shown and kept its mark across the arm,
so the stop and every later barrier of the acquisition completed with an error. It now drops
every loss shown before the arm, and the proof fails on a copy of the unit from before the fix
(the invariant ``rings_loss_inductive``, then named ``changes_loss_inductive``, at step 5, found in
4 s). A directed case of the unit
test ``crn_order`` runs the same sequence from the stream's counts at the time, and again with the
loss in the arm's own cycle, where the stop must complete with an error.

The harness has three cover statements: a watched barrier that completes with success over a beat
that the new ring of a taken-over context wrote and had acknowledged, a watched barrier failed by
the containment stop of a stream that lost both rings, and a watched barrier over a beat written
and acknowledged by a ring added again after its loss. ``make formal`` does not run them. A run by
hand of the task in cover mode, to a depth of 24, reached the first and third at step 11, on
either ring, and the second at step 5, in 94 s. Also run by hand, the proof passed with 4-bit
beat numbers in 253 s and with one context per port (harness parameter ``Contexts``) in 146 s.
These runs were made on the final harness, on a machine with a load average of about 45 to 60 on
8 cores.

The unit test ``crn_formal_props`` drives the harness with two contexts per port (see `Simulation
of these harnesses`_). Its inputs are drawn near the counts that the harness accepts: a hand-over
beat of an added ring 0 to 2 below the accepted count, an end of a removed ring up to 4 above its
issue position, an add in 5% of the cycles and a removal in 6% for each ring, a loss in 1%, a
bring-up and a free in 5% and an arm in 3%, and each ring's issue position 0 to 6 below its own
issued count, shown as owing beats in 30% of the cycles where the ring owes none. The harness drops
a change that its rules do not allow and bounds the issue position. The test fails unless it reached 50 watched completions, one over a lost write, a
takeover, a ring added again after its loss, a teardown and an arm that dropped a loss not yet
merged. Seeds 1 and 2 gave:

=============================================  ======  ======
Event                                          Seed 1  Seed 2
=============================================  ======  ======
watched completions                            1,221   1,217
watched completions over a lost write          31      36
takeovers of a retiring context                6       7
rings added again after a loss                 378     377
teardowns (last ring in force lost)            2       3
arms that dropped a loss not yet merged        12      12
=============================================  ======  ======

Two deliberate test faults, each on a copy of ``crn_order`` and run by hand, made seed 1 fail
through the harness's assertions: the unit from before the fix of an arm right after a loss
failed ``rings_error_by_rule`` and ``rings_loss_inductive``, then named ``changes_error_by_rule``
and ``changes_loss_inductive``, and the fault
changes_floor_one_short of the table of deliberate test faults failed that check,
besides assertions of the other two ordering harnesses.

Left out: a pending change that clears ``ring_set``, a disable, which removes every ring at once,
more than one stream, and everything left out of `Flush ordering`_. A re-base is not modelled, because the unit does not see it. No other stream holds
the second context of a port. The circuit table's timing from the fence to the bring-up is not
modelled beyond the four cycles above. A torn-down stream keeps accepting beats in the harness,
which only adds cases.

Segment buffer with two rings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The writer, the segment starts and cuts, the issue pulses and their lengths, the takes, the
bridges' readiness, the lost-ring pulses and the processing reader are free, within the rules
that the unit states in its assertions and that ``crn_acq_in_desc`` keeps:

- a beat is written only while ``space_o`` is set, and not in the cycle of a cut,
- a ring issues at most the beats written past its issue position, and only while it holds
  descriptors, and it holds them only from a take on, as long as it has not gone a cycle without
  descriptors and without beats to read,
- a take to a position other than the end of the issued beats comes only when the ring has no
  beat left to read and issues nothing, and a take to a beat already written only while the ring
  holds descriptors or has beats to read. Otherwise a take is to the write position,
- a lost ring (a pulse, in any cycle) holds no descriptors from that cycle on and issues nothing,
  but still sends the beats it has issued, as filler. It is added again by a take only once it has
  nothing left to send (``busy_o`` low), because its bridge drains them before the port comes
  back,
- a cut goes back at most one buffer, and only past beats that no ring has issued or taken,
- the processing reader reads only in the cycles the rings leave, and never the entry being
  written.

Each beat carries in its low data bits a count of the writes that only grows. One issued beat of a
ring chosen by the solver is watched, the beat at a chosen offset of a burst, with the number of
beats of the ring issued ahead of it and not yet taken by the bridge. The checks are:

- no entry is written while a ring that is not lost, holds descriptors or has beats to read has
  not read the beat in it, that is, the write position stays less than a buffer ahead of the read
  position of every such ring (``write_after_live_reads``). A ring no longer counts from the
  cycle of its loss pulse,
- each read of the buffer for a ring is of the next beat that the ring issued and has not read
  (``reads_issued_in_order``),
- the bridge of a ring gets no beat that the ring has not issued (``delivers_issued_only``),
- filler goes only to a ring that is lost and not added again (``filler_only_when_lost``),
- the watched beat reaches the bridge right after the beats issued ahead of it, with its own count
  and with the burst's last flag exactly on the burst's last beat (``watched_beat_in_place``). Its
  count is not checked once its ring is lost, because it is then filler.

A beat overwritten before its read, read twice, skipped or read out of order breaks one of the
other four. The watched beat is followed when its ring is lost, because the ring still sends it,
with its burst end, as filler. The read position, the read grant and the filler step are taken from inside the unit,
everything else at its ports. The invariants (``segbuf_positions_agree``,
``segbuf_state_inductive``) tie the unit's positions, lost flags, staging FIFOs, burst-end marks
and buffer contents to the harness's record, and state that a lost ring holds no claim on the
buffer and that the watched beat's ring is lost only through a pulse that came after the beat was
issued.

Left out: ``crn_acq_in_desc`` itself, whose behaviour the rules above stand for, a lost ring
added again while it still has beats to send, the data of filler beats, a segment
cut after more than one buffer of beats, the room output and the processing reader's data.

The three faults of these proofs in the first table of deliberate test faults were also run in
the random test ``crn_formal_props`` (seed 1) on copies of the RTL, and each copy failed it. The
ordering copy failed through the invariant ``rings_loss_inductive`` and not through a completion
check. The copy that passes a holding ring failed through ``write_after_live_reads`` and
``segbuf_state_inductive``, and the copy that keeps a ring lost after it is added again through
``filler_only_when_lost``, ``write_after_live_reads``, ``delivers_issued_only``,
``watched_beat_in_place`` and the invariants, and it reached 38 watched beats and no write held
back by a full buffer.

An earlier form of the segment buffer harness, written before the unit sent a lost ring's beats as
filler, dropped a lost ring's beats at the pulse and let the ring owe entries in the cycle of the
pulse. On the current unit its induction failed on ``segbuf_state_inductive``. With the filler
modelled, an induction trace broke the old ``write_after_live_reads`` with a ring lost while the
buffer is full and a beat written in the same cycle, which the unit allows because a lost ring
stops holding entries with the pulse. The harness now follows the unit's documented handling of a
lost ring, and the property keeps its strength for every ring that is not lost.

An early form of the harness without the rule that a ring holds descriptors only from a take on
gave a trace from reset that shows that the unit relies on it: a ring that starts to hold with a
read position more than a
buffer behind the write position raises the occupancy above the buffer size, and ``space_o``,
which compares the occupancy with the buffer size for equality, is then set again. The descriptor
queue never does so, as the rules above state, and the unit's assertion ``occupancy_bounded``
checks it in every simulation.
