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
- Processing copy of any stream to one of two engines: a reader per segment buffer that takes only
  completely stored segments, packets of up to 16 beats with control flits inserted at any beat
  boundary in unreserved slots, aborted packets and gap events when the copy falls behind, and
  per-lane credits from the engines.
- Memory-port schedulers with circuit credit buckets and DWRR over the host and both engines with
  a shared deficit ledger; twelve virtual output queues and a 128 KiB shared write buffer with
  per-source quotas.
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
| Beats lost, eight streams at 96 Gb/s, saturating arbitrated traffic, control at its cap, stall profile | none | none, 130,080 beats checked per run, 64 stalls, 5,352 flushes completed, 5,352 module events delivered to pe0 | `make test` (stream_eight_flush) |
| Host module register accesses in the same run | at its control cap | 0.0500 per cycle over 33,000 cycles against one token in 20 cycles, up to 7 reads and 5 writes outstanding | `make test` (stream_eight_flush) |
| Beats lost, 1 us and 1.3 us stalls at every phase of a segment | none | none | `make test` (stall_phase) |
| Trigger latency to all eight ports | 8 cycles, same cycle | 8 cycles, same cycle, 38 triggers | `make test` (trigger) |
| Switch share of a module register read under full bulk load | at most 24 cycles | 12 cycles, and 9 with accesses queued behind it | `make test` (modreg) |
| Ring readout from one memory port at 200 cycles of latency | full rate | 1.000 beats per cycle | `make test` (readout) |
| 4:2:1 shares of the leftover bandwidth | within 5% | -1.9% to +2.8% per 10,000-cycle window | `make test` (dwrr, dwrr_quantum) |
| Change of the others' throughput while one port withholds ready, control credits or flit credits | under 2% | -0.6% to +0.5% | `make test` (dwrr) |
| One-line RTL mutants | all caught | 42 rows: 38 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Credit conservation on the acquisition link, the processing link and the acquisition control links, also across a containment (fence, clear and bring-up), round-robin service bound, preemption reassembly, flush ordering, also of a stream with two rings, segment buffer entries freed only after every live ring has read them, memory tag ownership, read order of one AXI ID | proved | 24 proofs by induction or PDR at small sizes, unbounded | `make formal` |
| Same-ID write ordering | proved | bounded check to depth 12 passes | `make formal` |
| Protocol models of the stop and flush barriers (messages, write pipeline, multicast to two rings) | no error, each model under 5 minutes | no error and every cover statement reached, 7,482,887, 252,194 and 1,072,480 states, 103 s, 57 s and 22 s on a loaded machine | `make model` |
| Whole design at 2222 ps, slow corner, synthesis estimate | no negative slack | misses by 56 ps on the committed text, from one acquisition input's segment buffer to another's processing gap register; release 1.0's text met with 55 ps to spare | `make synth` |
| Layout of every unit at 2222 ps, slow and fast corners | every net routed, no router DRC violation, no negative slack, routed netlist equal to RTL | on release 1.0's text all 11 units pass at full size, each corner timed in a mode of its own, worst hold 5.8 ps (crn_xbar, fast corner), worst setup 104.3 ps (crn_xbar, slow corner). The units changed for rings on several memory ports have not been laid out again | `make pnr` |
| Synthesized switch in the simulator | one top-level test, control outputs known after reset from X | on release 1.0's text, stream_one passes on the 1,164,962-cell netlist, every control output known. Not run on the committed text | `make gate` |
| Line and branch coverage of the RTL, cover points of the test plan | 90% each, every cover point hit | 99.76% of lines (1,233 of 1,236) and 99.77% of branches (1,275 of 1,278), every unit at 98% or more, 225 of 225 cover bins, 1 line and 6 branch points excluded as unreachable | `make coverage` |

## Build and test

```
make lint elab test mutants formal coverage
```

This is the command CI runs (`.ci/run`). `make coverage` runs every test of `make test` again
under Verilator for line, branch and cover point coverage (see `doc/verification.rst`). `make pnr`
lays out each unit (`UNIT=<module>` for one) and `make gate` runs the
synthesized switch in the simulator (see `doc/timing.rst`). `make model` runs the protocol
models of the stop and flush barriers, two of release 1.0 and one of multicast to several rings,
and `make synth UNIT=<module>` synthesizes one unit or the whole design.
None of these runs in CI. The tools that run each step and their versions are listed in
`tools/README.rst`.

## Documents

