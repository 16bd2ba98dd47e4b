Careen-SW timing
================

The design has one clock, ``clk_i``, at 2222 ps (450 MHz) on ASAP7. Each unit is synthesized on
its own and as part of the whole design at the slow corner (``make synth``), and each unit that
``crn_switch`` instantiates is laid out on its own and timed at the slow and the fast corner
(``make pnr``). The whole design is not laid out in one piece (see `Layout`_).

Constraints
-----------

``syn/crn_switch.sdc`` holds the clock and the port delays, and is the one set of constraints of
synthesis and layout. Every input but the clock has a maximum and a minimum input delay, and every
output has a maximum and a minimum output delay. Inputs arrive 30% of the period after the clock
edge and outputs are needed 30% of the period before the next one, so a path from an input port to
an output port has 40% of the period. The minimum delays are 40 ps on the inputs and -20 ps on the
outputs. The reset input is timed like any other input, as recovery and removal at the registers.

The port delays refer to a virtual clock, ``clk_port``, of the same period. A unit's neighbours
sit on the same clock tree as its own registers, so layout gives ``clk_port`` the arrival of the
tree at the unit's registers (see ``tools/README.rst``). Without it, a unit with a deep tree pays
the tree's insertion delay on every path to an output, and the fast corner asks for hundreds of
picoseconds of hold buffers on every path from an input. Synthesis times with ideal clocks, where
the two clocks are alike.

Layout times each corner in a mode of its own, and in each mode ``clk_port`` takes the arrival of
that corner's tree. A die is at one corner as a whole, so a neighbour's registers are clocked by
the fast tree whenever the unit's own are, and a hold check at a port then compares the data with
the edge that such a neighbour sees. One latency for both corners, the slow tree's arrival, would
ask the data at the fast corner to hold about 80 ps past that edge. Both modes hold the same
budgets, minimum delays and clock.

The constraints hold no false path, multicycle path or other timing exception.
``syn/crn_margin.sdc`` adds a setup uncertainty of 100 ps on both clocks to the same constraints.

Synthesis
---------

``make synth UNIT=<module>`` synthesizes one module as the top, with its default parameters
(``CrnCfgFull``, stream, port and requester 0). ``UNIT`` defaults to ``crn_switch``. The design is
read as the synthesis build (``CRN_RAM_MACRO`` defined), so every array above 4,096 bits becomes
register-file macros. The results go to ``build/synth/<unit>-<constraints>/``, where
``summary.txt`` holds cells, registers, area, slack, the ends of the latest path and the run time.
The target fails when synthesis fails, when its result cannot be read, or when the clock is
missed. ``SYN_SDC`` selects other constraints, and a file ``syn/<unit>.sdc`` is used by default
where one exists.

The standard cells are the regular-threshold NLDM libraries at the SS corner. The macros'
Liberty files are passed last and exist at the platform's one corner only, so macro timing is not
that of the slow corner. The cells that the platform bars (the weakest drive strengths, scan
flops and clock gates) are not used, and every register keeps the polarity of the RTL so that
equivalence checking can pair them.

The slack is that of the estimate of the layout (wires, clock tree and buffers at the ports).
Synthesis spends the time that a path does not need on smaller cells, so a unit that meets the
clock shows a slack near zero whatever its logic depth, and the latest path of such a build is
only one of many near that figure. Margin is therefore measured by a second build under
``syn/crn_margin.sdc``. A slack of zero or more there means that the unit meets 2222 ps with at
least 100 ps to spare. The build folder also holds a timing report with ideal clocks and wire
loads by fan-out alone, before buffers are added. Its slack is not used here.

Synthesis results
-----------------

Runs at 2222 ps and with 100 ps held back (``SYN_SDC=syn/crn_margin.sdc``). The rows of
``crn_acq_in`` and ``crn_circuit`` are of their designs with rings on several memory ports, each
read from its own sources alone. The row of ``crn_switch`` and the other units' rows are of the
text of release 1.0; the other units were synthesized again after the release on that text, two
builds at a time, and each gave the figures of its earlier row. The run time is that of the build
at 2222 ps, on a machine shared with other jobs.

