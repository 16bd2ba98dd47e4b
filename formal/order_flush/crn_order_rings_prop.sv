module crn_order_rings_prop #(
    parameter int unsigned BeatBits = 3,
    parameter bit Strengthen = 1'b1,
    parameter bit Changes = 1'b1,
    parameter int unsigned Contexts = 1,
    localparam int unsigned Rings = 2,
    localparam int unsigned SourceBits = 2
) (
    input logic clk_i,

    input logic                                         accept_i,
    input logic                                         bar_new_i,
    input logic                                         bar_flush_i,
    input logic [         SourceBits-1:0]               bar_source_i,
    input logic [crn_pkg::MsgTagBits-1:0]               bar_tag_i,
    input logic [           BeatBits-1:0]               bar_covered_i,
    input logic                                         arm_i,
    input logic [              Rings-1:0]               form_i,
    input logic [              Rings-1:0]               form_long_i,
    input logic [              Rings-1:0]               ack_i,
    input logic [              Rings-1:0]               ack_error_i,
    input logic [              Rings-1:0]               remove_i,
    input logic [              Rings-1:0][BeatBits-1:0] remove_end_i,
    input logic [              Rings-1:0]               add_i,
    input logic [              Rings-1:0][BeatBits-1:0] add_start_i,
    input logic [              Rings-1:0]               add_context_i,
    input logic [              Rings-1:0]               lose_i,
    input logic [              Rings-1:0]               lose_fence_i,
    input logic [              Rings-1:0]               free_i,
    input logic [              Rings-1:0]               up_i,
    input logic [              Rings-1:0]               leave_i,
    input logic [              Rings-1:0]               owes_pick_i,
    input logic [              Rings-1:0][BeatBits-1:0] issue_pick_i,
    input logic                                         msg_ready_i,
    input logic                                         msg_room_i,
    input logic                                         stream_fence_i,
    input logic                                         entry_pending_i,
    input logic                                         watch_i
);

  import crn_pkg::*;

  function automatic crn_cfg_t harness_cfg();
    crn_cfg_t cfg;
    cfg = CrnCfgReduced;
    cfg.acq_ports = 1;
    cfg.mem_ports = Rings;
    cfg.port_max_circuits = Contexts;
    return cfg;
  endfunction

  localparam crn_cfg_t Cfg = harness_cfg();
  localparam logic [BeatBits-1:0] LastSeq = '1;
  localparam int unsigned InFlight = 2;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);
  localparam int unsigned AgeBits = 3;
  localparam logic [AgeBits-1:0] AgeSettled = AgeBits'(4);

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;
  logic second_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // the unit's registered inputs follow from the second cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= 1'b1;
    end
  end

  // accepted beats of the stream, a few sequence bits that stop at the top
  logic [BeatBits-1:0] accepted_q;
  logic [BeatBits-1:0] arm_seq_q;
  logic arm;
  logic quiet;

  // barriers waiting in the port, placed in order of their covered counts
  logic bar_valid_q;
  crn_barrier_t bar_q;
  logic [BeatBits-1:0] bar_floor_q;
  logic barrier_ready;
  logic push;
  logic bar_load;
  crn_barrier_src_e bar_source;
  logic bar_contain;

  // Rings. Ring r holds the stream's one context on port r, context 0 from reset. It forms its
  // own bursts of the beats it writes, up to two in flight, answered in order. A ring is removed
  // at a hand-over beat and still retires the beats below it. A ring is added at a hand-over beat
  // h, in a context of the solver's choice on a port without a context of the stream, or onto the
  // context of its removed ring that still retires there (a takeover), which issues the removed
  // ring's last beats first and then the new ring's from h on. A lost ring forms and is answered
  // no more, its context is freed, and its port can be brought up and the ring added again. The
  // stream keeps a ring in force except when it loses the last one, which tears it down.
  //
  // Without Changes no ring is added or brought up, at most one ring is removed or lost, or a
  // removed ring is lost, a lost ring leaves the issued count after the first cycle of its loss,
  // an arm waits three cycles after a loss, and a containment barrier is handed over as a module
  // barrier.
  logic [Rings-1:0] valid_q;
  logic [Rings-1:0][BeatBits-1:0] ring_issued_q;
  logic [Rings-1:0] removed_q;
  logic [Rings-1:0][BeatBits-1:0] ring_end_q;
  logic [Rings-1:0] taken_q;
  logic [Rings-1:0][BeatBits-1:0] taken_start_q;
  logic [Rings-1:0][BeatBits-1:0] live_from_q;
  logic [Rings-1:0] context_q;
  logic [Rings-1:0] lost_q;
  logic [Rings-1:0] lost_fence_q;
  logic [Rings-1:0][AgeBits-1:0] lost_age_q;
  logic [Rings-1:0] lost_kept_q;
  logic [Rings-1:0][InFlight-1:0][BeatBits-1:0] burst_first_q;
  logic [Rings-1:0][InFlight-1:0] burst_long_q;
  logic [Rings-1:0][1:0] burst_count_q;
  logic [Rings-1:0] in_force;
  logic [Rings-1:0] writing;
  logic [Rings-1:0] counted;
  logic [Rings-1:0] jump;
  logic [Rings-1:0] drained;
  logic [Rings-1:0] form;
  logic [Rings-1:0] ack;
  logic [Rings-1:0][BeatBits:0] form_end;
  logic [Rings-1:0] remove;
  logic [Rings-1:0] add;
  logic [Rings-1:0] lose;
  logic [Rings-1:0] free;
  logic [Rings-1:0] up;
  logic [BeatBits-1:0] issued;
  logic any_change;
  logic loss_recent;

  always_comb begin
    any_change = (removed_q != '0) || (lost_q != '0);
    loss_recent = 1'b0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (lost_q[ring] && (lost_age_q[ring] < AgeBits'(3))) begin
        loss_recent = 1'b1;
      end
    end
  end

  assign arm = arm_i && quiet && !bar_valid_q && (Changes || !loss_recent);
  assign push = bar_valid_q && barrier_ready;
  assign bar_load = bar_new_i && (!bar_valid_q || push) && !arm &&
      (bar_covered_i >= bar_floor_q) && (bar_covered_i <= accepted_q);
  assign bar_source = (!Changes && (bar_source_i == BarContain)) ? BarModule :
      crn_barrier_src_e'(bar_source_i);
  assign bar_contain = (bar_source == BarContain);

  // The issued count is the floor over the rings that still write. A lost ring stays in it in
  // the first cycle in which the loss is shown, because the unit takes the mark in that cycle, and
  // leaves it in any later cycle, because the stream's floor can take several cycles to pass the
  // segments that only the lost ring owed. Its port is brought up only after that.
  always_comb begin
    issued = accepted_q;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      in_force[ring] = valid_q[ring] && !lost_q[ring] && (!removed_q[ring] || taken_q[ring]);
      writing[ring] = valid_q[ring] && !lost_q[ring] &&
          (!removed_q[ring] || (ring_issued_q[ring] < ring_end_q[ring]));
      counted[ring] = (lost_q[ring] ? lost_kept_q[ring] : valid_q[ring]) &&
          (!removed_q[ring] || taken_q[ring] || (ring_issued_q[ring] < ring_end_q[ring]));
      if (counted[ring] && (ring_issued_q[ring] < issued)) begin
        issued = ring_issued_q[ring];
      end
      drained[ring] = removed_q[ring] && (ring_issued_q[ring] == ring_end_q[ring]);
      form_end[ring] = {1'b0, ring_issued_q[ring]} + (BeatBits + 1)'(form_long_i[ring]) + 1'b1;
      form[ring] = form_i[ring] && writing[ring] && (burst_count_q[ring] != 2'(InFlight)) &&
          (form_end[ring] <= {1'b0, accepted_q}) &&
          (!removed_q[ring] || (form_end[ring] <= {1'b0, ring_end_q[ring]}));
      // the taken-over context goes on at the new ring's first beat once the old ones are formed
      jump[ring] = form[ring] && taken_q[ring] && (form_end[ring] == {1'b0, ring_end_q[ring]});
      ack[ring] = ack_i[ring] && valid_q[ring] && !lost_q[ring] && (burst_count_q[ring] != '0);
      lose[ring] = lose_i[ring] && valid_q[ring] && !lost_q[ring] &&
          (Changes || !any_change || removed_q[ring]);
      free[ring] = free_i[ring] && valid_q[ring] &&
          (lost_q[ring] ||
           (removed_q[ring] && !taken_q[ring] && !writing[ring] && (burst_count_q[ring] == '0)));
      up[ring] = up_i[ring] && Changes && lost_q[ring] && !valid_q[ring] && !lost_kept_q[ring] &&
          (lost_age_q[ring] >= AgeSettled);
    end
    lose = lose & ~free;
    if (!Changes && lose[0]) begin
      lose[1] = 1'b0;
    end

    // Hand-overs. An added ring starts at or above the issued count, every placed barrier and
    // the last beat that its port formed, and a removed ring ends where the other ring in force
    // writes every beat.
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      add[ring] = add_i[ring] && Changes && !lost_q[ring] &&
          (!valid_q[ring] ||
           (removed_q[ring] && !taken_q[ring] && !free[ring] && !lose[ring] && !form[ring])) &&
          (add_start_i[ring] >= issued) && (add_start_i[ring] >= bar_floor_q) &&
          (add_start_i[ring] <= accepted_q) && (add_start_i[ring] >= ring_issued_q[ring]) &&
          (!valid_q[ring] || (add_start_i[ring] >= ring_end_q[ring]));
    end
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      remove[ring] = remove_i[ring] && (Changes || !any_change) && valid_q[ring] &&
          !lost_q[ring] && !removed_q[ring] &&
          !form[ring] && !lose[ring] && !lose[1-ring] &&
          ((in_force[1-ring] && (live_from_q[1-ring] <= remove_end_i[ring])) ||
           (add[1-ring] && (add_start_i[1-ring] <= remove_end_i[ring]))) &&
          (remove_end_i[ring] >= ring_issued_q[ring]) && (remove_end_i[ring] <= accepted_q);
    end
    if (remove[0]) begin
      remove[1] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      arm_seq_q <= '0;
      bar_valid_q <= 1'b0;
      bar_q <= '0;
      bar_floor_q <= '0;
    end else begin
      if (accept_i && (accepted_q != LastSeq)) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (arm) begin
        arm_seq_q   <= accepted_q;
        bar_floor_q <= accepted_q;
      end
      if (bar_load) begin
        bar_valid_q <= 1'b1;
        bar_q.flush <= bar_flush_i && !bar_contain;
        bar_q.source <= bar_source;
        bar_q.tag <= bar_tag_i;
        bar_q.covered <= SeqBits'(bar_covered_i);
        bar_floor_q <= bar_covered_i;
      end else if (push) begin
        bar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '1;
      ring_issued_q <= '0;
      removed_q <= '0;
      ring_end_q <= '0;
      taken_q <= '0;
      taken_start_q <= '0;
      live_from_q <= '0;
      context_q <= '0;
      lost_q <= '0;
      lost_fence_q <= '0;
      lost_age_q <= '1;
      lost_kept_q <= '0;
      burst_first_q <= '0;
      burst_long_q <= '0;
      burst_count_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (lost_age_q[ring] != '1) begin
          lost_age_q[ring] <= lost_age_q[ring] + 1'b1;
        end
        if (form[ring]) begin
          ring_issued_q[ring] <= form_end[ring][BeatBits-1:0];
        end
        if (jump[ring]) begin
          ring_issued_q[ring] <= taken_start_q[ring];
          removed_q[ring] <= 1'b0;
          taken_q[ring] <= 1'b0;
        end
        if (remove[ring]) begin
          removed_q[ring]  <= 1'b1;
          ring_end_q[ring] <= remove_end_i[ring];
        end
        if (add[ring]) begin
          live_from_q[ring] <= add_start_i[ring];
        end
        if (add[ring] && valid_q[ring] && !drained[ring]) begin
          taken_q[ring] <= 1'b1;
          taken_start_q[ring] <= add_start_i[ring];
        end else if (add[ring]) begin
          if (!valid_q[ring]) begin
            context_q[ring] <= (Contexts > 1) && add_context_i[ring];
          end
          valid_q[ring] <= 1'b1;
          ring_issued_q[ring] <= add_start_i[ring];
          removed_q[ring] <= 1'b0;
          taken_q[ring] <= 1'b0;
        end
        if (lose[ring]) begin
          lost_kept_q[ring] <= 1'b1;
        end else if (leave_i[ring] || !Changes) begin
          lost_kept_q[ring] <= 1'b0;
        end
        if (lose[ring]) begin
          lost_q[ring] <= 1'b1;
          lost_fence_q[ring] <= lose_fence_i[ring];
          lost_age_q[ring] <= '0;
        end
        if (up[ring]) begin
          lost_q[ring] <= 1'b0;
        end
        if (free[ring]) begin
          valid_q[ring] <= 1'b0;
          taken_q[ring] <= 1'b0;
          burst_count_q[ring] <= '0;
        end else begin
          if (ack[ring]) begin
            burst_first_q[ring][0] <= burst_first_q[ring][1];
            burst_long_q[ring][0]  <= burst_long_q[ring][1];
          end
          if (form[ring]) begin
            burst_first_q[ring][burst_count_q[ring]-(ack[ring]?2'd1 : 2'd0)] <= ring_issued_q[ring];
            burst_long_q[ring][burst_count_q[ring]-(ack[ring]?2'd1 : 2'd0)] <= form_long_i[ring];
          end
          burst_count_q[ring] <= burst_count_q[ring] + 2'(form[ring]) - 2'(ack[ring]);
        end
      end
    end
  end

  // the unit's inputs: a lost ring shows the fence of its port until the port is brought up, or a
  // response timeout of its context for as long as the context is valid
  crn_circ_ctx_t [Rings-1:0][Contexts-1:0] ctx;
  crn_ack_state_t [Rings-1:0][Contexts-1:0] ack_state;
  logic [Rings-1:0] mem_fence;

  // Issue position of each ring, free within its bounds: at or above the issued count and the
  // ring's oldest outstanding burst, and at or below its own issued count while it owes beats, or
  // the accepted count when it owes none. A ring that owes none may still show that it does.
  logic [Rings-1:0] ring_owes;
  logic [Rings-1:0][BeatBits-1:0] issue_low;
  logic [Rings-1:0][BeatBits-1:0] issue_high;
  logic [Rings-1:0][BeatBits-1:0] issue_pos;
  crn_ring_issue_t [0:0][Rings-1:0] ring_issue;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ring_owes[ring] = valid_q[ring] &&
          (!removed_q[ring] || taken_q[ring] || (ring_issued_q[ring] < ring_end_q[ring]));
      issue_low[ring] = ((burst_count_q[ring] != '0) && (burst_first_q[ring][0] > issued)) ?
          burst_first_q[ring][0] : issued;
      issue_high[ring] = ring_owes[ring] ? ring_issued_q[ring] : accepted_q;
      issue_pos[ring] = (issue_pick_i[ring] < issue_high[ring]) ? issue_pick_i[ring] :
          issue_high[ring];
      if (issue_pos[ring] < issue_low[ring]) begin
        issue_pos[ring] = issue_low[ring];
      end
      ring_issue[0][ring].owes = ring_owes[ring] || owes_pick_i[ring];
      ring_issue[0][ring].seq = SeqBits'(issue_pos[ring]);
    end
  end

  always_comb begin
    ctx = '0;
    ack_state = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (c == 32'(context_q[ring])) begin
          ctx[ring][c].valid = valid_q[ring];
          ctx[ring][c].retiring = removed_q[ring] && !taken_q[ring];
          ack_state[ring][c].pending = (burst_count_q[ring] != '0);
          ack_state[ring][c].oldest = (burst_count_q[ring] != '0) ?
              SeqBits'(burst_first_q[ring][0]) : '0;
          ack_state[ring][c].error = ack[ring] && ack_error_i[ring];
          ack_state[ring][c].timeout = lost_q[ring] && !lost_fence_q[ring];
        end
      end
      mem_fence[ring] = lost_q[ring] && lost_fence_q[ring];
    end
  end

  logic stop_done;
  logic flush_done;
  logic done_error;

  crn_order #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .barrier_valid_i(bar_valid_q),
      .barrier_i      (bar_q),
      .barrier_ready_o(barrier_ready),
      .issued_seq_i   (SeqBits'(issued)),
      .ring_issue_i   (ring_issue),
      .ctx_i          (ctx),
      .ack_i          (ack_state),
      .arm_i          (arm),
      .accepted_seq_i (SeqBits'(accepted_q)),
      .ring_set_i     (1'b1),
      .entry_pending_i(entry_pending_i),
      .entry_apply_i  (1'b0),
      .stop_done_o    (stop_done),
      .flush_done_o   (flush_done),
      .done_error_o   (done_error),
      .msg_valid_o    (),
      .msg_o          (),
      .msg_ready_i    (msg_ready_i),
      .msg_room_i     (msg_room_i),
      .stream_fence_i (stream_fence_i),
      .mem_fence_i    (mem_fence),
      .quiet_o        (quiet)
  );

  // One beat is watched, its number chosen by the solver. For each ring the harness keeps whether
  // the ring's context writes it, and follows its burst to the acknowledge. A ring lost while it
  // owes the beat is kept until the next arm. The lowest first beat of an errored burst since the
  // last arm is kept, and the lowest mark of a lost ring: its oldest burst not acknowledged, else
  // its issue position when it owes beats, as the unit's inputs show them in the first cycle of
  // the loss. A lost ring with neither marks nothing.
  logic [BeatBits-1:0] watched_beat;
  logic [Rings-1:0] beat_writes_q;
  logic [Rings-1:0] beat_formed_q;
  logic [Rings-1:0] beat_acked_q;
  logic [Rings-1:0] beat_place_q;
  logic [Rings-1:0] beat_lost_q;
  logic [Rings-1:0] lost_since_arm_q;
  logic errored_q;
  logic [BeatBits-1:0] errored_first_q;
  logic lost_mark_q;
  logic [BeatBits-1:0] lost_first_q;
  logic [Rings-1:0][BeatBits-1:0] ring_mark_q;
  logic [Rings-1:0] lost_shown;
  logic [Rings-1:0] ring_marks;
  logic [Rings-1:0][BeatBits-1:0] ring_mark;

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    watched_beat <= watched_beat;
  end
`endif

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      lost_shown[ring] = lost_q[ring] && (lost_age_q[ring] == '0);
      ring_marks[ring] = (burst_count_q[ring] != '0) || ring_issue[0][ring].owes;
      ring_mark[ring]  = (burst_count_q[ring] != '0) ? burst_first_q[ring][0] : issue_pos[ring];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_writes_q <= '1;
      beat_formed_q <= '0;
      beat_acked_q  <= '0;
      beat_place_q  <= '0;
      beat_lost_q   <= '0;
      ring_mark_q   <= '0;
      lost_since_arm_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (lost_shown[ring]) begin
          ring_mark_q[ring] <= ring_mark[ring];
          lost_since_arm_q[ring] <= ring_marks[ring];
        end else if (arm || up[ring]) begin
          lost_since_arm_q[ring] <= 1'b0;
        end
        if (lost_shown[ring] && beat_writes_q[ring] && !beat_acked_q[ring]) begin
          beat_lost_q[ring] <= 1'b1;
        end else if (arm) begin
          beat_lost_q[ring] <= 1'b0;
        end
        if (free[ring]) begin
          beat_writes_q[ring] <= 1'b0;
          beat_formed_q[ring] <= 1'b0;
          beat_acked_q[ring]  <= 1'b0;
          beat_place_q[ring]  <= 1'b0;
        end else if (add[ring] && !valid_q[ring]) begin
          beat_writes_q[ring] <= (watched_beat >= add_start_i[ring]);
          beat_formed_q[ring] <= 1'b0;
          beat_acked_q[ring]  <= 1'b0;
          beat_place_q[ring]  <= 1'b0;
        end else begin
          if (add[ring] && (watched_beat >= add_start_i[ring])) begin
            beat_writes_q[ring] <= 1'b1;
          end
          if (remove[ring] && (watched_beat >= remove_end_i[ring])) begin
            beat_writes_q[ring] <= 1'b0;
          end
          if (beat_formed_q[ring] && !beat_acked_q[ring] && ack[ring]) begin
            if (beat_place_q[ring]) begin
              beat_place_q[ring] <= 1'b0;
            end else begin
              beat_acked_q[ring] <= 1'b1;
            end
          end
          if (form[ring] && beat_writes_q[ring] && !beat_formed_q[ring] &&
              ({1'b0, watched_beat} < form_end[ring])) begin
            beat_formed_q[ring] <= 1'b1;
            beat_place_q[ring]  <= (burst_count_q[ring] != '0) && !ack[ring];
          end
        end
      end
    end
  end

  logic [Rings-1:0] ack_marks;
  logic errored_next;
  logic [BeatBits-1:0] errored_first_next;
  logic lost_mark_next;
  logic [BeatBits-1:0] lost_first_next;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ack_marks[ring] = ack[ring] && ack_error_i[ring] && !arm &&
          (burst_first_q[ring][0] >= arm_seq_q);
    end
    errored_next = errored_q && !arm;
    errored_first_next = errored_first_q;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (ack_marks[ring] && (!errored_next || (burst_first_q[ring][0] < errored_first_next))) begin
        errored_next = 1'b1;
        errored_first_next = burst_first_q[ring][0];
      end
    end
    lost_mark_next  = lost_mark_q && !arm;
    lost_first_next = lost_first_q;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (lost_shown[ring] && ring_marks[ring] &&
          (!lost_mark_next || (ring_mark[ring] < lost_first_next))) begin
        lost_mark_next  = 1'b1;
        lost_first_next = ring_mark[ring];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q <= '0;
      errored_first_q <= '0;
      lost_mark_q <= '0;
      lost_first_q <= '0;
    end else begin
      errored_q <= errored_next;
      errored_first_q <= errored_first_next;
      lost_mark_q <= lost_mark_next;
      lost_first_q <= lost_first_next;
    end
  end

  // One barrier is watched, chosen when it is handed over, with the number of barriers ahead of
  // it in the unit. The completion after those must be its own. A containment barrier handed over
  // behind it, or the watched barrier being one, fails it at once, counted from the cycle after
  // the hand-over as the unit counts it.
  logic done;
  logic [QueueCountBits-1:0] open_q;
  logic watched_q;
  logic [QueueCountBits-1:0] ahead_q;
  logic [BeatBits-1:0] watched_covered_q;
  logic watched_flush_q;
  logic [1:0] watched_contained_q;
  logic watched_done;
  logic watched_new;
  logic contain_push;
  logic covered;
  logic [Rings-1:0] covered_acked;
  logic [Rings-1:0] covered_lost;
  logic expected_error;
  logic kind_matches;

  always_comb begin
    done = stop_done || flush_done;
    watched_done = done && watched_q && (ahead_q == '0);
    watched_new = push && watch_i && (!watched_q || watched_done);
    contain_push = push && (bar_q.source == BarContain);
    covered = (watched_beat < watched_covered_q);
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      covered_acked[ring] = !covered || !beat_writes_q[ring] || beat_acked_q[ring] ||
          lost_q[ring] || watched_contained_q[1];
      covered_lost[ring] = covered && beat_lost_q[ring];
    end
    expected_error = (errored_q && (errored_first_q < watched_covered_q)) ||
        (lost_mark_q && (lost_first_q < watched_covered_q)) || watched_contained_q[1];
    kind_matches = (flush_done == watched_flush_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      watched_q <= '0;
      ahead_q <= '0;
      watched_covered_q <= '0;
      watched_flush_q <= '0;
      watched_contained_q <= '0;
    end else begin
      open_q <= open_q + QueueCountBits'(push) - QueueCountBits'(done);
      watched_contained_q[1] <= watched_contained_q[0];
      if (done && watched_q) begin
        if (ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end else begin
          watched_q <= 1'b0;
        end
      end
      if (contain_push && watched_q && !watched_done) begin
        watched_contained_q[0] <= 1'b1;
      end
      if (watched_new) begin
        watched_q <= 1'b1;
        ahead_q <= open_q - QueueCountBits'(done);
        watched_covered_q <= bar_q.covered[BeatBits-1:0];
        watched_flush_q <= bar_q.flush;
        watched_contained_q <= {1'b0, contain_push};
      end
    end
  end

  // Barriers owed at once: from the second cycle after a containment barrier is handed over,
  // every barrier up to it completes in turn, one a cycle, with an error.
  logic contain_load_q;
  logic [QueueCountBits-1:0] contain_load_count_q;
  logic [QueueCountBits-1:0] due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_load_q <= 1'b0;
      contain_load_count_q <= '0;
      due_q <= '0;
    end else begin
      contain_load_q <= contain_push;
      if (contain_push) begin
        contain_load_count_q <= open_q + 1'b1 - QueueCountBits'(done);
      end
      if (contain_load_q) begin
        due_q <= contain_load_count_q - QueueCountBits'(done);
      end else if (due_q != '0) begin
        due_q <= due_q - QueueCountBits'(done);
      end
    end
  end

  // Invariants that make the checks inductive. They relate the unit's queue, error and loss state
  // to the harness's own view and hold in every reachable state.
  localparam int unsigned Depth = 8;
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned Slots = Rings * Contexts;

  // the unit merges one loss a cycle, the lower port first, and a loss that marks nothing is not
  // merged
  logic [Rings-1:0] merge_now;
  logic [Rings-1:0] merge_wait;
  logic [Rings-1:0] merge_held;
  logic [Rings-1:0] loss_live_q;
  logic merged_mark_q;
  logic [BeatBits-1:0] merged_first_q;

  always_comb begin
    merge_held[0] = loss_live_q[0] && (lost_age_q[0] == AgeBits'(2));
    merge_held[1] = loss_live_q[1] && ((lost_age_q[1] == AgeBits'(2)) ||
                                       ((lost_age_q[1] == AgeBits'(3)) &&
                                        (lost_age_q[0] == AgeBits'(3)) && loss_live_q[0]));
    merge_now[0] = merge_held[0];
    merge_now[1] = merge_held[1] && !merge_held[0];
    merge_wait[0] = merge_held[0] || (loss_live_q[0] && (lost_age_q[0] == AgeBits'(1)));
    merge_wait[1] = merge_held[1] || (loss_live_q[1] && (lost_age_q[1] == AgeBits'(1)));
  end

  // an arm drops every loss shown before it, waiting or merged in its cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_live_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (lost_shown[ring]) begin
          loss_live_q[ring] <= ring_marks[ring];
        end else if (arm) begin
          loss_live_q[ring] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_mark_q  <= 1'b0;
      merged_first_q <= '0;
    end else begin
      if (arm) begin
        merged_mark_q <= 1'b0;
      end else if (merge_now[0] && (!merged_mark_q || (ring_mark_q[0] < merged_first_q))) begin
        merged_mark_q  <= 1'b1;
        merged_first_q <= ring_mark_q[0];
      end else if (merge_now[1] && (!merged_mark_q || (ring_mark_q[1] < merged_first_q))) begin
        merged_mark_q  <= 1'b1;
        merged_first_q <= ring_mark_q[1];
      end
    end
  end

  logic env_ok;
  logic queue_ok;
  logic error_ok;
  logic loss_ok;
  logic contain_ok;
  logic [QueueCountBits-1:0] watched_place;
  logic dut_errored;
  logic [SeqBits-1:0] dut_errored_first;
  logic shown_mark;
  logic [BeatBits-1:0] shown_first;
  logic [QueueCountBits-1:0] contain_count;
  logic contain_behind;

  always_comb begin
    // harness
    env_ok = (bar_floor_q <= accepted_q) && (arm_seq_q <= bar_floor_q) &&
        (!bar_valid_q || (bar_q.covered == SeqBits'(bar_floor_q))) &&
        (!bar_valid_q || (bar_q.source != BarContain) || !bar_q.flush) &&
        (!errored_q || (errored_first_q >= arm_seq_q)) &&
        (!errored_q || (errored_first_q < accepted_q)) &&
        (second_q || (lost_q == '0)) && ((Contexts > 1) || (context_q == '0));
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      env_ok = env_ok && (ring_issued_q[ring] <= accepted_q) &&
          (!removed_q[ring] || ((ring_issued_q[ring] <= ring_end_q[ring]) &&
                                (ring_end_q[ring] <= accepted_q))) &&
          (!taken_q[ring] || (valid_q[ring] && removed_q[ring] &&
                              (ring_end_q[ring] <= taken_start_q[ring]) &&
                              (taken_start_q[ring] <= accepted_q))) &&
          (valid_q[ring] || ((burst_count_q[ring] == '0) && !beat_writes_q[ring])) &&
          (!lost_q[ring] || valid_q[ring] || (lost_age_q[ring] != '0)) &&
          (valid_q[ring] || lost_q[ring] || (lost_age_q[ring] >= AgeSettled)) &&
          (lost_q[ring] || (lost_age_q[ring] >= AgeSettled)) &&
          ((lost_age_q[ring] == '0) || (lost_age_q[ring] >= AgeSettled) || lost_mark_q ||
           !loss_live_q[ring]) &&
          (burst_count_q[ring] <= 2'(InFlight)) &&
          (beat_formed_q[ring] == (beat_writes_q[ring] && (watched_beat < ring_issued_q[ring]))) &&
          (!beat_acked_q[ring] || beat_formed_q[ring]) &&
          (!beat_formed_q[ring] || beat_acked_q[ring] || valid_q[ring]) &&
          (!beat_lost_q[ring] || (lost_mark_q && (lost_first_q <= watched_beat))) &&
          (!lost_since_arm_q[ring] || (lost_mark_q && lost_q[ring])) &&
          (!lost_q[ring] || (lost_age_q[ring] == '0) || (lost_age_q[ring] >= AgeSettled) ||
           lost_since_arm_q[ring] || !loss_live_q[ring]) &&
          (!lost_since_arm_q[ring] || !valid_q[ring] || (removed_q[ring] && !taken_q[ring]) ||
           (lost_first_q <= ring_issued_q[ring])) &&
          (!lost_since_arm_q[ring] || !beat_writes_q[ring] || beat_acked_q[ring] ||
           beat_lost_q[ring]);
      // what the context writes of the watched beat
      if (valid_q[ring] && removed_q[ring] && !taken_q[ring]) begin
        env_ok = env_ok && (!beat_writes_q[ring] || (watched_beat < ring_end_q[ring]));
      end
      if (valid_q[ring] && removed_q[ring] && taken_q[ring]) begin
        env_ok = env_ok && (!beat_writes_q[ring] || (watched_beat < ring_end_q[ring]) ||
                            (watched_beat >= taken_start_q[ring])) &&
            (beat_writes_q[ring] || (watched_beat < taken_start_q[ring]));
      end
      if (beat_formed_q[ring] && !beat_acked_q[ring] && valid_q[ring]) begin
        env_ok = env_ok && (burst_count_q[ring] > 2'(beat_place_q[ring])) &&
            (burst_first_q[ring][beat_place_q[ring]] <= watched_beat) &&
            ({1'b0, watched_beat} <= {1'b0, burst_first_q[ring][beat_place_q[ring]]} +
                 (BeatBits + 1)'(burst_long_q[ring][beat_place_q[ring]]));
      end
      if (burst_count_q[ring] != '0) begin
        env_ok = env_ok &&
            ({1'b0, burst_first_q[ring][0]} + (BeatBits + 1)'(burst_long_q[ring][0]) <
             {1'b0, ring_issued_q[ring]});
      end
      if (burst_count_q[ring] == 2'd2) begin
        env_ok = env_ok &&
            ({1'b0, burst_first_q[ring][0]} + (BeatBits + 1)'(burst_long_q[ring][0]) <
             {1'b0, burst_first_q[ring][1]}) &&
            ({1'b0, burst_first_q[ring][1]} + (BeatBits + 1)'(burst_long_q[ring][1]) <
             {1'b0, ring_issued_q[ring]});
      end
    end

    // queue of the unit
    watched_place = ahead_q - QueueCountBits'(done);
    queue_ok = (QueueCountBits'(dut.waiting_q[0]) + QueueCountBits'(done) == open_q) &&
        (dut.waiting_q[0] <= dut.held_q[0]) && (32'(dut.held_q[0]) <= Depth) && !dut.lost_q[0] &&
        (PtrBits'(dut.tail_q[0] - dut.eval_q[0]) == PtrBits'(dut.waiting_q[0])) &&
        (PtrBits'(dut.tail_q[0] - dut.send_q[0]) == PtrBits'(dut.held_q[0])) &&
        (dut.arm_seq_q[0] == SeqBits'(arm_seq_q));
    contain_count = '0;
    contain_behind = 1'b0;
    for (int unsigned d = 0; d < Depth; d++) begin
      if (d < 32'(dut.waiting_q[0])) begin
        queue_ok = queue_ok &&
            (dut.covered_q[0][PtrBits'(dut.eval_q[0] + d)] <= SeqBits'(bar_floor_q));
        if (dut.entry_q[0][PtrBits'(dut.eval_q[0] + d)].source == BarContain) begin
          contain_count = contain_count + 1'b1;
          queue_ok = queue_ok && !dut.entry_q[0][PtrBits'(dut.eval_q[0] + d)].flush;
          if (d >= 32'(watched_place)) begin
            contain_behind = 1'b1;
          end
        end
        if (d + 1 < 32'(dut.waiting_q[0])) begin
          queue_ok = queue_ok && (dut.covered_q[0][PtrBits'(dut.eval_q[0] + d)] <=
                                  dut.covered_q[0][PtrBits'(dut.eval_q[0] + d + 1)]);
        end
      end
    end
    if (watched_q && !watched_done) begin
      queue_ok = queue_ok && (watched_place < QueueCountBits'(dut.waiting_q[0])) &&
          (dut.covered_q[0][PtrBits'(dut.eval_q[0] + watched_place)] ==
           SeqBits'(watched_covered_q)) &&
          (dut.entry_q[0][PtrBits'(dut.eval_q[0] + watched_place)].flush == watched_flush_q);
    end

    // containment barriers
    contain_ok = (QueueCountBits'(dut.contain_q[0]) == contain_count) &&
        (!watched_contained_q[1] || watched_contained_q[0]) &&
        (!watched_q || watched_done || (watched_contained_q[0] == contain_behind)) &&
        (!contain_load_q || (contain_load_count_q == open_q)) &&
        (due_q <= open_q);
    if (contain_load_q && (contain_load_count_q > QueueCountBits'(done))) begin
      contain_ok = contain_ok && (dut.entry_q[0][PtrBits'(dut.eval_q[0] + contain_load_count_q -
                                                         QueueCountBits'(done) - 1'b1)].source ==
                                  BarContain);
    end
    if (due_q > QueueCountBits'(done)) begin
      contain_ok = contain_ok && (dut.entry_q[0][PtrBits'(dut.eval_q[0] + due_q -
                                                         QueueCountBits'(done) - 1'b1)].source ==
                                  BarContain);
    end

    // errors held in the unit, against the harness's lowest errored burst
    dut_errored = dut.write_error_valid_q[0];
    dut_errored_first = dut.write_error_seq_q[0];
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (dut.error_pending_q[0][ring] && (dut.error_seq_q[0][ring] >= dut.arm_seq_q[0]) &&
          (!dut_errored || (dut.error_seq_q[0][ring] < dut_errored_first))) begin
        dut_errored = 1'b1;
        dut_errored_first = dut.error_seq_q[0][ring];
      end
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (dut.slot_valid_q[slot] && dut.slot_error_q[slot] &&
          (dut.slot_oldest_q[slot] >= dut.arm_seq_q[0]) &&
          (!dut_errored || (dut.slot_oldest_q[slot] < dut_errored_first))) begin
        dut_errored = 1'b1;
        dut_errored_first = dut.slot_oldest_q[slot];
      end
    end
    error_ok = (dut_errored == errored_q) &&
        (!errored_q || (dut_errored_first == SeqBits'(errored_first_q))) &&
        (!dut.write_error_valid_q[0] || (dut.write_error_seq_q[0] >= dut.arm_seq_q[0]));
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (dut.error_pending_q[0][ring]) begin
        error_ok = error_ok && (dut.error_seq_q[0][ring] < SeqBits'(ring_issued_q[ring]));
        if (burst_count_q[ring] != '0) begin
          error_ok = error_ok && (dut.error_seq_q[0][ring] < SeqBits'(burst_first_q[ring][0]));
        end
        for (int unsigned c = 0; c < Contexts; c++) begin
          if (dut.slot_valid_q[ring*Contexts+c] && dut.slot_error_q[ring*Contexts+c]) begin
            error_ok = error_ok &&
                (dut.error_seq_q[0][ring] < dut.slot_oldest_q[ring*Contexts+c]);
          end
        end
      end
      for (int unsigned c = 0; c < Contexts; c++) begin
        if (dut.slot_error_q[ring*Contexts+c]) begin
          error_ok = error_ok && (c == 32'(context_q[ring])) &&
              (dut.slot_oldest_q[ring*Contexts+c] < SeqBits'(ring_issued_q[ring])) &&
              ((burst_count_q[ring] == '0) ||
               (dut.slot_oldest_q[ring*Contexts+c] < SeqBits'(burst_first_q[ring][0])));
        end
      end
    end

    // losses, merged by the unit two or three cycles after they are shown
    shown_mark  = merged_mark_q;
    shown_first = merged_first_q;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (merge_wait[ring] && (!shown_mark || (ring_mark_q[ring] < shown_first))) begin
        shown_mark  = 1'b1;
        shown_first = ring_mark_q[ring];
      end
    end
    loss_ok = (dut.ring_set_q[0] || !second_q) && (dut.loss_stream_q == '0) &&
        (dut.lost_mark_q[0] == merged_mark_q) &&
        (!merged_mark_q || (dut.lost_seq_q[0] == SeqBits'(merged_first_q))) &&
        (lost_mark_q == shown_mark) && (!lost_mark_q || (lost_first_q == shown_first));
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        loss_ok = loss_ok && (dut.loss_valid_q[ring*Contexts+c] ==
                              (merge_held[ring] && (c == 32'(context_q[ring])))) &&
            (!dut.loss_valid_q[ring*Contexts+c] ||
             (dut.loss_seq_q[ring*Contexts+c] == SeqBits'(ring_mark_q[ring])));
      end
    end
  end

  // Cases that the checks must reach: a watched beat written by the new ring of a taken-over
  // context, the containment stop of a stream whose rings are both lost, and a watched beat
  // written by a ring added again after its loss.
  logic [Rings-1:0] beat_taken_q;
  logic [Rings-1:0] readded_q;
  logic both_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_taken_q <= '0;
      readded_q <= '0;
      both_lost_q <= 1'b0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (free[ring]) begin
          beat_taken_q[ring] <= 1'b0;
        end else if (add[ring] && valid_q[ring] && !drained[ring] &&
                     (watched_beat >= add_start_i[ring])) begin
          beat_taken_q[ring] <= 1'b1;
        end
        if (up[ring]) begin
          readded_q[ring] <= 1'b1;
        end
      end
      if (lost_q == '1) begin
        both_lost_q <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        cover (watched_done && covered && beat_taken_q[ring] && beat_acked_q[ring] &&
               !done_error);
        cover (watched_done && covered && readded_q[ring] && valid_q[ring] &&
               beat_writes_q[ring] && beat_acked_q[ring]);
      end
      cover (watched_done && done_error && watched_contained_q[1] && both_lost_q);
    end
  end

  // The entry in force has a ring set from the first cycle, and a pending change keeps one.
  always_comb begin
    if (rst_ni && !second_q) begin
      assume (!entry_pending_i);
    end
  end

  // a completion names an open barrier, and the watched one completes in its turn, after every
  // covered write on every ring that is not lost unless a containment barrier fails it, with an
  // error for a covered write of a lost ring and exactly the error of the rule, and a containment
  // barrier fails every barrier up to it at once
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!done || (open_q != '0));
      if (watched_done) begin
        assert (kind_matches);
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          assert (covered_acked[ring]);
          assert (!covered_lost[ring] || done_error);
        end
        assert (done_error == expected_error);
      end
      if (due_q != '0) begin
        assert (done && done_error);
      end
    end
  end

  // the invariants, which a bounded run leaves out to check the properties alone
  always_ff @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      assert (env_ok);
      assert (queue_ok);
      assert (contain_ok);
      assert (error_ok);
      assert (loss_ok);
    end
  end
`else
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_sva
    rings_complete_after_ring_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) watched_done |-> covered_acked[ring]);
    rings_lost_write_completes_with_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        watched_done && covered_lost[ring] |-> done_error);
  end

  rings_harness_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);
  rings_queue_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);
  rings_contain_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contain_ok);
  rings_error_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_ok);
  rings_loss_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loss_ok);
  rings_complete_open_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> open_q != '0);
  rings_complete_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_done |-> kind_matches);
  rings_error_by_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched_done |-> done_error == expected_error);
  contained_barriers_fail_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_q != '0 |-> done && done_error);
`endif

endmodule
