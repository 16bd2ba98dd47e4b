Careen-SW microarchitecture
===========================

Careen-SW runs on one clock, ``clk_i``, at 450 MHz and moves one 512-bit beat per cycle on every
link. Acquisition streams reach memory over reserved-bandwidth circuits, host and processing
accesses share what the circuits leave through deficit-weighted round robin, and control messages
travel on their own 64-bit network. The ports and the behaviour seen at them are specified in
"Careen-SW interface specification". This document describes how the units are built and how they
connect.

Units
-----

======================  =========  ==========================================================
Unit                    Instances  Contents
======================  =========  ==========================================================
crn_acq_in              8          link FIFOs per lane and control class, credit return,
                                   preemption reassembly, 256-beat segment buffer, descriptor
                                   queue with one reader per ring, ring addressing per ring,
                                   trigger capture, barrier capture, processing reader with a
                                   32-beat staging buffer
crn_circuit             1          circuit table with active and pending entries, admission,
                                   four 64-slot memory-port and two processing-port calendars
crn_xbar                1          four memory-port schedulers (circuit credit buckets, DWRR
                                   with a shared ledger), two processing-link schedulers with
                                   control insertion, twelve virtual output queues, shared
                                   write buffer of four 512-beat banks
crn_mem_br              4          circuit burst formation, AXI4 manager, write data staging,
                                   write acknowledge tracking and age timers per circuit
crn_req_br              3          AXI4 subordinate, address routing, burst splitting, write
                                   hazard check, reorder buffer, write response merging
crn_tracker             1          64 memory tags, module request tags, completion routing,
                                   timers
crn_ctl_net             1          control virtual queues and arbiters, token buckets, trigger
                                   broadcast pipeline
crn_order               1          stop and flush barriers, acknowledged floors, completions
crn_contain             1          protocol checkers, containment sequencer, port resets, error
                                   log, error interrupt
crn_regs                1          AXI4-Lite registers, stream controls and status, per-port
                                   settings
crn_stats               1          203 statistics counters with captured copies, fed by taps
======================  =========  ==========================================================

Shared definitions sit in ``crn_pkg``. Every unit takes ``parameter crn_pkg::crn_cfg_t Cfg``.
``CrnCfgFull`` is the shipped configuration and ``CrnCfgReduced`` the one used for formal runs and
layout of reduced size. AXI request and response structs are type parameters of the units that
carry them.

Clock and reset
---------------

``rst_ni`` is asynchronous, active low and resets every control flop. Wide data registers and RAM
contents are not reset, and no logic depends on them before they are written. Each port also has
a synchronous clear from ``crn_contain`` that returns the logic behind the port to its reset state
while the rest of the switch runs. A unit under clear accepts no transfer and returns no credit.

``crn_contain`` drives ``fence[14:0]`` and ``port_clear[14:0]``, indexed by the port numbers of
the error log, and ``crn_switch`` hands each unit the bits of the ports it serves as ``fence_i``
and ``clear_i``. Every unit reports per port on ``quiet_o`` that it holds nothing more for the
port, and ``crn_switch`` ANDs these reports into ``port_quiet[14:0]``. A unit with nothing to do
for a port reports it quiet. The sequence itself is given in "Containment sequence" of the
interface specification.

Each bit of ``fence[14:0]`` is the output of a flop in ``crn_contain``. The bits of ports 8 and 9
reach ``crn_xbar_pe`` without further logic, and it gates its registered link valid with them, so
a flit decided in the cycle before the fence rises is not sent. The link valid is thus one gate
behind two flops.

Wrappers
--------

``crn_ram_1r1w`` (``Depth``, ``Width``) has one write port (``we_i``, ``waddr_i``, ``wdata_i``)
and one read port (``re_i``, ``raddr_i``, ``rdata_o``) with one cycle of read latency. A read and
a write of the same address in one cycle are not allowed. For synthesis it is tiled from the
ASAP7 1R1W register-file macros, in simulation it uses its own model.