The whole design with rings on several memory ports misses 2222 ps by 56 ps (``make synth``,
1,439,464 cells, 326,468 registers). Its latest path runs from the segment buffer's write position
of one acquisition input, through the processing packet grant of the crossbar, to the gap sequence
register of another acquisition input's processing reader. The held-back build was not run on this
text. The path is not fixed yet, and the units changed for rings have not been laid out.

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 8 10 32 6 12

   * - Unit
     - Cells
     - Registers
     - Slack (ps)
     - Slack, 100 ps held back (ps)
     - Latest path
     - Run time (s)
     - Make target
   * - crn_acq_in
     - 87,748
     - 20,062
     - 79
     - 46
     - ``wdat_ready_i[0]`` to the read enable of the segment buffer's macros
     - 29
     - ``make synth UNIT=crn_acq_in``
   * - crn_circuit
     - 45,546
     - 11,555
     - 30
     - 28
     - ``commit_entry_i[2492]`` to ``request_check_q[29]``
     - 7
     - ``make synth UNIT=crn_circuit``
   * - crn_xbar
     - 168,245
     - 40,785
     - 69
     - 50
     - ``pe_clear_i[1]`` to ``pe_pkt_grant_o[2]``
     - 17
     - ``make synth UNIT=crn_xbar``
   * - crn_mem_br
     - 40,699
     - 10,511
     - 13
     - 2
     - ``fence_i`` to ``gen_ctx[0].u_ctx.u_outstanding.gen_flops.data_q[9][72]``
     - 3
     - ``make synth UNIT=crn_mem_br``
   * - crn_req_br
     - 60,121
     - 12,355
     - 18
     - 3
     - ``fence_i`` to ``u_rob.wait_q[483]``
     - 7
     - ``make synth UNIT=crn_req_br``
   * - crn_tracker
     - 45,655
     - 7,824
     - 2
     - 10
     - ``req_clear_i[1]`` to ``beat_q[79]``
     - 19
     - ``make synth UNIT=crn_tracker``
   * - crn_ctl_net
     - 34,216
     - 9,464
     - 12
     - 8
     - ``pe_ctl_ready_i[0]`` to ``event_ready_o[13]``
     - 2
     - ``make synth UNIT=crn_ctl_net``
   * - crn_order
     - 42,298
     - 9,729
     - 22
     - 66
     - ``arm_i[5]`` to ``error_seq_q[1416]``
     - 5
     - ``make synth UNIT=crn_order``
   * - crn_contain
     - 40,180
     - 9,051
     - 33
     - 20
     - ``u_log.slot_valid_q[37]`` to ``u_log.slot_q[1709]``
     - 6
     - ``make synth UNIT=crn_contain``
   * - crn_regs
     - 14,002
     - 3,045
     - 2
     - 57
     - ``fence_i[0]`` to ``u_mod.uses_q[15]``
     - 2
     - ``make synth UNIT=crn_regs``
   * - crn_stats
     - 52,649
     - 13,102
     - 274
     - 219
     - ``snap_q[7]`` to ``gen_acq[5].gen_counter[1].gen_used.u_counter.count_q[15]``
     - 3
     - ``make synth UNIT=crn_stats``
   * - crn_switch
     - 1,164,962
     - 278,500
     - 55
     - 51
     - ``gen_mem[2].u_mem_br.gen_ctx[0].u_ctx.in_desc_q[134]`` to ``gen_mem[2].u_mem_br.gen_ctx[0].u_ctx.burst_beats_q[63]``
     - 159
     - ``make synth``