- `doc/interface.rst`: ports, formats, registers and behaviour seen at the ports.
- `doc/architecture.rst`: units, their interfaces, clock and reset.
- `doc/design_review.rst`: design review findings and the tests that cover them.
- `doc/verification.rst`: the top-level testbench, reference model and test plan.
- `doc/timing.rst`: synthesis and layout results per unit.
- `doc/formal.rst`: the formal proofs.

## Release 1.0

This is release 1.0 of the block, with every feature listed above. Its known issues below hold
no known data corruption or hang. For the release, on the committed text: `make lint`, `make elab`,
`make test` (192 runs), `make mutants` (30 rows), `make formal` (17 proofs), `make coverage`,
`make synth` of the whole design and of `crn_acq_in`, `make pnr UNIT=<module>` for each of the 11
units and `make gate`. Not run for it: a layout of the whole design in one piece, any top-level
test on the netlist other than stream_one, `make model` (the protocol models), and a new synthesis
of the units other than `crn_acq_in`. `make model` and the synthesis of those units were run
after the release on the same text of the design. The two models of release 1.0 pass, and each unit's synthesis gave the figures of its
earlier row in `doc/timing.rst`, whose rows are therefore all of the committed text. The
figures of the test plan's table in `doc/verification.rst` come from an earlier text and say so.
The rows of the table above measured by `make test` were taken again from `make test` on the
current text, with rings on several memory ports, and are the same as for the release.

## Known issues

| Issue | Reason |
| --- | --- |
| A stalled memory holds a containment while `MEM_TIMEOUT` is 0 | With the memory tag timers off, as the specification allows, a memory port that takes no request is never found to have failed. It then holds the quiet of the host or an engine with bursts queued for it, and of an acquisition port whose descriptors wait behind other bursts there (see "Quiet waits" in the specification), until it moves. The quiet limit of 4,096 cycles keeps the other ports' containment going, and the other ports keep running. With the timers on, every quiet wait is bounded. |
| Same-ID write ordering is checked to depth 12 only | The induction did not converge within the run time; see `doc/formal.rst`. The flush ordering proof covers up to 7 beats per stream and leaves out timeouts, failed memory ports and containment barriers. |
| Credit conservation across a containment is proved for each link alone | The proofs of the acquisition, processing and control links take the fence, the clear and the device's reset at the unit's ports, in every sequence that the specification allows, and are unbounded at small sizes (see `doc/formal.rst`). How the containment unit drives them, and reassembly across a containment, are checked in simulation only. |
| A register barrier merge is inferred, not seen | A merge is not visible at the ports, so reg_barrier_merge counts a pulse accepted with OKAY that leaves no completion of its own as merged, and cannot tell it from a pulse that the stream lost. A sweep of offsets reaches stop and flush merges in every run, and two writes at the end show that the slots came back. |
| Multicast of one stream to several memory rings is not released | Rings on several memory ports are in the design (circuit table, acquisition input, ordering unit, memory bridge and registers, see "Multicast to several rings" in the specification) and pass their unit tests, the 17 runs of mc_load, mc_wrap, mc_long_stall, mc_reconfig, mc_contain and mc_admission in `make test`, the two-ring proofs of `make formal` and the model of `make model`. Its closure is not done: the whole design misses 2222 ps (row above), the changed units have not been laid out and the netlist has not been run. |
| The counterexamples of the multicast model are not each a test | The model's failing cases B7 to B12 ("Stop and flush barriers" in the specification) fall within the scenarios of the multicast tests (a move during a stall, a ring removed and added again, lost rings, a change onto a fenced port), but none has a directed test of its own that builds the model's exact case. |
| Recovery after a stall is slower than budgeted with two rings | After a 1 us stall on one ring's port, a 27-slot stream with two rings took 1,825 to 2,669 cycles to bring its buffer back to 20 beats or less, where about 1,200 are budgeted. The oldest-first read rule moves about 80 beats of lag onto the ring that kept up and leaves its memory port idle for about 130 cycles. This was measured by hand with a monitor in mc_load, seeds 1 and 2, and is not measured by `make test`, whose multicast load test spaces its stalls 2,250 cycles or more apart and drops no beat. |
| A lost ring can make a barrier complete with an error without cause | A ring lost with nothing outstanding is marked at the stream's issue floor over all its rings, which lies below the ring's own position while another ring lags, so a barrier between the two completes with an error although every write of the lost ring was acknowledged (see "Stop and flush barriers" in the specification). The error is never missed. |
| Containment is not run on the netlist | The containment tests read the fence and clear inside the switch, which the netlist does not keep, so the gate-level wrapper ties them to 0 and only stream_one runs on the synthesized switch. |
