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
    input  logic           [Streams-1:0]           stream_fence_i,
    input  logic           [  Ports-1:0]           mem_fence_i,
    input  logic           [  Ports-1:0]           mem_clear_i,
    input  logic           [    Pes-1:0]           pe_fence_i,
    input  logic           [    Pes-1:0]           pe_clear_i,
    output logic           [Streams-1:0]           quiet_o,
    output logic           [    Pes-1:0]           pe_quiet_o,
    output logic           [Streams-1:0]           mem_stop_o,
    output logic           [Streams-1:0][Ports-1:0] ring_lost_o,
    output crn_ack_state_t [Streams-1:0][Ports-1:0] ring_ack_o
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

  // taken: a retiring context that an accepted change brings back as a ring of the same stream
  typedef struct packed {
    ctx_state_e state;
    logic taken;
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

  // commit requests waiting for admission, with the checks of the entry alone
  logic [Streams-1:0] request_q;
  crn_circ_entry_t [Streams-1:0] request_entry_q;
  crn_reject_e [Streams-1:0] request_check_q;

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

  crn_reject_e [Streams-1:0] entry_check;
  logic [Streams-1:0] busy_reject;

  // contexts of each stream on each memory port
  logic [Streams-1:0][Ports-1:0] held_live;
  logic [Streams-1:0][Ports-1:0] held_any;
  logic [Streams-1:0][Ports-1:0][Contexts-1:0] fail_held;

  // rings lost with their memory port, and streams torn down by containment
  logic [Streams-1:0][Ports-1:0] lost;
  logic [Streams-1:0][Ports-1:0] lost_q;
  logic [Streams-1:0][Ports-1:0] lost_start;
  logic [Streams-1:0][Ports-1:0] live_lost;
  logic [Streams-1:0][Ports-1:0] lost_ring_q;
  logic [Streams-1:0] any_lost;
  logic [Streams-1:0] live_up;
  logic [Streams-1:0] last_lost;
  logic [Streams-1:0] last_lost_q;
  logic [Streams-1:0] ring_drop;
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

  // pending changes that place a ring on a fenced memory port are cancelled
  logic [Streams-1:0] cancel;
  logic [Streams-1:0] handed_update;
  logic [Streams-1:0] handed_pending;
  crn_circ_entry_t [Streams-1:0] handed;

  // admission pipeline: the pick, then its decision in the next cycle
  logic [Streams-1:0] pick_eligible;
  logic pick_valid_d;
  logic [PickBits-1:0] pick_d;
  logic pick_valid_q;
  logic [PickBits-1:0] pick_q;
  crn_circ_entry_t pick_entry_q;
  crn_reject_e pick_check_q;

  logic pick_valid;
  logic [PickBits-1:0] pick;
  crn_circ_entry_t pick_entry;
  logic pick_pe_on;

  port_load_t [Ports-1:0] mem_load;
  logic [Ports-1:0][LoadBits-1:0] mem_slots;
  crn_reject_e [Ports-1:0] mem_check;
  port_load_t pe_load;
  logic [LoadBits-1:0] pe_slots;
  crn_reject_e pe_check;
  crn_reject_e rings_check;
  crn_reject_e decision;
  logic accept;

  // entry checks, taken with the commit
  for (genvar s = 0; s < Streams; s++) begin : gen_checks
    logic [RingsMax-1:0] ring_ok;
    logic [2:0] ring_count;
    logic [2:0] read_count;
    logic [LoadBits-1:0] read_slots;
    logic one_ring;

    for (genvar m = 0; m < RingsMax; m++) begin : gen_ring
      // the low bits of an accepted base and size are zero, so the end is added above them only
      logic [LocalAddrBits-RingAlignBits:0] ring_end;
      assign ring_end = {1'b0, commit_entry_i[s].ring_base[m][LocalAddrBits-1:RingAlignBits]} +
          {1'b0, commit_entry_i[s].ring_size[m][LocalAddrBits-1:RingAlignBits]};
      assign ring_ok[m] = !commit_entry_i[s].ring_mask[m] ||
          ((commit_entry_i[s].ring_base[m][RingAlignBits-1:0] == '0) &&
           (commit_entry_i[s].ring_size[m][RingAlignBits-1:0] == '0) &&
           (commit_entry_i[s].ring_size[m] != '0) &&
           (!ring_end[LocalAddrBits-RingAlignBits] ||
            (ring_end[LocalAddrBits-RingAlignBits-1:0] == '0)));
    end

    always_comb begin
      ring_count = '0;
      for (int unsigned m = 0; m < RingsMax; m++) begin
        ring_count = ring_count + 3'(commit_entry_i[s].ring_mask[m]);
      end
    end

    assign one_ring = ring_count == 3'd1;
    assign read_count = ring_count + 3'(commit_entry_i[s].pe_enable);
    assign read_slots = LoadBits'(commit_entry_i[s].slots) * LoadBits'(read_count);

    always_comb begin
      if ((commit_entry_i[s].slots == '0) || (commit_entry_i[s].slots > CircMaxSlots)) begin
        entry_check[s] = RejSlotRange;
      end else if ((ring_count == '0) || (!commit_entry_i[s].ring_set && !one_ring)) begin
        entry_check[s] = RejNoRing;
      end else if (ring_ok != '1) begin
        entry_check[s] = RejRing;
      end else if (read_slots > MaxSlots) begin
        entry_check[s] = RejReadBudget;
      end else begin
        entry_check[s] = RejNone;
      end
    end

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
      pick_check_q <= RejNone;
      last_pick_q <= PickBits'(Streams - 1);
    end else begin
      pick_valid_q <= pick_valid_d;
      pick_q <= pick_d;
      pick_entry_q <= request_entry_q[pick_d];
      pick_check_q <= request_check_q[pick_d];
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
          load.own_live = 1'b1;
        end else begin
          load.own_retiring = 1'b1;
        end
        load.own_index = Contexts'(c);
        load.own_slots = entries[c].slots;
      end else begin
        load.other_circuits = load.other_circuits + 1'b1;
        load.other_slots = load.other_slots + LoadBits'(entries[c].reserved);
      end
    end
    return load;
  endfunction

  // a same-port change counts the larger of its slot counts
  function automatic logic [LoadBits-1:0] slots_of(input logic own, input logic [4:0] own_slots,
                                                    input logic [4:0] slots);
    slots_of = (own && (own_slots > slots)) ? LoadBits'(own_slots) : LoadBits'(slots);
  endfunction

  // the limits of one port
  function automatic crn_reject_e check_of(input logic [LoadBits-1:0] other_circuits,
                                           input logic [LoadBits-1:0] other_slots,
                                           input logic [LoadBits-1:0] slots);
    if ((other_circuits + 1'b1) > MaxCircuits) begin
      check_of = RejPortCircuits;
    end else if ((other_slots + slots) > MaxSlots) begin
      check_of = RejPortSlots;
    end else begin
      check_of = RejNone;
    end
  endfunction

  ctx_entry_t [Pes-1:0][Contexts-1:0] pe_table;
  ctx_entry_t [Ports-1:0][Contexts-1:0] mem_table;

  assign mem_table = ctx_q[Ports-1:0];
  assign pe_table = ctx_q[AllPorts-1:Ports];

  // Every ring is checked on its own port in parallel. A stream's retiring context on a memory
  // port counts as its own context there, which the new ring takes over.
  for (genvar m = 0; m < Ports; m++) begin : gen_ring_check
    assign mem_load[m] = load_of(mem_table[m], pick);
    assign mem_slots[m] = slots_of(mem_load[m].own_live || mem_load[m].own_retiring,
                                   mem_load[m].own_slots, pick_entry.slots);
    assign mem_check[m] = pick_entry.ring_mask[m] ?
        check_of(mem_load[m].other_circuits, mem_load[m].other_slots, mem_slots[m]) : RejNone;
  end

  always_comb begin
    rings_check = RejNone;
    for (int m = Ports - 1; m >= 0; m--) begin
      if (mem_check[m] != RejNone) begin
        rings_check = mem_check[m];
      end
    end
  end

  assign pick_pe_on = pick_entry.enable && pick_entry.pe_enable;
  assign pe_load = load_of(pe_table[pick_entry.pe_port], pick);
  assign pe_slots = slots_of(pe_load.own_live, pe_load.own_slots, pick_entry.slots);
  assign pe_check = (pe_load.own_retiring || pe_fence_i[pick_entry.pe_port]) ? RejBusy :
      check_of(pe_load.other_circuits, pe_load.other_slots, pe_slots);

  // admission decision
  always_comb begin
    decision = RejNone;
    if (pick_entry.enable) begin
      if (pick_check_q != RejNone) begin
        decision = pick_check_q;
      end else if ((pick_entry.ring_mask[Ports-1:0] & mem_fence_i) != '0) begin
        decision = RejPortDown;
      end else if (rings_check != RejNone) begin
        decision = rings_check;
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
        assign next_on_port[s][m] = next_q[s].enable && next_q[s].ring_mask[m];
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

    // a taken context waits for the hand-over and counts its quiet cycles afresh if it is dropped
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
        if ((ctx_q[m][c].state == CtxRetiring) && !ctx_q[m][c].taken && idle) begin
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
              end else if ((ctx_q[m][c].state == CtxLive) ||
                           ((ctx_q[m][c].state == CtxRetiring) && ctx_q[m][c].taken)) begin
                if (next_on_port[s][m]) begin
                  ctx_d[m][c].state = CtxLive;
                  ctx_d[m][c].taken = 1'b0;
                  ctx_d[m][c].slots = next_q[s].slots;
                  ctx_d[m][c].reserved = next_q[s].slots;
                end else begin
                  ctx_d[m][c].state = CtxRetiring;
                  ctx_d[m][c].taken = 1'b0;
                end
              end
            end
          end
        end
      end
    end

    for (int unsigned m = 0; m < Ports; m++) begin
      if (accept && pick_entry.enable && pick_entry.ring_mask[m]) begin
        if (mem_load[m].own_live || mem_load[m].own_retiring) begin
          ctx_d[m][mem_load[m].own_index].reserved = mem_slots[m][4:0];
          ctx_d[m][mem_load[m].own_index].taken = mem_load[m].own_retiring;
          // a takeover keeps a retiring context that would be freed in this cycle
          if (mem_load[m].own_retiring) begin
            ctx_d[m][mem_load[m].own_index].state = CtxRetiring;
          end
        end else begin
          ctx_d[m][mem_load[m].free_index].state = CtxReserved;
          ctx_d[m][mem_load[m].free_index].taken = 1'b0;
          ctx_d[m][mem_load[m].free_index].stream = StreamBits'(pick);
          ctx_d[m][mem_load[m].free_index].slots = '0;
          ctx_d[m][mem_load[m].free_index].reserved = pick_entry.slots;
        end
      end
    end
    for (int unsigned q = 0; q < Pes; q++) begin
      if (accept && pick_pe_on && (pick_entry.pe_port == 1'(q))) begin
        if (pe_load.own_live) begin
          ctx_d[Ports+q][pe_load.own_index].reserved = pe_slots[4:0];
        end else begin
          ctx_d[Ports+q][pe_load.free_index].state = CtxReserved;
          ctx_d[Ports+q][pe_load.free_index].taken = 1'b0;
          ctx_d[Ports+q][pe_load.free_index].stream = StreamBits'(pick);
          ctx_d[Ports+q][pe_load.free_index].slots = '0;
          ctx_d[Ports+q][pe_load.free_index].reserved = pick_entry.slots;
        end
      end
    end

    // Teardown and a cancelled change free the reservations of the waiting change, and the clear
    // of a failed memory port or engine frees all of its contexts. A stream being torn down is
    // never admitted, so the stream is taken from the registered table to keep the drop off the
    // admission path.
    for (int unsigned m = 0; m < AllPorts; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        logic drop;
        drop = teardown_start[ctx_q[m][c].stream] || cancel[ctx_q[m][c].stream];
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
          ctx_d[m][c].taken = 1'b0;
        end
        if ((m < Ports) ? mem_clear_i[m] : pe_clear_i[m-Ports]) begin
          ctx_d[m][c].state = CtxFree;
          ctx_d[m][c].taken = 1'b0;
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
      request_check_q <= {Streams{RejNone}};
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
          request_check_q[s] <= entry_check[s];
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

      // A cancelled change is reported as refused for its port. The entry handed by containment
      // replaces the pending one, and a waiting commit of a stream that loses a ring or its copy
      // or is torn down is refused.
      for (int unsigned s = 0; s < Streams; s++) begin
        if (cancel[s]) begin
          done_q[s]   <= 1'b1;
          reject_q[s] <= RejPortDown;
        end
        if (handed_update[s]) begin
          pending_q[s] <= handed_pending[s];
          next_q[s] <= handed[s];
        end
        if ((teardown_start[s] || pe_teardown_start[s] || ring_drop[s]) && request_q[s]) begin
          request_q[s] <= 1'b0;
          done_q[s] <= 1'b1;
          reject_q[s] <= RejBusy;
        end
      end
    end
  end

  // contexts of each stream on each memory port, and those on a fenced port
  always_comb begin
    held_live = '0;
    held_any  = '0;
    fail_held = '0;
    for (int unsigned m = 0; m < Ports; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        for (int unsigned s = 0; s < Streams; s++) begin
          if (ctx_q[m][c].stream == StreamBits'(s)) begin
            if (ctx_q[m][c].state == CtxLive) begin
              held_live[s][m] = 1'b1;
            end
            if ((ctx_q[m][c].state == CtxLive) || (ctx_q[m][c].state == CtxRetiring)) begin
              held_any[s][m] = 1'b1;
              fail_held[s][m][c] = mem_fence_i[m];
            end
          end
        end
      end
    end
  end

  // engines fenced under a processing context of each stream
  always_comb begin
    failed_pe_of = '0;
    for (int unsigned q = 0; q < Pes; q++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (pe_fence_i[q] && (ctx_q[Ports+q][c].state != CtxFree)) begin
          failed_pe_of[ctx_q[Ports+q][c].stream][q] = 1'b1;
        end
      end
    end
  end

  // A ring is lost while its port is fenced and the stream holds a live or retiring context there.
  // A stream with ring_set clear is torn down by any lost context, as a single-ring stream. With
  // ring_set set it is torn down when a loss leaves it with no live context on an unfenced port,
  // and stays so until the lost contexts are freed.
  for (genvar s = 0; s < Streams; s++) begin : gen_lost
    assign lost[s] = held_any[s] & mem_fence_i;
    assign lost_start[s] = lost[s] & ~lost_q[s];
    assign live_lost[s] = held_live[s] & mem_fence_i;
    assign any_lost[s] = lost[s] != '0;
    assign live_up[s] = (held_live[s] & ~mem_fence_i) != '0;
    assign last_lost[s] = any_lost[s] &&
        (((lost_start[s] != '0) && !live_up[s]) || last_lost_q[s]);
    assign on_failed_port[s] = active_q[s].ring_set ? last_lost[s] : any_lost[s];
    assign ring_drop[s] = (live_lost[s] & ~lost_ring_q[s]) != '0;
    assign on_failed_pe[s] = failed_pe_of[s] != '0;
    assign cancel[s] = pending_q[s] && !entry_apply_i[s] && next_q[s].enable &&
        ((next_q[s].ring_mask[Ports-1:0] & mem_fence_i) != '0);
  end

  assign teardown = stream_fence_i | on_failed_port;
  assign teardown_start = teardown & ~teardown_q;
  assign pe_teardown_start = on_failed_pe & ~on_failed_pe_q;
  assign refused = teardown | on_failed_pe | ring_drop;

  // The entry handed to the stream by containment. A cancelled change hands the active entry
  // back. An enabled entry loses the rings of its lost contexts unless the stream is torn down,
  // which disables it as it is.
  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      handed[s] = cancel[s] ? active_q[s] : next_q[s];
      if (handed[s].enable && !teardown[s]) begin
        handed[s].ring_mask[Ports-1:0] = handed[s].ring_mask[Ports-1:0] &
            ~(lost_ring_q[s] | live_lost[s]);
      end
      if (pe_teardown_start[s] && failed_pe_of[s][handed[s].pe_port]) begin
        handed[s].pe_enable = 1'b0;
      end
      if (teardown_start[s]) begin
        handed[s].enable = 1'b0;
      end
      handed_update[s] = cancel[s] || ring_drop[s] || teardown_start[s] || pe_teardown_start[s];
      handed_pending[s] = !cancel[s] || ring_drop[s] || teardown_start[s] ||
          pe_teardown_start[s] || (lost_ring_q[s] != '0);
    end
  end

  // the teardown outputs, and the rings lost since the stream last took an entry
  crn_ack_state_t [Ports-1:0][Contexts-1:0] ack_q;
  logic [Streams-1:0][Ports-1:0][Contexts-1:0] fail_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      teardown_q     <= '0;
      on_failed_pe_q <= '0;
      lost_q         <= '0;
      lost_ring_q    <= '0;
      last_lost_q    <= '0;
      mem_stop_o     <= '0;
      ring_lost_o    <= '0;
      fail_held_q    <= '0;
      ack_q          <= '0;
    end else begin
      teardown_q     <= teardown;
      on_failed_pe_q <= on_failed_pe;
      lost_q         <= lost;
      last_lost_q    <= last_lost;
      mem_stop_o     <= on_failed_port & ~teardown_q;
      ring_lost_o    <= lost_start;
      fail_held_q    <= fail_held;
      ack_q          <= ack_i;
      for (int unsigned s = 0; s < Streams; s++) begin
        lost_ring_q[s] <= (entry_apply_i[s] && pending_q[s]) ? '0 : (lost_ring_q[s] | live_lost[s]);
      end
    end
  end

  // The acknowledge state of a cycle is registered once per context, and each stream's output
  // selects the context it held on the fenced port in that cycle.
  always_comb begin
    ring_ack_o = '0;
    for (int unsigned s = 0; s < Streams; s++) begin
      for (int unsigned m = 0; m < Ports; m++) begin
        for (int unsigned c = 0; c < Contexts; c++) begin
          if (fail_held_q[s][m][c]) begin
            ring_ack_o[s][m] |= ack_q[m][c];
          end
        end
      end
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
    assert (Ports == RingsMax)
    else $fatal(1, "one ring per memory port expected");
  end

  logic [AllPorts-1:0][LoadBits-1:0] port_reserved;
  logic [Streams-1:0][3:0] stream_pe_live;
  logic [Streams-1:0][3:0] stream_reserved;
  always_comb begin
    port_reserved = '0;
    stream_pe_live = '0;
    stream_reserved = '0;
    for (int unsigned m = 0; m < AllPorts; m++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (ctx_q[m][c].state != CtxFree) begin
          port_reserved[m] = port_reserved[m] + LoadBits'(ctx_q[m][c].reserved);
        end
        if ((ctx_q[m][c].state == CtxLive) && (m >= Ports)) begin
          stream_pe_live[ctx_q[m][c].stream] = stream_pe_live[ctx_q[m][c].stream] + 1'b1;
        end
        if ((ctx_q[m][c].state == CtxReserved) ||
            ((ctx_q[m][c].state != CtxFree) && ctx_q[m][c].taken)) begin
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
      // only a retiring context of a memory port is taken over, by a change that places a ring there
      if (m < Ports) begin : gen_mem
        taken_by_pending_ring :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (ctx_q[m][c].state != CtxFree) && ctx_q[m][c].taken |->
            (ctx_q[m][c].state == CtxRetiring) && pending_q[ctx_q[m][c].stream] &&
            next_on_port[ctx_q[m][c].stream][m]);
      end else begin : gen_pe
        never_taken :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (ctx_q[m][c].state != CtxFree) |-> !ctx_q[m][c].taken);
      end
    end
    // a stream holds at most one context on a port
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (ctx_q[m][0].state != CtxFree) && (ctx_q[m][1].state != CtxFree) |->
                     (ctx_q[m][0].stream != ctx_q[m][1].stream));
  end

  for (genvar s = 0; s < Streams; s++) begin : gen_stream_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) stream_pe_live[s] <= 4'd1);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (stream_reserved[s] != '0) |-> pending_q[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(request_q[s] && pending_q[s]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_apply_i[s] |-> pending_q[s]);
    // rings are lost only from a change that waits for the stream
    lost_ring_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (lost_ring_q[s] != '0) |-> pending_q[s]);
    // a cancelled change leaves no reservation and nothing on a fenced port
    cancel_keeps_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cancel[s] && !teardown[s] && !pe_teardown_start[s] && !ring_drop[s] |=>
        (next_q[s] == $past(handed[s])) && (stream_reserved[s] == '0));
    stop_with_lost_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mem_stop_o[s] |-> (ring_lost_o[s] != '0) || $past(last_lost_q[s] || !active_q[s].ring_set));
  end

  for (genvar m = 0; m < Ports; m++) begin : gen_accept_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept && pick_entry.enable && pick_entry.ring_mask[m] && !mem_load[m].own_live &&
        !mem_load[m].own_retiring |-> mem_load[m].free_found);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && pick_pe_on && !pe_load.own_live |-> pe_load.free_found);

  // a stream being refused is picked only as its refusal starts, a failed memory port's
  // contexts are gone after its clear, and no processing context is made on a fenced engine
  pick_in_teardown_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid && refused[pick] |-> teardown_start[pick] || pe_teardown_start[pick] ||
      ring_drop[pick]);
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

  // a reservation or takeover on a failed memory port lasts one cycle
  for (genvar m = 0; m < Ports; m++) begin : gen_cancel_sva
    for (genvar c = 0; c < Contexts; c++) begin : gen_ctx
      no_reservation_on_failed_port :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mem_fence_i[m] && ((ctx_q[m][c].state == CtxReserved) || ctx_q[m][c].taken) |=>
          (ctx_q[m][c].state != CtxReserved) && !ctx_q[m][c].taken);
    end
    failed_port_off_calendar :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mem_fence_i[m] |-> !cal_valid_o[m]);
  end
`endif

endmodule
