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
an output port has 40% of the period. The reset input is timed like any other input, as recovery
and removal at the registers.

The minimum delays are 40 ps on the inputs and -40 ps on the outputs. Two neighbouring units split
the hold of a path between them: the sending unit's outputs must change no sooner than 40 ps after
the clock edge, and the receiving unit takes its inputs to change no sooner than that, so the two
budgets add up. With -20 ps on the outputs, as before, a unit could let an output change 20 ps
after the edge while its neighbour's hold repair counted on 40 ps.

Every input but the clock is driven by the platform's ``BUFx2_ASAP7_75t_R``, the cell that layout
puts on every port, so an input arrives with the transition of a neighbour's port buffer and not
as an ideal edge. Every output drives the input pins of four such buffers, 2.3 fF at the fast
library's pin capacitance, the larger of the two corners. That load stands for a neighbour's port
buffer and the wire to it. The length of that wire is not known until the units are placed in the
switch, so the load is an allowance, not a measurement.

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

Runs at 2222 ps and with 100 ps held back (``SYN_SDC=syn/crn_margin.sdc``), on the committed text.
Each unit's row is of that unit read from its own sources alone, and the last row is of the whole
design. The rows of ``crn_xbar`` and ``crn_switch`` were built again after the change to the
circuit scheduler for streams with several rings, one build at a time with a thread per core. The
other units' sources did not change with it, and their rows are of the builds before it, one or
two at a time with two threads each. Every build ran on a machine shared with layout runs and
simulations. The run time is that of the build at 2222 ps.

.. list-table::
   :header-rows: 1
   :widths: 12 9 9 7 9 34 6 14

   * - Unit
     - Cells
     - Registers
     - Slack (ps)
     - Slack, 100 ps held back (ps)
     - Latest path
     - Run time (s)
     - Make target
   * - crn_acq_in
     - 102,766
     - 24,974
     - 18
     - 61
     - ``u_segbuf.write_ptr_q[1]`` to ``u_segbuf.u_ram.gen_macro.gen_row[1].gen_col[0].gen_128x64.u_macro/ren_in``
     - 23
     - ``make synth UNIT=crn_acq_in``
   * - crn_circuit
     - 45,017
     - 11,555
     - 51
     - 12
     - ``commit_entry_i[399]`` to ``request_check_q[5]``
     - 4
     - ``make synth UNIT=crn_circuit``
   * - crn_xbar
     - 168,574
     - 40,847
     - 63
     - 49
     - ``u_queue.gen_req[1].gen_voq[0].u_voq.gen_flops.read_ptr_q[4]`` to ``grant_o[84]``
     - 43
     - ``make synth UNIT=crn_xbar``
   * - crn_mem_br
     - 41,070
     - 10,679
     - 13
     - 57
     - ``fence_i`` to ``cdat_ready_q[7]``
     - 4
     - ``make synth UNIT=crn_mem_br``
   * - crn_req_br
     - 60,519
     - 12,356
     - 23
     - 1
     - ``clear_i`` to ``sub_rsp_o[533]``
     - 7
     - ``make synth UNIT=crn_req_br``
   * - crn_tracker
     - 45,467
     - 7,839
     - 1
     - 10
     - ``req_fence_i[2]`` to ``tag_id_o[1]``
     - 21
     - ``make synth UNIT=crn_tracker``
   * - crn_ctl_net
     - 34,041
     - 9,463
     - 3
     - 8
     - ``resp_valid_i[4]`` to ``resp_ready_o[7]``
     - 5
     - ``make synth UNIT=crn_ctl_net``
   * - crn_order
     - 53,908
     - 12,905
     - 26
     - 51
     - ``slot_oldest_q[66]`` to ``slot_ok_q[1]``
     - 5
     - ``make synth UNIT=crn_order``
   * - crn_contain
     - 40,108
     - 9,051
     - 6
     - 13
     - ``u_log.slot_valid_q[1]`` to ``u_log.slot_q[1696]``
     - 12
     - ``make synth UNIT=crn_contain``
   * - crn_regs
     - 29,588
     - 5,557
     - 42
     - 1
     - ``ar_addr_q[2]`` to ``u_read_order.data_q[222]``
     - 4
     - ``make synth UNIT=crn_regs``
   * - crn_stats
     - 52,552
     - 13,102
     - 94
     - 167
     - ``snap_q[7]`` to ``gen_acq[6].gen_counter[7].gen_used.u_counter.count_q[15]``
     - 3
     - ``make synth UNIT=crn_stats``
   * - crn_switch
     - 1,529,229
     - 368,420
     - 112
     - 87
     - ``u_regs.gen_stream[2].u_stream.cfg_q[5]`` to ``u_circuit.request_check_q[9]``
     - 613
     - ``make synth``

