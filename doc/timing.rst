Careen-SW timing
================

Each unit is synthesized on its own at the slow corner of ASAP7 against one clock, ``clk_i``, at
2222 ps (450 MHz). The results below are estimates of synthesis. Layout and sign-off timing at both
corners are a separate step of the release.

Set-up
------

``make synth UNIT=<module>`` synthesizes one module as the top, with its default parameters
(``CrnCfgFull``, stream, port and requester 0). ``UNIT`` defaults to ``crn_switch``. The design is
read as the synthesis build (``CRN_RAM_MACRO`` defined), so every array above 4,096 bits becomes
register-file macros. The results go to ``build/synth/<unit>-<constraints>/``, where
``summary.txt`` holds cells, registers, area, slack, the ends of the latest path and the run time.
The target fails when synthesis fails, when its result cannot be read, or when the clock is
missed.

The standard cells are the regular-threshold NLDM libraries at the SS corner. The macros'
Liberty files are passed last and exist at the platform's one corner only, so macro timing is not
that of the slow corner. The cells that the platform bars (the weakest drive strengths, scan
flops and clock gates) are not used, and every register keeps the polarity of the RTL so that
equivalence checking can pair them.

``syn/crn_switch.sdc`` holds the clock and the port delays. Inputs arrive 30% of the period after
the clock edge and outputs are needed 30% of the period before the next one, so a path from an
input port to an output port has 40% of the period. ``syn/crn_margin.sdc`` adds a setup uncertainty of 100 ps to the same
constraints. ``SYN_SDC`` selects it, and a file ``syn/<unit>.sdc`` is used by default where one
exists.

Reading the slack
-----------------

The slack is that of the estimate of the layout (wires, clock tree and buffers at the ports).
Synthesis spends the time that a path does not need on smaller cells, so a unit that meets the
clock shows a slack near zero whatever its logic depth, and the latest path of such a build is
only one of many near that figure. Margin is therefore measured by a second build under
``syn/crn_margin.sdc``. A slack of zero or more there means that the unit meets 2222 ps with at
least 100 ps to spare.

The build folder also holds a timing report with ideal clocks and wire loads by fan-out alone,
before buffers are added. It shows long delays on nets of high fan-out that layout repairs, and its
slack is not used here.

Results
-------

Runs on the committed design. The run time is that of the build at 2222 ps. The builds of
``crn_acq_in``, ``crn_circuit``, ``crn_contain`` and ``crn_switch`` ran on two cores.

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
     - 53,090
     - 14,191
     - 38
     - 41
     - ``u_desc.head_q[2]`` to ``u_desc.issued_q[59]``
     - 50
     - ``make synth UNIT=crn_acq_in``
   * - crn_circuit
     - 27,862
     - 5,625
     - 4
     - 3
     - ``pick_entry_q[113]`` to ``ctx_q[15]``
     - 23
     - ``make synth UNIT=crn_circuit``
   * - crn_xbar
     - 160,916
     - 39,312
     - 26
     - -20
     - ``u_queue.gen_req[2].gen_voq[1].u_voq.gen_flops.read_ptr_q[4]`` to ``grant_o[46]``
     - 18
     - ``make synth UNIT=crn_xbar``
   * - crn_xbar_pe
     - 4,563
     - 705
     - 6
     - 8
     - ``ctx_i[5]`` to ``gap_ready_o[6]``
     - 7
     - ``make synth UNIT=crn_xbar_pe``
   * - crn_xbar_sched
     - 844
     - 149
     - 13
     - 48
     - ``round_i`` to ``grant_o[0]``
     - 0
     - ``make synth UNIT=crn_xbar_sched``
   * - crn_xbar_ledger
     - 1,731
     - 244
     - 3
     - 0
     - ``backlog_i[0]`` to ``credit_q[2][5]``
     - 0
     - ``make synth UNIT=crn_xbar_ledger``
   * - crn_xbar_queue
     - 144,463
     - 37,382
     - 10
     - 2
     - ``sw_cfg_i[109]`` to ``gen_port[2].u_bank.held_q[7]``
     - 27
     - ``make synth UNIT=crn_xbar_queue``
   * - crn_mem_br
     - 29,735
     - 7,669
     - 3
     - 15
     - ``gen_ctx[1].u_ctx.in_desc_q[102]`` to ``gen_ctx[1].u_ctx.burst_beats_q[62]``
     - 5
     - ``make synth UNIT=crn_mem_br``
   * - crn_req_br
     - 61,083
     - 12,318
     - 41
     - 12
     - ``u_wr_split.u_ax_fifo.gen_flops.read_ptr_q`` to ``u_wr_split.gen_seg_q[4]``
     - 12
     - ``make synth UNIT=crn_req_br``
   * - crn_tracker
     - 32,090
     - 6,825
     - 30
     - 2
     - ``scan_ptr_q[1]`` to ``err_q[1]``
     - 11
     - ``make synth UNIT=crn_tracker``
   * - crn_ctl_net
     - 33,958
     - 9,464
     - 3
     - 5
     - ``resp_valid_i[4]`` to ``resp_ready_o[5]``
     - 2
     - ``make synth UNIT=crn_ctl_net``
   * - crn_order
     - 32,796
     - 7,681
     - 10
     - 14
     - ``head_covered_q[320]`` to ``write_error_cover_q[5]``
     - 2
     - ``make synth UNIT=crn_order``
   * - crn_contain
     - 42,121
     - 9,005
     - 1
     - 43
     - ``u_log.last_q[3]`` to ``u_log.slot_q[336]``
     - 139
     - ``make synth UNIT=crn_contain``
   * - crn_regs
     - 14,200
     - 3,061
     - 116
     - 128
     - ``fence_i[0]`` to ``errlog_pop_o``
     - 7
     - ``make synth UNIT=crn_regs``
   * - crn_stats
     - 52,566
     - 13,102
     - 204
     - 239
     - ``snap_q[7]`` to a counter of ``gen_acq[5]``
     - 7
     - ``make synth UNIT=crn_stats``
   * - crn_fifo
     - 1,015
     - 263
     - 643
     - 543
     - ``clear_i`` to ``gen_flops.data_q[1][57]``
     - 0
     - ``make synth UNIT=crn_fifo``
   * - crn_ram_1r1w
     - 542
     - 1
     - 558
     - 458
     - ``gen_macro.read_row_q`` to ``rdata_o[198]``
     - 1
     - ``make synth UNIT=crn_ram_1r1w``
   * - crn_switch
     - 1,153,663
     - 276,090
     - 75
     - -73
     - ``u_contain.stream_q[16]`` to ``u_order.slot_ok_q[5]``
     - 825
     - ``make synth UNIT=crn_switch``