``crn_fifo`` (``Width``, ``Depth``, ``Ram``) has a push side (``push_valid_i``, ``push_ready_o``,
``push_data_i``), a pop side (``pop_valid_o``, ``pop_ready_i``, ``pop_data_o``), a synchronous
``clear_i`` and ``count_o``. ``push_ready_o`` does not depend on ``pop_ready_i``. The flop version
is used up to 4,096 bits, the RAM version above.

Unit interfaces
---------------

All channels use valid and ready unless marked as pulses. A pulse is a one-cycle strobe that the
receiver must always take. ``[A]`` is the number of acquisition ports, ``[M]`` memory ports,
``[R]`` requesters (0 host, 1 pe0, 2 pe1), ``[C]`` circuit contexts per memory port (two). A
reorder slot number has ``S`` bits, the base-2 logarithm of ``rob_slots`` (5, and 3 at the
reduced size), given by ``crn_slot_bits``. A backlog of segment buffer beats has ``B`` bits, one
more than the base-2 logarithm of ``seg_buf_beats`` (9, and 8 at the reduced size), given by
``crn_backlog_bits``. Types are those of ``crn_pkg``. Index ``s`` of an acquisition port is also
its stream number.

Every array in these lists is a packed array with the port index outermost and the element width
last, for example ``crn_desc_t [A-1:0] desc_i``, ``logic [M-1:0][C-1:0][4:0] circ_len_i`` and
``logic [A-1:0][511:0] cdat_data_i``. A field written ``name[3]`` is ``[2:0]``. Parameters of
instances are ``Cfg`` everywhere, plus ``Stream``, ``Port`` or ``Requester`` (``int unsigned``)
where listed.

crn_acq_in (parameter ``Stream``)::

  link_valid_i, link_data_i[511:0], link_side_i (crn_acq_side_t)   flit in, no ready
  link_credit_o (crn_acq_credit_t)                                   credit pulses out
  resp_valid_o, resp_msg_o (crn_ctl_msg_t), resp_ready_i             response class to crn_ctl_net
  event_valid_o[3], event_msg_o[3], event_ready_i[3]                 event classes host, pe0, pe1
  barrier_valid_o, barrier_o (crn_barrier_t), barrier_ready_i        every barrier to crn_order
  pace_req_o[4], pace_grant_i[4]                                     paced credits: barrier, event host, pe0, pe1
  trig_sent_i, trig_ts_i[63:0]                                       trigger word sent on the port's control link
  entry_next_i (crn_circ_entry_t), entry_pending_i, entry_apply_o    configuration hand-over (apply is a pulse)
  arm_i, stop_i, flush_i                                             register controls (pulses)
  reg_return_o[1:0]                                                  register barrier slots given back
  desc_valid_o[M], desc_o[M] (crn_desc_t)                            head descriptor of the ring on each port
  issue_i[M], issue_beats_i[M][4:0]                                  burst issued from that head (pulse)
  backlog_o[M][B-1:0]                                                beats of the ring stored and not issued
  wdat_valid_o[M], wdat_data_o[M][511:0], wdat_last_o[M],            beats of the ring's issued bursts, in issue order
  wdat_ready_i[M]
  port_busy_o[M]                                                     descriptors or unread beats of the ring
  pe_pkt_ready_o, pe_pkt_port_o, pe_pkt_len_o[4:0], pe_backlog_o[B-1:0]
                                                                     packet of the processing copy
  pe_pkt_grant_i                                                     packet started on its link (pulse)
  pe_beat_valid_o, pe_beat_data_o[511:0], pe_beat_pop_i              staged beats, in packet order
  pe_abort_o                                                         started packet abandoned (pulse)
  pe_gap_valid_o[P], pe_gap_seq_o[P][43:0], pe_gap_ready_i[P]       waiting gap event per engine
  pe_fence_i[P], pe_busy_o[P]                                        fenced processing ports, work held per port
  accepted_seq_o[63:0], issued_seq_o[63:0]                          issued: floor over the rings, see below
  ring_issue_o[M] (crn_ring_issue_t)                                 issue position of each ring, see below
  stop_done_i, done_error_i                                          stop barrier completed (pulse)
  state_o (crn_stream_state_e), trig_rec_o (crn_trig_rec_t)
  stat_discard_o[31:0]                                               beats discarded while idle or stopped
  fence_i, clear_i, quiet_o                                          containment of this port
  teardown_i                                                         last ring lost, containment stop (pulse)
  ring_lost_i[M], ring_ack_i[M] (crn_ack_state_t)                    ring lost with its port (pulse), its acknowledge state
  mem_fence_i[M], mem_quiet_i[M]                                     fence and bridge quiet of each memory port

