# Careen-SW

Careen-SW is a 15-port acquisition switch for an eight-channel real-time oscilloscope ASIC,
written in SystemVerilog. Eight 512-bit acquisition links stream samples into rings in four DDR5
memory ports over reserved-bandwidth circuits. A host and two processing engines read and write
memory through AXI4 with weighted arbitration. A separate 64-bit control network carries register
access, events, stop, flush and a fixed-latency trigger broadcast. The design has one clock, at
450 MHz on ASAP7.

```
 acq link in x8 --> crn_acq_in x8 --segment buffers--> crn_xbar ----> crn_mem_br x4 --> memory AXI4 x4
                       |  control classes                 ^  schedulers     |  R, B
                       v                                  |  VOQs, 128 KiB  v
 trigger in --> crn_ctl_net <--> crn_regs <-- AXI4-Lite   |  write buffer  crn_tracker
 acq ctl out x8 <------+            ^                     |                 |  completions
 pe flit out x2 <-- processing link schedulers (crn_xbar) <-- processing readers (crn_acq_in)
                      crn_order     |              crn_req_br x3 (host, pe0, pe1) <-- AXI4
               crn_circuit (table, admission, calendars)    crn_contain (checkers, containment, log)
```

## Features

- Eight acquisition ports with per-lane and per-class credits, preemption of a bulk packet by a
  control flit at any beat boundary, a 256-beat segment buffer per port, whole-segment drop with
  gap records, ring addressing with wrap, trigger capture matched to its timestamp, post-trigger
  stop and a trigger record.
- Circuit table with admission control, configuration hand-over at segment boundaries, moves
  between memory ports and between processing ports, and six 64-slot calendars built in hardware.
  A disabled entry taken by a running stream ends its acquisition at that boundary with a stop
  that covers the beats accepted before it. The old rings write those beats, and their circuits
  then retire.
- Processing copy of any stream to one of two engines: a reader per segment buffer that takes only
  completely stored segments, packets of up to 16 beats with control flits inserted at any beat
  boundary in unreserved slots, aborted packets and gap events when the copy falls behind, and
  per-lane credits from the engines.
- Memory-port schedulers with circuit credit buckets and DWRR over the host and both engines with
  a shared deficit ledger; twelve virtual output queues and a 128 KiB shared write buffer with
  per-source quotas.
- Multicast of one stream to up to four rings, one on each memory port, each ring with its own
  base and size: one reader per ring with its own bursts, oldest-first service of the segment
  buffer's read port, the same gap records at every ring's own address, a trigger record per ring,
  rings added, removed and re-based at segment boundaries, a lost ring's port contained while the
  stream keeps writing its other rings, and admission by the stream's read budget.
- AXI4 managers with circuit burst formation, write acknowledge tracking and age timers.
- AXI4 subordinates for the host and both engines: INCR, WRAP and FIXED bursts, narrow and
  unaligned transfers, 4 KiB interleave over the memory ports, reorder buffers that return reads
  in ID order, same-ID write ordering, DECERR and SLVERR.
- 64 memory tags shared by weight, completion routing at full rate on all four ports, and timers.
- Stop and flush barriers that complete only after the memory has acknowledged every covered
  write or gap record, with 64-bit sequence numbers, placed without holding the bulk lane and
  completed with an error when a covered write got SLVERR or DECERR.
- Control network with a virtual queue per source, class and destination, token buckets, and a
  trigger broadcast that reaches all eight ports in exactly 8 cycles.
- AXI4-Lite registers (`sw/crn_regs.h`), module register windows with up to four accesses
  outstanding and a timeout each, answered in order per channel, host events, error log and
  interrupts.
- Per-port settings (DWRR weights and quantum, write-buffer quotas, a token bucket per control
  source, timeouts, port enables, containment reset length) and 203 statistics counters over the
  ports, read as a consistent set through a snapshot that can also clear them.