Every unit and the whole design meet 2222 ps, also with 100 ps held back, ``crn_req_br`` and
``crn_regs`` by 1 ps there, and ``crn_tracker`` meets 2222 ps by 1 ps. The latest paths of
``crn_xbar`` run from the read pointer of a requester's virtual output queue to the grant of a
memory port's scheduler. The whole design's latest path runs from a stream's configuration
register in ``crn_regs`` to the admission checks that ``crn_circuit`` registers, at 2222 ps and
with 100 ps held back alike. A change anywhere in the text moves these figures by tens of
picoseconds: builds of texts between the first multicast text and release 1.1 gave from -100 ps
to +40 ps at 2222 ps (see `Fixed paths`_).

Layout
------

``make pnr`` lays out each unit that ``crn_switch`` instantiates, one after the other, and
``make pnr UNIT=<module>`` lays out one. Each unit is laid out whole, with its default parameters,
as in synthesis. The whole design, at about 1.5 million cells, is not laid out in one piece: the
layout is taken unit by unit. The paths between units are timed at the slow corner only by the
whole-design synthesis above, and at the fast corner on the routed units joined together (see
`Paths between units`_). Each unit goes through four steps, in ``build/pnr/<unit>/``:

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
2 um around each macro. Pins sit one routing track apart. ``crn_contain``, ``crn_stats``,
``crn_tracker`` and ``crn_regs`` have from 9,000 to 11,000 port bits, more than the pin sites at
the edge of such a die, and are laid out at 25%. ``crn_regs`` reached 10,888 port bits with the
registers of rings on several memory ports, and its floorplan at 45% had 8,472 pin sites. In ``crn_acq_in``, ``crn_req_br`` and ``crn_xbar`` the macros take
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

Paths between units
~~~~~~~~~~~~~~~~~~~

A unit's own layout times its ports against the budgets of `Constraints`_, not against its
neighbours. ``make pnr-join`` times the paths between the routed units, and ``make pnr`` of every
unit runs it as its last step. It joins the routed netlist of every unit, each with the parasitics
extracted from its own layout, by the switch's netlist, and times the result at the fast corner.
Hold is the check that it is for, and setup at the fast corner is reported beside it at no extra
cost. Setup between units at the slow corner rests on the 30% budgets and the whole-design
synthesis.

The switch's netlist is built from the RTL. The design is elaborated with its hierarchy, in which
each set of parameter values of a unit is a module of its own, and the top is synthesized with each
of these modules as a black box. The netlist then holds the 23 unit instances, the top's 60 gates
(the terms of the containment quiet report and the handshakes that the statistics count) and the
wires between them. Every unit is laid out
once, at its default parameters, and that layout is used for each of its instances: stream 0 of
``crn_acq_in`` for all eight acquisition inputs, port 0 of ``crn_mem_br`` for the four memory
bridges and requester 0 of ``crn_req_br`` for the three requester bridges. The other instances
have the same ports, but their logic differs where those parameters are used, so they are timed on
a layout that is not their own.

Each unit's clock tree starts at its clock pin and reaches its registers with an insertion delay of
its own. The switch's tree is taken to balance the units, as a top-level clock tree synthesis would
when it builds a tree to the units' clock pins. It reaches each pin late enough that the middle of
the unit's window of arrivals (from the earliest to the latest arrival at the clock pins of its
registers and macros) falls at the same time in every unit, and the switch's ports are timed
against the port clock at that time. Each unit is therefore timed on a clock of its own, defined
at the pins that its clock port drives, propagated through its tree and given as source latency
that time less the middle of the unit's window. The model leaves out the top-level tree's own skew,
its derates and any difference between its early and late delay, and the balance is struck at the
fast corner alone. A layout of the switch must build a tree that matches it, or take the skew that
remains off the slacks reported here.