crn_circuit::

  commit_i[A], commit_entry_i[A] (crn_circ_entry_t)                 commit from crn_regs (pulse)
  commit_busy_o[A], commit_done_o[A], commit_reject_o[A] (crn_reject_e)
  entry_next_o[A], entry_pending_o[A], entry_apply_i[A]              to and from crn_acq_in
  acq_port_busy_i[A][M], ack_i[M][C] (crn_ack_state_t)              retiring contexts
  pe_port_busy_i[A][P]                                               retiring processing contexts
  ctx_o[M][C] (crn_circ_ctx_t)                                       contexts of each memory port
  cal_valid_o[M], cal_ctx_o[M]                                       calendar slot of this cycle
  pe_ctx_o[P][C], pe_cal_valid_o[P], pe_cal_ctx_o[P]                 the same for each processing port
  stream_fence_i[A], mem_fence_i[M], mem_clear_i[M]                 containment of streams and memory ports
  pe_fence_i[P], pe_clear_i[P]                                       containment of engines
  quiet_o[A]                                                         no context, commit or change of the stream
  pe_quiet_o[P]                                                      tied high, contexts wait for the clear
  mem_stop_o[A]                                                      teardown output: last ring of the stream lost
                                                                     (pulse)
  ring_lost_o[A][M], ring_ack_o[A][M] (crn_ack_state_t)              ring of the stream on a failed port lost
                                                                     (pulse), acknowledge state of its context

crn_xbar::

  ctx_i[M][C], cal_valid_i[M], cal_ctx_i[M]
  circ_ready_i[M][C], circ_len_i[M][C][4:0], circ_backlog_i[M][C][B-1:0] formed circuit bursts
  grant_valid_o[M], grant_o[M] (crn_grant_t), grant_ready_i[M]       scheduler grant to crn_mem_br
  wb_valid_o[M], wb_o[M] (crn_w_t), wb_ready_i[M]                    requester write data to crn_mem_br
  voq_valid_i[R], voq_port_i[R][1:0], voq_cmd_i[R] (crn_mem_cmd_t), voq_ready_o[R]
  wdat_valid_i[R], wdat_port_i[R][1:0], wdat_i[R] (crn_w_t), wdat_ready_o[R]
  held_i[R]                                                          requester held back by its tags or reorder slots
  req_fence_i[R], req_clear_i[R], req_quiet_o[R]                    requester containment
  sw_cfg_i (crn_sw_cfg_t)
  pe_ctx_i[P][C], pe_cal_valid_i[P], pe_cal_ctx_i[P]
  pe_pkt_ready_i[A], pe_pkt_port_i[A], pe_pkt_len_i[A], pe_backlog_i[A], pe_pkt_grant_o[A]
  pe_beat_valid_i[A], pe_beat_data_i[A][511:0], pe_beat_pop_o[A], pe_abort_i[A]
  pe_gap_valid_i[A][P], pe_gap_seq_i[A][P][43:0], pe_gap_ready_o[A][P]
  pe_msg_valid_i[P], pe_msg_i[P] (crn_ctl_msg_t), pe_msg_ready_o[P]  messages for the engines
  pe_valid_o[P], pe_data_o[P], pe_side_o[P], pe_credit_i[P]          processing links
  pe_fence_i[P], pe_clear_i[P], pe_quiet_o[P]                        containment of ports 8 and 9

A requester pushes every beat of a write burst on ``wdat`` before it pushes the burst's command on
``voq``. The bank pairs data and commands in order per requester and port, and a command becomes
schedulable only when all of its data is stored.