- Protocol checkers on every acquisition link, processing link, memory port and AXI4
  subordinate, and containment of any of the 15 ports that breaks the protocol while the others
  run: the port is fenced, its circuits are torn down, every request outstanding for it ends with
  SLVERR exactly once, a failed memory's late responses are drained, and the port is cleared and
  reset for a programmed length, then brought back up with its credits and an `OpPortUp` notice,
  one port at a time.

## Measured results

| Figure | Requirement | Result | Measured by |
| --- | --- | --- | --- |
| Beats lost, eight streams at 96 Gb/s, saturating arbitrated traffic, control at its cap, stall profile | none | none, 130,080 beats checked per run, 64 stalls, 5,296 and 5,352 flushes completed, 5,293 and 5,352 module events delivered to pe0 | `make test` (stream_eight_flush) |
| Host module register accesses in the same run | at its control cap | 0.0500 per cycle over 33,000 cycles against one token in 20 cycles, up to 7 reads and 5 writes outstanding | `make test` (stream_eight_flush) |
| Beats lost, 1 us and 1.3 us stalls at every phase of a segment with no requester traffic or other circuit on the port (1 us with saturating requester traffic, first row) | none | none | `make test` (stall_phase) |
| Beats lost, 1 us and 1.3 us stalls at every phase of a segment of one 96 Gb/s circuit, with the host and both engines saturating the stalled port with reads and writes | none | none at 1 us (peak backlog 205 beats), and none at 1.3 us with seed 1 and with seed 2 from a random start (peak backlog 262 beats). Seeds 7 and 8, run by hand, each lost one segment of 64 beats at 1.3 us, so the 1.3 us figure is not met with requester traffic (see the known issues) | `make test` (stall_req) |
| Beats lost with two 96 Gb/s circuits on each memory port, 1 us and 1.3 us stalls stepped over the phases of a segment, and stalls just after a commit or a move of a circuit | none | none in any run. The peak backlog of a stream was 198 to 201 beats at 1 us and 257 to 261 beats at 1.3 us (64 stalls a run), and 249 to 250 beats after a commit or a move | `make test` (stall_phase_pair, stall_after_commit, stall_after_move) |
| Beats lost with rings on several memory ports: a 27-slot stream to two rings and a 13-slot stream to four rings beside two single-ring streams, arbitrated traffic on every memory port, host control at its cap, 1 us stalls on every port spaced for two lagging rings | none | none in any of the three runs, 44 stalls each, every write of every ring checked and 1,024 beats of each multicast stream read back. Each requester keeps three reads and three writes in flight on every port. In the first two runs ports 2 and 3 moved 0.998 to 1.001 beats per unstalled cycle and ports 0 and 1 0.902 to 0.924, so ports 0 and 1 are not saturated (see the known issues). In the third run, where port 1 is reset and both its rings are lost, port 0 moved 0.965 and port 1 0.855 | `make test` (mc_load) |
| Containment of a memory port that answers every burst within its latency | never | none: 45,000 cycles at weights 1:4:16 and 4:16:1 with eight 96 Gb/s streams and saturating reads at the reset `MEM_TIMEOUT`, and 26,000 cycles of a memory port that takes AW in 60% and W in 70% of cycles with refresh-like stalls, under requester traffic at weights changed among 0 to 8. A memory port that takes no request is still found by its tag timer and contained | `make test` (mem_wait_skewed, mem_wait_slow, mem_wait_unready) |
| Trigger latency to all eight ports | 8 cycles, same cycle | 8 cycles, same cycle, 38 triggers. Across an acquisition port's containment, every trigger record gives the timestamp of the trigger word that its module numbered, with trigger words at -2 to +2 cycles from the fence and from the end of the clear | `make test` (trigger, trigger_clear, trigger_clear_sweep) |
| Switch share of a module register read under full bulk load | at most 24 cycles | 11 cycles, counted from the AR handshake of a read to its R handshake and from the cycle before a write's AW and W are offered to its B handshake, less module time, with the testbench delaying AW, W and R ready at random. The specification's steps give 8 cycles from the address handshake to RVALID without waits for tokens or arbitration (see "Module register access") | `make test` (modreg) |
| Ring readout from one memory port at 200 cycles of latency | full rate | 1.000 beats per cycle | `make test` (readout) |
| 4:2:1 shares of the leftover bandwidth | within 5% | worst 10,000-cycle window 2.64% with circuits and saturating requesters on every port, and 0.96% to 1.91% for reads alone. The dwrr and dwrr_quantum figures, -1.7% to +1.4% also at 1:1:2, are of release 1.1 | `make test` (share_design, dwrr_read_windows, dwrr, dwrr_quantum) |
| Shares at other weights, the same load as share_design | within 5% | seed 1: 1:1:1, 8:1:1, 1:8:1, 1:1:8 and 16:4:1 within 4.31%. Missed with seed 2 from a random start (6.01% at 16:4:1 and `QUANTUM` 4) and at 255:1:1 by 85% to 1,065% (see the known issues) | `make test` (share_weights) |
| Change of the others' throughput while one port withholds ready, control credits or flit credits | under 2% | -0.7% to +0.4%. The throughput of each requester other than the withholding port is its data beats per beat of leftover bandwidth (port cycles outside memory stalls less circuit beats, over the four memory ports), over 30,000 cycles of withholding against 30,000 cycles with nothing withheld. While pe1 withholds both R and B its share falls free, so a gain is not counted as a change, only a loss of 2% or more fails, and the host's part of the host and pe0 must move by less than 2%. It moved by -0.48% and -0.06% | `make test` (dwrr) |
| One-line RTL mutants | all caught | 42 rows: 38 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Credit conservation on the acquisition link, the processing link and the acquisition control links, also across a containment (fence, clear and bring-up), round-robin service bound, preemption reassembly, flush ordering, also of a stream with two rings and across ring changes (rings added, a retiring context taken over, both rings lost, a lost ring added again), segment buffer entries freed only after every live ring has read them and a lost ring's issued beats sent with their burst ends, memory tag ownership, read order of one AXI ID | proved | 25 proofs by induction or PDR at small sizes, unbounded | `make formal` |
| Same-ID write ordering | proved | bounded check to depth 12 passes | `make formal` |
| Protocol models of the stop and flush barriers (messages, write pipeline, multicast to two rings) | no error, each model under 5 minutes | no error and every cover statement reached, 7,482,887, 252,194 and 1,072,480 states, each checked in 22 s, 33 s and 4 s by the checker's own count, the three in 71 s of wall clock on a loaded machine | `make model` |
| Whole design at 2222 ps, slow corner, synthesis estimate | no negative slack | meets it with 112 ps to spare, and with 87 ps with 100 ps held back, 1,529,229 cells. Every unit built alone also meets it with 100 ps held back | `make synth` |
| Layout of every unit at 2222 ps, slow and fast corners | every net routed, no router DRC violation, no negative slack, routed netlist equal to RTL | all 11 units pass at full size, each corner timed in a mode of its own, worst setup 72.3 ps (crn_xbar, slow corner), worst hold 4.3 ps (crn_xbar, fast corner) | `make pnr` |
| Paths between the routed units, fast corner | no negative slack | the 23 instances joined by the switch's netlist meet hold with 7.0 ps and setup with 625.2 ps over all paths, 17.8 ps of hold on the worst path between a unit and a port of the switch | `make pnr-join` |
| Synthesized switch in the simulator | top-level tests, control outputs known after reset from X | stream_one and mc_wrap (one stream to four rings, one to two) pass on the 1,529,229-cell netlist, every control output known | `make gate` |
| Line and branch coverage of the RTL, cover points of the test plan | 90% each, every cover point hit | 100% of lines (1,292 of 1,292) and 99.93% of branches (1,343 of 1,344), every unit at 100% of lines and of branches but crn_tracker at 113 of 114 branches, 225 of 225 cover bins, 1 line and 6 branch points excluded as unreachable, from 308 of the 310 runs of `make test` under Verilator, three of them known failures there. The two runs of mod_old_tag, the only test that reaches the missing branch point, were stopped at the limit of 1,200 s of wall clock for one run on a machine loaded with layout runs, and the run failed for that. The limit is now 2,400 s | `make coverage` |

