module crn_circuit
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    localparam int unsigned Streams = Cfg.acq_ports,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned Pes = Cfg.pe_ports,
    localparam int unsigned Contexts = Cfg.port_max_circuits
) (
    input logic clk_i,
    input logic rst_ni,

    // commits from the register block
    input  logic            [Streams-1:0] commit_i,
    input  crn_circ_entry_t [Streams-1:0] commit_entry_i,
    output logic            [Streams-1:0] commit_busy_o,
    output logic            [Streams-1:0] commit_done_o,
    output crn_reject_e     [Streams-1:0] commit_reject_o,

    // hand-over to the streams
    output crn_circ_entry_t [Streams-1:0] entry_next_o,
    output logic            [Streams-1:0] entry_pending_o,
    input  logic            [Streams-1:0] entry_apply_i,

    // retiring contexts
    input logic           [Streams-1:0][   Ports-1:0] acq_port_busy_i,
    input crn_ack_state_t [  Ports-1:0][Contexts-1:0] ack_i,
    input logic           [Streams-1:0][     Pes-1:0] pe_port_busy_i,

    // contexts and calendars
    output crn_circ_ctx_t [Ports-1:0][Contexts-1:0] ctx_o,
    output logic          [Ports-1:0]               cal_valid_o,
    output logic          [Ports-1:0]               cal_ctx_o,

    // processing port contexts and calendars
    output crn_circ_ctx_t [Pes-1:0][Contexts-1:0] pe_ctx_o,
    output logic          [Pes-1:0]               pe_cal_valid_o,
    output logic          [Pes-1:0]               pe_cal_ctx_o,

    // containment
    input  logic           [Streams-1:0] stream_fence_i,
    input  logic           [  Ports-1:0] mem_fence_i,
    input  logic           [  Ports-1:0] mem_clear_i,
    input  logic           [    Pes-1:0] pe_fence_i,
    input  logic           [    Pes-1:0] pe_clear_i,
    output logic           [Streams-1:0] quiet_o,
    output logic           [    Pes-1:0] pe_quiet_o,
    output logic           [Streams-1:0] mem_stop_o,
    output logic           [Streams-1:0] mem_fail_o,
    output crn_ack_state_t [Streams-1:0] mem_stop_ack_o
);

  // memory ports first, then processing ports, in one context table
  localparam int unsigned AllPorts = Ports + Pes;
  localparam int unsigned PickBits = (Streams > 1) ? $clog2(Streams) : 1;
  localparam int unsigned LoadBits = 8;
  localparam int unsigned RetireHold = 4;
  localparam int unsigned HoldBits = $clog2(RetireHold);
  localparam int unsigned RingAlignBits = 12;
  localparam logic [LoadBits-1:0] MaxSlots = LoadBits'(Cfg.port_max_slots);
  localparam logic [LoadBits-1:0] MaxCircuits = LoadBits'(Cfg.port_max_circuits);
  localparam logic [4:0] CircMaxSlots = 5'(Cfg.circ_max_slots);

  typedef enum logic [1:0] {
    CtxFree     = 2'd0,
    CtxReserved = 2'd1,
    CtxLive     = 2'd2,
    CtxRetiring = 2'd3
  } ctx_state_e;

  typedef struct packed {
    ctx_state_e state;
    logic [StreamBits-1:0] stream;
    logic [4:0] slots;
    logic [4:0] reserved;
  } ctx_entry_t;

  // a port's load seen by one stream's commit
  typedef struct packed {
    logic own_live;
    logic own_retiring;
    logic [Contexts-1:0] own_index;
    logic [4:0] own_slots;
    logic [LoadBits-1:0] other_circuits;
    logic [LoadBits-1:0] other_slots;
    logic free_found;
    logic [Contexts-1:0] free_index;
  } port_load_t;

  // commit requests waiting for admission
  logic [Streams-1:0] request_q;
  crn_circ_entry_t [Streams-1:0] request_entry_q;
  logic [Streams-1:0] request_range_ok_q;
  logic [Streams-1:0] request_ring_ok_q;

  logic [Streams-1:0] pending_q;
  crn_circ_entry_t [Streams-1:0] next_q;
  crn_circ_entry_t [Streams-1:0] active_q;
  logic [Streams-1:0] done_q;
  crn_reject_e [Streams-1:0] reject_q;
  logic [PickBits-1:0] last_pick_q;

  ctx_entry_t [AllPorts-1:0][Contexts-1:0] ctx_q;
  ctx_entry_t [AllPorts-1:0][Contexts-1:0] ctx_d;
  logic [AllPorts-1:0][Contexts-1:0][HoldBits-1:0] hold_q;
  logic [AllPorts-1:0][Contexts-1:0][HoldBits-1:0] hold_d;

  logic [Streams-1:0] range_ok;
  logic [Streams-1:0] ring_ok;
  logic [Streams-1:0] busy_reject;

  // streams torn down by containment: their acquisition port is fenced, or a memory port holding
  // one of their contexts failed
  logic [Streams-1:0] on_failed_port;
  logic [Streams-1:0] teardown;
  logic [Streams-1:0] teardown_q;
  logic [Streams-1:0] teardown_start;

  // streams whose processing copy goes to a fenced engine lose the copy only
  logic [Streams-1:0] on_failed_pe;
  logic [Streams-1:0] on_failed_pe_q;
  logic [Streams-1:0] pe_teardown_start;
  logic [Streams-1:0][Pes-1:0] failed_pe_of;
  logic [Streams-1:0] refused;

  // streams whose waiting move has its reserved context on a failed memory port lose the change
  logic [Streams-1:0] on_failed_move;
  logic [Streams-1:0] move_drop;
  crn_circ_entry_t [Streams-1:0] handed;

  // admission pipeline: the pick, then its decision in the next cycle
  logic [Streams-1:0] pick_eligible;
  logic pick_valid_d;
  logic [PickBits-1:0] pick_d;
  logic pick_valid_q;
  logic [PickBits-1:0] pick_q;
  crn_circ_entry_t pick_entry_q;

  logic pick_valid;
  logic [PickBits-1:0] pick;
  crn_circ_entry_t pick_entry;
  logic [MemPortBits-1:0] pick_port;
  logic pick_pe_on;

  port_load_t mem_load;
  port_load_t pe_load;
  logic [LoadBits-1:0] mem_slots;
  logic [LoadBits-1:0] pe_slots;
  crn_reject_e mem_check;
  crn_reject_e pe_check;
  crn_reject_e decision;
  logic accept;

  // entry checks, taken with the commit
  for (genvar s = 0; s < Streams; s++) begin : gen_checks
    // the low bits of an accepted base and size are zero, so the end is added above them only
    logic [LocalAddrBits-RingAlignBits:0] ring_end;
    assign ring_end = {1'b0, commit_entry_i[s].ring_base[LocalAddrBits-1:RingAlignBits]} +
        {1'b0, commit_entry_i[s].ring_size[LocalAddrBits-1:RingAlignBits]};
    assign range_ok[s] = (commit_entry_i[s].slots != '0) &&
        (commit_entry_i[s].slots <= CircMaxSlots);
    assign ring_ok[s] = (commit_entry_i[s].ring_base[RingAlignBits-1:0] == '0) &&
        (commit_entry_i[s].ring_size[RingAlignBits-1:0] == '0) &&
        (commit_entry_i[s].ring_size != '0) &&
        (!ring_end[LocalAddrBits-RingAlignBits] ||
         (ring_end[LocalAddrBits-RingAlignBits-1:0] == '0));
    assign busy_reject[s] = commit_i[s] && (request_q[s] || pending_q[s] || refused[s]);
  end

  // round-robin pick among waiting commits, passing over the one being decided
  for (genvar s = 0; s < Streams; s++) begin : gen_eligible
    assign pick_eligible[s] = request_q[s] && !commit_i[s] &&
        !(pick_valid_q && (pick_q == PickBits'(s)));
  end

  always_comb begin
    pick_valid_d = 1'b0;
    pick_d = last_pick_q;
    for (int unsigned step = 1; step <= Streams; step++) begin
      logic [PickBits:0] candidate;
      candidate = {1'b0, last_pick_q} + (PickBits + 1)'(step);
      if (candidate >= (PickBits + 1)'(Streams)) begin
        candidate = candidate - (PickBits + 1)'(Streams);
      end
      if (!pick_valid_d && pick_eligible[candidate[PickBits-1:0]]) begin
        pick_valid_d = 1'b1;
        pick_d = candidate[PickBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
      pick_entry_q <= '0;
      last_pick_q <= PickBits'(Streams - 1);
    end else begin
      pick_valid_q <= pick_valid_d;
      pick_q <= pick_d;
      pick_entry_q <= request_entry_q[pick_d];
      if (pick_valid_d) begin
        last_pick_q <= pick_d;
      end
    end
  end

  // The pick is decided in the next cycle unless its commit was refused by a teardown meanwhile
  // or the stream commits again in that cycle, which passes it over and leaves it waiting. A
  // stream whose teardown starts in the decision cycle is refused and takes nothing.
  assign pick = pick_q;
  assign pick_valid = pick_valid_q && request_q[pick_q] && !commit_i[pick_q];
  assign pick_entry = pick_entry_q;
  assign pick_port  = pick_entry.mem_port;

  // port load without the picked stream
  function automatic port_load_t load_of(input ctx_entry_t [Contexts-1:0] entries,
                                         input logic [PickBits-1:0] stream);
    port_load_t load;
    load = '0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (entries[c].state == CtxFree) begin
        if (!load.free_found) begin
          load.free_found = 1'b1;
          load.free_index = Contexts'(c);
        end
      end else if (entries[c].stream == StreamBits'(stream)) begin
        if (entries[c].state == CtxLive) begin
          load.own_live  = 1'b1;
          load.own_index = Contexts'(c);
          load.own_slots = entries[c].slots;
        end else begin
          load.own_retiring = 1'b1;
        end
      end else begin
        load.other_circuits = load.other_circuits + 1'b1;
        load.other_slots = load.other_slots + LoadBits'(entries[c].reserved);
      end
    end
    return load;
  endfunction

  // a same-port change counts the larger of its slot counts
  function automatic logic [LoadBits-1:0] slots_of(input logic own_live, input logic [4:0] own_slots,
                                                    input logic [4:0] slots);
    slots_of = (own_live && (own_slots > slots)) ? LoadBits'(own_slots) : LoadBits'(slots);
  endfunction

  // the admission check of one port
  function automatic crn_reject_e check_of(input logic own_retiring,
                                           input logic [LoadBits-1:0] other_circuits,
                                           input logic [LoadBits-1:0] other_slots,
                                           input logic [LoadBits-1:0] slots);
    if (own_retiring) begin
      check_of = RejBusy;
    end else if ((other_circuits + 1'b1) > MaxCircuits) begin
      check_of = RejPortCircuits;
    end else if ((other_slots + slots) > MaxSlots) begin
      check_of = RejPortSlots;
    end else begin
      check_of = RejNone;
    end
  endfunction

  // the processing ports' part of the table, indexed by the entry's one-bit processing port
  ctx_entry_t [Pes-1:0][Contexts-1:0] pe_table;
  ctx_entry_t [Ports-1:0][Contexts-1:0] mem_table;

  assign mem_table = ctx_q[Ports-1:0];
  assign pe_table = ctx_q[AllPorts-1:Ports];
  assign pick_pe_on = pick_entry.enable && pick_entry.pe_enable;
  assign mem_load = load_of(mem_table[pick_port], pick);
  assign pe_load = load_of(pe_table[pick_entry.pe_port], pick);
  assign mem_slots = slots_of(mem_load.own_live, mem_load.own_slots, pick_entry.slots);
  assign pe_slots = slots_of(pe_load.own_live, pe_load.own_slots, pick_entry.slots);
  // a port in containment refuses the commit as busy
  assign mem_check = check_of(mem_load.own_retiring || mem_fence_i[pick_port],
                              mem_load.other_circuits, mem_load.other_slots, mem_slots);
  assign pe_check = check_of(pe_load.own_retiring || pe_fence_i[pick_entry.pe_port],
                             pe_load.other_circuits, pe_load.other_slots, pe_slots);

  // admission decision
  always_comb begin
    decision = RejNone;
    if (pick_entry.enable) begin
      if (!request_range_ok_q[pick]) begin
        decision = RejSlotRange;
      end else if (!request_ring_ok_q[pick]) begin
        decision = RejRing;
      end else if (mem_check != RejNone) begin
        decision = mem_check;
      end else if (pick_pe_on) begin
        decision = pe_check;
      end
    end
    accept = pick_valid && (decision == RejNone) && !refused[pick];
  end

  // ports of each pending entry
  logic [Streams-1:0][AllPorts-1:0] next_on_port;

  for (genvar s = 0; s < Streams; s++) begin : gen_next_port
    for (genvar m = 0; m < AllPorts; m++) begin : gen_port
      if (m < Ports) begin : gen_mem
        assign next_on_port[s][m] = next_q[s].enable && (next_q[s].mem_port == MemPortBits'(m));
      end else begin : gen_pe
        assign next_on_port[s][m] = next_q[s].enable && next_q[s].pe_enable &&
            (next_q[s].pe_port == 1'(m - Ports));
      end
    end
  end

  // context table: admission, apply and retirement
  always_comb begin
    ctx_d  = ctx_q;
    hold_d = hold_q;

    for (int unsigned m = 0; m < AllPorts; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        logic [StreamBits-1:0] stream;
        logic idle;
        stream = ctx_q[m][c].stream;
        if (m < Ports) begin
          idle = !acq_port_busy_i[stream][m] && !ack_i[m][c].pending;
        end else begin
          idle = !pe_port_busy_i[stream][m-Ports];
        end
        hold_d[m][c] = '0;
        if ((ctx_q[m][c].state == CtxRetiring) && idle) begin
          if (hold_q[m][c] == HoldBits'(RetireHold - 1)) begin
            ctx_d[m][c].state = CtxFree;
          end else begin
            hold_d[m][c] = hold_q[m][c] + 1'b1;
          end
        end
      end
    end

    for (int unsigned s = 0; s < Streams; s++) begin
      if (entry_apply_i[s] && pending_q[s]) begin
        for (int unsigned m = 0; m < AllPorts; m++) begin
          for (int unsigned c = 0; c < Contexts; c++) begin
            if (ctx_q[m][c].stream == StreamBits'(s)) begin
              if (ctx_q[m][c].state == CtxReserved) begin
                ctx_d[m][c].state = CtxLive;
                ctx_d[m][c].slots = next_q[s].slots;
              end else if (ctx_q[m][c].state == CtxLive) begin
                if (next_on_port[s][m]) begin
                  ctx_d[m][c].slots = next_q[s].slots;
                  ctx_d[m][c].reserved = next_q[s].slots;
                end else begin
                  ctx_d[m][c].state = CtxRetiring;
                end
              end
            end
          end
        end
      end
    end

    if (accept && pick_entry.enable) begin
      if (mem_load.own_live) begin
        ctx_d[pick_port][mem_load.own_index].reserved = mem_slots[4:0];
      end else begin
        ctx_d[pick_port][mem_load.free_index].state = CtxReserved;
        ctx_d[pick_port][mem_load.free_index].stream = StreamBits'(pick);
        ctx_d[pick_port][mem_load.free_index].slots = '0;
        ctx_d[pick_port][mem_load.free_index].reserved = pick_entry.slots;
      end
    end
    for (int unsigned q = 0; q < Pes; q++) begin
      if (accept && pick_pe_on && (pick_entry.pe_port == 1'(q))) begin
        if (pe_load.own_live) begin
          ctx_d[Ports+q][pe_load.own_index].reserved = pe_slots[4:0];
        end else begin
          ctx_d[Ports+q][pe_load.free_index].state = CtxReserved;
          ctx_d[Ports+q][pe_load.free_index].stream = StreamBits'(pick);
          ctx_d[Ports+q][pe_load.free_index].slots = '0;
          ctx_d[Ports+q][pe_load.free_index].reserved = pick_entry.slots;
        end
      end
    end

    // Teardown and a dropped move free the reservation of the waiting change, and the clear of a
    // failed memory port or engine frees all of its contexts. A stream being torn down is never
    // admitted, so the stream is taken from the registered table to keep the drop off the
    // admission path.
    for (int unsigned m = 0; m < AllPorts; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        logic drop;
        drop = teardown_start[ctx_q[m][c].stream] || move_drop[ctx_q[m][c].stream];
        if (m >= Ports) begin
          drop = drop || (pe_teardown_start[ctx_q[m][c].stream] && pe_fence_i[m-Ports]);
        end
        drop = drop && (ctx_q[m][c].state != CtxFree);
        if (drop && (ctx_d[m][c].state != CtxFree)) begin
          if (ctx_d[m][c].state == CtxReserved) begin
            ctx_d[m][c].state = CtxFree;
          end else begin
            ctx_d[m][c].reserved = ctx_d[m][c].slots;
          end
        end
        if ((m < Ports) ? mem_clear_i[m] : pe_clear_i[m-Ports]) begin
          ctx_d[m][c].state = CtxFree;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q  <= '0;
      hold_q <= '0;
    end else begin
      ctx_q  <= ctx_d;
      hold_q <= hold_d;
    end
  end

  // commit requests, decisions and pending entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      request_entry_q <= '0;
      request_range_ok_q <= '0;
      request_ring_ok_q <= '0;
      pending_q <= '0;
      next_q <= '0;
      active_q <= '0;
      done_q <= '0;
      reject_q <= {Streams{RejNone}};
    end else begin
      for (int unsigned s = 0; s < Streams; s++) begin
        done_q[s] <= 1'b0;
        if (busy_reject[s]) begin
          done_q[s]   <= 1'b1;
          reject_q[s] <= RejBusy;
        end else if (commit_i[s]) begin
          request_q[s] <= 1'b1;
          request_entry_q[s] <= commit_entry_i[s];
          request_range_ok_q[s] <= range_ok[s];
          request_ring_ok_q[s] <= ring_ok[s];
        end
        if (entry_apply_i[s] && pending_q[s]) begin
          pending_q[s] <= 1'b0;
          active_q[s]  <= next_q[s];
        end
      end
      if (pick_valid) begin
        request_q[pick] <= 1'b0;
        done_q[pick] <= 1'b1;
        reject_q[pick] <= decision;
        if (accept) begin
          pending_q[pick] <= 1'b1;
          next_q[pick] <= pick_entry;
        end
      end

      // A dropped move leaves the entry in force and reports the change as refused. A torn-down
      // stream takes a disable of its entry, a stream that loses its processing copy takes the
      // entry without it, and a waiting commit of either is refused.
      for (int unsigned s = 0; s < Streams; s++) begin
        if (move_drop[s]) begin
          pending_q[s] <= 1'b0;
          next_q[s] <= handed[s];
          done_q[s] <= 1'b1;
          reject_q[s] <= RejBusy;
        end
        if (teardown_start[s] || pe_teardown_start[s]) begin
          pending_q[s] <= 1'b1;
          next_q[s] <= handed[s];
        end
        if ((teardown_start[s] || pe_teardown_start[s]) && request_q[s]) begin
          request_q[s] <= 1'b0;
          done_q[s] <= 1'b1;
          reject_q[s] <= RejBusy;
        end
      end
    end
  end

  // containment teardown
  always_comb begin
    on_failed_port = '0;
    on_failed_move = '0;
    failed_pe_of = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (mem_fence_i[m] && (ctx_q[m][c].state == CtxReserved)) begin
          on_failed_move[ctx_q[m][c].stream] = 1'b1;
        end else if (mem_fence_i[m] && (ctx_q[m][c].state != CtxFree)) begin
          on_failed_port[ctx_q[m][c].stream] = 1'b1;
        end
      end
    end
    for (int unsigned q = 0; q < Pes; q++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (pe_fence_i[q] && (ctx_q[Ports+q][c].state != CtxFree)) begin
          failed_pe_of[ctx_q[Ports+q][c].stream][q] = 1'b1;
        end
      end
    end
    for (int unsigned s = 0; s < Streams; s++) begin
      on_failed_pe[s] = (failed_pe_of[s] != '0);
    end
  end

  assign teardown = stream_fence_i | on_failed_port;
  assign teardown_start = teardown & ~teardown_q;
  assign pe_teardown_start = on_failed_pe & ~on_failed_pe_q;
  assign refused = teardown | on_failed_pe;

  // A move whose reserved context is on a failed port is dropped unless the stream takes it in
  // the same cycle, in which case the stream is torn down from the next cycle as for any live
  // context there. Teardown takes precedence and frees the reservation itself.
  assign move_drop = on_failed_move & ~entry_apply_i & ~teardown;

  // the entry handed to the stream by containment
  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      handed[s] = move_drop[s] ? active_q[s] : next_q[s];
      if (pe_teardown_start[s] && failed_pe_of[s][handed[s].pe_port]) begin
        handed[s].pe_enable = 1'b0;
      end
      if (teardown_start[s]) begin
        handed[s].enable = 1'b0;
      end
    end
  end

  // The failed contexts of a stream are merged so that the oldest unacknowledged beat wins
  // whatever its port number. The acknowledge state arrives late in the cycle, so every pair of
  // contexts is compared once, in parallel and for all streams, and each stream only selects.
  localparam int unsigned FailContexts = Ports * Contexts;

  crn_ack_state_t [FailContexts-1:0] fail_ack;
  logic [FailContexts-1:0][FailContexts-1:0] fail_before;
  logic [Streams-1:0][FailContexts-1:0] fail_held;
  crn_ack_state_t [Streams-1:0] failed_ack;

  assign fail_ack = ack_i;

  // live or retiring contexts of each stream on a fenced memory port
  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      for (int unsigned i = 0; i < FailContexts; i++) begin
        fail_held[s][i] = mem_fence_i[i/Contexts] &&
            ((ctx_q[i/Contexts][i%Contexts].state == CtxLive) ||
             (ctx_q[i/Contexts][i%Contexts].state == CtxRetiring)) &&
            (ctx_q[i/Contexts][i%Contexts].stream == StreamBits'(s));
      end
    end
  end

  // fail_before[i][j]: context i is older than j, ties to the lower index
  for (genvar i = 0; i < FailContexts; i++) begin : gen_fail_row
    for (genvar j = 0; j < FailContexts; j++) begin : gen_fail_col
      if (i < j) begin : gen_compare
        assign fail_before[i][j] = fail_ack[i].oldest <= fail_ack[j].oldest;
      end else if (i > j) begin : gen_mirror
        assign fail_before[i][j] = !fail_before[j][i];
      end else begin : gen_self
        assign fail_before[i][j] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      logic [FailContexts-1:0] pending;
      logic [FailContexts-1:0] wins;

      for (int unsigned i = 0; i < FailContexts; i++) begin
        pending[i] = fail_held[s][i] && fail_ack[i].pending;
      end
      for (int unsigned i = 0; i < FailContexts; i++) begin
        wins[i] = pending[i] && ((~pending | fail_before[i]) == '1);
      end

      failed_ack[s] = '0;
      failed_ack[s].pending = pending != '0;
      for (int unsigned i = 0; i < FailContexts; i++) begin
        if (wins[i]) failed_ack[s].oldest |= fail_ack[i].oldest;
        if (fail_held[s][i]) begin
          failed_ack[s].timeout |= fail_ack[i].timeout;
          failed_ack[s].error |= fail_ack[i].error;
        end
      end
    end
  end

  // A failure is shown for every memory port that fails under a live or retiring context of the
  // stream, also when the stream is already torn down and gets no stop, because the stream takes
  // its last acknowledged position from it.
  logic [Streams-1:0][Ports-1:0] failed_ctx;
  logic [Streams-1:0][Ports-1:0] failed_ctx_q;
  logic [Streams-1:0] mem_fail;

  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      for (int unsigned m = 0; m < Ports; m++) begin
        failed_ctx[s][m] = fail_held[s][m*Contexts+:Contexts] != '0;
      end
      mem_fail[s] = (failed_ctx[s] & ~failed_ctx_q[s]) != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_q     <= '0;
      on_failed_pe_q <= '0;
      failed_ctx_q   <= '0;
      mem_stop_o     <= '0;
      mem_fail_o     <= '0;
      mem_stop_ack_o <= '0;
    end else begin
      teardown_q     <= teardown;
      on_failed_pe_q <= on_failed_pe;
      failed_ctx_q   <= failed_ctx;
      mem_stop_o     <= on_failed_port & ~teardown_q;
      mem_fail_o     <= mem_fail;
      mem_stop_ack_o <= failed_ack;
    end
  end

  // A stream is quiet once its disable has been taken and it holds no context, except on a failed
  // port, whose own sequence frees it and may wait behind this port in the sequencer. The contexts
  // of a fenced engine have left its calendar and are freed by its clear, so the table holds
  // nothing the engine's quiet must wait for.
  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      quiet_o[s] = !request_q[s] && !pending_q[s];
      for (int unsigned m = 0; m < AllPorts; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          logic failed;
          failed = (m < Ports) ? mem_fence_i[m] : pe_fence_i[m-Ports];
          if ((ctx_q[m][c].state != CtxFree) && (ctx_q[m][c].stream == StreamBits'(s)) &&
              !failed) begin
            quiet_o[s] = 1'b0;
          end
        end
      end
    end
  end

  assign pe_quiet_o = '1;

  assign commit_busy_o = request_q | pending_q;
  assign commit_done_o = done_q;
  assign commit_reject_o = reject_q;
  assign entry_next_o = next_q;
  assign entry_pending_o = pending_q;

  // contexts and calendars
  crn_circ_ctx_t [AllPorts-1:0][Contexts-1:0] ctx_all;
  logic [AllPorts-1:0] cal_valid_all;
  logic [AllPorts-1:0] cal_ctx_all;

  for (genvar m = 0; m < AllPorts; m++) begin : gen_port
    logic [Contexts-1:0] live;
    logic [Contexts-1:0] cal_live;
    logic [Contexts-1:0][4:0] slots;

    for (genvar c = 0; c < Contexts; c++) begin : gen_ctx
      assign live[c] = (ctx_q[m][c].state == CtxLive) || (ctx_q[m][c].state == CtxRetiring);
      if (m < Ports) begin : gen_mem
        assign cal_live[c] = live[c] && !mem_fence_i[m];
      end else begin : gen_pe
        assign cal_live[c] = live[c] && !pe_fence_i[m-Ports];
      end
      assign slots[c] = ctx_q[m][c].slots;
      assign ctx_all[m][c].valid = live[c];
      assign ctx_all[m][c].retiring = (ctx_q[m][c].state == CtxRetiring);
      assign ctx_all[m][c].stream = ctx_q[m][c].stream;
      assign ctx_all[m][c].slots = ctx_q[m][c].slots;
    end

    crn_circuit_cal #(
        .Cfg(Cfg)
    ) u_cal (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .ctx_valid_i(cal_live),
        .ctx_slots_i(slots),
        .cal_valid_o(cal_valid_all[m]),
        .cal_ctx_o  (cal_ctx_all[m])
    );
  end

  assign ctx_o = ctx_all[Ports-1:0];
  assign cal_valid_o = cal_valid_all[Ports-1:0];
  assign cal_ctx_o = cal_ctx_all[Ports-1:0];
  assign pe_ctx_o = ctx_all[AllPorts-1:Ports];
  assign pe_cal_valid_o = cal_valid_all[AllPorts-1:Ports];
  assign pe_cal_ctx_o = cal_ctx_all[AllPorts-1:Ports];

`ifndef SYNTHESIS
  initial begin
    assert (Contexts == 2)
    else $fatal(1, "two circuit contexts per memory port expected");
    assert (Streams <= (1 << StreamBits))
    else $fatal(1, "stream number too narrow");
  end

  logic [AllPorts-1:0][LoadBits-1:0] port_reserved;
  logic [Streams-1:0][3:0] stream_live;
  logic [Streams-1:0][3:0] stream_pe_live;
  logic [Streams-1:0][3:0] stream_reserved;
  always_comb begin
    port_reserved = '0;
    stream_live = '0;
    stream_pe_live = '0;
    stream_reserved = '0;
    for (int unsigned m = 0; m < AllPorts; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (ctx_q[m][c].state != CtxFree) begin
          port_reserved[m] = port_reserved[m] + LoadBits'(ctx_q[m][c].reserved);
        end
        if ((ctx_q[m][c].state == CtxLive) && (m < Ports)) begin
          stream_live[ctx_q[m][c].stream] = stream_live[ctx_q[m][c].stream] + 1'b1;
        end
        if ((ctx_q[m][c].state == CtxLive) && (m >= Ports)) begin
          stream_pe_live[ctx_q[m][c].stream] = stream_pe_live[ctx_q[m][c].stream] + 1'b1;
        end
        if (ctx_q[m][c].state == CtxReserved) begin
          stream_reserved[ctx_q[m][c].stream] = stream_reserved[ctx_q[m][c].stream] + 1'b1;
        end
      end
    end
  end

  for (genvar m = 0; m < AllPorts; m++) begin : gen_port_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_reserved[m] <= MaxSlots);
    for (genvar c = 0; c < Contexts; c++) begin : gen_ctx_sva
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (ctx_q[m][c].state != CtxFree) |-> (ctx_q[m][c].slots <= ctx_q[m][c].reserved));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (ctx_q[m][c].state != CtxFree) |-> (ctx_q[m][c].reserved <= CircMaxSlots));
    end
    // a stream holds at most one context on a port
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (ctx_q[m][0].state != CtxFree) && (ctx_q[m][1].state != CtxFree) |->
                     (ctx_q[m][0].stream != ctx_q[m][1].stream));
  end

  for (genvar s = 0; s < Streams; s++) begin : gen_stream_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) stream_live[s] <= 4'd1);
    assert property (@(posedge clk_i) disable iff (!rst_ni) stream_pe_live[s] <= 4'd1);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (stream_reserved[s] != '0) |-> pending_q[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(request_q[s] && pending_q[s]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_apply_i[s] |-> pending_q[s]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && pick_entry.enable && !mem_load.own_live |-> mem_load.free_found);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && pick_pe_on && !pe_load.own_live |-> pe_load.free_found);

  // a stream being torn down is picked only as its teardown starts, a failed memory port's
  // contexts are gone after its clear, and no processing context is made on a fenced engine
  pick_in_teardown_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid && refused[pick] |-> teardown_start[pick] || pe_teardown_start[pick]);
  stop_with_failure :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mem_stop_o & ~mem_fail_o) == '0);
  for (genvar m = 0; m < Ports; m++) begin : gen_clear_sva
    failed_port_freed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mem_clear_i[m] |=> (ctx_q[m][0].state == CtxFree) && (ctx_q[m][1].state == CtxFree));
  end
  for (genvar q = 0; q < Pes; q++) begin : gen_pe_fence_sva
    for (genvar c = 0; c < Contexts; c++) begin : gen_ctx
      no_context_on_fenced_engine :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pe_fence_i[q] && (ctx_q[Ports+q][c].state == CtxFree) |=>
          (ctx_q[Ports+q][c].state == CtxFree));
    end
    fenced_engine_freed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pe_clear_i[q] |=> (ctx_q[Ports+q][0].state == CtxFree) &&
                          (ctx_q[Ports+q][1].state == CtxFree));
    fenced_engine_off_calendar :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pe_fence_i[q] |-> !pe_cal_valid_o[q]);
    fenced_engine_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pe_fence_i[q] |-> pe_quiet_o[q]);
  end

  // a reservation on a failed memory port lasts one cycle, and the dropped change leaves the
  // stream with its entry in force
  for (genvar m = 0; m < Ports; m++) begin : gen_move_sva
    for (genvar c = 0; c < Contexts; c++) begin : gen_ctx
      no_reservation_on_failed_port :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mem_fence_i[m] && (ctx_q[m][c].state == CtxReserved) |=>
          (ctx_q[m][c].state != CtxReserved));
    end
    failed_port_off_calendar :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mem_fence_i[m] |-> !cal_valid_o[m]);
  end
  for (genvar s = 0; s < Streams; s++) begin : gen_drop_sva
    dropped_move_keeps_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        move_drop[s] && !pe_teardown_start[s] |=>
        !pending_q[s] && (next_q[s] == $past(active_q[s])) && (stream_reserved[s] == '0));
  end
`endif

endmodule