The wires between units have no parasitics, because the units are not placed in the switch. A net
from one unit to another keeps the parasitics of its part inside the sending unit. Its part inside
the receiving unit, from the port to the input buffer, is left out too, because the timer joins
the parasitics of a net at its driver. The wire from one unit to the next is thus timed with no
delay, so data reaches the receiving unit early: on the safe side for hold and on the unsafe side
for setup. The switch's inputs have the driving cell and its outputs the load of `Constraints`_.
Only the fast libraries are read here, so, unlike the units' own timing, the non-unate arcs of
``XOR2x2`` and ``XNOR2x2`` are timed.

The step writes ``build/pnr/crn_switch/join.txt``. It gives each instance's latency and window,
the worst hold and setup path into each instance from the other units and from the switch's
inputs, the worst from the units to the switch's outputs, and the worst slack of all paths, those
inside the units included. ``syn/pnr/summary.py`` prints one line from it. The step fails on
negative slack, on a unit without a routed netlist or parasitics, on an instance or output that no
path from another unit reaches, and on a line that it cannot read. A unit without a layout is left
as an empty box, so the other units are still timed, but the step then fails and names it.

Layout results
--------------

Runs of ``make pnr`` of every unit on the committed text, with two to four threads and up to three
runs at a time on a machine shared with simulations, then ``make pnr-join`` on the eleven layouts.
The ten units other than ``crn_xbar``, whose sources did not change with the mend of the circuit
scheduler, gave the same figures as in the runs before it, but for the layout times, which follow
the load of the machine. Every unit passes:
every net routed, no violation from the router, no negative setup or hold slack at either corner,
and the routed netlist proved equal to the RTL. Cells count the
standard cells placed, buffers of the repairs included, without taps and fill. Area is that of the
cells and macros, and utilisation their share of the core.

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
     - 124,969
     - 28
     - 23,259
     - 27.4%
     - 148.7 / 553.1
     - 48.3 / 14.5
     - 0
     - 0
     - equivalent
     - 1192
     - ``make pnr UNIT=crn_acq_in``
   * - crn_circuit
     - 58,829
     - 0
     - 8,785
     - 51.6%
     - 152.0 / 680.5
     - 16.0 / 18.7
     - 0
     - 0
     - equivalent
     - 679
     - ``make pnr UNIT=crn_circuit``
   * - crn_xbar
     - 215,494
     - 160
     - 74,643
     - 26.9%
     - 72.3 / 478.3
     - 38.9 / 4.3
     - 0
     - 0
     - equivalent
     - 1272
     - ``make pnr UNIT=crn_xbar``
   * - crn_mem_br
     - 51,925
     - 0
     - 7,052
     - 51.8%
     - 532.7 / 713.1
     - 42.6 / 16.0
     - 0
     - 0
     - equivalent
     - 448
     - ``make pnr UNIT=crn_mem_br``
   * - crn_req_br
     - 88,670
     - 128
     - 48,138
     - 26.8%
     - 245.7 / 538.3
     - 43.0 / 12.4
     - 0
     - 0
     - equivalent
     - 1987
     - ``make pnr UNIT=crn_req_br``
   * - crn_tracker
     - 54,193
     - 0
     - 6,905
     - 28.1%
     - 269.2 / 580.4
     - 15.4 / 6.2
     - 0
     - 0
     - equivalent
     - 471
     - ``make pnr UNIT=crn_tracker``
   * - crn_ctl_net
     - 40,092
     - 0
     - 5,605
     - 50.2%
     - 198.0 / 552.0
     - 27.0 / 21.3
     - 0
     - 0
     - equivalent
     - 355
     - ``make pnr UNIT=crn_ctl_net``
   * - crn_order
     - 64,511
     - 0
     - 9,611
     - 50.0%
     - 112.2 / 883.6
     - 21.1 / 24.0
     - 0
     - 0
     - equivalent
     - 560
     - ``make pnr UNIT=crn_order``
   * - crn_contain
     - 45,268
     - 0
     - 6,517
     - 27.2%
     - 634.9 / 1181.3
     - 16.0 / 23.9
     - 0
     - 0
     - equivalent
     - 487
     - ``make pnr UNIT=crn_contain``
   * - crn_regs
     - 41,811
     - 0
     - 5,423
     - 30.7%
     - 420.4 / 662.2
     - 65.6 / 25.5
     - 0
     - 0
     - equivalent
     - 393
     - ``make pnr UNIT=crn_regs``
   * - crn_stats
     - 57,713
     - 0
     - 9,120
     - 26.6%
     - 494.9 / 752.1
     - 19.3 / 22.8
     - 0
     - 0
     - equivalent
     - 571
     - ``make pnr UNIT=crn_stats``

