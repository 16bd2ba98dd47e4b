module crn_acq_in_stream #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned Rings = Cfg.mem_ports,
    localparam int unsigned SegBeatBits = $clog2(crn_pkg::SegmentBeats),
    localparam int unsigned SegAddrBits = crn_pkg::LocalAddrBits - SegBeatBits - 6
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                           bulk_valid_i,
    input  logic [  crn_pkg::DataBits-1:0] bulk_data_i,
    input  logic                           bulk_mark_i,
    input  logic [crn_pkg::TrigIdBits-1:0] bulk_trig_id_i,
    output logic                           bulk_ready_o,

    input  logic                           bar_due_i,
    input  logic                           bar_stop_i,
    input  logic [crn_pkg::MsgTagBits-1:0] bar_tag_i,
    output logic                           bar_pop_o,
    output logic                           bar_free_o,

    output logic                  barrier_valid_o,
    output crn_pkg::crn_barrier_t barrier_o,
    input  logic                  barrier_ready_i,

    input logic                        trig_sent_i,
    input logic [crn_pkg::MsgBits-1:0] trig_ts_i,

    input  crn_pkg::crn_circ_entry_t entry_next_i,
    input  logic                     entry_pending_i,
    output logic                     entry_apply_o,

    input logic arm_i,
    input logic stop_i,
    input logic flush_i,
    input logic stop_done_i,
    output logic [1:0] reg_return_o,

    output crn_pkg::crn_stream_state_e                        state_o,
    output crn_pkg::crn_trig_rec_t                            trig_rec_o,
    output logic                       [                31:0] stat_discard_o,
    output logic                       [crn_pkg::SeqBits-1:0] accepted_seq_o,

    output logic                         wr_o,
    output logic                         wr_first_o,
    output logic [crn_pkg::DataBits-1:0] wr_data_o,
    output logic                         rollback_o,
    output logic                         seg_drop_o,
    input  logic                         space_i,

    output logic                                         push_o,
    output logic                                         push_gap_o,
    output logic [crn_pkg::SeqBits-1:0]                  push_seq_o,
    output logic [           Rings-1:0]                  push_set_o,
    output logic                                         push_ordered_o,
    output logic [           Rings-1:0][SegAddrBits-1:0] push_seg_o,
    output logic [     SegBeatBits-1:0]                  push_beat_o,
    output logic                                         ring_set_o,
    output logic [           Rings-1:0]                  live_o,
    output logic                                         to_gap_o,
    input  logic                                         to_gap_merge_i,
    output logic                                         close_tail_o,
    output logic                                         close_gap_o,
    input  logic                                         desc_full_i,
    input  logic                                         tail_open_gap_i,
    input  logic                                         tail_open_data_i,

    output logic                            stat_seg_drop_o,
    output logic                            stat_gap_o,
    output logic [crn_pkg::GapBeatBits-1:0] stat_gap_beats_o,

    input  logic fence_i,
    input  logic clear_i,
    input  logic contain_due_i,
    output logic contain_pop_o,
    output logic barriers_idle_o,
    input  logic teardown_due_i,

    input logic                    [           Rings-1:0]                       ring_lost_i,
    input crn_pkg::crn_ack_state_t [           Rings-1:0]                       ring_ack_i,
    input logic                    [           Rings-1:0][crn_pkg::SeqBits-1:0] ring_issued_i,
    input logic                    [crn_pkg::SeqBits-1:0]                       issued_seq_i
);

  import crn_pkg::*;

  localparam int unsigned TrigSlots = 1 << TrigIdBits;
  localparam int unsigned BarrierBits = $bits(crn_barrier_t);
  // every module barrier holds a credit until it leaves, so only register barriers need a limit
  localparam int unsigned RegisterSlots = 2;
  localparam int unsigned ContainSlots = 1;
  localparam int unsigned BarrierDepth = Cfg.barrier_credits + RegisterSlots + ContainSlots + 1;
  localparam int unsigned BarCountBits = $clog2(BarrierDepth + 1);
  localparam int unsigned RegCountBits = $clog2(RegisterSlots + 1);
  localparam int unsigned ContainCountBits = $clog2(ContainSlots + 1);
  localparam int unsigned StopCountBits = 8;
  localparam int unsigned DropStepBits = SegBeatBits + 1;
  localparam logic [SegBeatBits-1:0] SegLastBeat = '1;

  crn_stream_state_e state_q;
  logic running;
  logic idle_or_stopped;

  assign running = (state_q == StArmed) || (state_q == StTriggered);
  assign idle_or_stopped = (state_q == StIdle) || (state_q == StStopped);

  // configuration in force, and the rings as they write: base, last segment, origin, position
  logic enable_q;
  logic ring_set_q;
  logic [Rings-1:0] force_q;
  logic [Rings-1:0] live_q;
  logic [Rings-1:0] seg_force_q;
  logic [Rings-1:0][SegAddrBits-1:0] base_q;
  logic [Rings-1:0][SegAddrBits-1:0] size_q;
  logic [31:0] post_q;
  logic [Rings-1:0][SegAddrBits-1:0] next_base;
  logic [Rings-1:0][SegAddrBits-1:0] next_size;
  logic enable_eff;
  logic [Rings-1:0][SegAddrBits-1:0] base_eff;
  logic [Rings-1:0][SegAddrBits-1:0] size_eff;
  logic [31:0] post_eff;
  logic apply_hold_q;
  logic [Rings-1:0][SegAddrBits-1:0] ring_base_q;
  logic [Rings-1:0][SegAddrBits-1:0] ring_last_q;
  logic [Rings-1:0][SeqBits-1:0] origin_q;
  logic [31:0] post_count_q;

  // ring position of the next beat: segment within each ring, beat within the segment
  logic [Rings-1:0][SegAddrBits-1:0] seg_index_q;
  logic [Rings-1:0][SegAddrBits-1:0] seg_addr_q;
  logic [SegBeatBits-1:0] beat_q;
  logic at_boundary;
  logic [Rings-1:0][LocalAddrBits-1:0] beat_addr;

  assign at_boundary = (beat_q == '0);

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      beat_addr[ring] = {seg_addr_q[ring], beat_q, 6'b0};
    end
  end

  // register pulses wait here while their slots are taken
  logic stop_pending_q;
  logic flush_pending_q;
  logic arm_pending_q;
  logic [31:0] post_left_q;
  logic stop_want;
  logic flush_want;
  logic arm_want;
  logic auto_due;
  logic bar_any;
  logic apply;
  logic disable_stop;
  logic sel_auto;
  logic sel_module;
  logic sel_flush;
  logic sel_stop;
  logic sel_contain;
  logic sel_register;
  logic bar_fifo_ready;
  logic bar_push;
  logic bar_out;
  logic push_stop;
  logic stop_enter;
  crn_barrier_t bar_entry;
  logic [BarCountBits-1:0] bar_count;
  logic [RegCountBits-1:0] reg_held_q;
  logic [ContainCountBits-1:0] contain_held_q;

  assign stop_want = stop_pending_q || stop_i;
  assign flush_want = flush_pending_q || flush_i;
  assign arm_want = arm_pending_q || arm_i;
  assign auto_due = (state_q == StTriggered) && (post_left_q == '0);
  assign bar_any = auto_due || bar_due_i || flush_want || stop_want || contain_due_i;

  // A disabled entry taken while running stops the stream in the same cycle, in the place of the
  // post-trigger stop. The other barriers due then follow with the same covered count.
  assign disable_stop = apply && running && !entry_next_i.enable;

  // one barrier per cycle, all due ones share the same covered count
  assign sel_auto = auto_due || disable_stop;
  assign sel_module = !sel_auto && bar_due_i;
  assign sel_flush = !sel_auto && !bar_due_i && flush_want;
  assign sel_stop = !sel_auto && !bar_due_i && !flush_want && stop_want;
  assign sel_contain = !sel_auto && !bar_due_i && !flush_want && !stop_want && contain_due_i;

  assign sel_register = sel_flush || sel_stop;

  // A module or post-trigger barrier always has a slot. Register barriers and the containment
  // barrier have slots of their own and wait while these are taken.
  assign bar_push = sel_auto || sel_module ||
      (sel_register && (reg_held_q != RegCountBits'(RegisterSlots))) ||
      (sel_contain && (contain_held_q != ContainCountBits'(ContainSlots)));
  assign push_stop = bar_push &&
      (sel_auto || sel_stop || sel_contain || (sel_module && bar_stop_i));
  assign stop_enter = push_stop && running;
  assign bar_pop_o = bar_push && sel_module;

  assign bar_entry.flush = !push_stop;
  assign bar_entry.source = sel_auto ? BarPostTrigger : sel_module ? BarModule :
      sel_contain ? BarContain : BarRegister;
  assign contain_pop_o = bar_push && sel_contain;
  assign bar_entry.tag = sel_module ? bar_tag_i : '0;
  assign bar_entry.covered = accepted_seq_o;
  assign bar_out = barrier_valid_o && barrier_ready_i;
  assign bar_free_o = bar_out && (barrier_o.source == BarModule);

  // register slots given back: a hand-over, and a pulse merged with one still waiting
  assign reg_return_o = 2'(bar_out && (barrier_o.source == BarRegister)) +
      2'(flush_i && flush_pending_q) + 2'(stop_i && stop_pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_held_q <= '0;
    end else begin
      reg_held_q <= reg_held_q + RegCountBits'(bar_push && sel_register) -
          RegCountBits'(bar_out && (barrier_o.source == BarRegister));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_held_q <= '0;
    end else begin
      contain_held_q <= contain_held_q + ContainCountBits'(contain_pop_o) -
          ContainCountBits'(bar_out && (barrier_o.source == BarContain));
    end
  end

  crn_fifo #(
      .Width(BarrierBits),
      .Depth(BarrierDepth),
      .Ram  (1'b0)
  ) u_barrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(bar_push),
      .push_ready_o(bar_fifo_ready),
      .push_data_i (bar_entry),
      .pop_valid_o (barrier_valid_o),
      .pop_ready_i (barrier_ready_i),
      .pop_data_o  (barrier_o),
      .count_o     (bar_count)
  );

  // Configuration hand-over at a segment boundary, and never twice in a row. A disabled entry
  // waits while containment is about to stop a running stream, so the beats received before the
  // fence still go to the rings in force.
  logic arm_take;
  logic disable_held;
  logic [Rings-1:0] next_rings;

  assign disable_held = running && !entry_next_i.enable && (fence_i || teardown_due_i);
  assign apply = entry_pending_i && !apply_hold_q && !disable_held &&
      (idle_or_stopped || at_boundary);
  assign next_rings = entry_next_i.enable ? entry_next_i.ring_mask : '0;
  assign entry_apply_o = apply;
  assign enable_eff = apply ? entry_next_i.enable : enable_q;
  assign post_eff = apply ? entry_next_i.post_count : post_q;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      next_base[ring] = entry_next_i.ring_base[ring][LocalAddrBits-1-:SegAddrBits];
      next_size[ring] = entry_next_i.ring_size[ring][LocalAddrBits-1-:SegAddrBits];
    end
  end

  assign base_eff = apply ? next_base : base_q;
  assign size_eff = apply ? next_size : size_q;

  // slots and the processing copy belong to other units, ring bits below 4 KiB are zero
  logic unused_entry;
  always_comb begin
    unused_entry = ^{entry_next_i.pe_enable, entry_next_i.pe_port, entry_next_i.slots};
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      unused_entry ^= ^{entry_next_i.ring_base[ring][LocalAddrBits-SegAddrBits-1:0],
                        entry_next_i.ring_size[ring][LocalAddrBits-SegAddrBits-1:0]};
    end
  end

  // an arm waits behind barriers seen with it
  assign arm_take = arm_want && !bar_any && idle_or_stopped && enable_eff;

  // bulk beat decisions
  logic first;
  logic need_entry;
  logic stall;
  logic take;
  logic accept;
  logic store;
  logic seg_store_q;
  logic mid_drop;
  logic drop;
  logic new_gap;
  logic admit;

  assign first = at_boundary;
  assign need_entry = first ? (space_i || !tail_open_gap_i) : (!seg_store_q && !tail_open_gap_i);
  assign stall = bar_any || apply || arm_want || (running && need_entry && desc_full_i);
  assign take = bulk_valid_i && !stall;
  assign bulk_ready_o = !stall;

  assign accept = take && running;
  assign admit = accept && first && space_i;
  assign store = accept && space_i && (first || seg_store_q);
  assign mid_drop = accept && !first && seg_store_q && !space_i;
  assign drop = accept && !store;
  assign new_gap = drop && !mid_drop && !tail_open_gap_i;

  assign wr_o = store;
  assign wr_first_o = admit;
  assign wr_data_o = bulk_data_i;
  assign rollback_o = mid_drop;
  assign seg_drop_o = accept && first && !space_i;

  // a run or segment goes to the live rings in force when it begins
  assign push_o = admit || new_gap;
  assign push_gap_o = new_gap;
  assign push_seq_o = accepted_seq_o;
  assign push_set_o = live_q & ~ring_lost_i;
  assign push_ordered_o = !ring_set_q;
  assign push_seg_o = seg_addr_q;
  assign push_beat_o = beat_q;
  assign ring_set_o = ring_set_q;
  assign live_o = live_q;
  assign to_gap_o = mid_drop;
  assign close_tail_o = stop_enter || (store && (beat_q == SegLastBeat));
  assign close_gap_o = bar_push || apply;

  // trigger timestamps by trigger number modulo 16
  logic [MsgBits-1:0] trig_ts_q[TrigSlots];
  logic [TrigIdBits-1:0] trig_count_q;
  logic mark_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_count_q <= '0;
    end else if (clear_i) begin
      trig_count_q <= '0;
    end else if (trig_sent_i) begin
      trig_count_q <= trig_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trig_sent_i) begin
      trig_ts_q[trig_count_q] <= trig_ts_i;
    end
  end

  assign mark_hit = accept && (state_q == StArmed) && bulk_mark_i;

  // stop completions arrive in stop order, and those of older stops are skipped
  logic [StopCountBits-1:0] stops_out_q;
  logic [StopCountBits-1:0] stops_skip_q;
  logic stop_final;

  assign stop_final = stop_done_i && (stops_skip_q == '0) && (state_q == StStopping);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stops_out_q  <= '0;
      stops_skip_q <= '0;
    end else begin
      stops_out_q <= stops_out_q + StopCountBits'(push_stop) - StopCountBits'(stop_done_i);
      if (stop_enter) begin
        stops_skip_q <= stops_out_q - StopCountBits'(stop_done_i);
      end else if (stop_done_i && (stops_skip_q != '0)) begin
        stops_skip_q <= stops_skip_q - 1'b1;
      end
    end
  end

  assign barriers_idle_o = (stops_out_q == '0) && (bar_count == '0);

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else if (arm_take) begin
      state_q <= StArmed;
    end else if (stop_enter) begin
      state_q <= StStopping;
    end else if (stop_final) begin
      state_q <= StStopped;
    end else if (mark_hit) begin
      state_q <= StTriggered;
    end
  end

  assign state_o = state_q;

  // pending register controls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_pending_q  <= 1'b0;
      flush_pending_q <= 1'b0;
      arm_pending_q   <= 1'b0;
    end else begin
      stop_pending_q  <= stop_want && !(bar_push && sel_stop);
      flush_pending_q <= flush_want && !(bar_push && sel_flush);
      arm_pending_q   <= arm_want && bar_any;
    end
  end

  // A hand-over between two single-ring entries moves the ring position to the new port, and the
  // new settings wait for the next arm. Otherwise a ring of the new entry keeps writing only when
  // it was live in the old one with the same base and size, and every other ring starts at the
  // hand-over segment. The ring of a single-ring stream is registered with the rings in force,
  // because the lost-ring unit takes it at the start of a long path.
  function automatic logic [MemPortBits-1:0] last_ring(logic [Rings-1:0] rings);
    logic [MemPortBits-1:0] result;
    result = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (rings[ring]) begin
        result = MemPortBits'(ring);
      end
    end
    return result;
  endfunction

  logic [MemPortBits-1:0] old_port_q;
  logic [Rings-1:0] keep;
  logic single_move;

  assign single_move = !ring_set_q && !entry_next_i.ring_set && entry_next_i.enable;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      keep[ring] = ring_set_q && entry_next_i.ring_set && live_q[ring] &&
          (next_base[ring] == base_q[ring]) && (next_size[ring] == size_q[ring]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      ring_set_q <= 1'b0;
      force_q <= '0;
      old_port_q <= '0;
      live_q <= '0;
      base_q <= '0;
      size_q <= '0;
      post_q <= '0;
      apply_hold_q <= 1'b0;
      post_count_q <= '0;
    end else begin
      apply_hold_q <= apply;
      if (apply) begin
        enable_q <= entry_next_i.enable;
        ring_set_q <= entry_next_i.ring_set;
        force_q <= next_rings;
        // a disabled entry keeps the last ring, whose loss the record may still report
        if (entry_next_i.enable) begin
          old_port_q <= last_ring(entry_next_i.ring_mask);
        end
        live_q <= next_rings & ~ring_lost_i;
        base_q <= next_base;
        size_q <= next_size;
        post_q <= entry_next_i.post_count;
      end else if (arm_take) begin
        // a ring lost before the arm is no longer in force
        force_q <= force_q & live_q & ~ring_lost_i;
        old_port_q <= last_ring(force_q & live_q & ~ring_lost_i);
        live_q  <= live_q & ~ring_lost_i;
      end else begin
        live_q <= live_q & ~ring_lost_i;
      end
      if (arm_take) begin
        post_count_q <= post_eff;
      end
    end
  end

  // ring position and segment state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_last_q <= '0;
      origin_q <= '0;
      seg_index_q <= '0;
      seg_addr_q <= '0;
      beat_q <= '0;
      seg_store_q <= 1'b0;
      seg_force_q <= '0;
    end else if (arm_take) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        ring_base_q[ring] <= base_eff[ring];
        ring_last_q[ring] <= size_eff[ring] - 1'b1;
        origin_q[ring] <= accepted_seq_o;
        seg_index_q[ring] <= '0;
        seg_addr_q[ring] <= base_eff[ring];
      end
      beat_q <= '0;
      seg_store_q <= 1'b0;
    end else if (apply) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (single_move) begin
          ring_base_q[ring] <= ring_base_q[old_port_q];
          ring_last_q[ring] <= ring_last_q[old_port_q];
          origin_q[ring] <= origin_q[old_port_q];
          seg_index_q[ring] <= seg_index_q[old_port_q];
          seg_addr_q[ring] <= seg_addr_q[old_port_q];
        end else if (!keep[ring] && next_rings[ring]) begin
          // a removed ring keeps its origin and geometry while its context retires, for its loss
          ring_base_q[ring] <= next_base[ring];
          ring_last_q[ring] <= next_size[ring] - 1'b1;
          origin_q[ring] <= accepted_seq_o;
          seg_index_q[ring] <= '0;
          seg_addr_q[ring] <= next_base[ring];
        end
      end
    end else if (accept) begin
      beat_q <= beat_q + 1'b1;
      seg_store_q <= store;
      if (first) begin
        seg_force_q <= force_q;
      end
      if (beat_q == SegLastBeat) begin
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          if (seg_index_q[ring] == ring_last_q[ring]) begin
            seg_index_q[ring] <= '0;
            seg_addr_q[ring]  <= ring_base_q[ring];
          end else begin
            seg_index_q[ring] <= seg_index_q[ring] + 1'b1;
            seg_addr_q[ring]  <= seg_addr_q[ring] + 1'b1;
          end
        end
      end
    end
  end

  // sequence numbers, post-trigger count, discard count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_seq_o <= '0;
      post_left_q <= '0;
      stat_discard_o <= '0;
    end else begin
      if (accept) begin
        accepted_seq_o <= accepted_seq_o + 1'b1;
      end
      if (mark_hit) begin
        post_left_q <= post_count_q;
      end else if (accept && (state_q == StTriggered)) begin
        post_left_q <= post_left_q - 1'b1;
      end
      if (take && !running) begin
        stat_discard_o <= stat_discard_o + 1'b1;
      end
    end
  end

  // last acknowledged address of every lost ring
  logic fail_pending;
  logic fail_write;
  logic [MemPortBits-1:0] fail_ring;
  logic [LocalAddrBits-1:0] fail_addr;
  logic done_wait_q;

  crn_acq_in_lost #(
      .Cfg(Cfg)
  ) u_lost (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .arm_i        (arm_take),
      .running_i    (!idle_or_stopped),
      .single_i     (!ring_set_q),
      .single_ring_i(old_port_q),
      .issued_seq_i (issued_seq_i),
      .ring_lost_i  (ring_lost_i),
      .ring_ack_i   (ring_ack_i),
      .ring_issued_i(ring_issued_i),
      .origin_i     (origin_q),
      .ring_base_i  (ring_base_q),
      .ring_last_i  (ring_last_q),
      .pending_o    (fail_pending),
      .write_o      (fail_write),
      .write_ring_o (fail_ring),
      .write_addr_o (fail_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q <= 1'b0;
    end else if (arm_take) begin
      done_wait_q <= 1'b0;
    end else begin
      done_wait_q <= (stop_final || done_wait_q) && fail_pending;
    end
  end

  // trigger record
  logic [DropStepBits-1:0] drop_step;
  logic [Rings-1:0] beat_rings;

  assign drop_step = mid_drop ? DropStepBits'(beat_q) + 1'b1 : DropStepBits'(drop);
  assign beat_rings = first ? force_q : seg_force_q;

  // statistics: a segment counts once, when its first beat or the cut drops it
  assign stat_seg_drop_o = (drop && first) || mid_drop;
  assign stat_gap_o = (mid_drop && !to_gap_merge_i) || new_gap;
  assign stat_gap_beats_o = GapBeatBits'(drop_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_rec_o <= '0;
    end else if (arm_take) begin
      trig_rec_o <= '0;
    end else begin
      if (mark_hit) begin
        trig_rec_o.marked <= 1'b1;
        trig_rec_o.timestamp <= trig_ts_q[bulk_trig_id_i];
        trig_rec_o.trig_rings <= beat_rings;
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          trig_rec_o.trig_addr[ring] <= beat_rings[ring] ? beat_addr[ring] : '0;
        end
      end
      if (accept) begin
        trig_rec_o.last_rings <= beat_rings;
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          if (live_q[ring] && beat_rings[ring]) begin
            trig_rec_o.last_addr[ring] <= beat_addr[ring];
          end
        end
      end
      trig_rec_o.lost <= trig_rec_o.lost | ring_lost_i;
      if ((mid_drop && !to_gap_merge_i) || new_gap) begin
        trig_rec_o.gap_count <= trig_rec_o.gap_count + 1'b1;
      end
      if (drop) begin
        trig_rec_o.drop_count <= trig_rec_o.drop_count + 32'(drop_step);
      end
      if (fail_write) begin
        trig_rec_o.last_addr[fail_ring] <= fail_addr;
      end
      if ((stop_final || done_wait_q) && !fail_pending) begin
        trig_rec_o.done <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q inside {StIdle, StArmed,
                                                                          StTriggered, StStopping,
                                                                          StStopped});
  no_beat_past_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !bar_any);
  segment_keeps_its_descriptor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running && seg_store_q && !at_boundary |-> tail_open_data_i);
  post_count_not_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && (state_q == StTriggered) |-> post_left_q != '0);
  ring_change_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply && running |-> at_boundary);
  old_port_of_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_q |-> old_port_q == last_ring(
      force_q
  ));
  no_ring_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enable_q |-> (force_q == '0) && (live_q == '0));
  running_only_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> enable_q);
  disable_stops_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply && running && !entry_next_i.enable |-> stop_enter && sel_auto);
  pushed_rings_in_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_o |-> (push_set_o & ~force_q) == '0);
  stop_done_has_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_done_i |-> stops_out_q != '0);
  stops_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&stops_out_q));
  barrier_fifo_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bar_count) <= BarrierDepth);
  barrier_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_push |-> bar_fifo_ready);
  register_slots_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reg_held_q) <= RegisterSlots);
  contain_slots_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(contain_held_q) <= ContainSlots);
  barrier_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      barrier_valid_o && !barrier_ready_i |=> barrier_valid_o && $stable(
      barrier_o
  ));
  controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {arm_i, stop_i, flush_i, stop_done_i, trig_sent_i, entry_pending_i}
  ));
`endif

endmodule