## Build and test

```
make lint elab test mutants formal coverage
```

This is the command CI runs (`.ci/run`). `make lint` lints the switch at full size and at the
reduced size (`CrnCfgReduced`, from the top in `dv/lint/crn_switch_reduced.sv`), each as the
simulation and the synthesis build, and a port bound to a net of another width is an error.
`make coverage` runs every test of `make test` again under Verilator for line, branch and cover
point coverage (see `doc/verification.rst`).

The following targets are not run in CI. `make synth UNIT=<module>` synthesizes one unit or the
whole design. `make pnr` lays out each unit (`UNIT=<module>` for one), and a run of every unit
ends with `make pnr-join`. That target joins the routed units by the switch's netlist, each
with the parasitics of its own layout, and times the paths between them at the fast corner.
`make gate` runs the synthesized switch in the simulator (see `doc/timing.rst`). `make model` runs
the protocol models of the stop and flush barriers, two of release 1.0 and one of multicast to
several rings. The tools that run each step and their versions are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: ports, formats, registers and behaviour seen at the ports.
- `doc/architecture.rst`: units, their interfaces, clock and reset.
- `doc/design_review.rst`: design review findings and the tests that cover them.
- `doc/verification.rst`: the top-level testbench, reference model and test plan.
- `doc/timing.rst`: synthesis and layout results per unit.
- `doc/formal.rst`: the formal proofs.