``make pnr`` goes on to the layout of a unit whose synthesis estimate misses the clock, and
reports the miss, because the repairs of layout can close such a path. No unit of the committed
text misses it.

Paths between units, measured
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-join`` on the layouts above timed the 23 instances at the fast corner in 589 s. Every
path meets hold and setup. The worst hold slack of all paths, those inside the units included, is
7.0 ps and the worst setup slack 625.2 ps. The table gives the worst hold path into each unit from
the other units and from the switch's inputs, over the instances of that unit.

.. list-table::
   :header-rows: 1
   :widths: 12 9 31 9 31

   * - Into
     - From units, hold (ps)
     - Worst path from a unit
     - From inputs, hold (ps)
     - Worst path from an input
   * - crn_acq_in
     - 96.0
     - ``u_circuit/next_q[2009]`` to ``gen_acq[5].u_acq_in/u_stream.seg_addr_q[51]``
     - 58.0
     - ``acq_data_i[193]`` to ``gen_acq[0].u_acq_in/u_link.in_data_q[193]``
   * - crn_circuit
     - 53.5
     - ``gen_mem[2].u_mem_br/gen_ctx[1].u_ctx.out_seq[9]`` to ``u_circuit/ack_q[346]``
     - 149.0
     - ``rst_ni`` to ``u_circuit/next_q[142]``
   * - crn_xbar
     - 80.8
     - ``gen_req[0].u_req_br/u_wdata.u_out_fifo.gen_flops.data_q[0][379]`` to ``u_xbar/u_queue.gen_req[0].u_in.gen_flops.data_q[1][379]``
     - 100.7
     - ``pe_credit_i[2]`` to ``u_xbar/gen_pe[1].u_pe.ctl_credit_q[0]``
   * - crn_mem_br
     - 71.6
     - ``u_xbar/u_queue.gen_port[2].u_bank.u_out.gen_flops.data_q[1][45]`` to ``gen_mem[2].u_mem_br/u_w_out.gen_flops.data_q[1][45]``
     - 44.9
     - ``mem_rsp_i[291]`` to ``gen_mem[0].u_mem_br/r_q[290]``
   * - crn_req_br
     - 48.6
     - ``u_tracker/rob_data_q[653]`` to ``gen_req[0].u_req_br/u_rob.gen_bank[1].u_bank.gen_macro.gen_row[0].gen_col[2].gen_128x64.u_macro/wdata_in[13]``
     - 60.1
     - ``pe_req_i[1423]`` to ``gen_req[2].u_req_br/u_wr_split.u_ax_fifo.gen_flops.data_q[0][34]``
   * - crn_tracker
     - 55.5
     - ``gen_mem[2].u_mem_br/r_q[188]`` to ``u_tracker/rd_data_q[1209]``
     - 144.3
     - ``rst_ni`` to ``u_tracker/report_hit_q[75]``
   * - crn_ctl_net
     - 86.2
     - ``gen_acq[7].u_acq_in/u_link.gen_event[0].u_event.gen_flops.data_q[1][45]`` to ``u_ctl_net/host_event_msg_q[45]``
     - 34.6
     - ``trig_event_i[21]`` to ``u_ctl_net/trig_data_q[21]``
   * - crn_order
     - 63.7
     - ``gen_mem[0].u_mem_br/gen_ctx[1].u_ctx.out_seq[19]`` to ``u_order/slot_oldest_q[83]``
     - 138.5
     - ``rst_ni`` to ``u_order/ring_set_q[2]``
   * - crn_contain
     - 58.5
     - ``u_tracker/err_q[24]`` to ``u_contain/err_q[24]``
     - 47.8
     - ``pe_req_i[1377]`` to ``u_contain/gen_axi_pe[1].u_axi.aw_q[0]``
   * - crn_regs
     - 78.5
     - ``u_circuit/done_q[4]`` to ``u_regs/gen_stream[4].u_stream.deciding_q``
     - 60.2
     - ``reg_req_i[39]`` to ``u_regs/w_strb_q[0]``
   * - crn_stats
     - 59.4
     - ``gen_acq[6].u_acq_in/stat_q[8]`` to ``u_stats/acq_q[116]``
     - 68.7
     - ``host_req_i[0]`` to ``u_stats/gen_req[0].gen_used.read_err_q``