Every unit meets 2222 ps, also with 100 ps held back. The whole design meets 2222 ps with 55 ps
to spare, and with 51 ps to spare with 100 ps held back. Its latest path in both builds is the
64-bit beat count of a burst in ``crn_mem_br``. A change anywhere in the text moves these figures by
tens of picoseconds. Before the fix of the processing reader's copy at a fence, which changed only
``crn_acq_in``, the design met 2222 ps with 34 ps to spare and missed by 23 ps with 100 ps
held back, on a path from a virtual output queue's read pointer in ``crn_xbar`` to a requester's
credit in the ledger. The build just before the ledger change of `Fixed paths`_ missed 2222 ps by
16 ps, between the processing readers of two streams in ``crn_acq_in``. The path from the memory-port
schedulers to the burst lengths that ``crn_tracker`` keeps, which missed 2222 ps before, is
described under `Fixed paths`_. The tracker's own held-back build now has its latest path from the
registered burst reports to the error completion state. Two builds of the whole design at 2222 ps
from the same text gave the same cells, area, slack and latest path.

Layout
------

``make pnr`` lays out each unit that ``crn_switch`` instantiates, one after the other, and
``make pnr UNIT=<module>`` lays out one. Each unit is laid out whole, with its default parameters,
as in synthesis. The whole design, at about 1.15 million cells, is not laid out in one piece: the
layout is taken unit by unit, and the paths between units are those of the whole-design synthesis
above. Each unit goes through four steps, in ``build/pnr/<unit>/``:

#. Synthesis as in ``make synth``, which also keeps what equivalence checking needs.
#. The stock OpenROAD-flow-scripts flow on ASAP7 from the synthesized netlist, with
   ``syn/pnr/config.mk`` and ``syn/crn_switch.sdc``: floorplan, macro placement, placement,
   clock tree, repair, global and detailed routing, fill and the GDS merge. The repairs work at
   the slow corner (``CORNER = WC``) and the design is timed at the slow and the fast corner
   (``TIMING_CORNERS = WC BC``), each in a mode of its own that ``syn/pnr/modes.tcl`` sets up
   after every step has loaded the design.
#. ``syn/pnr/corners.tcl`` times the routed design on its extracted parasitics at each corner,
   in the same modes, and counts the signal nets with two or more pins that have no wire. It
   fails if a corner does not have a mode of its own.
#. Equivalence checking proves the routed netlist equal to the unit's RTL. Only a proof counts as
   a pass, and a check that ends undecided fails.

``syn/pnr/summary.py`` then prints one line per unit: cells (without taps and fill), macros, area,
utilisation, worst and total negative slack of setup and hold at each corner, the router's DRC
count, unrouted nets, the equivalence result and the run times. It fails on a missing report or
section and on a line that it cannot read. A unit passes with every net routed, no DRC violation
from the router, no negative setup or hold slack at either corner and a proof of equivalence, and
``make pnr`` fails if any unit does not.

The RAM wrapper places the platform's register-file macros (``fakeregfile_128x64`` and
``fakeregfile_32x46`` in the units laid out here), which the configuration reads from the
platform by the names in the netlist. The macros' Liberty files exist at one corner only, so both
corners time the macros alike. The die is square, with the cells at 45% of the core and a halo of
2 um around each macro. Pins sit one routing track apart. ``crn_contain``, ``crn_stats`` and
``crn_tracker`` have from 9,000 to 11,000 port bits, more than the pin sites at the edge of such a
die, and are laid out at 25%. In ``crn_acq_in``, ``crn_req_br`` and ``crn_xbar`` the macros take
most of the area. These three units are laid out at 25%, with a halo of 10 um across the macros'
pin side, and their repairs pad hold by 20 ps (``HOLD_SLACK_MARGIN``). In a run of ``crn_req_br``
without that margin, hold fell by as much as 13 ps from the estimate of global routing to the
routed design, and missed by 2.0 ps at the slow corner on a write address pin of a macro and by
13.1 ps at the fast corner on the output port ``wdat_valid_o``.

Each macro has its signal pins on M4 along one edge, 0.024 um wide, and its own M4 supply bars
start 0.024 um inside the pins in ``fakeregfile_128x64`` and 0.072 um inside them in
``fakeregfile_32x46``. The router takes a pin through a via to an M5 track, and the via's M4
enclosure reaches 0.023 um to each side of the track. Where an M5 track crosses a pin of a
``fakeregfile_128x64``, that enclosure comes closer to a bar than the M4 spacing of 0.024 um,
or overlaps it. The macro placer leaves the pin edge at any offset from the M5 tracks, so such a
macro routes or not by where it lands, whatever its orientation. Two layout scripts in ``syn/pnr/`` take this away:

* ``macro_tracks.tcl`` runs after macro placement. It moves each macro by less than half a track
  so that its pins lie on M4 tracks and midway between two M5 tracks. The nearest M5 tracks then
  lie 0.012 um outside and 0.036 um inside the pin edge, and none crosses a pin.
* ``macro_keepout.tcl`` runs once the supply grid is built. It closes the two M5 tracks inside each
  pin edge to signal wires over the height of the macro, but where a track lies within the spacing
  of a supply strap, because the router otherwise comes down onto a pin from over the macro there.
  It closes the M5 track 0.012 um outside the pin edge in the same way. A via on that track covers
  only part of the pin, and the router adds an M4 patch beside it to reach the minimum area. While
  it routes, the router holds that patch as a shape of its own against the wide spacing of 0.072 um
  to a bar, which it misses by 0.001 um, and every pin of the macro would be reached on that one
  track. With the track closed, the nearest via lies 0.060 um outside the edge, and the router
  reaches a pin by an M4 wire along the pin's track.

The fast library's XOR2x2 and XNOR2x2 cells carry a non-unate arc from ``A`` to ``Y`` beside
the two unate arcs that the slow library has. The timer links these cells to the slow library and
passes that extra arc by at the fast corner, so hold there is timed on the unate arcs alone.

Layout results
--------------

Runs of ``make pnr UNIT=<module>`` on the design of release 1.0, with each corner in a mode of its
own (the layout of ``crn_acq_in`` with one reader per ring was not run), on a machine shared with other jobs that kept it loaded well beyond its cores. ``crn_tracker``,
``crn_order``, ``crn_mem_br``, ``crn_contain``, ``crn_req_br`` and ``crn_xbar`` were run with four
threads, the others with three, up to four units at a time. Every unit passes: every net routed,
no violation from the router, no negative setup or hold slack at either corner, and the routed
netlist proved equal to the RTL. Cells count the standard cells placed, buffers of the repairs
included, without taps and fill. Area is that of the cells and macros, and utilisation their
share of the core. Worst negative slack is given per corner, followed by the total negative slack
where it is below zero.