A stream has one memory reader per ring, and ring m is always read for memory port m, so index
``m`` of the ring arrays of ``crn_acq_in`` connects to ``crn_mem_br`` instance m as index ``s``
of its stream arrays, and ``desc_o[m].port`` is m. ``issued_seq_o`` is the stream's issue floor:
every beat below it has been issued on every ring whose set holds it, except on a lost ring. The
ordering unit compares barriers with that floor and with the acknowledge state of every context of
the stream, on every port.

``ring_issue_o[m]`` gives the ring on port m of the stream. ``owes`` is set while the ring still
has beats to form into bursts, which a live ring always has and a removed ring that retires has
while it holds a descriptor that it has not issued. ``seq`` is the sequence number of the first
beat of the ring not yet formed into a burst: the ring's own issued count while it has a head
descriptor, the first beat of its oldest pending descriptor while it waits to take one, and the
accepted count when it holds none. It is valid while ``owes`` is set and then lies between
``issued_seq_o`` and ``accepted_seq_o``. Like ``issued_seq_o``, it counts a burst from the cycle
in which the burst is formed, so it agrees with the acknowledge state of the ring's context in
the same cycle, and ``crn_order`` registers it at its input beside the floor. It is selected
from registered positions without an adder, and the start of a waiting ring's oldest pending
descriptor is registered a cycle ahead, so the port stays off the floor's path.

crn_mem_br (parameter ``Port``, types ``mem_req_t``, ``mem_rsp_t``)::

  mem_req_o, mem_rsp_i                                               AXI4 manager
  desc_valid_i[A], desc_i[A] (crn_desc_t), backlog_i[A][B-1:0]
  issue_o[A], issue_beats_o[A][4:0]                                  burst issued (pulse)
  ctx_i[C]
  circ_ready_o[C], circ_len_o[C][4:0], circ_backlog_o[C][B-1:0]
  grant_valid_i, grant_i (crn_grant_t), grant_ready_o
  cdat_valid_i[A], cdat_data_i[A][511:0], cdat_last_i[A], cdat_ready_o[A]
  wb_valid_i, wb_i (crn_w_t), wb_ready_o
  rd_valid_o, rd_o (crn_mem_r_t)                                     requester read beats to crn_tracker (pulse)
  wr_rsp_valid_o, wr_rsp_o (crn_mem_b_t)                             requester write responses (pulse)
  ack_o[C] (crn_ack_state_t)
  tag_issue_valid_o, tag_issue_o[5:0], tag_issue_len_o[3:0],         requester grant taken, to crn_tracker (pulse)
  tag_issue_drop_o
  fence_i, clear_i, quiet_o                                          memory port containment
  req_fence_i[R]                                                     grants of these requesters are dropped
  acq_fence_i[A]                                                     circuit write timer bound during containment
  sw_cfg_i

Instance m of crn_mem_br takes ring m of every stream, so every beat it is offered on ``cdat``
belongs to its own port. Its circuit bursts, AXI IDs, acknowledge state and age timers are those
of a single-ring stream, one context per stream and ring.

crn_req_br (parameter ``Requester``, types ``sub_req_t``, ``sub_rsp_t``)::

  sub_req_i, sub_rsp_o                                               AXI4 subordinate
  tag_req_o, tag_write_o, tag_port_o[1:0], tag_slot_o[S-1:0]         tag request and what it maps to
  tag_gnt_i, tag_id_i[5:0]                                           tag granted (pulse)
  slot_wait_o                                                        read left without a reorder slot last cycle
  rob_valid_i[M], rob_slot_i[M][S-1:0], rob_beat_i[M][3:0],          read beats from crn_tracker (pulses)
  rob_data_i[M][511:0], rob_resp_i[M][1:0]
  bresp_valid_i[M], bresp_tag_i[M][5:0], bresp_resp_i[M][1:0]        write responses (pulses)
  voq_valid_o, voq_port_o[1:0], voq_cmd_o (crn_mem_cmd_t), voq_ready_i
  wdat_valid_o, wdat_port_o[1:0], wdat_o (crn_w_t), wdat_ready_i
  fence_i, clear_i, quiet_o                                          requester containment
  sw_cfg_i