The worst hold path from the units to the switch's outputs has 17.8 ps, from
``u_xbar/gen_pe[0].u_pe.data_q[503]`` to ``pe_data_o[503]``. The balanced clock
of the switch reaches each unit's clock pin with a latency from 0 ps (``crn_xbar``, whose registers
are clocked 261.5 ps to 315.5 ps after its pin) to 187.1 ps (``crn_regs``, 92.9 ps to 109.8 ps).

``crn_xbar`` (about 170,000 cells before layout and 160 macros of 128 by 64 bits) is the largest
unit. Its first run, at 45% with a macro halo of 2 um and without the macro scripts below, was
stopped in detailed routing with 14,592 violations, most of them M4 spacing beside the macros'
pins. With the present configuration it routes without a violation (see the table above).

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
tests read at zero, so those tests do not run on the netlist. ``share_design`` probes the
schedulers, the ledger and the tracker, and stops at once on the netlist (``CRN_GATE``). ``GATE_TESTS`` lists the tests,
by default ``stream_one`` and ``mc_wrap`` (one stream to four rings and one to two, rings of
different sizes wrapping on the trigger beat), each with seed 1.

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
     - passes, 48,853 checks in 7,573 cycles
   * - ``tb_top``, ``mc_wrap``, seed 1
     - passes, 85,361 checks in 7,327 cycles: one stream to four rings and one to two, every
       ring read back

``make gate`` took about 7 minutes of wall-clock time for the three runs on a shared machine,
beside a whole-design synthesis and a unit's layout, compiling the 1,529,229 cells of the netlist
of ``make synth`` on the committed text. No other
top-level test was run on the netlist.

Fixed paths
-----------

A correction of the lost-ring unit's distance changed the netlist of ``crn_acq_in``, and its build
with 100 ps held back then missed by 1 ps on a path from ``ring_lost_i`` to ``desc_o``, where the
text before the correction had 31 ps. The loss pulse cleared a ring's owing flag ahead of the
segment buffer's search for the oldest owed position, and the room for the rest of the open
segment, compared from that occupancy, held back the end of every ring's descriptor. The room is
now compared for each ring's distance on its own, and the owing flags only mask the results,
which is the same test. The acquisition input's unit test prints the same output for each of its
four seeds as before. ``make synth UNIT=crn_acq_in`` then met 2222 ps with 83 ps to spare, and
with 61 ps with 100 ps held back, and the whole design met it with 126 ps (see
`Synthesis results`_).

In ``crn_mem_br`` the ready of each stream's write data came from the read select of the W queue,
through the decode of the head burst's kind and stream and a compare of each beat's port number,
and a stream unit chooses the read of its segment buffer from that ready in the same cycle. Paths
from the W queue's read pointer to the read enable of the segment buffer's macros came next after
the leading path of the whole design. The head burst is now held in a register ahead of a queue of
seven, with its stream decoded, and the readies are registered a cycle ahead from the next head
and the next count of the W beat queue. Only the fence is combined with them after the register,
and they no longer wait for the streams' valids. The W queue still holds eight bursts and shows a
queued burst in the next cycle. The port number that came with each beat is gone, since every ring
has a write data channel of its own. The issue pulse and length of each stream now leave from flops
of their own, the first sequence number of a context's oldest burst is held at zero while nothing
is outstanding, so that ``ack_o`` shows it straight from the register, and the input register of
a context checks every stream's head descriptor against the port in parallel before the context's
stream picks one result.

