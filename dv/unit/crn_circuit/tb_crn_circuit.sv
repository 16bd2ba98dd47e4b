module tb_crn_circuit_case
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    parameter int unsigned CaseId = 0,
    parameter bit Directed = 1'b1,
    parameter int unsigned RandomCycles = 60000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned Streams = Cfg.acq_ports;
  localparam int unsigned MemPorts = Cfg.mem_ports;
  localparam int unsigned Pes = Cfg.pe_ports;
  // memory ports, then processing ports
  localparam int unsigned Ports = MemPorts + Pes;
  localparam int unsigned Contexts = Cfg.port_max_circuits;
  localparam int unsigned CalSlots = Cfg.cal_slots;
  localparam int unsigned RebuildCycles = 65;
  localparam int unsigned RetireCycles = 4;
  localparam int unsigned DecideLimit = Streams + 2;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned Reasons = 16;
  localparam longint unsigned LocalSpace = 64'd1 << LocalAddrBits;

  typedef enum int {
    MFree,
    MReserved,
    MLive,
    MRetiring
  } model_state_e;

  // design under test
  logic local_rst_n;
  logic dut_rst_n;
  logic [Streams-1:0] commit;
  crn_circ_entry_t [Streams-1:0] commit_entry;
  logic [Streams-1:0] commit_busy;
  logic [Streams-1:0] commit_done;
  crn_reject_e [Streams-1:0] commit_reject;
  crn_circ_entry_t [Streams-1:0] entry_next;
  logic [Streams-1:0] entry_pending;
  logic [Streams-1:0] entry_apply;
  logic [Streams-1:0][Ports-1:0] port_busy;
  crn_ack_state_t [Ports-1:0][Contexts-1:0] ack;
  crn_circ_ctx_t [Ports-1:0][Contexts-1:0] ctx;
  logic [Ports-1:0] cal_valid;
  logic [Ports-1:0] cal_ctx;
  logic [Streams-1:0][MemPorts-1:0] mem_busy;
  logic [Streams-1:0][Pes-1:0] pe_busy;

  for (genvar g = 0; g < Streams; g++) begin : gen_busy
    assign mem_busy[g] = port_busy[g][MemPorts-1:0];
    assign pe_busy[g]  = port_busy[g][Ports-1:MemPorts];
  end

  assign dut_rst_n = rst_ni && local_rst_n;

  // containment hooks, the fence and the clear of every port
  logic [Streams-1:0] stream_fence = '0;
  logic [Ports-1:0] mem_fence = '0;
  logic [Ports-1:0] mem_clear = '0;
  logic [Streams-1:0] stream_quiet;
  logic [Pes-1:0] pe_quiet;
  logic [Streams-1:0] mem_stop;
  logic [Streams-1:0][MemPorts-1:0] ring_lost;
  crn_ack_state_t [Streams-1:0][MemPorts-1:0] ring_ack;

  crn_circuit #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (dut_rst_n),
      .commit_i       (commit),
      .commit_entry_i (commit_entry),
      .commit_busy_o  (commit_busy),
      .commit_done_o  (commit_done),
      .commit_reject_o(commit_reject),
      .entry_next_o   (entry_next),
      .entry_pending_o(entry_pending),
      .entry_apply_i  (entry_apply),
      .acq_port_busy_i(mem_busy),
      .ack_i          (ack[MemPorts-1:0]),
      .pe_port_busy_i (pe_busy),
      .ctx_o          (ctx[MemPorts-1:0]),
      .cal_valid_o    (cal_valid[MemPorts-1:0]),
      .cal_ctx_o      (cal_ctx[MemPorts-1:0]),
      .pe_ctx_o       (ctx[Ports-1:MemPorts]),
      .pe_cal_valid_o (cal_valid[Ports-1:MemPorts]),
      .pe_cal_ctx_o   (cal_ctx[Ports-1:MemPorts]),
      .stream_fence_i (stream_fence),
      .mem_fence_i    (mem_fence[MemPorts-1:0]),
      .mem_clear_i    (mem_clear[MemPorts-1:0]),
      .pe_fence_i     (mem_fence[Ports-1:MemPorts]),
      .pe_clear_i     (mem_clear[Ports-1:MemPorts]),
      .quiet_o        (stream_quiet),
      .pe_quiet_o     (pe_quiet),
      .mem_stop_o     (mem_stop),
      .ring_lost_o    (ring_lost),
      .ring_ack_o     (ring_ack)
  );

  // reference model, cycle by cycle
  model_state_e m_state[Ports][Contexts];
  bit m_taken[Ports][Contexts];
  int unsigned m_stream[Ports][Contexts];
  int unsigned m_slots[Ports][Contexts];
  int unsigned m_reserved[Ports][Contexts];
  int unsigned m_hold[Ports][Contexts];
  bit m_request[Streams];
  crn_circ_entry_t m_request_entry[Streams];
  int unsigned m_request_age[Streams];
  bit m_pending[Streams];
  crn_circ_entry_t m_next[Streams];
  crn_circ_entry_t m_active[Streams];
  int unsigned m_last_pick;
  bit m_pick_valid;
  int unsigned m_pick;
  bit m_done[Streams];
  crn_reject_e m_reason[Streams];
  longint unsigned m_cycle;
  int unsigned m_first[Ports];
  int unsigned m_second[Ports];
  int unsigned m_since[Ports];
  int unsigned m_active_first[Ports];
  int unsigned m_active_second[Ports];
  bit m_changed[Ports];
  bit m_walk[Ports];
  int unsigned m_walk_first[Ports];
  int unsigned m_walk_second[Ports];
  int unsigned m_walk_index[Ports];

  // containment: streams torn down, rings lost, and what the streams are told
  bit m_teardown_q[Streams];
  bit m_pe_teardown_q[Streams];
  bit m_lost_q[Streams][MemPorts];
  bit m_lost_ring_q[Streams][MemPorts];
  bit m_last_lost_q[Streams];
  int unsigned pe_fence_wait[Pes];
  int unsigned pe_teardowns;
  int unsigned pe_failures;
  bit m_mem_stop[Streams];
  bit m_ring_lost[Streams][MemPorts];
  crn_ack_state_t m_ring_ack[Streams][MemPorts];
  int unsigned lost_only;
  int unsigned pair_failures;
  int unsigned fence_permille;
  bit release_fences;
  int unsigned teardowns;
  int unsigned mem_failures;
  int unsigned cancels;
  int unsigned ring_drops;
  int unsigned takeovers;
  int unsigned multi_applied;

  // stimulus settings and requests from the directed steps
  bit random_commits;
  int unsigned commit_permille;
  int unsigned apply_delay_max;
  int unsigned busy_permille;
  int unsigned ack_permille;
  bit hold_busy[Streams][Ports];
  bit hold_ack[Ports][Contexts];
  bit oldest_hold[Ports][Contexts];
  logic [SeqBits-1:0] oldest_set[Ports][Contexts];
  bit want_commit[Streams];
  bit release_with_commit;
  crn_circ_entry_t want_entry[Streams];
  int unsigned apply_wait[Streams];
  bit apply_hold[Streams];

  // results seen
  int unsigned results[Streams];
  crn_reject_e result_reason[Streams];
  int unsigned reason_count[Reasons];
  int unsigned retirements;
  int unsigned swaps;
  int unsigned moves;
  int unsigned lost_pulses[Streams][MemPorts];
  int unsigned stop_pulses[Streams];
  crn_ack_state_t lost_ack[Streams][MemPorts];

  function automatic void fail(input string what);
    errors_o++;
    $error("circuit case %0d cycle %0d: %s", CaseId, m_cycle, what);
    if (errors_o >= MaxErrors) $fatal(1, "crn_circuit: stopped after %0d errors", errors_o);
  endfunction

  function automatic int unsigned ring_count(input crn_circ_entry_t entry);
    int unsigned count;
    count = 0;
    for (int unsigned m = 0; m < RingsMax; m++) count += entry.ring_mask[m];
    return count;
  endfunction

  function automatic bit range_ok(input crn_circ_entry_t entry);
    return (entry.slots >= 1) && (entry.slots <= Cfg.circ_max_slots);
  endfunction

  function automatic bit ring_ok(input crn_circ_entry_t entry, input int unsigned m);
    longint unsigned base;
    longint unsigned size;
    base = longint'(entry.ring_base[m]);
    size = longint'(entry.ring_size[m]);
    return (base % 4096 == 0) && (size % 4096 == 0) && (size != 0) && (base + size <= LocalSpace);
  endfunction

  // admission as the specification states it: the entry alone, the fences, every ring in port
  // order, then the processing port
  function automatic crn_reject_e admit(input int unsigned s, input crn_circ_entry_t entry);
    crn_reject_e reason;
    int unsigned rings;
    if (!entry.enable) return RejNone;
    if (!range_ok(entry)) return RejSlotRange;
    rings = ring_count(entry);
    if ((rings == 0) || (!entry.ring_set && (rings != 1))) return RejNoRing;
    for (int unsigned m = 0; m < MemPorts; m++) begin
      if (entry.ring_mask[m] && !ring_ok(entry, m)) return RejRing;
    end
    if (entry.slots * (rings + entry.pe_enable) > Cfg.port_max_slots) return RejReadBudget;
    for (int unsigned m = 0; m < MemPorts; m++) begin
      if (entry.ring_mask[m] && mem_fence[m]) return RejPortDown;
    end
    for (int unsigned m = 0; m < MemPorts; m++) begin
      if (!entry.ring_mask[m]) continue;
      reason = admit_port(s, entry, m);
      if (reason != RejNone) return reason;
    end
    if (entry.pe_enable) return admit_port(s, entry, MemPorts + entry.pe_port);
    return RejNone;
  endfunction

  function automatic crn_reject_e admit_port(input int unsigned s, input crn_circ_entry_t entry,
                                             input int unsigned p);
    int unsigned others;
    int unsigned other_slots;
    int unsigned own;
    bit own_found;
    bit own_retiring;
    others = 0;
    other_slots = 0;
    own = 0;
    own_found = 0;
    own_retiring = 0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (m_state[p][c] == MFree) continue;
      if (m_stream[p][c] == s) begin
        // a memory port's retiring context is taken over, an engine's refuses the commit
        if ((m_state[p][c] == MRetiring) && (p >= MemPorts)) own_retiring = 1;
        else begin
          own_found = 1;
          own = m_slots[p][c];
        end
      end else begin
        others++;
        other_slots += m_reserved[p][c];
      end
    end
    if ((p >= MemPorts) && (own_retiring || mem_fence[p])) return RejBusy;
    if (others + 1 > Cfg.port_max_circuits) return RejPortCircuits;
    if (other_slots + (own_found && own > entry.slots ? own : entry.slots) > Cfg.port_max_slots) begin
      return RejPortSlots;
    end
    return RejNone;
  endfunction

  // calendar slot owner as the specification states it, by division
  function automatic int owner(input int unsigned first, input int unsigned second,
                               input int unsigned slot);
    int unsigned free_slots;
    int unsigned k;
    free_slots = CalSlots - first;
    k = 0;
    for (int unsigned i = 0; i <= slot; i++) begin
      bit own_first;
      own_first = ((i + 1) * first / CalSlots) != (i * first / CalSlots);
      if (i == slot) begin
        if (own_first) return 0;
        if (((k + 1) * second / free_slots) != (k * second / free_slots)) return 1;
        return -1;
      end
      if (!own_first) k++;
    end
    return -1;
  endfunction

  function automatic void model_reset();
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        m_state[m][c] = MFree;
        m_taken[m][c] = 0;
        m_stream[m][c] = 0;
        m_slots[m][c] = 0;
        m_reserved[m][c] = 0;
        m_hold[m][c] = 0;
      end
      m_first[m] = 0;
      m_second[m] = 0;
      m_since[m] = 0;
      m_active_first[m] = 0;
      m_active_second[m] = 0;
      m_changed[m] = 0;
      m_walk[m] = 0;
      m_walk_first[m] = 0;
      m_walk_second[m] = 0;
      m_walk_index[m] = 0;
    end
    for (int unsigned s = 0; s < Streams; s++) begin
      m_request[s] = 0;
      m_pending[s] = 0;
      m_next[s] = '0;
      m_active[s] = '0;
      m_done[s] = 0;
      m_reason[s] = RejNone;
      apply_wait[s] = 0;
    end
    m_last_pick = Streams - 1;
    m_pick_valid = 0;
    m_pick = 0;
    m_cycle = 0;
    for (int unsigned s = 0; s < Streams; s++) begin
      m_teardown_q[s] = 0;
      m_pe_teardown_q[s] = 0;
      m_last_lost_q[s] = 0;
      m_mem_stop[s] = 0;
      for (int unsigned m = 0; m < MemPorts; m++) begin
        m_lost_q[s][m] = 0;
        m_lost_ring_q[s][m] = 0;
        m_ring_lost[s][m] = 0;
        m_ring_ack[s][m] = '0;
      end
    end
  endfunction

  function automatic bit m_quiet(input int unsigned s);
    if (m_request[s] || m_pending[s]) return 0;
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if ((m_state[m][c] != MFree) && (m_stream[m][c] == s) && !mem_fence[m]) return 0;
      end
    end
    return 1;
  endfunction

  // the contexts of a fenced engine wait for its clear, so the table never holds its quiet back
  function automatic bit m_pe_quiet(input int unsigned q);
    return 1;
  endfunction

  // compare the design with the model in this cycle
  task automatic check_outputs();
    for (int unsigned s = 0; s < Streams; s++) begin
      if (commit_done[s] != m_done[s]) begin
        fail($sformatf("stream %0d: done %0b, model %0b", s, commit_done[s], m_done[s]));
      end else if (m_done[s]) begin
        if (commit_reject[s] != m_reason[s]) begin
          fail($sformatf("stream %0d: reason %0d, model %0d", s, commit_reject[s], m_reason[s]));
        end
        results[s]++;
        result_reason[s] = commit_reject[s];
        reason_count[commit_reject[s]]++;
      end
      if (commit_busy[s] != (m_request[s] || m_pending[s])) begin
        fail($sformatf("stream %0d: busy %0b", s, commit_busy[s]));
      end
      if (mem_stop[s] != m_mem_stop[s]) begin
        fail($sformatf("stream %0d: teardown stop %0b, model %0b", s, mem_stop[s], m_mem_stop[s]));
      end
      if (mem_stop[s]) stop_pulses[s]++;
      for (int unsigned m = 0; m < MemPorts; m++) begin
        if (ring_lost[s][m] != m_ring_lost[s][m]) begin
          fail($sformatf("stream %0d: ring %0d lost %0b, model %0b", s, m, ring_lost[s][m],
                         m_ring_lost[s][m]));
        end
        if (ring_ack[s][m] != m_ring_ack[s][m]) begin
          fail($sformatf("stream %0d: acknowledge state of ring %0d differs", s, m));
        end
        if (ring_lost[s][m]) begin
          lost_pulses[s][m]++;
          lost_ack[s][m] = ring_ack[s][m];
          if (!mem_stop[s]) lost_only++;
        end
      end
      if (stream_quiet[s] != m_quiet(s)) begin
        fail($sformatf("stream %0d: quiet %0b, model %0b", s, stream_quiet[s], m_quiet(s)));
      end
      if (entry_pending[s] != m_pending[s]) begin
        fail($sformatf("stream %0d: pending %0b", s, entry_pending[s]));
      end else if (entry_next[s] != m_next[s]) begin
        fail($sformatf("stream %0d: next entry differs (mask %b enable %0b, model mask %b enable %0b)",
                       s, entry_next[s].ring_mask, entry_next[s].enable, m_next[s].ring_mask,
                       m_next[s].enable));
      end
    end
    for (int unsigned q = 0; q < Pes; q++) begin
      if (pe_quiet[q] != m_pe_quiet(q)) begin
        fail($sformatf("engine %0d: quiet %0b, model %0b", q, pe_quiet[q], m_pe_quiet(q)));
      end
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      int expect_owner;
      int unsigned slot;
      for (int unsigned c = 0; c < Contexts; c++) begin
        bit valid;
        valid = (m_state[m][c] == MLive) || (m_state[m][c] == MRetiring);
        if ((ctx[m][c].valid != valid) ||
            (valid && ((ctx[m][c].retiring != (m_state[m][c] == MRetiring)) ||
                       (ctx[m][c].stream != StreamBits'(m_stream[m][c])) ||
                       (ctx[m][c].slots != 5'(m_slots[m][c]))))) begin
          fail($sformatf(
               "port %0d context %0d: %0b/%0b/%0d/%0d, model %s/%0d/%0d",
               m,
               c,
               ctx[m][c].valid,
               ctx[m][c].retiring,
               ctx[m][c].stream,
               ctx[m][c].slots,
               m_state[m][c].name(),
               m_stream[m][c],
               m_slots[m][c]
               ));
        end
      end
      // a build shows the slot it walks, the calendar in use the slot of the cycle
      if (m_walk[m]) begin
        slot = m_walk_index[m];
        expect_owner = owner(m_walk_first[m], m_walk_second[m], slot);
      end else begin
        slot = m_cycle % CalSlots;
        expect_owner = owner(m_active_first[m], m_active_second[m], slot);
      end
      if (expect_owner >= 0) begin
        if ((m_state[m][expect_owner] != MLive) && (m_state[m][expect_owner] != MRetiring)) begin
          expect_owner = -1;
        end
      end
      // the circuits of a failed memory port or engine leave its calendar at the fence
      if (mem_fence[m]) expect_owner = -1;
      if (cal_valid[m] != (expect_owner >= 0)) begin
        fail($sformatf(
             "port %0d slot %0d: calendar valid %0b, model owner %0d (%0d, %0d)",
             m,
             slot,
             cal_valid[m],
             expect_owner,
             m_active_first[m],
             m_active_second[m]
             ));
      end else if (cal_valid[m] && (cal_ctx[m] != 1'(expect_owner))) begin
        fail($sformatf(
             "port %0d slot %0d: calendar names context %0d, model %0d",
             m,
             slot,
             cal_ctx[m],
             expect_owner
             ));
      end
    end
  endtask

  // drop the reservations of a stream's waiting change on one port
  task automatic drop_reservations(input int unsigned s, input int unsigned m,
                                   inout model_state_e next_state[Ports][Contexts],
                                   inout int unsigned next_slots[Ports][Contexts],
                                   inout int unsigned next_reserved[Ports][Contexts],
                                   inout int unsigned next_stream[Ports][Contexts],
                                   inout bit next_taken[Ports][Contexts]);
    for (int unsigned c = 0; c < Contexts; c++) begin
      if ((m_state[m][c] != MFree) && (m_stream[m][c] == s) && (next_state[m][c] != MFree) &&
          (next_stream[m][c] == s)) begin
        if (next_state[m][c] == MReserved) next_state[m][c] = MFree;
        else next_reserved[m][c] = next_slots[m][c];
        next_taken[m][c] = 0;
      end
    end
  endtask

  // the model's next cycle from this cycle's inputs
  task automatic model_step();
    model_state_e next_state[Ports][Contexts];
    bit next_taken[Ports][Contexts];
    bit busy_now[Streams];
    bit pending_now[Streams];
    int unsigned next_slots[Ports][Contexts];
    int unsigned next_reserved[Ports][Contexts];
    int unsigned next_stream[Ports][Contexts];
    crn_circ_entry_t next_before[Streams];
    crn_circ_entry_t active_before[Streams];
    int pick;
    int next_pick;
    bit held_live[Streams][MemPorts];
    bit held_any[Streams][MemPorts];
    bit lost[Streams][MemPorts];
    bit lost_start[Streams][MemPorts];
    bit live_lost[Streams][MemPorts];
    bit any_lost[Streams];
    bit any_start[Streams];
    bit live_up[Streams];
    bit last_lost[Streams];
    bit on_failed[Streams];
    bit ring_drop[Streams];
    bit cancel[Streams];
    bit teardown[Streams];
    bit teardown_start[Streams];
    bit failed_pe[Streams][Pes];
    bit on_failed_pe[Streams];
    bit pe_start[Streams];
    bit applied[Streams];

    // rings lost with their memory port, streams torn down, and processing copies lost
    for (int unsigned s = 0; s < Streams; s++) begin
      on_failed_pe[s] = 0;
      for (int unsigned q = 0; q < Pes; q++) failed_pe[s][q] = 0;
      for (int unsigned m = 0; m < MemPorts; m++) begin
        held_live[s][m] = 0;
        held_any[s][m] = 0;
        m_ring_ack[s][m] = '0;
      end
      next_before[s] = m_next[s];
      active_before[s] = m_active[s];
      applied[s] = entry_apply[s] && m_pending[s];
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (m_state[m][c] == MFree) continue;
        if (m < MemPorts) begin
          if (m_state[m][c] == MLive) held_live[m_stream[m][c]][m] = 1;
          if ((m_state[m][c] == MLive) || (m_state[m][c] == MRetiring)) begin
            held_any[m_stream[m][c]][m] = 1;
            if (mem_fence[m]) m_ring_ack[m_stream[m][c]][m] = ack[m][c];
          end
        end else if (mem_fence[m]) begin
          failed_pe[m_stream[m][c]][m-MemPorts] = 1;
          on_failed_pe[m_stream[m][c]] = 1;
        end
      end
    end
    for (int unsigned s = 0; s < Streams; s++) begin
      any_lost[s] = 0;
      any_start[s] = 0;
      live_up[s] = 0;
      ring_drop[s] = 0;
      for (int unsigned m = 0; m < MemPorts; m++) begin
        lost[s][m] = held_any[s][m] && mem_fence[m];
        lost_start[s][m] = lost[s][m] && !m_lost_q[s][m];
        live_lost[s][m] = held_live[s][m] && mem_fence[m];
        any_lost[s] |= lost[s][m];
        any_start[s] |= lost_start[s][m];
        live_up[s] |= held_live[s][m] && !mem_fence[m];
        ring_drop[s] |= live_lost[s][m] && !m_lost_ring_q[s][m];
      end
      last_lost[s] = any_lost[s] && ((any_start[s] && !live_up[s]) || m_last_lost_q[s]);
      on_failed[s] = m_active[s].ring_set ? last_lost[s] : any_lost[s];
      cancel[s] = m_pending[s] && !entry_apply[s] && m_next[s].enable &&
          ((m_next[s].ring_mask & mem_fence[MemPorts-1:0]) != '0);
      teardown[s] = stream_fence[s] || on_failed[s];
      teardown_start[s] = teardown[s] && !m_teardown_q[s];
      pe_start[s] = on_failed_pe[s] && !m_pe_teardown_q[s];
      if (teardown_start[s]) teardowns++;
      if (pe_start[s]) pe_teardowns++;
      if (cancel[s]) cancels++;
      if (ring_drop[s] && !teardown[s]) ring_drops++;
      m_mem_stop[s] = on_failed[s] && !m_teardown_q[s];
      for (int unsigned m = 0; m < MemPorts; m++) m_ring_lost[s][m] = lost_start[s][m];
    end

    for (int unsigned s = 0; s < Streams; s++) begin
      busy_now[s] = m_request[s] || m_pending[s] || teardown[s] || on_failed_pe[s] || ring_drop[s];
      pending_now[s] = m_pending[s];
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        next_state[m][c] = m_state[m][c];
        next_taken[m][c] = m_taken[m][c];
        next_slots[m][c] = m_slots[m][c];
        next_reserved[m][c] = m_reserved[m][c];
        next_stream[m][c] = m_stream[m][c];
      end
    end

    // retirement after four quiet cycles; a context taken over waits and counts afresh
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        bit quiet;
        quiet = !port_busy[m_stream[m][c]][m] && ((m >= MemPorts) || !ack[m][c].pending);
        if ((m_state[m][c] == MRetiring) && !m_taken[m][c] && quiet) begin
          if (m_hold[m][c] == RetireCycles - 1) begin
            next_state[m][c] = MFree;
            m_hold[m][c] = 0;
            retirements++;
          end else begin
            m_hold[m][c]++;
          end
        end else begin
          m_hold[m][c] = 0;
        end
      end
    end

    // hand-over
    for (int unsigned s = 0; s < Streams; s++) begin
      if (!applied[s]) continue;
      if (m_next[s].enable && (ring_count(m_next[s]) > 1)) multi_applied++;
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          if ((m_state[m][c] == MFree) || (m_stream[m][c] != s)) continue;
          if (m_state[m][c] == MReserved) begin
            next_state[m][c] = MLive;
            next_slots[m][c] = m_next[s].slots;
          end else if ((m_state[m][c] == MLive) || m_taken[m][c]) begin
            if (on_port(m_next[s], m)) begin
              if (m_taken[m][c]) takeovers++;
              next_state[m][c] = MLive;
              next_taken[m][c] = 0;
              next_slots[m][c] = m_next[s].slots;
              next_reserved[m][c] = m_next[s].slots;
            end else begin
              next_state[m][c] = MRetiring;
              next_taken[m][c] = 0;
              moves++;
            end
          end
        end
      end
    end

    // The commit picked in the last cycle is decided unless it has been refused meanwhile or the
    // stream commits again, which leaves it waiting. The next pick is made round robin, passing
    // over the stream being decided and any stream committing again.
    pick = -1;
    if (m_pick_valid && m_request[m_pick] && !commit[m_pick]) pick = m_pick;
    next_pick = -1;
    for (int unsigned step = 1; step <= Streams; step++) begin
      int unsigned s;
      s = (m_last_pick + step) % Streams;
      if ((next_pick < 0) && m_request[s] && !commit[s] && !(m_pick_valid && (m_pick == s))) begin
        next_pick = s;
      end
    end
    m_pick_valid = (next_pick >= 0);
    if (next_pick >= 0) begin
      m_pick = next_pick;
      m_last_pick = next_pick;
    end

    for (int unsigned s = 0; s < Streams; s++) m_done[s] = 0;

    if (pick >= 0) begin
      crn_circ_entry_t entry;
      crn_reject_e reason;
      entry = m_request_entry[pick];
      // a stream picked as its teardown or the loss of a ring starts is refused and takes nothing
      reason = (teardown[pick] || on_failed_pe[pick] || ring_drop[pick]) ? RejBusy :
          admit(pick, entry);
      m_done[pick] = 1;
      m_reason[pick] = reason;
      if (reason == RejNone) begin
        m_pending[pick] = 1;
        m_next[pick] = entry;
        for (int unsigned p = 0; p < Ports; p++) begin
          bit own_found;
          if (!on_port(entry, p)) continue;
          own_found = 0;
          for (int unsigned c = 0; c < Contexts; c++) begin
            if ((m_stream[p][c] == pick) &&
                ((m_state[p][c] == MLive) || ((p < MemPorts) && (m_state[p][c] == MRetiring)))) begin
              own_found = 1;
              next_reserved[p][c] = (m_slots[p][c] > entry.slots) ? m_slots[p][c] : entry.slots;
              next_taken[p][c] = (m_state[p][c] == MRetiring);
              // taken over in the cycle it would have been freed
              if (m_state[p][c] == MRetiring) next_state[p][c] = MRetiring;
            end
          end
          if (!own_found) begin
            int free_context;
            free_context = -1;
            for (int unsigned c = 0; c < Contexts; c++) begin
              if ((free_context < 0) && (m_state[p][c] == MFree)) free_context = c;
            end
            if (free_context < 0) begin
              fail("model found no free context after admission");
            end else begin
              next_state[p][free_context] = MReserved;
              next_taken[p][free_context] = 0;
              next_stream[p][free_context] = pick;
              next_slots[p][free_context] = 0;
              next_reserved[p][free_context] = entry.slots;
            end
          end
        end
      end
    end

    for (int unsigned s = 0; s < Streams; s++) begin
      if (m_request[s] && (pick != s)) begin
        m_request_age[s]++;
        if (m_request_age[s] > DecideLimit) fail($sformatf("stream %0d: commit not decided", s));
      end
      if (pick == s) m_request[s] = 0;
      if (applied[s]) begin
        m_pending[s] = 0;
        m_active[s]  = m_next[s];
      end
      if (commit[s]) begin
        if (busy_now[s]) begin
          m_done[s]   = 1;
          m_reason[s] = RejBusy;
          // a waiting commit passed over by a new one is bounded from the new one
          m_request_age[s] = 0;
        end else begin
          m_request[s] = 1;
          m_request_entry[s] = commit_entry[s];
          m_request_age[s] = 0;
        end
      end
    end

    // A cancelled change hands the active entry back. An enabled entry loses the rings lost with
    // their port unless the stream is torn down, which disables it. A stream that loses its
    // processing copy takes its entry without it. A waiting commit of such a stream is refused.
    for (int unsigned s = 0; s < Streams; s++) begin
      crn_circ_entry_t handed;
      bit lost_before;
      if (cancel[s]) begin
        m_done[s] = 1;
        m_reason[s] = RejPortDown;
      end
      lost_before = 0;
      for (int unsigned m = 0; m < MemPorts; m++) lost_before |= m_lost_ring_q[s][m];
      if (cancel[s] || ring_drop[s] || teardown_start[s] || pe_start[s]) begin
        handed = cancel[s] ? active_before[s] : next_before[s];
        if (handed.enable && !teardown[s]) begin
          for (int unsigned m = 0; m < MemPorts; m++) begin
            if (m_lost_ring_q[s][m] || live_lost[s][m]) handed.ring_mask[m] = 1'b0;
          end
        end
        if (pe_start[s] && failed_pe[s][handed.pe_port]) handed.pe_enable = 1'b0;
        if (teardown_start[s]) handed.enable = 1'b0;
        m_next[s] = handed;
        m_pending[s] = !cancel[s] || ring_drop[s] || teardown_start[s] || pe_start[s] ||
            lost_before;
      end
      if ((teardown_start[s] || pe_start[s] || ring_drop[s]) && m_request[s]) begin
        m_request[s] = 0;
        m_done[s] = 1;
        m_reason[s] = RejBusy;
      end
      for (int unsigned m = 0; m < Ports; m++) begin
        bit drop;
        drop = teardown_start[s] || cancel[s] || (pe_start[s] && (m >= MemPorts) && mem_fence[m]);
        if (drop) drop_reservations(s, m, next_state, next_slots, next_reserved, next_stream,
                                    next_taken);
      end
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      if (mem_clear[m]) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          next_state[m][c] = MFree;
          next_taken[m][c] = 0;
        end
      end
    end

    // registered containment state
    for (int unsigned s = 0; s < Streams; s++) begin
      m_teardown_q[s] = teardown[s];
      m_pe_teardown_q[s] = on_failed_pe[s];
      m_last_lost_q[s] = last_lost[s];
      for (int unsigned m = 0; m < MemPorts; m++) begin
        m_lost_q[s][m] = lost[s][m];
        m_lost_ring_q[s][m] = applied[s] ? 0 : (m_lost_ring_q[s][m] || live_lost[s][m]);
      end
    end

    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        m_state[m][c] = next_state[m][c];
        m_taken[m][c] = next_taken[m][c];
        m_slots[m][c] = next_slots[m][c];
        m_reserved[m][c] = next_reserved[m][c];
        m_stream[m][c] = next_stream[m][c];
      end
    end

    // calendars follow the live slot counts once they have held for the rebuild time
    m_cycle++;
    for (int unsigned m = 0; m < Ports; m++) begin
      if (m_changed[m]) begin
        m_walk[m] = 1;
        m_walk_first[m] = m_first[m];
        m_walk_second[m] = m_second[m];
        m_walk_index[m] = 0;
      end else if (m_walk[m]) begin
        if (m_walk_index[m] == CalSlots - 1) m_walk[m] = 0;
        else m_walk_index[m]++;
      end
      m_changed[m] = 0;
      if ((m_cycle - m_since[m] >= RebuildCycles) &&
          ((m_active_first[m] != m_first[m]) || (m_active_second[m] != m_second[m]))) begin
        m_active_first[m]  = m_first[m];
        m_active_second[m] = m_second[m];
        swaps++;
      end
    end
  endtask

  // the slot counts the calendars see in this cycle; a failed port's circuits have left them
  task automatic model_calendar_input();
    for (int unsigned m = 0; m < Ports; m++) begin
      int unsigned first;
      int unsigned second;
      first  = ((m_state[m][0] == MLive) || (m_state[m][0] == MRetiring)) ? m_slots[m][0] : 0;
      second = ((m_state[m][1] == MLive) || (m_state[m][1] == MRetiring)) ? m_slots[m][1] : 0;
      if (mem_fence[m]) begin
        first  = 0;
        second = 0;
      end
      if ((first != m_first[m]) || (second != m_second[m])) begin
        m_first[m]   = first;
        m_second[m]  = second;
        m_since[m]   = m_cycle;
        m_changed[m] = 1;
      end
    end
  endtask

  function automatic bit on_port(input crn_circ_entry_t entry, input int unsigned m);
    if (m < MemPorts) return entry.enable && entry.ring_mask[m];
    return entry.enable && entry.pe_enable && (entry.pe_port == m - MemPorts);
  endfunction

  // Random entries: single rings and ring sets, slot counts around the read budget, and bad
  // rings on a ring of the mask or outside it.
  function automatic crn_circ_entry_t random_entry(input int unsigned s);
    crn_circ_entry_t entry;
    int unsigned kind;
    int unsigned reads;
    int unsigned ring;
    entry = '0;
    entry.enable = $urandom_range(0, 9) != 0;
    entry.ring_set = $urandom_range(0, 1);
    case ($urandom_range(0, 29))
      0: entry.ring_mask = '0;
      1: entry.ring_mask = RingsMax'($urandom());
      default:
      if (entry.ring_set && ($urandom_range(0, 1) == 0)) begin
        entry.ring_mask = RingsMax'($urandom());
      end else begin
        entry.ring_mask = RingsMax'(1) << $urandom_range(0, MemPorts - 1);
      end
    endcase
    entry.pe_enable = $urandom_range(0, 2) == 0;
    entry.pe_port = 1'($urandom_range(0, 1));
    entry.post_count = $urandom();
    reads = ring_count(entry) + entry.pe_enable;
    if (reads == 0) reads = 1;
    kind = $urandom_range(0, 19);
    if (kind == 0) entry.slots = 5'd0;
    else if (kind == 1) entry.slots = 5'($urandom_range(Cfg.circ_max_slots + 1, 31));
    else if (kind < 6) begin
      // at the read budget or just over it
      entry.slots = 5'(Cfg.port_max_slots / reads + $urandom_range(0, 1));
      if (entry.slots > Cfg.circ_max_slots) entry.slots = 5'(Cfg.circ_max_slots);
      if (entry.slots == 0) entry.slots = 5'd1;
    end else if (kind < 10) entry.slots = 5'($urandom_range(20, Cfg.circ_max_slots));
    else entry.slots = 5'($urandom_range(1, Cfg.circ_max_slots));
    for (int unsigned m = 0; m < RingsMax; m++) begin
      entry.ring_base[m] = LocalAddrBits'({$urandom(), $urandom()}) & ~LocalAddrBits'(12'hfff);
      entry.ring_size[m] = LocalAddrBits'($urandom_range(1, 4096)) << 12;
    end
    ring = $urandom_range(0, RingsMax - 1);
    case ($urandom_range(0, 24))
      0: entry.ring_base[ring][$urandom_range(0, 11)] = 1'b1;
      1: entry.ring_size[ring][$urandom_range(0, 11)] = 1'b1;
      2: entry.ring_size[ring] = '0;
      3: begin
        entry.ring_base[ring] = ~LocalAddrBits'(12'hfff);
        entry.ring_size[ring] = LocalAddrBits'(2) << 12;
      end
      4: begin
        entry.ring_base[ring] = ~LocalAddrBits'(12'hfff);
        entry.ring_size[ring] = LocalAddrBits'(1) << 12;
      end
      default: ;
    endcase
    return entry;
  endfunction

  // checks and model on the edge, then the next cycle's inputs
  always @(posedge clk_i) begin
    if (!dut_rst_n) begin
      model_reset();
      commit <= '0;
      commit_entry <= '0;
      entry_apply <= '0;
      port_busy <= '0;
      ack <= '0;
      if (release_with_commit) begin
        local_rst_n <= 1'b1;
        release_with_commit = 1'b0;
        commit[Streams-1] <= 1'b1;
        commit_entry[Streams-1] <= want_entry[Streams-1];
      end
    end else begin
      model_calendar_input();
      check_outputs();
      model_step();

      for (int unsigned s = 0; s < Streams; s++) begin
        logic do_commit;
        crn_circ_entry_t entry;
        logic do_apply;
        do_commit = 1'b0;
        entry = '0;
        if (want_commit[s]) begin
          do_commit = 1'b1;
          entry = want_entry[s];
          want_commit[s] = 1'b0;
        end else if (random_commits && ($urandom_range(0, 999) < commit_permille)) begin
          do_commit = 1'b1;
          entry = random_entry(s);
        end
        commit[s] <= do_commit;
        commit_entry[s] <= do_commit ? entry : crn_circ_entry_t'({$urandom(), $urandom()});

        // the stream takes a pending entry at a later segment boundary
        do_apply = 1'b0;
        if (m_pending[s] && !apply_hold[s]) begin
          if (apply_wait[s] == 0) begin
            do_apply = 1'b1;
            apply_wait[s] = $urandom_range(0, apply_delay_max);
          end else begin
            apply_wait[s]--;
          end
        end
        entry_apply[s] <= do_apply;

        for (int unsigned m = 0; m < Ports; m++) begin
          if (hold_busy[s][m]) port_busy[s][m] <= 1'b1;
          else if ($urandom_range(0, 999) < busy_permille) port_busy[s][m] <= !port_busy[s][m];
          else if (busy_permille == 0) port_busy[s][m] <= 1'b0;
        end
      end
      // containment: streams fenced for a while, memory ports fenced, cleared and released
      if (fence_permille != 0 || release_fences) for (int unsigned s = 0; s < Streams; s++) begin
        if (stream_fence[s]) begin
          if ($urandom_range(0, 99) == 0 || fence_permille == 0) stream_fence[s] <= 1'b0;
        end else if ($urandom_range(0, 9999) < fence_permille) begin
          stream_fence[s] <= 1'b1;
        end
      end
      if (fence_permille != 0 || release_fences) for (int unsigned m = 0; m < MemPorts; m++) begin
        if (mem_clear[m]) begin
          if ($urandom_range(0, 2) == 0) begin
            mem_clear[m] <= 1'b0;
            mem_fence[m] <= 1'b0;
          end
        end else if (mem_fence[m]) begin
          if ($urandom_range(0, 99) == 0 || fence_permille == 0) mem_clear[m] <= 1'b1;
        end else if ($urandom_range(0, 9999) < fence_permille / 2) begin
          mem_fence[m] <= 1'b1;
          mem_failures++;
        end
      end
      // engines: fenced, and cleared a while after they report quiet, as the sequencer does
      if (fence_permille != 0 || release_fences) for (int unsigned q = 0; q < Pes; q++) begin
        if (mem_clear[MemPorts+q]) begin
          if ($urandom_range(0, 2) == 0) begin
            mem_clear[MemPorts+q] <= 1'b0;
            mem_fence[MemPorts+q] <= 1'b0;
          end
        end else if (mem_fence[MemPorts+q]) begin
          if (!pe_quiet[q]) pe_fence_wait[q] = $urandom_range(1, 70);
          else if (pe_fence_wait[q] != 0) pe_fence_wait[q]--;
          else mem_clear[MemPorts+q] <= 1'b1;
        end else if ($urandom_range(0, 9999) < fence_permille / 2) begin
          mem_fence[MemPorts+q] <= 1'b1;
          pe_fence_wait[q] = $urandom_range(1, 70);
          pe_failures++;
        end
      end

      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          ack[m][c].oldest  <= oldest_hold[m][c] ? oldest_set[m][c] : {$urandom(), $urandom()};
          ack[m][c].timeout <= $urandom_range(0, 1);
          ack[m][c].error   <= $urandom_range(0, 1);
          if (hold_ack[m][c]) ack[m][c].pending <= 1'b1;
          else if ($urandom_range(0, 999) < ack_permille) ack[m][c].pending <= !ack[m][c].pending;
          else if (ack_permille == 0) ack[m][c].pending <= 1'b0;
        end
      end
    end
  end

  // directed steps
  function automatic crn_circ_entry_t make_entry(input bit enable, input int unsigned port,
                                                 input int unsigned slots,
                                                 input longint unsigned base);
    crn_circ_entry_t entry;
    entry = '0;
    entry.enable = enable;
    entry.ring_mask = RingsMax'(1) << port;
    entry.slots = 5'(slots);
    entry.ring_base[port] = LocalAddrBits'(base);
    entry.ring_size[port] = LocalAddrBits'(64'h10_0000);
    entry.post_count = 32'd1000;
    return entry;
  endfunction

  // a ring set, ring m at 16 MiB * m plus the offset
  function automatic crn_circ_entry_t make_rings(input bit enable, input logic [RingsMax-1:0] mask,
                                                 input int unsigned slots,
                                                 input longint unsigned offset);
    crn_circ_entry_t entry;
    entry = '0;
    entry.enable = enable;
    entry.ring_set = 1'b1;
    entry.ring_mask = mask;
    entry.slots = 5'(slots);
    for (int unsigned m = 0; m < RingsMax; m++) begin
      entry.ring_base[m] = LocalAddrBits'(64'h100_0000 * m + offset);
      entry.ring_size[m] = LocalAddrBits'(64'h10_0000);
    end
    entry.post_count = 32'd500;
    return entry;
  endfunction

  task automatic commit_expect(input int unsigned s, input crn_circ_entry_t entry,
                               input crn_reject_e expect_reason);
    int unsigned seen_before;
    int unsigned waited;
    seen_before = results[s];
    want_entry[s] = entry;
    want_commit[s] = 1'b1;
    waited = 0;
    while (results[s] == seen_before) begin
      @(posedge clk_i);
      waited++;
      if (waited > 100) begin
        fail($sformatf("stream %0d: no decision", s));
        return;
      end
    end
    if (result_reason[s] != expect_reason) begin
      fail($sformatf(
           "stream %0d: directed commit got reason %0d, expected %0d",
           s,
           result_reason[s],
           expect_reason
           ));
    end
  endtask

  task automatic wait_applied(input int unsigned s);
    int unsigned waited;
    waited = 0;
    while (m_pending[s]) begin
      @(posedge clk_i);
      waited++;
      if (waited > 1000) begin
        fail($sformatf("stream %0d: change never applied", s));
        return;
      end
    end
  endtask

  task automatic quiet_inputs();
    random_commits = 1'b0;
    busy_permille = 0;
    ack_permille = 0;
    apply_delay_max = 3;
    for (int unsigned s = 0; s < Streams; s++) begin
      apply_hold[s] = 1'b0;
      for (int unsigned m = 0; m < Ports; m++) hold_busy[s][m] = 1'b0;
    end
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        hold_ack[m][c] = 1'b0;
        oldest_hold[m][c] = 1'b0;
      end
    end
  endtask

  task automatic local_reset();
    local_rst_n <= 1'b0;
    repeat (2) @(posedge clk_i);
    local_rst_n <= 1'b1;
    @(posedge clk_i);
  endtask

  task automatic fail_port(input int unsigned m);
    mem_fence[m] <= 1'b1;
    mem_failures++;
  endtask

  task automatic clear_port(input int unsigned m);
    mem_clear[m] <= 1'b1;
    repeat (3) @(posedge clk_i);
    mem_clear[m] <= 1'b0;
    mem_fence[m] <= 1'b0;
    @(posedge clk_i);
  endtask

  bit ctx_found;
  task automatic find_ctx(input int unsigned s, input int unsigned m, output int unsigned c);
    int unsigned count;
    ctx_found = 0;
    c = 0;
    count = 0;
    for (int unsigned k = 0; k < Contexts; k++) begin
      if ((m_state[m][k] != MFree) && (m_stream[m][k] == s)) begin
        ctx_found = 1;
        c = k;
        count++;
      end
    end
    if (count > 1) fail($sformatf("stream %0d holds %0d contexts of port %0d", s, count, m));
  endtask

  // the design's own view of a stream's context on a port, live or retiring
  function automatic int dut_ctx(input int unsigned s, input int unsigned m);
    for (int unsigned k = 0; k < Contexts; k++) begin
      if (ctx[m][k].valid && (ctx[m][k].stream == StreamBits'(s))) return k;
    end
    return -1;
  endfunction

  // Stream 2 moves from the retiring port, which keeps older beats unacknowledged, to the live
  // port. The live port fails gap cycles after the retiring port (before it when negative). Each
  // lost ring shows its own context's acknowledge state, and the single-ring stream is stopped at
  // the first failure as any stream with a failed context.
  localparam logic [SeqBits-1:0] RetireOldest = SeqBits'(1000);
  localparam logic [SeqBits-1:0] LiveOldest = SeqBits'(1150);

  task automatic fail_pair(input int unsigned retire_port, input int unsigned live_port,
                           input int gap, input bit live_pending);
    int unsigned c_old;
    int unsigned c_new;
    int unsigned lost_before[2];
    int unsigned stops_before;
    int unsigned first_port;
    int unsigned second_port;

    repeat (RetireCycles + 4) @(posedge clk_i);
    commit_expect(2, make_entry(1, retire_port, 4, 64'h40_0000), RejNone);
    wait_applied(2);
    repeat (RetireCycles + 4) @(posedge clk_i);
    find_ctx(2, retire_port, c_old);
    if (!ctx_found) begin
      fail("stream 2 not live on the first port of the pair");
      return;
    end
    hold_ack[retire_port][c_old] = 1'b1;
    oldest_hold[retire_port][c_old] = 1'b1;
    oldest_set[retire_port][c_old] = RetireOldest;
    repeat (2) @(posedge clk_i);
    commit_expect(2, make_entry(1, live_port, 4, 64'h80_0000), RejNone);
    wait_applied(2);
    repeat (4) @(posedge clk_i);
    find_ctx(2, retire_port, c_old);
    if (!ctx_found || (m_state[retire_port][c_old] != MRetiring)) begin
      fail("moved stream has no retiring context before the pair fails");
    end
    find_ctx(2, live_port, c_new);
    if (!ctx_found || (m_state[live_port][c_new] != MLive)) begin
      fail("moved stream has no live context before the pair fails");
    end
    hold_ack[live_port][c_new] = live_pending;
    oldest_hold[live_port][c_new] = 1'b1;
    oldest_set[live_port][c_new] = LiveOldest;
    repeat (3) @(posedge clk_i);

    // the fences, then the lost rings and the one stop of the stream
    first_port = (gap < 0) ? live_port : retire_port;
    second_port = (gap < 0) ? retire_port : live_port;
    lost_before[0] = lost_pulses[2][retire_port];
    lost_before[1] = lost_pulses[2][live_port];
    stops_before = stop_pulses[2];
    mem_fence[first_port] <= 1'b1;
    if (gap == 0) mem_fence[second_port] <= 1'b1;
    for (int unsigned k = 0; k < 8; k++) begin
      @(posedge clk_i);
      if ((gap != 0) && (k == 1)) mem_fence[second_port] <= 1'b1;
    end
    if ((lost_pulses[2][retire_port] != lost_before[0] + 1) ||
        (lost_pulses[2][live_port] != lost_before[1] + 1) || (stop_pulses[2] != stops_before + 1)) begin
      fail($sformatf("pair %0d/%0d gap %0d: lost %0d/%0d, %0d stops", retire_port, live_port, gap,
                     lost_pulses[2][retire_port] - lost_before[0],
                     lost_pulses[2][live_port] - lost_before[1], stop_pulses[2] - stops_before));
    end
    if (!lost_ack[2][retire_port].pending || (lost_ack[2][retire_port].oldest != RetireOldest)) begin
      fail($sformatf("pair %0d/%0d gap %0d: retiring ring shows oldest %0d pending %0b", retire_port,
                     live_port, gap, lost_ack[2][retire_port].oldest,
                     lost_ack[2][retire_port].pending));
    end
    if ((lost_ack[2][live_port].pending != live_pending) ||
        (live_pending && (lost_ack[2][live_port].oldest != LiveOldest))) begin
      fail($sformatf("pair %0d/%0d gap %0d: live ring shows oldest %0d pending %0b", retire_port,
                     live_port, gap, lost_ack[2][live_port].oldest, lost_ack[2][live_port].pending));
    end

    // clear both ports and release the stream
    repeat (10) @(posedge clk_i);
    mem_clear[retire_port] <= 1'b1;
    mem_clear[live_port]   <= 1'b1;
    repeat (3) @(posedge clk_i);
    mem_clear[retire_port] <= 1'b0;
    mem_clear[live_port]   <= 1'b0;
    mem_fence[retire_port] <= 1'b0;
    mem_fence[live_port]   <= 1'b0;
    hold_ack[retire_port][c_old] = 1'b0;
    hold_ack[live_port][c_new] = 1'b0;
    oldest_hold[retire_port][c_old] = 1'b0;
    oldest_hold[live_port][c_new] = 1'b0;
    @(posedge clk_i);
    find_ctx(2, retire_port, c_old);
    if (ctx_found) fail("retiring context of a failed pair not freed by its clear");
    find_ctx(2, live_port, c_new);
    if (ctx_found) fail("live context of a failed pair not freed by its clear");
    mem_failures += 2;
    pair_failures++;
    repeat (RebuildCycles + 70) @(posedge clk_i);
  endtask

  task automatic directed();
    int unsigned c;
    int unsigned seen;
    int unsigned slots;
    int unsigned second;
    slots  = Cfg.circ_max_slots;
    second = (Cfg.port_max_slots - slots < slots) ? Cfg.port_max_slots - slots : slots;

    // a full port 0, and a change of one of its circuits at full load
    commit_expect(0, make_entry(1, 0, slots, 64'h0), RejNone);
    commit_expect(1, make_entry(1, 0, second, 64'h100_0000), RejNone);
    wait_applied(0);
    wait_applied(1);
    repeat (RebuildCycles + 70) @(posedge clk_i);
    commit_expect(0, make_entry(1, 0, slots, 64'h200_0000), RejNone);
    wait_applied(0);

    // oversubscription and bad entries leave the active entries alone
    commit_expect(2, make_entry(1, 0, 1, 64'h300_0000), RejPortCircuits);
    commit_expect(0, make_entry(1, 0, slots + 1, 64'h0), RejSlotRange);
    commit_expect(0, make_entry(1, 0, 0, 64'h0), RejSlotRange);
    commit_expect(2, make_entry(1, 1, 10, 64'h1234), RejRing);
    commit_expect(2, make_entry(1, 1, 10, ~64'h0 << 12 & (LocalSpace - 1)), RejRing);

    // a commit while the previous change is pending
    apply_hold[3] = 1'b1;
    commit_expect(3, make_entry(1, 1, 5, 64'h0), RejNone);
    commit_expect(3, make_entry(1, 1, 6, 64'h0), RejBusy);
    apply_hold[3] = 1'b0;
    wait_applied(3);

    // a port short of slots, where the configuration allows it
    if (2 * Cfg.circ_max_slots > Cfg.port_max_slots) begin
      commit_expect(4, make_entry(1, 2, slots, 64'h0), RejNone);
      commit_expect(5, make_entry(1, 2, Cfg.port_max_slots - slots + 1, 64'h0), RejPortSlots);
      commit_expect(5, make_entry(1, 2, Cfg.port_max_slots - slots, 64'h0), RejNone);
      wait_applied(4);
      wait_applied(5);
      // same port counts the larger of old and new
      commit_expect(5, make_entry(1, 2, Cfg.port_max_slots - slots + 1, 64'h0), RejPortSlots);
      apply_hold[4] = 1'b1;
      commit_expect(4, make_entry(1, 2, slots - 1, 64'h0), RejNone);
      commit_expect(5, make_entry(1, 2, Cfg.port_max_slots - slots + 1, 64'h0), RejPortSlots);
      apply_hold[4] = 1'b0;
      wait_applied(4);
      commit_expect(5, make_entry(1, 2, Cfg.port_max_slots - slots + 1, 64'h0), RejNone);
      wait_applied(5);
    end

    // a move keeps the old context until the stream's writes there are done, and still counts
    // as a circuit of the port
    hold_busy[0][0] = 1'b1;
    commit_expect(0, make_entry(1, 3, 12, 64'h0), RejNone);
    wait_applied(0);
    repeat (5) @(posedge clk_i);
    find_ctx(0, 0, c);
    if (!ctx_found || (m_state[0][c] != MRetiring)) fail("moved stream has no retiring context");
    hold_ack[0][c] = 1'b1;
    commit_expect(6, make_entry(1, 0, 3, 64'h0), RejPortCircuits);
    hold_busy[0][0] = 1'b0;
    repeat (20) @(posedge clk_i);
    find_ctx(0, 0, c);
    if (!ctx_found || (m_state[0][c] != MRetiring)) fail("context retired with a write pending");
    hold_ack[0][c] = 1'b0;
    repeat (RetireCycles + 2) @(posedge clk_i);
    find_ctx(0, 0, c);
    if (ctx_found) fail("context not retired");
    commit_expect(6, make_entry(1, 0, 3, 64'h0), RejNone);
    wait_applied(6);

    // disabling frees the port once the stream is quiet there
    hold_busy[1][0] = 1'b1;
    commit_expect(1, make_entry(0, 0, 0, 64'h0), RejNone);
    wait_applied(1);
    commit_expect(7, make_entry(1, 0, 2, 64'h0), RejPortCircuits);
    hold_busy[1][0] = 1'b0;
    repeat (RetireCycles + 2) @(posedge clk_i);
    commit_expect(7, make_entry(1, 0, 2, 64'h0), RejNone);
    wait_applied(7);
    repeat (RebuildCycles + 70) @(posedge clk_i);

    // containment of a stream's acquisition port: its change waits as a disable, commits are
    // refused, and the context leaves once its writes are done
    if (Streams >= 3 && Ports >= 4) begin
      commit_expect(2, make_entry(1, 1, 4, 64'h0), RejNone);
      wait_applied(2);
      hold_busy[2][1] = 1'b1;
      apply_hold[2] = 1'b1;
      @(posedge clk_i);
      stream_fence[2] <= 1'b1;
      repeat (3) @(posedge clk_i);
      if (!entry_pending[2] || entry_next[2].enable) fail("fenced stream not handed a disable");
      commit_expect(2, make_entry(1, 1, 4, 64'h0), RejBusy);
      apply_hold[2] = 1'b0;
      wait_applied(2);
      repeat (RetireCycles + 4) @(posedge clk_i);
      if (stream_quiet[2]) fail("stream quiet with its writes outstanding");
      hold_busy[2][1] = 1'b0;
      repeat (RetireCycles + 4) @(posedge clk_i);
      if (!stream_quiet[2]) fail("fenced stream not quiet after its writes");
      stream_fence[2] <= 1'b0;
      repeat (2) @(posedge clk_i);
      commit_expect(2, make_entry(1, 1, 4, 64'h0), RejNone);
      wait_applied(2);

      // a failed memory port: the stream there is stopped, the calendar empties, commits to the
      // port are refused until it is up, also during its clear, and the clear frees the contexts
      repeat (RebuildCycles + 70) @(posedge clk_i);
      hold_ack[1][0] = 1'b1;
      hold_ack[1][1] = 1'b1;
      @(posedge clk_i);
      mem_fence[1] <= 1'b1;
      @(posedge clk_i);
      @(posedge clk_i);
      if (!mem_stop[2] || !ring_lost[2][1]) fail("stream on a failed port not stopped");
      repeat (70) @(posedge clk_i);
      if (cal_valid[1]) fail("failed port still has calendar slots");
      commit_expect(5, make_entry(1, 1, 4, 64'h0), RejPortDown);
      mem_clear[1] <= 1'b1;
      repeat (2) @(posedge clk_i);
      commit_expect(5, make_entry(1, 1, 4, 64'h0), RejPortDown);
      mem_clear[1] <= 1'b0;
      mem_fence[1] <= 1'b0;
      hold_ack[1][0] = 1'b0;
      hold_ack[1][1] = 1'b0;
      @(posedge clk_i);
      find_ctx(2, 1, c);
      if (ctx_found) fail("context of a failed port not freed by its clear");
      commit_expect(2, make_entry(1, 1, 4, 64'h0), RejNone);
      wait_applied(2);
      mem_failures++;
      repeat (RebuildCycles + 70) @(posedge clk_i);

      // A move whose target port fails before the hand-over is cancelled. The stream keeps its
      // entry in force and its circuit on the old port, the change is reported as refused for
      // its port, and the stream live on the failed port is torn down.
      apply_hold[2] = 1'b1;
      commit_expect(2, make_entry(1, 3, 4, 64'h0), RejNone);
      seen = results[2];
      @(posedge clk_i);
      mem_fence[3] <= 1'b1;
      repeat (3) @(posedge clk_i);
      if (entry_pending[2] || !entry_next[2].enable || (entry_next[2].ring_mask != 4'b0010)) begin
        fail("a move to a failed port did not leave the entry in force");
      end
      if ((results[2] != seen + 1) || (result_reason[2] != RejPortDown)) begin
        fail("a move cancelled at the fence of its target port was not reported as refused");
      end
      find_ctx(2, 3, c);
      if (ctx_found) fail("a cancelled move kept its reserved context");
      find_ctx(2, 1, c);
      if (!ctx_found || (m_state[1][c] != MLive) || !ctx[1][c].valid || ctx[1][c].retiring) begin
        fail("a cancelled move lost the circuit on the old port");
      end
      apply_hold[2] = 1'b0;
      repeat (70) @(posedge clk_i);
      mem_clear[3] <= 1'b1;
      repeat (3) @(posedge clk_i);
      mem_clear[3] <= 1'b0;
      mem_fence[3] <= 1'b0;
      @(posedge clk_i);
      wait_applied(0);
      commit_expect(2, make_entry(1, 3, 4, 64'h0), RejNone);
      wait_applied(2);
      mem_failures++;

      // two failed ports under one moving stream, in both port orders and timings
      for (int unsigned order = 0; order < 2; order++) begin
        for (int gap = -2; gap <= 2; gap += 2) begin
          fail_pair((order == 0) ? 1 : 3, (order == 0) ? 3 : 1, gap,
                    (gap == 0) ? order : 1 - order);
        end
      end
    end

    // every stream commits in the same cycle
    for (int unsigned s = 0; s < Streams; s++) begin
      want_entry[s]  = make_entry(1, s % MemPorts, 1 + s, 64'h0);
      want_commit[s] = 1'b1;
    end
    repeat (Streams + 4) @(posedge clk_i);
    for (int unsigned s = 0; s < Streams; s++) wait_applied(s);
    repeat (RebuildCycles + 70) @(posedge clk_i);
    directed_pe();
    directed_rings();
    directed_takeover();
    directed_lost_rings();
  endtask

  function automatic crn_circ_entry_t make_pe_entry(input int unsigned port, input int unsigned pe,
                                                    input int unsigned slots);
    crn_circ_entry_t entry;
    entry = make_entry(1, port, slots, 64'h0);
    entry.pe_enable = 1'b1;
    entry.pe_port = 1'(pe);
    return entry;
  endfunction

  // processing ports: admission, moves and disables of the copy
  task automatic directed_pe();
    int unsigned c;
    int unsigned slots;
    int unsigned second;
    crn_circ_entry_t entry;
    // a copied stream reads twice, so the read budget bounds its slot count
    slots  = (2 * Cfg.circ_max_slots > Cfg.port_max_slots) ? Cfg.port_max_slots / 2 :
        Cfg.circ_max_slots;
    second = (Cfg.port_max_slots - slots < slots) ? Cfg.port_max_slots - slots : slots;
    local_reset();
    if (slots < Cfg.circ_max_slots) begin
      commit_expect(0, make_pe_entry(0, 0, slots + 1), RejReadBudget);
    end

    // a full processing port takes no third circuit, whatever the memory port has left
    commit_expect(0, make_pe_entry(0, 0, slots), RejNone);
    commit_expect(1, make_pe_entry(1, 0, second), RejNone);
    wait_applied(0);
    wait_applied(1);
    commit_expect(2, make_pe_entry(2, 0, 1), RejPortCircuits);
    commit_expect(2, make_pe_entry(2, 1, slots), RejNone);
    wait_applied(2);
    if (2 * slots > Cfg.port_max_slots) begin
      commit_expect(3, make_pe_entry(3, 1, Cfg.port_max_slots - slots + 1), RejPortSlots);
    end

    // the memory port is checked first
    commit_expect(3, make_entry(1, 0, 1, 64'h0), RejNone);
    wait_applied(3);
    commit_expect(4, make_pe_entry(0, 0, 1), RejPortCircuits);
    commit_expect(3, make_entry(0, 0, 0, 64'h0), RejNone);
    wait_applied(3);
    repeat (RetireCycles + 2) @(posedge clk_i);

    // a copy moved to the other engine keeps its old context while the reader is busy there
    hold_busy[0][MemPorts] = 1'b1;
    commit_expect(0, make_pe_entry(0, 1, Cfg.port_max_slots - slots), RejNone);
    wait_applied(0);
    repeat (5) @(posedge clk_i);
    find_ctx(0, MemPorts, c);
    if (!ctx_found || (m_state[MemPorts][c] != MRetiring)) fail("moved copy has no retiring context");
    find_ctx(0, MemPorts + 1, c);
    if (!ctx_found || (m_state[MemPorts+1][c] != MLive)) fail("moved copy has no live context");
    commit_expect(0, make_pe_entry(0, 0, 12), RejBusy);
    commit_expect(3, make_pe_entry(3, 0, 3), RejPortCircuits);
    repeat (20) @(posedge clk_i);
    find_ctx(0, MemPorts, c);
    if (!ctx_found) fail("copy context retired while its reader was busy");
    hold_busy[0][MemPorts] = 1'b0;
    repeat (RetireCycles + 2) @(posedge clk_i);
    find_ctx(0, MemPorts, c);
    if (ctx_found) fail("copy context not retired");
    commit_expect(3, make_pe_entry(3, 0, 3), RejNone);
    wait_applied(3);

    // disabling the copy alone keeps the memory circuit
    entry = make_pe_entry(1, 0, second);
    entry.pe_enable = 1'b0;
    commit_expect(1, entry, RejNone);
    wait_applied(1);
    repeat (RetireCycles + 3) @(posedge clk_i);
    find_ctx(1, MemPorts, c);
    if (ctx_found) fail("disabled copy kept its context");
    find_ctx(1, 1, c);
    if (!ctx_found || (m_state[1][c] != MLive)) fail("disabling the copy lost the memory circuit");
    repeat (RebuildCycles + 70) @(posedge clk_i);

    // A fenced engine: the copies to it are disabled in the entries in force and commits to it
    // are refused. Its contexts leave the calendar and the engine is quiet while the streams
    // copied to it wait for a segment boundary that does not come. The clear frees the contexts.
    hold_busy[2][MemPorts+1] = 1'b1;
    apply_hold[0] = 1'b1;
    apply_hold[2] = 1'b1;
    @(posedge clk_i);
    mem_fence[MemPorts+1] <= 1'b1;
    repeat (3) @(posedge clk_i);
    for (int unsigned s = 0; s <= 2; s += 2) begin
      if (!entry_pending[s] || !entry_next[s].enable || entry_next[s].pe_enable) begin
        fail($sformatf("stream %0d: copy to a fenced engine not handed a disable", s));
      end
    end
    commit_expect(1, make_pe_entry(1, 1, 1), RejBusy);
    repeat (CalSlots) begin
      @(posedge clk_i);
      if (!pe_quiet[1]) fail("engine not quiet while a stream copied to it waits for a boundary");
      if (cal_valid[MemPorts+1]) fail("fenced engine still has calendar slots");
    end
    find_ctx(0, MemPorts + 1, c);
    if (!ctx_found) fail("copy context on a fenced engine freed before its clear");
    mem_clear[MemPorts+1] <= 1'b1;
    repeat (3) @(posedge clk_i);
    mem_clear[MemPorts+1] <= 1'b0;
    mem_fence[MemPorts+1] <= 1'b0;
    @(posedge clk_i);
    for (int unsigned s = 0; s <= 2; s += 2) begin
      find_ctx(s, MemPorts + 1, c);
      if (ctx_found || ctx[MemPorts+1][0].valid || ctx[MemPorts+1][1].valid) begin
        fail($sformatf("stream %0d: copy context on a fenced engine not freed by its clear", s));
      end
    end
    apply_hold[0] = 1'b0;
    apply_hold[2] = 1'b0;
    wait_applied(0);
    wait_applied(2);
    hold_busy[2][MemPorts+1] = 1'b0;
    find_ctx(0, 0, c);
    if (!ctx_found || (m_state[0][c] != MLive)) fail("engine containment lost a memory circuit");
    commit_expect(1, make_pe_entry(1, 1, 1), RejNone);
    wait_applied(1);
    pe_failures++;
    repeat (RebuildCycles + 70) @(posedge clk_i);
  endtask

  // Admission of ring sets: the entry checks in their order, the read budget at and one slot over
  // the limit, a fenced port, and the per-port checks of every ring in port order.
  task automatic directed_rings();
    int unsigned c;
    int unsigned limit;
    int unsigned over_slots;
    int unsigned over_reads;
    int unsigned at_slots;
    int unsigned at_reads;
    crn_circ_entry_t entry;
    limit = Cfg.port_max_slots;
    local_reset();

    // an empty mask, and a single ring without exactly one port
    commit_expect(0, make_rings(1, 4'b0000, 4, 0), RejNoRing);
    entry = make_rings(1, 4'b0110, 4, 0);
    entry.ring_set = 1'b0;
    commit_expect(0, entry, RejNoRing);
    entry.ring_mask = '0;
    commit_expect(0, entry, RejNoRing);
    commit_expect(0, make_rings(1, 4'b0000, 0, 0), RejSlotRange);
    entry = make_rings(0, 4'b0000, 0, 0);
    commit_expect(0, entry, RejNone);
    wait_applied(0);

    // a bad ring is checked on the rings of the mask only, before the read budget
    entry = make_rings(1, 4'b0101, 27, 0);
    entry.pe_enable = 1'b1;
    entry.ring_base[2][5] = 1'b1;
    commit_expect(0, entry, RejRing);
    entry = make_rings(1, 4'b0101, 10, 0);
    entry.ring_size[3] = '0;
    entry.ring_base[1] = LocalAddrBits'(1);
    commit_expect(0, entry, RejNone);
    wait_applied(0);
    commit_expect(0, make_rings(0, 4'b0000, 0, 0), RejNone);
    wait_applied(0);
    repeat (RetireCycles + 2) @(posedge clk_i);

    // The read budget: exactly the limit is accepted, one slot more rejected. With 54 slots the
    // limit is two rings of 27 and one slot over is 11 slots for four rings and a copy.
    at_slots = 0;
    at_reads = 0;
    over_slots = 0;
    over_reads = 0;
    for (int unsigned reads = 2; reads <= RingsMax + 1; reads++) begin
      if ((at_slots == 0) && (limit % reads == 0) && (limit / reads <= Cfg.circ_max_slots)) begin
        at_slots = limit / reads;
        at_reads = reads;
      end
      if ((over_slots == 0) && ((limit + 1) % reads == 0) &&
          ((limit + 1) / reads <= Cfg.circ_max_slots)) begin
        over_slots = (limit + 1) / reads;
        over_reads = reads;
      end
    end
    if (Cfg.port_max_slots == 54) begin
      if ((at_slots * at_reads != 54) || (over_slots * over_reads != 55)) begin
        fail("no entry found at 54 and 55 slots of the read budget");
      end
    end
    if (over_slots != 0) begin
      if (over_reads > RingsMax) begin
        entry = make_rings(1, 4'b1111, over_slots, 0);
        entry.pe_enable = 1'b1;
      end else begin
        entry = make_rings(1, 4'b1111 >> (RingsMax - over_reads), over_slots, 0);
      end
      commit_expect(1, entry, RejReadBudget);
      entry.slots = 5'(over_slots - 1);
      commit_expect(1, entry, RejNone);
      wait_applied(1);
      commit_expect(1, make_rings(0, 4'b0000, 0, 0), RejNone);
      wait_applied(1);
    end
    if (at_slots != 0) begin
      entry = make_rings(1, 4'b1111 >> (RingsMax - at_reads), at_slots, 0);
      commit_expect(1, entry, RejNone);
      wait_applied(1);
      entry.slots = 5'(at_slots + 1);
      commit_expect(1, entry, (at_slots + 1 > Cfg.circ_max_slots) ? RejSlotRange : RejReadBudget);
      // one ring and a copy count as two reads
      entry = make_rings(1, 4'b0100, at_slots, 0);
      entry.pe_enable = (at_reads == 2);
      commit_expect(2, entry, RejNone);
      wait_applied(2);
      entry.slots = 5'(at_slots + 1);
      commit_expect(2, entry, (at_slots + 1 > Cfg.circ_max_slots) ? RejSlotRange :
                    (at_reads == 2) ? RejReadBudget : RejNone);
      wait_applied(2);
      commit_expect(1, make_rings(0, 4'b0000, 0, 0), RejNone);
      commit_expect(2, make_rings(0, 4'b0000, 0, 0), RejNone);
      wait_applied(1);
      wait_applied(2);
    end
    repeat (RetireCycles + 2) @(posedge clk_i);

    // a fenced port refuses every ring on it, after the entry checks
    fail_port(2);
    @(posedge clk_i);
    commit_expect(3, make_rings(1, 4'b0110, 5, 0), RejPortDown);
    entry = make_rings(1, 4'b0110, 5, 0);
    entry.ring_size[1] = '0;
    commit_expect(3, entry, RejRing);
    commit_expect(3, make_rings(1, 4'b0110, 27, 0), (2 * 27 > limit) ? RejReadBudget : RejPortDown);
    commit_expect(3, make_rings(1, 4'b0011, 5, 0), RejNone);
    wait_applied(3);
    find_ctx(3, 2, c);
    if (ctx_found) fail("a ring set took a context on a fenced port");
    mem_clear[2] <= 1'b1;
    repeat (2) @(posedge clk_i);
    commit_expect(4, make_entry(1, 2, 5, 0), RejPortDown);
    mem_clear[2] <= 1'b0;
    mem_fence[2] <= 1'b0;
    @(posedge clk_i);
    commit_expect(4, make_entry(1, 2, 5, 0), RejNone);
    wait_applied(4);

    // per-port checks in port order: port 3 full of circuits, port 1 short of slots where the
    // configuration allows it; a refused ring set reserves nothing on its other ports
    commit_expect(5, make_entry(1, 3, 20, 0), RejNone);
    commit_expect(6, make_entry(1, 3, 20, 0), RejNone);
    wait_applied(5);
    wait_applied(6);
    commit_expect(7, make_rings(1, 4'b1001, 4, 0), RejPortCircuits);
    find_ctx(7, 0, c);
    if (ctx_found) fail("a refused ring set kept a context on its other port");
    if (2 * Cfg.circ_max_slots > limit) begin
      commit_expect(0, make_entry(1, 1, Cfg.circ_max_slots, 0), RejNone);
      wait_applied(0);
      // port 1 holds streams 3 and 0, so take stream 3 off it first
      commit_expect(3, make_rings(1, 4'b0001, 5, 0), RejNone);
      wait_applied(3);
      repeat (RetireCycles + 2) @(posedge clk_i);
      commit_expect(7, make_rings(1, 4'b1010, limit - Cfg.circ_max_slots + 1, 0), RejPortSlots);
      commit_expect(7, make_rings(1, 4'b0110, limit - Cfg.circ_max_slots + 1, 0), RejPortSlots);
      commit_expect(7, make_rings(1, 4'b0110, limit - Cfg.circ_max_slots, 0), RejNone);
      wait_applied(7);
    end else begin
      commit_expect(0, make_entry(1, 1, 1, 0), RejNone);
      wait_applied(0);
      commit_expect(7, make_rings(1, 4'b1010, 2, 0), RejPortCircuits);
    end
    repeat (RebuildCycles + 70) @(posedge clk_i);
  endtask

  // A ring added on a port where the stream's removed ring still retires takes over that context,
  // counted once with the larger slot count, and a dropped takeover lets the context retire.
  task automatic directed_takeover();
    int unsigned c;
    int unsigned other;
    crn_circ_entry_t entry;
    local_reset();

    apply_hold[0] = 1'b1;
    commit_expect(0, make_rings(1, 4'b0111, 13, 0), RejNone);
    if ((m_state[0][0] != MReserved) || (dut_ctx(0, 0) >= 0)) begin
      fail("an added ring reserved no context or showed it before the hand-over");
    end
    apply_hold[0] = 1'b0;
    wait_applied(0);
    for (int unsigned m = 0; m < 3; m++) begin
      find_ctx(0, m, c);
      if (!ctx_found || (m_state[m][c] != MLive) || (dut_ctx(0, m) < 0)) begin
        fail($sformatf("ring %0d of a ring set not live", m));
      end
    end
    repeat (RebuildCycles + 4) @(posedge clk_i);

    // remove ring 0 while the stream still writes there, add ring 3, change the slot count
    hold_busy[0][0] = 1'b1;
    commit_expect(0, make_rings(1, 4'b1110, 10, 0), RejNone);
    wait_applied(0);
    @(posedge clk_i);
    find_ctx(0, 0, c);
    if (!ctx_found || (m_state[0][c] != MRetiring) || (m_slots[0][c] != 13)) begin
      fail("removed ring has no retiring context with its slot count");
    end
    for (int unsigned m = 1; m < 4; m++) begin
      find_ctx(0, m, c);
      if (!ctx_found || (m_state[m][c] != MLive) || (m_slots[m][c] != 10)) begin
        fail($sformatf("ring %0d not live with the new slot count", m));
      end
    end

    // Another stream fills port 0 where the configuration leaves it room for the retiring ring
    // only. The ring added back is counted once, with the larger of 13 and its new count.
    other = Cfg.port_max_slots - 13;
    if (other > Cfg.circ_max_slots) other = Cfg.circ_max_slots;
    commit_expect(1, make_entry(1, 0, other, 0), RejNone);
    wait_applied(1);
    if (other + 13 == Cfg.port_max_slots) begin
      commit_expect(0, make_rings(1, 4'b0001, 14, 0), RejPortSlots);
    end
    apply_hold[0] = 1'b1;
    commit_expect(0, make_rings(1, 4'b1111, 10, 64'h1000), RejNone);
    find_ctx(0, 0, c);
    if (!ctx_found || !m_taken[0][c] || (dut_ctx(0, 0) != int'(c)) || !ctx[0][c].retiring) begin
      fail("a ring added on its retiring context did not take it over");
    end
    hold_busy[0][0] = 1'b0;
    repeat (RetireCycles + 6) @(posedge clk_i);
    find_ctx(0, 0, c);
    if (!ctx_found || (m_state[0][c] != MRetiring)) fail("a taken-over context was freed");
    apply_hold[0] = 1'b0;
    wait_applied(0);
    @(posedge clk_i);
    find_ctx(0, 0, c);
    if (!ctx_found || (m_state[0][c] != MLive) || (m_slots[0][c] != 10)) begin
      fail("a taken-over context is not live with the new slot count");
    end
    repeat (RebuildCycles + 4) @(posedge clk_i);

    // a takeover dropped by a cancel: the context retires after its four quiet cycles
    hold_busy[0][1] = 1'b1;
    commit_expect(0, make_rings(1, 4'b1101, 12, 0), RejNone);
    wait_applied(0);
    apply_hold[0] = 1'b1;
    commit_expect(0, make_rings(1, 4'b1111, 10, 0), RejNone);
    find_ctx(0, 1, c);
    if (!ctx_found || !m_taken[1][c]) fail("ring 1 not taken over");
    hold_busy[0][1] = 1'b0;
    fail_port(3);
    repeat (3) @(posedge clk_i);
    if (result_reason[0] != RejPortDown) fail("a takeover cancelled by a fence not reported");
    if (!entry_pending[0] || (entry_next[0].ring_mask != 4'b0101)) begin
      fail("the stream did not keep its rings in force without the lost one");
    end
    apply_hold[0] = 1'b0;
    wait_applied(0);
    repeat (RetireCycles + 2) @(posedge clk_i);
    find_ctx(0, 1, c);
    if (ctx_found) fail("a context whose takeover was cancelled did not retire");
    clear_port(3);

    // a single ring moved back to its retiring port takes its old context over
    commit_expect(2, make_entry(1, 2, 6, 0), RejNone);
    wait_applied(2);
    find_ctx(2, 2, other);
    hold_busy[2][2] = 1'b1;
    commit_expect(2, make_entry(1, 3, 6, 0), RejNone);
    wait_applied(2);
    repeat (2) @(posedge clk_i);
    commit_expect(2, make_entry(1, 2, 7, 64'h5000), RejNone);
    wait_applied(2);
    @(posedge clk_i);
    find_ctx(2, 2, c);
    if (!ctx_found || (c != other) || (m_state[2][c] != MLive) || (m_slots[2][c] != 7)) begin
      fail("a single ring moved back did not take over its retiring context");
    end
    find_ctx(2, 3, c);
    if (!ctx_found || (m_state[3][c] != MRetiring)) fail("the ring moved away is not retiring");
    hold_busy[2][2] = 1'b0;
    repeat (RebuildCycles + 70) @(posedge clk_i);
  endtask

  // Rings lost with their port: a ring set keeps its other rings, a pending change onto the port
  // of any stream is cancelled, and the last ring lost stops the stream.
  task automatic directed_lost_rings();
    int unsigned c;
    int unsigned seen;
    int unsigned stops;
    int unsigned stops_2;
    int unsigned lost_0;
    int unsigned lost_2;
    crn_circ_entry_t entry;
    local_reset();
    stops_2 = stop_pulses[2];
    lost_0 = lost_pulses[0][1];
    lost_2 = lost_pulses[2][0];

    commit_expect(0, make_rings(1, 4'b0011, 8, 0), RejNone);
    commit_expect(1, make_rings(1, 4'b0100, 8, 0), RejNone);
    commit_expect(2, make_rings(1, 4'b0101, 8, 0), RejNone);
    wait_applied(0);
    wait_applied(1);
    wait_applied(2);
    repeat (RebuildCycles + 4) @(posedge clk_i);

    // a re-base of ring 1 waits, a change of stream 1 adds ring 1, stream 2 waits on a copy
    apply_hold[0] = 1'b1;
    apply_hold[1] = 1'b1;
    commit_expect(0, make_rings(1, 4'b0011, 8, 64'h2000), RejNone);
    commit_expect(1, make_rings(1, 4'b0110, 8, 0), RejNone);
    find_ctx(0, 1, c);
    hold_ack[1][c] = 1'b1;
    oldest_hold[1][c] = 1'b1;
    oldest_set[1][c] = SeqBits'(777);
    repeat (2) @(posedge clk_i);
    seen = results[0];
    stops = stop_pulses[0];
    fail_port(1);
    repeat (3) @(posedge clk_i);
    if ((results[0] != seen + 1) || (result_reason[0] != RejPortDown)) begin
      fail("a re-base of a ring on a failed port was not cancelled");
    end
    if (result_reason[1] != RejPortDown) fail("an added ring on a failed port was not cancelled");
    if (entry_pending[1] || (entry_next[1].ring_mask != 4'b0100) ||
        (entry_next[1] != m_active[1])) begin
      fail("a cancelled change did not leave the entry in force");
    end
    if ((lost_pulses[0][1] != lost_0 + 1) || !lost_ack[0][1].pending || (lost_ack[0][1].oldest != 777)) begin
      fail("a lost ring did not show its acknowledge state");
    end
    if (stop_pulses[0] != stops) fail("a stream with a ring left was stopped");
    if (!entry_pending[0] || (entry_next[0].ring_mask != 4'b0001) ||
        (entry_next[0].ring_base[0] != m_active[0].ring_base[0])) begin
      fail("the lost ring was not removed from the entry in force");
    end
    commit_expect(0, make_rings(1, 4'b0001, 8, 0), RejBusy);
    hold_ack[1][c] = 1'b0;
    oldest_hold[1][c] = 1'b0;
    apply_hold[0] = 1'b0;
    apply_hold[1] = 1'b0;
    wait_applied(0);
    repeat (4) @(posedge clk_i);
    commit_expect(0, make_rings(1, 4'b0011, 8, 0), RejPortDown);
    commit_expect(0, make_rings(1, 4'b0001, 9, 0), RejNone);
    wait_applied(0);

    // the last ring lost stops the stream and disables its entry
    apply_hold[0] = 1'b1;
    apply_hold[2] = 1'b1;
    fail_port(0);
    repeat (3) @(posedge clk_i);
    if (stop_pulses[0] != stops + 1) fail("a stream that lost its last ring was not stopped");
    if (!entry_pending[0] || entry_next[0].enable) fail("a stream without rings not disabled");
    if (stop_pulses[2] != stops_2) fail("a stream with a ring on a healthy port was stopped");
    if (!entry_pending[2] || (entry_next[2].ring_mask != 4'b0100)) begin
      fail("stream 2 did not lose its ring on port 0");
    end
    commit_expect(2, make_rings(1, 4'b0100, 8, 0), RejBusy);
    apply_hold[0] = 1'b0;
    apply_hold[2] = 1'b0;
    wait_applied(0);
    wait_applied(2);
    clear_port(0);
    clear_port(1);
    commit_expect(2, make_rings(1, 4'b0111, 8, 0), RejNone);
    wait_applied(2);
    commit_expect(0, make_rings(1, 4'b0011, 8, 0), RejNone);
    wait_applied(0);

    // a single-ring stream moving from a port that fails while the old ring retires is stopped
    commit_expect(1, make_rings(0, 4'b0000, 0, 0), RejNone);
    wait_applied(1);
    repeat (RetireCycles + 2) @(posedge clk_i);
    hold_busy[2][0] = 1'b1;
    commit_expect(2, make_rings(1, 4'b0110, 8, 0), RejNone);
    wait_applied(2);
    commit_expect(3, make_entry(1, 3, 4, 0), RejNone);
    wait_applied(3);
    hold_busy[3][3] = 1'b1;
    commit_expect(3, make_entry(1, 2, 4, 0), RejNone);
    wait_applied(3);
    stops = stop_pulses[3];
    fail_port(3);
    repeat (3) @(posedge clk_i);
    if (stop_pulses[3] != stops + 1) fail("a single ring whose retiring context failed did not stop");
    fail_port(0);
    repeat (3) @(posedge clk_i);
    if (stop_pulses[2] != stops_2) fail("a ring set whose retiring ring failed was stopped");
    if (lost_pulses[2][0] != lost_2 + 2) fail("a retiring ring lost with its port was not shown");
    hold_busy[2][0] = 1'b0;
    hold_busy[3][3] = 1'b0;
    clear_port(0);
    clear_port(3);
    repeat (RebuildCycles + 70) @(posedge clk_i);
  endtask

  // A context that becomes valid owns its slot count in the 64 cycles that follow, counted
  // without the model, whenever nothing else on the port changes meanwhile.
  int unsigned start_windows;
  int unsigned start_left[Ports][Contexts];
  int unsigned start_seen[Ports][Contexts];
  logic [Ports-1:0][Contexts-1:0] valid_q;
  crn_circ_ctx_t [Ports-1:0][Contexts-1:0][Contexts-1:0] start_ctx;

  always @(posedge clk_i) begin
    if (!dut_rst_n) begin
      valid_q = '0;
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) start_left[m][c] = 0;
      end
    end else begin
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          if (start_left[m][c] != 0) begin
            if ((ctx[m] != start_ctx[m][c]) || mem_fence[m]) begin
              start_left[m][c] = 0;
            end else begin
              if (cal_valid[m] && (cal_ctx[m] == 1'(c))) start_seen[m][c]++;
              start_left[m][c]--;
              if (start_left[m][c] == 0) begin
                start_windows++;
                if (start_seen[m][c] != ctx[m][c].slots) begin
                  fail($sformatf(
                       "port %0d context %0d owned %0d slots in the 64 cycles after it became valid with %0d",
                       m,
                       c,
                       start_seen[m][c],
                       ctx[m][c].slots
                       ));
                end
              end
            end
          end
          if (ctx[m][c].valid && !valid_q[m][c] && !mem_fence[m]) begin
            start_left[m][c] = CalSlots;
            start_seen[m][c] = 0;
            start_ctx[m][c]  = ctx[m];
          end
        end
      end
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) valid_q[m][c] = ctx[m][c].valid;
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    start_windows = 0;
    process::self().srandom(seed * 1000 + CaseId);
    errors_o = 0;
    done_o = 1'b0;
    retirements = 0;
    swaps = 0;
    moves = 0;
    for (int unsigned i = 0; i < Reasons; i++) reason_count[i] = 0;
    fence_permille = 0;
    release_fences = 0;
    teardowns = 0;
    mem_failures = 0;
    lost_only = 0;
    pair_failures = 0;
    cancels = 0;
    ring_drops = 0;
    takeovers = 0;
    multi_applied = 0;
    pe_teardowns = 0;
    pe_failures = 0;
    for (int unsigned q = 0; q < Pes; q++) pe_fence_wait[q] = 0;
    for (int unsigned s = 0; s < Streams; s++) begin
      results[s] = 0;
      want_commit[s] = 1'b0;
      stop_pulses[s] = 0;
      for (int unsigned m = 0; m < MemPorts; m++) begin
        lost_pulses[s][m] = 0;
        lost_ack[s][m] = '0;
      end
    end
    release_with_commit = 1'b0;
    commit_permille = 0;
    quiet_inputs();
    local_rst_n = 1'b1;
    @(posedge rst_ni);
    @(posedge clk_i);

    if (Directed) directed();

    // random commits, hand-overs and retirements, with resets under traffic
    for (int unsigned phase = 0; phase < 6; phase++) begin
      random_commits = 1'b1;
      commit_permille = $urandom_range(2, 40);
      apply_delay_max = $urandom_range(0, 80);
      busy_permille = $urandom_range(0, 60);
      ack_permille = $urandom_range(0, 60);
      fence_permille = (phase >= 2) ? $urandom_range(5, 60) : 0;
      repeat (RandomCycles / 6) @(posedge clk_i);
      if (phase % 2 == 1) local_reset();
    end
    quiet_inputs();
    fence_permille = 0;
    release_fences = 1;
    repeat (400) @(posedge clk_i);
    release_fences = 0;
    if (teardowns == 0 || mem_failures == 0) fail("no stream torn down or memory port failed");
    if (pe_teardowns == 0 || pe_failures == 0) fail("no processing copy torn down");
    if (lost_only == 0) fail("no ring lost without a stop");
    if (cancels == 0 || ring_drops == 0) fail("no change cancelled or ring lost from a ring set");
    if (takeovers == 0 || multi_applied == 0) fail("no takeover or ring set taken by a stream");
    if (Directed && (Ports >= 4) && (pair_failures != 6)) fail("not every failed pair was run");

    // a commit in the first cycle after a reset
    local_rst_n <= 1'b0;
    repeat (2) @(posedge clk_i);
    want_entry[Streams-1] = make_entry(1, 1, 9, 64'h0);
    results[Streams-1] = 0;
    release_with_commit = 1'b1;
    repeat (RebuildCycles + 80) @(posedge clk_i);
    if (results[Streams-1] == 0) fail("commit in the first cycle after reset was not decided");
    if (result_reason[Streams-1] != RejNone) fail("commit after reset was rejected");

    // every reason the configuration can give
    for (int unsigned i = 0; i <= RejPortDown; i++) begin
      bit possible;
      possible = 1'b1;
      if ((i == RejPortSlots) && (2 * Cfg.circ_max_slots <= Cfg.port_max_slots)) possible = 0;
      if ((i == RejPortCircuits) && (Streams <= Cfg.port_max_circuits)) possible = 0;
      if (possible && (reason_count[i] == 0)) fail($sformatf("reason %0d never seen", i));
    end
    if (2 * Cfg.circ_max_slots <= Cfg.port_max_slots && reason_count[RejPortSlots] != 0) begin
      fail("a port ran short of slots where two circuits always fit");
    end
    if (retirements == 0 || swaps == 0 || moves == 0) fail("no retirement, swap or move seen");
    if (start_windows == 0) fail("no context seen through the 64 cycles after it became valid");
    $display(
        "circuit case %0d: reasons %0d %0d %0d %0d %0d %0d %0d %0d %0d, %0d moves, %0d retirements, %0d calendar swaps, %0d teardowns, %0d rings lost without a stop, %0d copy teardowns, %0d cancelled changes, %0d rings dropped from a set, %0d takeovers, %0d ring sets taken, %0d start windows",
        CaseId, reason_count[0], reason_count[1], reason_count[2], reason_count[3],
        reason_count[4], reason_count[5], reason_count[6], reason_count[7], reason_count[8], moves,
        retirements, swaps, teardowns, lost_only, pe_teardowns, cancels, ring_drops, takeovers,
        multi_applied, start_windows);
    done_o = 1'b1;
  end

endmodule

module tb_crn_circuit;
  import crn_pkg::*;

  // a configuration whose ports are short of slots, so that every reason can occur
  localparam crn_cfg_t CfgTight = '{
      acq_ports: 8,
      mem_ports: 4,
      pe_ports: 2,
      req_ports: 3,
      seg_buf_beats: 256,
      bulk_credits: 8,
      resp_credits: 4,
      barrier_credits: 2,
      event_credits: 4,
      cal_slots: 64,
      circ_max_slots: 27,
      port_max_slots: 40,
      port_max_circuits: 2,
      bucket_beats: 256,
      mem_tags: 64,
      req_max_tags: 32,
      rob_slots: 32,
      wbuf_bank_beats: 512,
      wbuf_cell_beats: 4,
      ctl_queue_depth: 4,
      event_fifo_depth: 16,
      errlog_depth: 16,
      trig_stages: 8,
      timer_bits: 20,
      mod_tags: 4
  };
  localparam int unsigned WatchdogCycles = 300000;

  logic clk;
  logic rst_n;
  logic [2:0] done;
  int errors[3];
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  tb_crn_circuit_case #(
      .Cfg(CrnCfgFull),
      .CaseId(0)
  ) case_full (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0])
  );

  tb_crn_circuit_case #(
      .Cfg(CfgTight),
      .CaseId(1)
  ) case_tight (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1])
  );

  tb_crn_circuit_case #(
      .Cfg(CrnCfgReduced),
      .CaseId(2),
      .Directed(1'b0)
  ) case_reduced (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    wait (done == '1);
    if (errors[0] + errors[1] + errors[2] != 0) begin
      $fatal(1, "crn_circuit: %0d errors", errors[0] + errors[1] + errors[2]);
    end
    $display("TEST PASSED crn_circuit seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "crn_circuit: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