.. list-table::
   :header-rows: 1
   :widths: 12 8 6 8 6 12 12 5 5 9 7 12

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Util.
     - Setup WNS, slow / fast (ps)
     - Hold WNS, slow / fast (ps)
     - DRC
     - Open nets
     - Equivalence
     - Layout (s)
     - Make target
   * - crn_acq_in
     - 62,294
     - 28
     - 14,747
     - 26.9%
     - 181.3 / 673.2
     - 50.7 / 17.4
     - 0
     - 0
     - equivalent
     - 969
     - ``make pnr UNIT=crn_acq_in``
   * - crn_circuit
     - 33,683
     - 0
     - 4,846
     - 50.6%
     - 170.6 / 668.0
     - 47.2 / 33.3
     - 0
     - 0
     - equivalent
     - 882
     - ``make pnr UNIT=crn_circuit``
   * - crn_xbar
     - 210,871
     - 160
     - 74,174
     - 26.7%
     - 104.3 / 494.7
     - 10.3 / 5.8
     - 0
     - 0
     - equivalent
     - 2,222
     - ``make pnr UNIT=crn_xbar``
   * - crn_mem_br
     - 51,735
     - 0
     - 6,963
     - 52.0%
     - 295.9 / 701.9
     - 49.0 / 31.4
     - 0
     - 0
     - equivalent
     - 507
     - ``make pnr UNIT=crn_mem_br``
   * - crn_req_br
     - 87,802
     - 128
     - 48,141
     - 26.8%
     - 275.1 / 555.2
     - 38.0 / 16.6
     - 0
     - 0
     - equivalent
     - 1,367
     - ``make pnr UNIT=crn_req_br``
   * - crn_tracker
     - 53,995
     - 0
     - 6,921
     - 28.1%
     - 275.9 / 610.6
     - 15.1 / 27.7
     - 0
     - 0
     - equivalent
     - 815
     - ``make pnr UNIT=crn_tracker``
   * - crn_ctl_net
     - 39,734
     - 0
     - 5,573
     - 49.8%
     - 327.7 / 614.0
     - 20.4 / 21.4
     - 0
     - 0
     - equivalent
     - 177
     - ``make pnr UNIT=crn_ctl_net``
   * - crn_order
     - 48,767
     - 0
     - 7,008
     - 49.1%
     - 155.5 / 883.4
     - 16.1 / 22.6
     - 0
     - 0
     - equivalent
     - 309
     - ``make pnr UNIT=crn_order``
   * - crn_contain
     - 44,978
     - 0
     - 6,499
     - 27.1%
     - 578.2 / 1193.4
     - 14.3 / 22.8
     - 0
     - 0
     - equivalent
     - 805
     - ``make pnr UNIT=crn_contain``
   * - crn_regs
     - 19,205
     - 0
     - 2,576
     - 54.1%
     - 428.5 / 663.3
     - 46.6 / 34.6
     - 0
     - 0
     - equivalent
     - 816
     - ``make pnr UNIT=crn_regs``
   * - crn_stats
     - 57,575
     - 0
     - 9,119
     - 26.6%
     - 524.0 / 757.6
     - 18.0 / 23.2
     - 0
     - 0
     - equivalent
     - 225
     - ``make pnr UNIT=crn_stats``

The ``crn_circuit`` row is of the table before multicast. Its layout was not repeated after the
table grew to ring sets, which took its synthesis from 27,651 cells to 45,546.

``make pnr`` goes on to the layout of a unit whose synthesis estimate misses the clock, and
reports the miss, because the repairs of layout can close such a path.

Before each corner had a mode of its own, hold at the fast corner failed on output ports that
registers drive directly: on ``rob_data_o`` of ``crn_tracker`` by 73.5 ps (TNS -93,426 ps), on
``tag_req_o`` and ``sub_rsp_o`` of ``crn_req_br`` by up to 7.0 ps, and in ``crn_xbar`` by 70.6 ps
at the slow corner and 131.6 ps at the fast one. The port clock then had one latency for both
corners, the arrival of the slow corner's tree, while the fast tree reaches the registers about
80 ps sooner, so the check asked the data to change that much later than a neighbour on the same
tree needs. The hold repair of ``crn_tracker`` stopped at its limit of buffers with the unit at
77,532 cells, and that of ``crn_xbar`` inserted about 82,000 buffers after global routing. With
the modes, every unit meets hold at both corners, ``crn_xbar`` by 5.8 ps at the fast corner.

``crn_xbar`` (about 170,000 cells before layout and 160 macros of 128 by 64 bits) is the largest
unit. Its first run, at 45% with a macro halo of 2 um and without the macro scripts below, was
stopped in detailed routing with 14,592 violations, most of them M4 spacing beside the macros'
pins. With the present configuration it routes without a violation in 2,222 s of layout.

Without the two macro scripts, ``crn_acq_in`` and ``crn_req_br`` did not route. At 25% with a
halo of 10 um across the pin side, detailed routing stopped with 1,531 violations in
``crn_acq_in`` and 16,486 in ``crn_req_br``, nearly all of them spacing, end-of-line and shorts on
M4 between pin wires and the macros' supply bars. In ``crn_acq_in``, an M5 track crossed the pins
of 9 of the 16 macros of 128 by 64 bits. Five of them held 1,464 of the violations, and the four
at the right edge of the die none. The other 7 held 38, and the 12 macros of 32 by 46 bits held
none. In ``crn_req_br``, the 63 macros whose pins an M5 track crossed held 13,692 of the
violations, and the other 65 held 2,265. Every macro had its pins on M4 tracks, in each of the
four orientations that the placer used.