## Release 1.1

Release 1.1 is the latest release of the block, release 1.0 with multicast of one stream to several
memory rings added. Release 1.0 had every feature above but multicast, with one ring per stream.
For release 1.1, `make lint`, `make elab`, `make test` (232 runs), `make mutants` (42 rows) and
`make formal` (26 proofs) ran in one run of `.ci/run` on a clean clone, whose `make coverage` had
not finished. `make synth` of the whole design, `make pnr` of each unit and `make gate` were run on
texts of the release (see `doc/timing.rst`). Not run for it: a layout of the whole design in one
piece and any top-level test on the netlist other than stream_one and mc_wrap. The protocol models
of `make model` are written from the specification and do not read the design.

No new release has been declared since. The committed text carries these mends made after
release 1.1:

- a disabled entry ends a running acquisition with a stop, and waits while a containment stop of
  the stream is due
- the reorder slot width is taken from the configuration in every unit, which corrects the
  reduced configuration, and so is the width of a segment buffer backlog
- a control token bucket keeps its tokens across a change of its settings, so a lower depth takes
  effect at once
- a port shows the calendar being built while a build runs, so a rebuilt calendar gives new slot
  counts at once
- a memory bridge holds only the circuit burst on offer while it takes no grant, and a scheduler
  waits up to three cycles for the larger circuit backlog after a grant, unless that context's
  stream has another context on a memory port, holding back the requesters only for a context
  that showed its burst after its last such wait
- the 4:2:1 shares charge bursts served while another requester waits for reorder slots, and
  serve a burst without credit by the credit that a refill would leave
- the port output delays and hold budgets of `syn/crn_switch.sdc` add up between neighbouring
  units, and every port has a driving cell or a load
- a scheduler compares the circuit backlogs for its wait a cycle ahead, and the ledger counts a
  port that may wait for its circuit as busy, which keeps the circuit inputs off the grant paths
- `RING_STATUS` and the ordering unit take the entry that a stream is handed, also when a fence in
  that cycle pends containment's entry at once
- a memory tag is timed from its bridge's issue report, so the wait of a burst in the port queues
  is not counted against the memory
- an acquisition port counts its triggers on the trigger words its link sends, and a link sends
  no trigger word in the first cycle of its fence

