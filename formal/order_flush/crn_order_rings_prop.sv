module crn_order_rings_prop #(
    parameter int unsigned BeatBits = 3,
    parameter bit Strengthen = 1'b1,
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
    input logic [              Rings-1:0]               lose_i,
    input logic [              Rings-1:0]               lose_fence_i,
    input logic [              Rings-1:0]               free_i,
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
    cfg.port_max_circuits = 1;
    return cfg;
  endfunction

  localparam crn_cfg_t Cfg = harness_cfg();
  localparam logic [BeatBits-1:0] LastSeq = '1;
  localparam int unsigned InFlight = 2;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);
  localparam int unsigned AgeBits = 3;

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

  // Rings. The ring of port r has one context on that port, in force from reset. It forms its own
  // bursts of the stream's beats, up to two in flight, and they are answered in order. A removed
  // ring forms no beat from its end on and still retires. A lost ring forms and is answered no
  // more. At most one ring is removed or lost, so the stream keeps running on the other.
  logic [Rings-1:0] valid_q;
  logic [Rings-1:0][BeatBits-1:0] ring_issued_q;
  logic [Rings-1:0] removed_q;
  logic [Rings-1:0][BeatBits-1:0] ring_end_q;
  logic [Rings-1:0] lost_q;
  logic [Rings-1:0] lost_fence_q;
  logic [AgeBits-1:0] lost_age_q;
  logic [Rings-1:0][InFlight-1:0][BeatBits-1:0] burst_first_q;
  logic [Rings-1:0][InFlight-1:0] burst_long_q;
  logic [Rings-1:0][1:0] burst_count_q;
  logic [Rings-1:0] form;
  logic [Rings-1:0] ack;
  logic [Rings-1:0][BeatBits:0] form_end;
  logic [Rings-1:0] writing;
  logic [Rings-1:0] counted;
  logic [Rings-1:0] remove;
  logic [Rings-1:0] lose;
  logic [Rings-1:0] free;
  logic any_change;
  logic loss_recent;
  logic [BeatBits-1:0] issued;

  // An arm waits three cycles after a loss is shown, which the unit then has merged.
  assign loss_recent = (lost_q != '0) && (lost_age_q < AgeBits'(3));
  assign arm = arm_i && quiet && !bar_valid_q && !loss_recent;
  assign push = bar_valid_q && barrier_ready;
  assign bar_load = bar_new_i && (!bar_valid_q || push) && !arm &&
      (bar_covered_i >= bar_floor_q) && (bar_covered_i <= accepted_q);
  assign any_change = (removed_q != '0) || (lost_q != '0);

  // The issued count is the floor over the rings that still write. A lost ring leaves it after
  // the first cycle in which the loss is shown, because the unit takes the mark in that cycle.
  always_comb begin
    issued = accepted_q;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      writing[ring] = valid_q[ring] && !lost_q[ring] &&
          (!removed_q[ring] || (ring_issued_q[ring] < ring_end_q[ring]));
      counted[ring] = valid_q[ring] && (!lost_q[ring] || (lost_age_q == '0)) &&
          (!removed_q[ring] || (ring_issued_q[ring] < ring_end_q[ring]));
      if (counted[ring] && (ring_issued_q[ring] < issued)) begin
        issued = ring_issued_q[ring];
      end
      form_end[ring] = {1'b0, ring_issued_q[ring]} + (BeatBits + 1)'(form_long_i[ring]) + 1'b1;
      form[ring] = form_i[ring] && writing[ring] && (burst_count_q[ring] != 2'(InFlight)) &&
          (form_end[ring] <= {1'b0, accepted_q}) &&
          (!removed_q[ring] || (form_end[ring] <= {1'b0, ring_end_q[ring]}));
      ack[ring] = ack_i[ring] && valid_q[ring] && !lost_q[ring] && (burst_count_q[ring] != '0);
      remove[ring] = remove_i[ring] && !any_change && valid_q[ring] && !form[ring] &&
          (remove_end_i[ring] >= ring_issued_q[ring]) && (remove_end_i[ring] <= accepted_q);
      lose[ring] = lose_i[ring] && valid_q[ring] && !lost_q[ring] &&
          (!any_change || removed_q[ring]);
      free[ring] = free_i[ring] && valid_q[ring] &&
          (lost_q[ring] ||
           (removed_q[ring] && !writing[ring] && (burst_count_q[ring] == '0)));
    end
    // one change in a cycle
    if (remove[0]) begin
      remove[1] = 1'b0;
    end
    if (lose[0] || remove[0]) begin
      lose[1] = 1'b0;
    end
    lose = lose & ~free;
    if (lose != '0) begin
      remove = '0;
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
        bar_q.flush <= bar_flush_i;
        bar_q.source <= (bar_source_i == BarContain) ? BarModule : crn_barrier_src_e'(bar_source_i);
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
      lost_q <= '0;
      lost_fence_q <= '0;
      lost_age_q <= '0;
      burst_first_q <= '0;
      burst_long_q <= '0;
      burst_count_q <= '0;
    end else begin
      if (lost_age_q != '1) begin
        lost_age_q <= lost_age_q + 1'b1;
      end
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (form[ring]) begin
          ring_issued_q[ring] <= form_end[ring][BeatBits-1:0];
        end
        if (remove[ring]) begin
          removed_q[ring]  <= 1'b1;
          ring_end_q[ring] <= remove_end_i[ring];
        end
        if (lose[ring]) begin
          lost_q[ring] <= 1'b1;
          lost_fence_q[ring] <= lose_fence_i[ring];
          lost_age_q <= '0;
        end
        if (free[ring]) begin
          valid_q[ring] <= 1'b0;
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

  // the unit's inputs: a lost ring shows the fence of its port or a response timeout of its
  // context for as long as the context is valid
  crn_circ_ctx_t [Rings-1:0][0:0] ctx;
  crn_ack_state_t [Rings-1:0][0:0] ack_state;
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
          (!removed_q[ring] || (ring_issued_q[ring] < ring_end_q[ring]));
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
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ctx[ring][0] = '0;
      ctx[ring][0].valid = valid_q[ring];
      ctx[ring][0].stream = '0;
      ack_state[ring][0] = '0;
      ack_state[ring][0].pending = (burst_count_q[ring] != '0);
      ack_state[ring][0].oldest = (burst_count_q[ring] != '0) ?
          SeqBits'(burst_first_q[ring][0]) : '0;
      ack_state[ring][0].error = ack[ring] && ack_error_i[ring];
      ack_state[ring][0].timeout = lost_q[ring] && !lost_fence_q[ring];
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

  // One beat is watched, its number chosen by the solver, and its burst on each ring is followed
  // to its acknowledge. The lowest first beat of an errored burst since the last arm is kept, and
  // the mark of a lost ring: its oldest burst not acknowledged, else its issue position when it
  // owes beats, as the unit's inputs show them in the first cycle of the loss. A lost ring with
  // neither marks nothing.
  logic [BeatBits-1:0] watched_beat;
  logic [Rings-1:0] beat_formed_q;
  logic [Rings-1:0] beat_acked_q;
  logic [Rings-1:0] beat_place_q;
  logic errored_q;
  logic [BeatBits-1:0] errored_first_q;
  logic lost_mark_q;
  logic [BeatBits-1:0] lost_first_q;
  logic lost_clean_q;
  logic [Rings-1:0] lost_shown;

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    watched_beat <= watched_beat;
  end
`endif

  assign lost_shown = lost_q & {Rings{lost_age_q == '0}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_formed_q <= '0;
      beat_acked_q  <= '0;
      beat_place_q  <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (beat_formed_q[ring] && !beat_acked_q[ring] && ack[ring] && !free[ring]) begin
          if (beat_place_q[ring]) begin
            beat_place_q[ring] <= 1'b0;
          end else begin
            beat_acked_q[ring] <= 1'b1;
          end
        end
        if (form[ring] && !beat_formed_q[ring] && ({1'b0, watched_beat} < form_end[ring])) begin
          beat_formed_q[ring] <= 1'b1;
          beat_place_q[ring]  <= (burst_count_q[ring] != '0) && !ack[ring];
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
      if (lost_shown[ring] && valid_q[ring] &&
          ((burst_count_q[ring] != '0) || ring_issue[0][ring].owes)) begin
        lost_mark_next  = 1'b1;
        lost_first_next = (burst_count_q[ring] != '0) ? burst_first_q[ring][0] : issue_pos[ring];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q <= '0;
      errored_first_q <= '0;
      lost_mark_q <= '0;
      lost_first_q <= '0;
      lost_clean_q <= '0;
    end else begin
      errored_q <= errored_next;
      errored_first_q <= errored_first_next;
      lost_mark_q <= lost_mark_next;
      lost_first_q <= lost_first_next;
      if (lost_shown != '0) begin
        lost_clean_q <= !lost_mark_next;
      end
    end
  end

  // One barrier is watched, chosen when it is handed over, with the number of barriers ahead of
  // it in the unit. The completion after those must be its own.
  logic done;
  logic [QueueCountBits-1:0] open_q;
  logic watched_q;
  logic [QueueCountBits-1:0] ahead_q;
  logic [BeatBits-1:0] watched_covered_q;
  logic watched_flush_q;
  logic watched_done;
  logic covered;
  logic [Rings-1:0] ring_writes_beat;
  logic [Rings-1:0] covered_acked;
  logic [Rings-1:0] covered_lost;
  logic expected_error;
  logic kind_matches;

  always_comb begin
    done = stop_done || flush_done;
    watched_done = done && watched_q && (ahead_q == '0);
    covered = (watched_beat < watched_covered_q);
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ring_writes_beat[ring] = !removed_q[ring] || (watched_beat < ring_end_q[ring]);
      covered_acked[ring] = !covered || !ring_writes_beat[ring] || beat_acked_q[ring] ||
          lost_q[ring];
      covered_lost[ring] = covered && ring_writes_beat[ring] && !beat_acked_q[ring] &&
          lost_q[ring] && lost_mark_q;
    end
    expected_error = (errored_q && (errored_first_q < watched_covered_q)) ||
        (lost_mark_q && (lost_first_q < watched_covered_q));
    kind_matches = (flush_done == watched_flush_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      watched_q <= '0;
      ahead_q <= '0;
      watched_covered_q <= '0;
      watched_flush_q <= '0;
    end else begin
      open_q <= open_q + QueueCountBits'(push) - QueueCountBits'(done);
      if (done && watched_q) begin
        if (ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end else begin
          watched_q <= 1'b0;
        end
      end
      if (push && watch_i && (!watched_q || watched_done)) begin
        watched_q <= 1'b1;
        ahead_q <= open_q - QueueCountBits'(done);
        watched_covered_q <= bar_q.covered[BeatBits-1:0];
        watched_flush_q <= bar_q.flush;
      end
    end
  end

  // Invariants that make the checks inductive. They relate the unit's queue, error and loss state
  // to the harness's own view and hold in every reachable state.
  localparam int unsigned Depth = 8;
  localparam int unsigned PtrBits = $clog2(Depth);

  logic env_ok;
  logic queue_ok;
  logic error_ok;
  logic loss_ok;
  logic [QueueCountBits-1:0] watched_place;
  logic dut_errored;
  logic [SeqBits-1:0] dut_errored_first;

  always_comb begin
    // harness
    env_ok = (bar_floor_q <= accepted_q) && (arm_seq_q <= bar_floor_q) &&
        (!bar_valid_q || (bar_q.covered == SeqBits'(bar_floor_q))) &&
        (!bar_valid_q || (bar_q.source != BarContain)) &&
        (!errored_q || (errored_first_q >= arm_seq_q)) &&
        ((lost_q == '0) || (lost_q == 2'b01) || (lost_q == 2'b10)) &&
        (removed_q != 2'b11) && ((lost_q & ~removed_q) == '0 || (removed_q == '0)) &&
        (!lost_mark_q || (lost_q != '0)) && (second_q || (lost_q == '0)) &&
        ((lost_q == '0) || (lost_age_q == '0) || (lost_age_q >= AgeBits'(4)) || lost_mark_q ||
         lost_clean_q) &&
        (!lost_clean_q || ((lost_q != '0) && !lost_mark_q && (lost_age_q != '0))) &&
        (!errored_q || (errored_first_q < ring_issued_q[0]) ||
         (errored_first_q < ring_issued_q[1]));
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      env_ok = env_ok && (ring_issued_q[ring] <= accepted_q) &&
          (!removed_q[ring] || ((ring_issued_q[ring] <= ring_end_q[ring]) &&
                                (ring_end_q[ring] <= accepted_q))) &&
          (valid_q[ring] || lost_q[ring] ||
           (removed_q[ring] && (ring_issued_q[ring] >= ring_end_q[ring]))) &&
          (valid_q[ring] || (burst_count_q[ring] == '0)) &&
          (!lost_q[ring] || valid_q[ring] || (lost_age_q != '0)) &&
          (burst_count_q[ring] <= 2'(InFlight)) &&
          (beat_formed_q[ring] == (watched_beat < ring_issued_q[ring])) &&
          (!beat_acked_q[ring] || beat_formed_q[ring]) &&
          (!beat_formed_q[ring] || beat_acked_q[ring] || valid_q[ring] || lost_q[ring]) &&
          (!lost_mark_q || !lost_q[ring] || removed_q[ring] ||
           (lost_first_q <= ring_issued_q[ring])) &&
          (!lost_mark_q || !lost_q[ring] || beat_acked_q[ring] ||
           (removed_q[ring] && (watched_beat >= ring_end_q[ring])) ||
           (lost_first_q <= watched_beat));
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
        (dut.waiting_q[0] <= dut.held_q[0]) && (32'(dut.held_q[0]) <= Depth) &&
        (dut.contain_q[0] == '0) && !dut.lost_q[0] &&
        (PtrBits'(dut.tail_q[0] - dut.eval_q[0]) == PtrBits'(dut.waiting_q[0])) &&
        (PtrBits'(dut.tail_q[0] - dut.send_q[0]) == PtrBits'(dut.held_q[0])) &&
        (dut.arm_seq_q[0] == SeqBits'(arm_seq_q));
    for (int unsigned d = 0; d < Depth; d++) begin
      if (d < 32'(dut.waiting_q[0])) begin
        queue_ok = queue_ok &&
            (dut.covered_q[0][PtrBits'(dut.eval_q[0] + d)] <= SeqBits'(bar_floor_q)) &&
            (dut.entry_q[0][PtrBits'(dut.eval_q[0] + d)].source != BarContain);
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

    // errors held in the unit, against the harness's lowest errored burst
    dut_errored = dut.write_error_valid_q[0];
    dut_errored_first = dut.write_error_seq_q[0];
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (dut.error_pending_q[0][ring] && (dut.error_seq_q[0][ring] >= dut.arm_seq_q[0]) &&
          (!dut_errored || (dut.error_seq_q[0][ring] < dut_errored_first))) begin
        dut_errored = 1'b1;
        dut_errored_first = dut.error_seq_q[0][ring];
      end
      if (dut.slot_valid_q[ring] && dut.slot_error_q[ring] &&
          (dut.slot_oldest_q[ring] >= dut.arm_seq_q[0]) &&
          (!dut_errored || (dut.slot_oldest_q[ring] < dut_errored_first))) begin
        dut_errored = 1'b1;
        dut_errored_first = dut.slot_oldest_q[ring];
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
        if (dut.slot_valid_q[ring] && dut.slot_error_q[ring]) begin
          error_ok = error_ok && (dut.error_seq_q[0][ring] < dut.slot_oldest_q[ring]);
        end
      end
      if (dut.slot_error_q[ring]) begin
        error_ok = error_ok &&
            ((burst_count_q[ring] == '0) ||
             (dut.slot_oldest_q[ring] < SeqBits'(burst_first_q[ring][0])));
      end
    end

    // the loss, merged three cycles after it is shown
    loss_ok = (dut.ring_set_q[0] || !second_q) && (dut.loss_stream_q == '0) &&
        (dut.lost_mark_q[0] == (lost_mark_q && (lost_age_q >= AgeBits'(3)))) &&
        (!dut.lost_mark_q[0] || (dut.lost_seq_q[0] == SeqBits'(lost_first_q)));
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      loss_ok = loss_ok &&
          (dut.loss_valid_q[ring] ==
           (lost_q[ring] && lost_mark_q && (lost_age_q == AgeBits'(2)))) &&
          (!dut.loss_valid_q[ring] || (dut.loss_seq_q[ring] == SeqBits'(lost_first_q)));
    end
  end

`ifdef FORMAL
  // The entry in force has a ring set from the first cycle, and a pending change keeps one.
  always_comb begin
    if (rst_ni && !second_q) begin
      assume (!entry_pending_i);
    end
  end

  // a completion names an open barrier, and the watched one completes in its turn, after every
  // covered write on every ring that is not lost, with an error for a covered write of a lost
  // ring and exactly the error of the rule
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
    end
  end

  // the invariants, which a bounded run leaves out to check the properties alone
  always_ff @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      assert (env_ok);
      assert (queue_ok);
      assert (error_ok);
      assert (loss_ok);
    end
  end
`else
  for (genvar ring = 0; ring < Rings; ring++) begin : gen_sva
    completes_after_ring_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) watched_done |-> covered_acked[ring]);
    lost_write_completes_with_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        watched_done && covered_lost[ring] |-> done_error);
  end

  rings_harness_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);
  rings_queue_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);
  rings_error_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_ok);
  rings_loss_inductive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loss_ok);
  rings_completes_open_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> open_q != '0);
  rings_completes_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_done |-> kind_matches);
  rings_error_by_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched_done |-> done_error == expected_error);
`endif

endmodule