With the two scripts as first written, which closed only the M5 tracks inside the pin edge,
``crn_acq_in`` routed without a violation and ``crn_req_br`` did not. That run was stopped in the
tenth pass of detailed routing, after 23 minutes of it. The count fell from 27,221 violations after
the first pass to 8,850 after the eighth, and rose to 10,078 after the ninth. Of the 8,850, 8,326
are M4 spacing. The router's report of the ninth pass places 7,183 of its 8,466 such markers between
an M4 shape that ends 0.023 um outside a macro's pin edge and the supply bar that starts 0.048 um
inside it, 0.071 um apart where the spacing table asks 0.072 um beside a shape wider than 0.024 um.
Every one of them lies on the track of a pin, 4,787 where the track runs beside a bar and 2,396
where the edge of its wire touches the edge of a bar. Such a pin was reached by a via on the M5
track 0.012 um outside the edge, and the shape is the patch that gives the via's M4 enclosure its
minimum area. The router counts that patch against the bar while it routes, but the check at the end
of the route takes the patch, the enclosure and the pin as one shape and does not. Closing the M4
tracks without a pin beside each bar at the pin edge, tried first, left the M4 spacing of the passes
as it was. A trial route from the global routes of that run, outside ``make pnr`` and cut short
after its second pass, ended with 4,982 violations at that check, most of them M2 and M5 line ends
and V4 cut spacing, many at the vias on that one M5 track, which every pin of a macro shared. With
that track closed as well, the same trial ended with 137 after its third pass, and went on to none.
``crn_req_br`` then routed in ``make pnr`` without a violation (see the table), and ``crn_acq_in``
still routes without one.

Gate-level simulation
---------------------

``make gate`` runs the netlist of ``make synth`` (the whole design, in
``build/synth/crn_switch-crn_switch/``) in the simulator with the platform's RVT cell models,
without their timing, and the models of the register-file macros in ``rtl/macro/``. A wrapper in
``dv/gate/`` gives the netlist the parameters and ports of ``crn_switch``, so the top-level
testbench runs on it unchanged. The wrapper holds the two internal vectors that the containment
tests read at zero, so those tests do not run on the netlist. ``GATE_TEST`` selects the test,
``stream_one`` by default.

``tb_gate`` starts the netlist from unknown register values with every input idle and known,
holds reset for 16 cycles and checks every output bit for 64 cycles after reset. It leaves out
the payloads, which are the contents of a control message (``acq_ctl_o`` data) and of the AXI
channels (the AW, W and AR fields of ``mem_req_o``, and the B and R fields but the valids and
readies of ``host_rsp_o`` and ``pe_rsp_o``) and the flit data of ``pe_data_o``. A payload means
nothing while its valid is low, and much of it comes from the macros, whose contents are unknown
until written. Every valid, ready, credit, side-band flag, interrupt, port reset and register
response bit is checked. With the payloads included the check fails on the control message data,
the memory ports' address channels and the R channels' ID, response and last bits.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Run
     - Result
   * - ``tb_gate``
     - every output but the payloads known in the 64 cycles after reset
   * - ``tb_top``, ``stream_one``, seed 1
     - passes, 46,751 checks in 7,602 cycles

``make gate`` took 1 minute 43 seconds of wall-clock time for both runs on a shared machine,
compiling the 1,164,962 cells of the netlist of ``make synth`` on the committed design. No other top-level test was run on the netlist.

Fixed paths
-----------

The whole design then missed 2222 ps by less than 1 ps, and by 50 ps with 100 ps held back. The
reported paths ran from a requester's quantum in the ledger of ``crn_xbar`` to a memory-port
scheduler's wait count, and from the round-robin pointer of the error log in ``crn_contain`` to the
log's queue. The estimate listed a deeper one from a context's stream number in ``crn_order`` to
the context's floor flag, and two from the read pointer of a memory context's outstanding queue in
``crn_mem_br``. Four changes followed, none of which moves a port's behaviour by a cycle, and the
top-level tests that reach them report the same checks and cycles as before.
With all four, the whole design meets 2222 ps with 34 ps to spare and misses by 23 ps with 100 ps
held back (see `Synthesis results`_).