crn_tracker::

  tag_req_i[R], tag_write_i[R], tag_port_i[R], tag_slot_i[R]
  tag_gnt_o[R], tag_id_o[R][5:0]
  tag_wait_o[R]                                                      request left without a tag last cycle
  rd_valid_i[M], rd_i[M] (crn_mem_r_t)
  rob_valid_o[R][M], rob_slot_o[R][M], rob_beat_o[R][M], rob_data_o[R][M], rob_resp_o[R][M]
  wr_rsp_valid_i[M], wr_rsp_i[M] (crn_mem_b_t)
  bresp_valid_o[R][M], bresp_tag_o[R][M], bresp_resp_o[R][M]
  mod_open_i, mod_port_i[2:0], mod_tag_o[1:0], mod_ready_o           module request tag
  mod_close_i, mod_close_tag_i[1:0]                                  response arrived (pulse)
  mod_timeout_o, mod_timeout_tag_o[1:0]                              (pulse)
  issue_valid_i[M], issue_tag_i[M][5:0], issue_len_i[M][3:0],       grants taken by crn_mem_br (pulses)
  issue_drop_i[M]
  mem_fence_i[M], mem_clear_i[M], mem_quiet_o[M]                     memory port containment
  req_fence_i[R], req_clear_i[R], req_quiet_o[R]                     requester containment
  tag_busy_o[63:0], tag_owner_o[63:0][1:0]                           state kept for containment
  err_valid_o, err_o (crn_err_t)                                     memory response timeout (pulse)
  sw_cfg_i

crn_ctl_net::

  resp_valid_i[A], resp_msg_i[A], resp_ready_o[A]
  event_valid_i[A][3], event_msg_i[A][3], event_ready_o[A][3]
  pace_req_i[A][4], pace_grant_o[A][4]
  host_req_valid_i, host_req_msg_i, host_req_ready_o                 from crn_regs, destination in the message
  order_valid_i, order_msg_i, order_ready_o
  order_room_o[A]                                                    room in each ordering queue, to crn_order
  contain_valid_i, contain_msg_i, contain_ready_o
  acq_ctl_valid_o[A], acq_ctl_o[A] (crn_acq_ctl_t), acq_ctl_credit_i[A]
  pe_ctl_valid_o[2], pe_ctl_msg_o[2], pe_ctl_ready_i[2]              to the processing egress
  host_rsp_valid_o, host_rsp_msg_o                                   responses to crn_regs (pulse)
  host_event_valid_o, host_event_msg_o, host_event_ready_i
  trig_valid_i, trig_event_i[63:0]
  acq_trig_sent_o[A], acq_trig_ts_o[63:0]                            trigger word sent on each link, its timestamp
  bucket_hold_o[9]                                                   bucket empty with a request waiting, modules then host
  sw_cfg_i
  fence_i[A], clear_i[A], quiet_o[A]                                 containment of the acquisition links
  pe_fence_i[2], pe_quiet_o[2]                                       containment of the engines' queues

crn_order::

  barrier_valid_i[A], barrier_i[A], barrier_ready_o[A]
  issued_seq_i[A], ring_issue_i[A][M], ctx_i[M][C], ack_i[M][C]
  arm_i[A]                                                           arming clears a lost-write mark (pulse)
  accepted_seq_i[A]                                                  first beat of the acquisition at an arm
  ring_set_i[A], entry_pending_i[A], entry_apply_i[A]                ring set of the stream's entry, change pending, hand-over
  stop_done_o[A], flush_done_o[A], done_error_o[A]                  (pulses)
  msg_valid_o, msg_o (crn_ctl_msg_t), msg_ready_i                    completions to modules
  msg_room_i[A]                                                      room in the network's queue of each stream
  stream_fence_i[A], mem_fence_i[M], quiet_o[A]                      containment