The held-back column was measured by the same target with ``SYN_SDC=syn/crn_margin.sdc``. Every
unit and the whole design meet the clock. With 100 ps held back, the whole design misses it by
73 ps on a path from the read pointer of a virtual output queue in ``crn_xbar`` to the burst
length register of ``crn_tracker``. Neither unit changed since the previous held-back build of the
whole design, which met it with 88 ps to spare, so the difference is that of two builds of a
slightly different design, and this path is not fixed yet. Every unit meets it except
``crn_xbar``, which misses by 20 ps on the path from the port ``sw_cfg_i`` (the
weights) to the port ``grant_o`` of a memory-port scheduler. That path has 40% of the period
between the two port delays of the constraints, and in the whole design both its ends are
registers. It runs through the memory-port schedulers only, and the held-back build
of the unit met by 29 ps before the processing link schedulers were added to it. The rows of
``crn_circuit`` was measured after admission was split into a pick and a decision (see `Fixed
paths`_). The ``crn_switch`` row was measured on the feature-complete design, with the fixes of
the third design review and the merged teardown acknowledge state. The rows of ``crn_acq_in`` and ``crn_order`` on the design with
the processing egress, containment and the barrier rework together, and the rows of ``crn_xbar``
and ``crn_xbar_pe`` on the design with the processing egress but without containment. The ``crn_regs`` row was measured with several module register accesses outstanding and the
fence marks of the held window accesses. Its latest path runs between two ports and has 40% of the
period between the port delays, and its held-back build ends on the path from the held read
address to the read response store. The other
rows were measured on earlier designs whose units they cover are unchanged. Before the ring end check and the burst length subtract were shortened, the whole design missed the clock by 93 ps on those
two paths (see `Fixed paths`_). The rows of ``crn_xbar_sched`` and ``crn_xbar_ledger`` were measured after the
ledger began to read ``QUANTUM``; the ledger forms its 8-by-8 products in a register stage of
their own.
``crn_fifo`` and ``crn_ram_1r1w`` are measured at their default parameters (a flop FIFO of 4 by
64 bits and a RAM of 256 by 512 bits in sixteen macros). The whole design takes about 3 GB of
memory and under five minutes of processor time for one build.

Fixed paths
-----------

The register block with several module register accesses outstanding met 2222 ps with 100 ps held
back by only 5 ps, on paths from the held address through its region decode, which fans out to
every read multiplexer, and from the request queue's head pointer to ``host_req_valid_o``. The
regions are now decoded as the address is taken and the head entry is kept in a register of its
own, which gave 36 ps, and 128 ps with the fence marks of the held window accesses.

The whole design missed 2222 ps by 169 ps when the teardown output of ``crn_circuit`` first merged
the failed contexts of a stream. The path ran from the outstanding-burst queue of a circuit
context in ``crn_mem_br``, through that context's acknowledge state, into a per-stream tree of
three 64-bit compares that picked the lowest oldest position, and ended at ``mem_stop_ack_o``.
Every pair of contexts is now compared once, in parallel and for all streams, and each stream
selects the context that is older than every other pending one, so the path holds one compare.
The whole design then met the clock with 75 ps of slack, and the unit took 3,260 fewer cells.

The whole design missed 2222 ps by 13 ps, and by 118 ps with 100 ps held back, on the admission
path of ``crn_circuit``. It started at the round-robin pointer of the waiting commits, selected the
picked stream's entry and the contexts of its memory and processing ports, added and compared
their slot counts, and wrote the admitted context into the table in the same cycle. Builds of the
merged design differed by up to 150 ps on the paths into the context table. The pick is now
registered with the picked entry and decided in the next cycle, so the path into the table starts
at the registered entry. In the unit's held-back build the latest path now runs from the port
``commit_entry_i`` to the ring check taken with the commit.

Before that, the whole design missed 2222 ps by 93 ps on two kinds of path. One was the
64-bit difference of a descriptor's end and start sequence numbers in ``crn_mem_br``, loaded into
the burst's beat count. The other was the sum of ring base and ring size in ``crn_circuit`` that
checks that a ring ends inside the port's address space, which synthesis built as one ripple chain
of 38 full adders. The difference is now formed in two 32-bit halves with both upper results
ready, and the ring sum is taken above the low 12 bits, which must be zero for the ring to pass at
all.