In ``crn_order`` the stream number of each memory context selected the covered count of that
stream's head barrier, and the 64-bit compare with the context's oldest burst followed the select.
Each context's oldest burst is now compared with the head of every stream, and the stream number
selects one of the eight results. The unit's held-back build went from 22 ps to 66 ps of slack,
and its latest path there is now the compare itself.

In ``crn_mem_br`` the age of a context's oldest outstanding burst and the acknowledge state read by
``crn_order`` and ``crn_circuit`` came from the read select of the 32-entry outstanding queue. The
oldest burst is now held in a register ahead of a 31-entry queue, and a burst issued while the
queue is empty is written straight into that register. A context still holds 32 bursts and shows
a burst in the cycle after its issue. The unit's builds no longer list the age, but its held-back
build now has its latest path on the 64-bit beat count of a burst, with 2 ps left, where the build
before the change had 70 ps on that unchanged path. Its build at 2222 ps went from 43 ps to 13 ps,
on a path from the port ``fence_i`` into the outstanding queue.

The error log of ``crn_contain`` took the next source by comparing each source's index with the
last winner, encoded the winner and decoded it again to select the entry. It now keeps the sources
above the last winner as a mask and picks the lowest waiting source one-hot, in the same order as
before. The unit's slack went from 3 ps to 33 ps, and from 4 ps to 20 ps with 100 ps held back.

The ledger of ``crn_xbar`` added the quantum to each requester's credit before it compared the
result for the refill flags that gate the grant. It now registers the negated quantum and 16 beats
less the quantum beside the quantum, in the same stage, and compares the credit with them.
The unit's slack went from 49 ps to 69 ps, and from 28 ps to 50 ps with 100 ps held back, and
neither build of the unit has its latest path in the ledger any longer.

The whole design missed 2222 ps by 63 ps, and by 32 ps with 100 ps held back, on a path from a
virtual output queue's read pointer in ``crn_xbar`` through a memory-port scheduler's grant and the
burst report of ``crn_mem_br`` to the burst length that ``crn_tracker`` keeps for each tag. The
tracker decoded the report by tag and wrote the tag's length, issued, error and release state in
the cycle of the grant. It now registers the report as it arrives, decoded by tag, and applies it
to the tag table in the next cycle. Every reader of that state looks through the reports of the
cycle before, so the tracker behaves at its ports as it did, and the paths from the grant end at
the report registers. The paths from the report registers into the table's lookups stay inside
the tracker. A build of the design just before this change, whose other units had changed since
the miss was found, met 2222 ps with 69 ps to spare and had its latest path in ``crn_acq_in``.

Before that, the whole design missed 2222 ps by 13 ps, and by 118 ps with 100 ps held back, on the
admission path of ``crn_circuit``. It started at the round-robin pointer of the waiting commits,
selected the picked stream's entry and the contexts of its memory and processing ports, added and
compared their slot counts, and wrote the admitted context into the table in the same cycle. Builds
of the merged design differed by up to 150 ps on the paths into the context table. The pick is now
registered with the picked entry and decided in the next cycle, so the path into the table starts
at the registered entry. In the unit's held-back build the latest path now runs from the port
``commit_entry_i`` to the entry checks taken with the commit, which since multicast check the ring
of every port and the read budget in parallel and register one reason.

Earlier, the whole design missed 2222 ps by 93 ps on two kinds of path. One was the
64-bit difference of a descriptor's end and start sequence numbers in ``crn_mem_br``, loaded into
the burst's beat count. The other was the sum of ring base and ring size in ``crn_circuit`` that
checks that a ring ends inside the port's address space, which synthesis built as one ripple chain
of 38 full adders. The difference is now formed in two 32-bit halves with both upper results
ready, and the ring sum is taken above the low 12 bits, which must be zero for the ring to pass at
all.