``ring_set_i[s]`` and ``entry_i[s]`` of crn_regs are taken from ``entry_next_o[s]`` of
crn_circuit, ``entry_pending_i[s]`` of both from ``entry_pending_o[s]``, and ``entry_apply_i[s]``
of both from ``entry_apply_o[s]`` of the acquisition input. ``entry_next_o[s]`` shows an accepted
change before its hand-over, so both units keep the value of the last cycle in which nothing was
pending or the entry was handed over, which is the stream's entry in force. A fence in the cycle
of a hand-over pends containment's entry at once, so the entry handed over never shows with
nothing pending. A
context of a stream with ``ring_set_i`` clear that is lost, by a response timeout or by the fence
of its memory port, completes the stream's barriers at once with an error until the next arm
taken while no context of the stream shows a timeout, as in a single-ring stream. The arm is judged
by the contexts and fences at the inputs in its own cycle, beside the registered samples that set
the loss. For a stream with ``ring_set_i`` set the lost context only leaves the floor, and the
loss marks the stream at the context's oldest outstanding write, or, when it has none, at
``ring_issue_i[s][m].seq`` of its ring if that ring owes beats. A ring that owes none marks
nothing. The barriers then complete on the floor of the other contexts, with an error when they
cover the mark (see "Barriers" under "Multicast to several rings" of the interface
specification).

crn_regs (types ``lite_req_t``, ``lite_rsp_t``)::

  reg_req_i, reg_rsp_o, irq_o[2:0]
  commit_o[A], commit_entry_o[A], commit_busy_i[A], commit_done_i[A], commit_reject_i[A]
  arm_o[A], stop_o[A], flush_o[A]
  reg_return_i[A][1:0]                                               register barrier slots given back
  state_i[A], trig_rec_i[A], accepted_seq_i[A], stat_discard_i[A]
  entry_i[A] (crn_circ_entry_t), entry_pending_i[A], entry_apply_i[A]  entry, change pending and hand-over, rings for RING_STATUS
  stop_done_i[A], flush_done_i[A], done_error_i[A]
  host_req_valid_o, host_req_msg_o, host_req_ready_i
  host_rsp_valid_i, host_rsp_msg_i
  host_event_valid_i, host_event_msg_i, host_event_ready_o
  mod_open_o, mod_port_o, mod_tag_i, mod_ready_i, mod_close_o, mod_close_tag_o
  mod_timeout_i, mod_timeout_tag_i
  err_valid_o, err_o (crn_err_t)                                     module timeout: port and register index (pulse)
  errlog_valid_i, errlog_i[63:0], errlog_pop_o, err_irq_i
  sw_cfg_o (crn_sw_cfg_t), port_enable_o[15]
  fence_i[A], quiet_o[A]                                             module accesses of a fenced port
                                                                     end with SLVERR
  stats_snap_o (crn_stat_snap_t)                                     snapshot request (pulse)
  stats_rd_word_o[9:0], stats_rd_data_i[31:0], stats_rd_hit_i, stats_rd_ready_i
  stats_wr_word_o[9:0], stats_wr_hit_i
  fence_i[A], quiet_o[A]                                             module accesses of a fenced port
                                                                     end with SLVERR

crn_stats (types ``sub_req_t``, ``sub_rsp_t``, ``mem_req_t``, ``mem_rsp_t``)::

  acq_stat_i[A] (crn_acq_stat_t)                                     link and stream events of each acquisition port
  mem_req_i[M], mem_rsp_i[M], sub_req_i[R], sub_rsp_i[R]             taps of the AXI4 ports
  pe_valid_i[2], pe_side_i[2], pe_data_i[2]                          taps of the processing links
  tag_owner_i[64], tag_req_i[R], tag_gnt_i[R]                        from crn_tracker and crn_req_br
  resp_take_i[A], event_take_i[A][3], barrier_take_i[A], barrier_i[A]
  host_req_take_i, order_take_i, contain_take_i, bucket_hold_i[9]    control network handshakes and holds
  contain_start_i[15]                                                containment sequence started (pulse)
  snap_i, rd_word_i, rd_data_o, rd_hit_o, rd_ready_o, wr_word_i, wr_hit_o