The beat count that a gap record carries was a 64-bit difference taken in two halves, with the
upper half picked by the borrow of the lower one before the burst register. Synthesis built each
half as a ripple chain, and the path from the context's input register took nearly the whole
cycle. The difference is now taken in four parts of 16 bits, each above the lowest both with and
without a borrow, and the borrows pick the parts after the burst register. The issue stage loads
the count in every cycle, since only a gap record reads it, and not behind the grant.

None of these changes moves a port's behaviour by a cycle. The top-level tests of streams, memory
errors, memory containment, requester arbitration and multicast report the same checks and cycles
as before. A whole-design build of the text with these changes and without the fix of the
processing packet grant below (``make synth``) missed 2222 ps by 50 ps, on a path from one
acquisition input through the processing packet grant of the crossbar to the processing reader of
another, and none of the latest paths that it listed started or ended in ``crn_mem_br``.
In its estimate of the bridge's contexts every path left at least 82 ps, and the latest
register-to-register path, the age of the oldest burst, 485 ps. ``make synth UNIT=crn_mem_br``
meets 2222 ps with 43 ps to spare, its latest path running from ``fence_i`` into the W queue.

The whole design with rings on several memory ports missed 2222 ps by 100 ps (``make synth``,
1,436,354 cells, 326,468 registers) on a path through three units. It started at a ring's head
index in the descriptor queue of one acquisition input and ran through that ring's hold flag and
the search for the free position in the segment buffer, to the abandonment test and the packet
offer of the input's processing reader. It went on through the processing packet grant and the
beat pop of ``crn_xbar_pe``, into another acquisition input, and ended at its processing reader's
gap sequence register. Earlier builds began the same path at the write position of the segment
buffer. In the build of ``crn_acq_in`` alone the part from the pop to the gap sequence register
took about 540 ps. The held-back build of the same text missed by 21 ps with its latest path in
the lost-ring unit ``crn_acq_in_lost``, and its estimate gave the acquisition input's share of the
processing path, from the write position to the backlog and the packet offer, as missing its
budget by up to 97 ps. Four changes broke the chain, none of which moves a port's behaviour by a
cycle. The top-level tests of the processing copy (each ``pe_`` test, ``contain_pe_copy``,
``contain_pe_open_segment`` and ``cover_pe_gap_position``, with seed 1) report the same checks and
cycles as before.

* The processing reader took the free position of the segment buffer to see whether the writer's
  next beat would overwrite its oldest undelivered beat. It now takes the writer's space flag,
  which is the same test, and the segment buffer forms that flag from each ring's distance on its
  own, without the search for the oldest.
* A ring's hold flag was formed from its pending bits with its own head masked out, and the head
  added back. It is now formed from the pending bits and the head flag alone.
* The processing reader formed its gap event from the oldest undelivered position after the pop.
  It now forms the event for both outcomes of the beat on the link, and the pop selects one.
* ``crn_xbar_pe`` chose the control lane from the grant of its arbiter. It now chooses it from the
  requests, because the arbiter grants whenever one is made.

With the four changes the whole design met 2222 ps (``make synth``, slack 0 ps, 1,412,491 cells,
327,122 registers) and met it with 100 ps held back (slack 37 ps). The latest path of both builds
ran inside one acquisition input, from the rings in force of the stream stage (``force_q``) to a
distance register of the lost-ring unit ``crn_acq_in_lost``. The descriptor queue's flags for the
index values past its 17 entries had added 15 registers a flag in each input, and they went again
once the flags were written at the entries alone. The stream stage now also registers the ring of
a single-ring stream with the rings in force, because the lost-ring unit takes it at the start of
that path. On that text, still without the changes to the lost-ring unit, the memory bridge and
the staging of the rings, the whole design met 2222 ps with 9 ps to spare (1,401,251 cells,
326,284 registers) and missed by 12 ps with 100 ps held back. The latest path of both builds
started at that register and lay in the lost-ring unit, about 2,090 ps of logic after it. No
path through the processing packet grant was among the paths that the estimate of either build
listed, and every listed path outside the lost-ring unit had 191 ps or more of slack with 100 ps
held back. The lost-ring unit now works out a ring's distance in four 16-bit parts, one a cycle,
and takes the ring's origin, base and last segment in the cycle of its pulse (see the
architecture's acquisition input). The text with all these changes met 2222 ps with 115 ps to
spare.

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
