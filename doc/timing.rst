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

Runs on the committed design. The run time is that of the build at 2222 ps.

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
     - 46,521
     - 12,415
     - 57
     - 63
     - ``u_desc.head_q[0]`` to ``u_stream.trig_rec_o[27]``
     - 4
     - ``make synth UNIT=crn_acq_in``
   * - crn_circuit
     - 18,183
     - 3,837
     - 49
     - 25
     - ``commit_entry_i[521]`` to ``request_ring_ok_q[4]``
     - 9
     - ``make synth UNIT=crn_circuit``
   * - crn_xbar
     - 150,925
     - 37,902
     - 29
     - 29
     - ``u_queue.gen_req[0].gen_voq[2].u_voq.gen_flops.read_ptr_q[4]`` to ``grant_o[35]``
     - 39
     - ``make synth UNIT=crn_xbar``
   * - crn_xbar_sched
     - 713
     - 119
     - 27
     - 60
     - ``round_i`` to ``grant_o[0]``
     - 1
     - ``make synth UNIT=crn_xbar_sched``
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
     - 16,192
     - 4,177
     - 30
     - 75
     - ``slot_stream_q[1]`` to ``slot_ok_q[0]``
     - 2
     - ``make synth UNIT=crn_order``
   * - crn_contain
     - 40,912
     - 8,990
     - 25
     - 8
     - ``u_log.last_q[1]`` to ``u_log.slot_q[1673]``
     - 8
     - ``make synth UNIT=crn_contain``
   * - crn_regs
     - 11,167
     - 2,579
     - 371
     - 237
     - ``stats_rd_ready_i`` to ``errlog_pop_o``
     - 1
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
     - 930,844
     - 233,255
     - 33
     - 33
     - ``g_mem[2].u_mem_br.gen_ctx[0].u_ctx.in_stream_q[1]`` to ``u_order.slot_ok_q[4]``
     - 177
     - ``make synth UNIT=crn_switch``

The held-back column was measured by the same target with ``SYN_SDC=syn/crn_margin.sdc``. Every
unit meets the clock on its own, also with 100 ps held back, and so does the whole design. The
whole-design row was measured on the design after the ring end check and the burst length subtract
were shortened; before that change the whole design missed the clock by 93 ps on those two paths.
The row is that of the design with the statistics counters, and its held-back build ended on a
memory bridge's descriptor register to its burst length register. The statistics counters added
12,044 registers to the whole design.
``crn_fifo`` and ``crn_ram_1r1w`` are measured at their default parameters (a flop FIFO of 4 by
64 bits and a RAM of 256 by 512 bits in sixteen macros). The whole design takes about 3 GB of
memory and under five minutes of processor time for one build.

Fixed paths
-----------

Before the last change the whole design missed 2222 ps by 93 ps on two kinds of path. One was the
64-bit difference of a descriptor's end and start sequence numbers in ``crn_mem_br``, loaded into
the burst's beat count. The other was the sum of ring base and ring size in ``crn_circuit`` that
checks that a ring ends inside the port's address space, which synthesis built as one ripple chain
of 38 full adders. The difference is now formed in two 32-bit halves with both upper results
ready, and the ring sum is taken above the low 12 bits, which must be zero for the ring to pass at
all.