``crn_acq_in`` also drives ``stat_o`` (``crn_acq_stat_t``), the statistics events of its link
receiver and stream stage, registered at the port.

Every counter of crn_stats is kept off the data path. A tap is registered in crn_stats in the
cycle after its event, the increment of each counter is formed from those registers and
registered again, and the counter adds it in the next cycle. A snapshot request, registered once
in crn_regs and once in crn_stats, meets the increment of the last cycle before the write's
``BVALID`` at the counter, so the captured copy takes that increment and a clear starts the next
period with the increment behind it. The read of a captured copy is registered, and crn_regs
serves a statistics read one cycle after its address arrives and after the copies have settled.
Counters of events are 32 bits and wrap, cycle counters are 32 bits and saturate, and error
counters are 16 bits and saturate. The counters and their copies hold 12,160 flops.

crn_contain::

  taps of every external port of crn_switch (inputs only)
  err_valid_i[2], err_i[2] (crn_err_t)                               memory tag timeouts (crn_tracker), module timeouts (crn_regs)
  ctx_i[M][C], ack_i[M][C]                                           circuit timeouts, logged when ack_i.timeout rises
  errlog_valid_o, errlog_o[63:0], errlog_pop_i, err_irq_o
  port_clear_o[15], port_rst_no[14]
  sw_cfg_i
  fence_o[15], port_quiet_i[15], port_enable_i[15]                   containment sequencer
  contain_valid_o, contain_msg_o (crn_ctl_msg_t), contain_ready_i    OpPortUp to crn_ctl_net
  contain_start_o[15]                                                sequence started, with its fence (pulse)

Acquisition input
-----------------