The synthesis, layout, joined timing and gate-level figures above are of the committed text, with
every unit laid out again under the present constraints (see `doc/timing.rst`).

## Known issues

| Issue | Reason |
| --- | --- |
| A stalled memory holds a containment while `MEM_TIMEOUT` is 0 | With the memory tag timers off, as the specification allows, a memory port that takes no request is never found to have failed. It then holds the quiet of the host or an engine with bursts queued for it, and of an acquisition port whose descriptors wait behind other bursts there (see "Quiet waits" in the specification), until it moves. The quiet limit of 4,096 cycles keeps the other ports' containment going, and the other ports keep running. With the timers on, every quiet wait is bounded. |
| Same-ID write ordering is checked to depth 12 only | The induction did not converge within the run time; see `doc/formal.rst`. The flush ordering proof covers up to 7 beats per stream and leaves out timeouts, failed memory ports and containment barriers. |
| Credit conservation across a containment is proved for each link alone | The proofs of the acquisition, processing and control links take the fence, the clear and the device's reset at the unit's ports, in every sequence that the specification allows, and are unbounded at small sizes (see `doc/formal.rst`). How the containment unit drives them, and reassembly across a containment, are checked in simulation only. |
| A register barrier merge is inferred, not seen | A merge is not visible at the ports, so reg_barrier_merge counts a pulse accepted with OKAY that leaves no completion of its own as merged, and cannot tell it from a pulse that the stream lost. A sweep of offsets reaches stop and flush merges in every run, and two writes at the end show that the slots came back. |
| Recovery after a stall misses the expected figures in some runs | "Careen-SW architecture" (Multicast to several rings) gives about 1,200 cycles for one lagging ring to bring a stream's segment buffer back, and up to twice that when both lag. mc_stall_turn (`make test`) stalls one memory port for 1 us every 2,800 cycles under the multicast load, with requesters on every port. The 27-slot stream with rings on ports 0 and 1 is expected back at 20 beats within 2,124 cycles of each stall of port 0 or 1, never past 2,400, with ports 0 and 1 at 0.90 to 0.92 beats per unstalled cycle. Of seeds 1 to 24, each with port 0 and with port 1 stalled first, run by hand, no run lost a beat and the stream's buffer peaked at 226 of its 256 beats. Over the 166 stalls after which the stream came back before the next stall, it took 1,555 cycles on average and 2,147 at most, once past 2,124. In two runs (seed 8, and seed 13 with port 1 first, both in `make test`) it still held 50 and 59 beats 2,400 cycles after a stall of port 0, and came back only after the stall of port 1 that followed. Ports 0 and 1 moved 0.870 to 0.937 beats per unstalled cycle, 0.903 on average, and at least one of them moved less than 0.90 in 24 of the 48 runs, as in seed 1 of `make test`. A trace by hand of one slow recovery, 2,280 cycles after a stall of port 0 with seed 3 and port 1 first on a copy of the scheduler with no wait for any circuit, showed both rings lagging together: the bridges of ports 0 and 1 took no grant in most cycles, their write data queues full of short circuit bursts of both multicast streams, whose rings share their read ports, and the two ports moved about 0.65 beats per cycle, all of circuits, for about 1,200 cycles while the buffer held 58 to 71 beats. The failing runs of the committed text were not traced. The scheduler's wait for a settling circuit is not taken by a context whose stream has several rings, so it plays no part on ports 0 and 1. The rest is not mended. |
| Circuit bursts of a stream with several rings hold a memory port's write data channel | The rings of a stream share its segment buffer's read port, so the write data of a circuit burst can reach its bridge at less than a beat per cycle, while the scheduler charges only the burst's length. In mc_load with seeds 1 and 2 (`make test`), W was low inside circuit bursts in 3,907 to 4,405 of the about 25,000 unstalled cycles of ports 0 and 1, 86% to 90% of them in bursts of the 27-slot stream with two rings, and in 1,560 to 2,061 cycles of ports 2 and 3, all in bursts of the 13-slot stream with four rings. Ports 0 and 1 moved no beat in 5,152 to 5,614 cycles, in 3,337 to 3,828 of them with W low inside a circuit burst. Seven or more write bursts were owed on W, close to the bridge's W queue of eight bursts, which takes no grant of any kind when full, in 5,317 to 6,341 cycles of ports 0 and 1 and in 848 to 1,378 of ports 2 and 3. Ports 0 and 1 moved 0.902 to 0.924 beats per unstalled cycle. No beat is lost. |
| mc_load does not saturate a memory port that has lost its circuits | In the third run of mc_load (`make test`), port 1 carried no circuit after its reset and moved 0.855 beats per unstalled cycle over the run. In 4,392 of the 6,637 cycles in which it moved no beat, reads were at the memory and nothing else was asked, because each requester keeps at most three reads and three writes in flight on each port. With more per port, more memory tags waited in the queues of the busy ports: in runs by hand on an earlier text and random sequence, four per port gave port 1 0.86, and up to 32 reads and 32 writes per requester, spread by the same rule, gave 0.70. |
| The ordering unit's ring set at a hand-over in the cycle of a fence has no test | The ordering unit now samples the ring set of the entry handed over, as the register unit does for `RING_STATUS`, which handover_ring_status checks. A change of the ring set taken in the cycle of a fence would reach the ordering unit's treatment of a lost ring, and no test makes that change there. Its unit test models no hand-over. |
| A second fence reports `RejPortDown` for an entry that software did not commit | A second fence cancels an entry that containment handed to the stream and still waits, and `COMMIT_STATUS` then reports `RejPortDown` for a commit that software did not make. "Lost rings and cancelled changes" in the specification reads so, and handover_second_fence (`make test`) checks it, but software would not expect it. |
| Three limits of the reference model around lost rings | The model learns of a loss two cycles after the fence, so a loss that falls exactly on a segment boundary while the link runs would move the lost ring out of the rings in force one segment later than the design does. The tests pause the link there. The model keeps accepting a single-ring stream's beats after the containment stop that the design discards, so mc_lost_last compares that stream's accepted count only up to the teardown. No top-level test reaches the rule that a removed ring lost while it owes nothing marks nothing. Only the ordering unit's own test checks it. |
| Containment is not run on the netlist | The containment tests read the fence and clear inside the switch, which the netlist does not keep, so the gate-level wrapper ties them to 0, and only stream_one and mc_wrap run on the synthesized switch. |
| A 1.3 us stall is absorbed only with no requester traffic on the memory port | With the host and both engines saturating the stalled port with reads and writes, stall_req lost no beat in 64 stalls of 1.3 us with seed 1 and with seed 2 from a random start (`make test`, peak backlog 262 beats), but in runs by hand with seeds 7 and 8 it lost one segment of 64 beats in one stall each, with 262 beats held. Every 1 us run lost none. Requester bursts granted before the stall ends are written ahead of the circuit's, because AW and W follow the grant order, and a requester burst offered just before the stall goes first after it, while a 1.3 us stall leaves 12 beats of the segment buffer. For that case the specification promises 1 us ("Segments and gap records"), which stall_req and stream_eight_flush meet. The requirement's 1.3 us is not met there. |
| Shares at weights other than 4:2:1 miss 5% in some windows | share_weights (`make test`) misses with seed 2 from a random start at 16:4:1 and `QUANTUM` 4 (6.01%), where pe1 is due 19.8 bursts of 16 beats a window and 21 bursts give 6.01%. In runs by hand with seeds 3 to 10, six of eight runs missed, by up to 12.98% at 8:1:1, 1:8:1 or 1:1:8, in one window in which the host was held back by its reorder slots in 9,543 of 10,000 cycles and lost 1,040 beats of positive credit at round ends. Under Verilator seed 1 gave 5.26% at 8:1:1. At 255:1:1 the light requesters are due about 26 beats of a 10,000-cycle window, under two bursts, so a window cannot hold their share within 5%. Not located in the design. |