``crn_acq_in`` is built from ``crn_acq_in_link`` (link FIFOs, checks, credits),
``crn_acq_in_stream`` (stream state, barriers, segment decisions, ring addressing, trigger record),
``crn_acq_in_lost`` (last acknowledged address of lost rings), ``crn_acq_in_desc`` (descriptor
queue and the rings' readers), ``crn_acq_in_segbuf`` (segment buffer, read port, staging) and
``crn_acq_in_pe`` (processing copy).

The stream stage keeps, for every memory port, the ring's base and last segment taken at the arm
or at the hand-over that added or re-based it, its origin, and the segment address of the next
beat, which advances at the end of each segment and wraps at the ring's last segment. All rings
share the beat within the segment, because every origin is the first beat of a segment. A ring
address is therefore formed without a divide. A hand-over between two single-ring entries copies
these registers from the old port to the new one. The stream pushes every admitted segment and
every new run into the descriptor queue with the live rings in force, the segment address of
each ring, the beat within the segment, the sequence number and the write position in the
buffer.

The descriptor queue holds 17 entries in ring order. An entry keeps its ring set and, per ring, a
bit that stays set until that ring has issued it. Each ring has a head register, the index of its
oldest entry with that bit set, and its next sequence number. When a ring finishes its head, the
next head is found by a priority search over the 17 bits of the ring from the oldest entry on, in
registers only, or is the entry pushed in the same cycle. The index of an entry is 5 bits wide for
17 entries. The queue's flags are kept for all 32 index values but written at the 17 entries alone,
so the others stay clear, and its sequence numbers, buffer positions and addresses are read through
copies that read zero past the last entry, so no read leaves its array whatever the index holds. A
ring moves to an entry whose beats do not follow its issued beats in the buffer only once it has
read all of them, and then moves its buffer positions with it. The oldest entry leaves in the cycle
in which its last live ring finishes it, one entry per cycle. An entry pushed while ``ring_set`` is
clear is shown only once it is the oldest, which keeps a single-ring stream in ring order across a
move. A run that only the admission of the next segment ended is shown to a ring as open while the
M1 rule would hold that segment's beats back, because the segment rejoins the run if it is cut short
and the bridge issues a burst some cycles after it has seen its descriptor. The issue floor is
formed from the oldest entry, comparing the low seven bits of the rings' positions inside it and
selecting one of the registered positions, with no adder, and ``crn_order`` registers it at its
input. A lost ring clears its bits in every entry and drops its head with the pulse of the circuit
table.

``crn_acq_in_segbuf`` keeps the write position, the start of the segment being written, and an issue
and a read position per ring, all buffer pointers one bit wider than the index. A ring's burst ends
are marked in a bit per buffer entry of its own, set at the issue and read with the beat. The free
position is the oldest read position of a live ring that holds entries, found by comparing the four
9-bit distances behind the write position. The writer has space unless one such ring lies a full
buffer behind it. That flag is taken from each ring's distance on its own, without the comparison,
because the writer and the processing reader act on it in the same cycle. The read port arbiter
compares the same distances for the rings that want a read and picks the largest, with a round-robin
pointer among equals, and the read of one cycle returns in the next into the ring's four-entry
staging FIFO. Two entries cover the read latency. The other two let a ring read ahead while its
bridge sends a burst of another stream, because a bridge takes a ring's beats only when that
ring's burst is at the head of its write data queue. Without them, the rings of a stream that lag
together leave the read port idle whenever both of their bridges are sending other bursts, and
their catch-up after a stall falls well short of the read port's spare cycles. A lost ring stops holding entries with the pulse and sends the rest of its issued
beats as filler, without a read cycle, keeping their burst-end bits until they are sent, so the
fenced bridge can drain its bursts. The M1 rule compares each ring's distance with the beats of the
open segment in 10 bits, and the owing flags, which the loss pulse clears, only mask the results.
No sequence number is compared in full: the queue and the floor compare their
low seven bits, and the last acknowledged address of a lost ring takes its distance from the origin
in four 16-bit parts, one a cycle, from the origin, base and last segment that the ring had in
the cycle of its pulse.

Processing egress
-----------------

The processing copy of a stream is read from its segment buffer by ``crn_acq_in_pe``, one per
acquisition port, and sent by ``crn_xbar_pe``, one per processing link inside ``crn_xbar``.

``crn_acq_in_pe`` keeps a queue of up to 8 records in ring order, one per admitted segment and one
per run of dropped segments, each with its start sequence number, buffer position, copy flag and
processing port. It is told of admissions, whole-segment drops, cuts and closes by the stream stage,
and takes the copy setting at each configuration hand-over. The head record is the one being sent.
The reader reads the head segment, and the next one when it is copied and closed, into a 32-beat
staging FIFO (``crn_fifo`` with its RAM) in cycles in which no ring's reader reads the segment
buffer. It offers a packet once all its beats are staged, so the link never waits on the segment
buffer within a packet. The reader's positions (read, oldest undelivered) are buffer pointers one
bit wider than the buffer index, like those of the segment buffer, and the writer is never held back
by them. The abandonment test compares the oldest undelivered position with the write position and
takes the writer's space flag of the segment buffer, both formed from registers only, so it adds no
path from the stream stage. The gap event that an abandonment or a dropped run starts is formed for
both outcomes of the beat on the link in that cycle, one with the packet in progress delivered and
one without, and the pop from ``crn_xbar_pe`` only selects between them, because the pop is decided
late in the cycle. One gap event waits per stream and engine, with the sequence number of its run,
so the packets for one engine never wait for the other's event. While the acquisition port is fenced
(``fence_i`` of ``crn_acq_in``), the head is abandoned in every cycle, and the waiting gap events no
longer count in ``pe_busy_o``, so the stream's processing contexts can retire.

``crn_xbar_pe`` holds the link's two credit buckets, a packet register (stream, length, flits sent,
abort), the two credit counts of the link, a round-robin arbiter over the gap events of the eight
streams and the control network's message, and the output register of the link. In each cycle it
decides one flit: a control flit when one waits, a control credit is held and the calendar slot is
not owned by a backlogged context, else the next bulk or abort flit of the packet in progress when a
bulk credit is held. The arbiter grants whenever a control flit is asked for, so the choice between
the lanes is taken from the requests and does not wait for its pick. A new packet can be granted in
the cycle in which the previous one sends its last flit. The beat of the packet's stream is selected
by an and-or multiplexer over the eight staging FIFOs into the output register.
