module crn_order_flush_prop #(
    parameter int unsigned Streams = 1,
    parameter int unsigned Ports = 2,
    parameter int unsigned BeatBits = 3,
    localparam int unsigned Slots = Ports,
    localparam int unsigned SlotIdxBits = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned SourceBits = 2
) (
    input logic clk_i,

    input logic [Streams-1:0]                          accept_i,
    input logic [Streams-1:0]                          bar_new_i,
    input logic [Streams-1:0]                          bar_flush_i,
    input logic [Streams-1:0][         SourceBits-1:0] bar_source_i,
    input logic [Streams-1:0][crn_pkg::MsgTagBits-1:0] bar_tag_i,
    input logic [Streams-1:0][           BeatBits-1:0] bar_covered_i,
    input logic [Streams-1:0]                          arm_i,
    input logic [  Slots-1:0]                          slot_set_i,
    input logic [  Slots-1:0]                          slot_valid_i,
    input logic [  Slots-1:0]                          slot_stream_i,
    input logic [  Slots-1:0]                          form_i,
    input logic [  Slots-1:0]                          form_long_i,
    input logic [  Slots-1:0]                          ack_i,
    input logic [  Slots-1:0]                          ack_error_i,
    input logic                                        msg_ready_i,
    input logic [Streams-1:0]                          msg_room_i,
    input logic [Streams-1:0]                          stream_fence_i,
    input logic [Streams-1:0]                          watch_i,
    input logic [Streams-1:0][  Ports-1:0]             owes_pick_i,
    input logic [Streams-1:0][  Ports-1:0][BeatBits-1:0] issue_pick_i
);

  import crn_pkg::*;

  function automatic crn_cfg_t harness_cfg();
    crn_cfg_t cfg;
    cfg = CrnCfgReduced;
    cfg.acq_ports = Streams;
    cfg.mem_ports = Ports;
    cfg.port_max_circuits = 1;
    return cfg;
  endfunction

  localparam crn_cfg_t Cfg = harness_cfg();
  localparam logic [BeatBits-1:0] LastSeq = '1;
  localparam int unsigned InFlight = 2;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);

  // reset in the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // accepted beats of each stream, a few sequence bits that stop at the top
  logic [Streams-1:0][BeatBits-1:0] accepted_q;
  logic [Streams-1:0][BeatBits-1:0] issued_q;
  logic [Streams-1:0][BeatBits-1:0] arm_seq_q;
  logic [Streams-1:0] arm;
  logic [Streams-1:0] quiet;

  // barriers waiting in the port, placed in order of their covered counts
  logic [Streams-1:0] bar_valid_q;
  crn_barrier_t [Streams-1:0] bar_q;
  logic [Streams-1:0][BeatBits-1:0] bar_floor_q;
  logic [Streams-1:0] barrier_ready;
  logic [Streams-1:0] push;
  logic [Streams-1:0] bar_load;

  for (genvar s = 0; s < Streams; s++) begin : gen_stream_env
    assign arm[s] = arm_i[s] && quiet[s] && !bar_valid_q[s];
    assign push[s] = bar_valid_q[s] && barrier_ready[s];
    assign bar_load[s] = bar_new_i[s] && (!bar_valid_q[s] || push[s]) && !arm[s] &&
        (bar_covered_i[s] >= bar_floor_q[s]) && (bar_covered_i[s] <= accepted_q[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        accepted_q[s] <= '0;
        arm_seq_q[s] <= '0;
        bar_valid_q[s] <= 1'b0;
        bar_q[s] <= '0;
        bar_floor_q[s] <= '0;
      end else begin
        if (accept_i[s] && (accepted_q[s] != LastSeq)) begin
          accepted_q[s] <= accepted_q[s] + 1'b1;
        end
        if (arm[s]) begin
          arm_seq_q[s]   <= accepted_q[s];
          bar_floor_q[s] <= accepted_q[s];
        end
        if (bar_load[s]) begin
          bar_valid_q[s] <= 1'b1;
          bar_q[s].flush <= bar_flush_i[s];
          bar_q[s].source <= (bar_source_i[s] == BarContain) ? BarModule :
              crn_barrier_src_e'(bar_source_i[s]);
          bar_q[s].tag <= bar_tag_i[s];
          bar_q[s].covered <= SeqBits'(bar_covered_i[s]);
          bar_floor_q[s] <= bar_covered_i[s];
        end else if (push[s]) begin
          bar_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  // Memory contexts. Each slot holds the bursts of one stream in issue order and answers them in
  // that order. A slot changes its stream, in any cycle, only while it holds no burst.
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0] slot_stream_q;
  logic [Slots-1:0][InFlight-1:0][BeatBits-1:0] burst_first_q;
  logic [Slots-1:0][InFlight-1:0] burst_long_q;
  logic [Slots-1:0][1:0] burst_count_q;
  logic [Slots-1:0] form;
  logic [Slots-1:0] ack;
  logic [Slots-1:0][BeatBits:0] form_end;
  logic [Streams-1:0] stream_formed;
  logic [Streams-1:0][BeatBits-1:0] issued_next;

  always_comb begin
    stream_formed = '0;
    for (int unsigned s = 0; s < Streams; s++) begin
      issued_next[s] = issued_q[s];
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      form_end[slot] = {1'b0, issued_q[slot_stream_q[slot]]} + (BeatBits + 1)'(form_long_i[slot]) +
          1'b1;
      form[slot] = form_i[slot] && slot_valid_q[slot] && (burst_count_q[slot] != 2'(InFlight)) &&
          !stream_formed[slot_stream_q[slot]] &&
          (form_end[slot] <= {1'b0, accepted_q[slot_stream_q[slot]]});
      if (form[slot]) begin
        stream_formed[slot_stream_q[slot]] = 1'b1;
        issued_next[slot_stream_q[slot]]   = form_end[slot][BeatBits-1:0];
      end
      ack[slot] = ack_i[slot] && (burst_count_q[slot] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      slot_valid_q <= '0;
      slot_stream_q <= '0;
      burst_first_q <= '0;
      burst_long_q <= '0;
      burst_count_q <= '0;
    end else begin
      issued_q <= issued_next;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (slot_set_i[slot] && (burst_count_q[slot] == '0) && !form[slot] &&
            (32'(slot_stream_i[slot]) < Streams)) begin
          slot_valid_q[slot]  <= slot_valid_i[slot];
          slot_stream_q[slot] <= slot_stream_i[slot];
        end
        if (ack[slot]) begin
          burst_first_q[slot][0] <= burst_first_q[slot][1];
          burst_long_q[slot][0]  <= burst_long_q[slot][1];
        end
        if (form[slot]) begin
          burst_first_q[slot][burst_count_q[slot]-(ack[slot]?2'd1:2'd0)] <=
              issued_q[slot_stream_q[slot]];
          burst_long_q[slot][burst_count_q[slot]-(ack[slot]?2'd1 : 2'd0)] <= form_long_i[slot];
        end
        burst_count_q[slot] <= burst_count_q[slot] + 2'(form[slot]) - 2'(ack[slot]);
      end
    end
  end

  crn_circ_ctx_t  [Ports-1:0][0:0] ctx;
  crn_ack_state_t [Ports-1:0][0:0] ack_state;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      ctx[slot][0] = '0;
      ctx[slot][0].valid = slot_valid_q[slot];
      ctx[slot][0].stream = StreamBits'(slot_stream_q[slot]);
      ack_state[slot][0] = '0;
      ack_state[slot][0].pending = (burst_count_q[slot] != '0);
      ack_state[slot][0].oldest = (burst_count_q[slot] != '0) ?
          SeqBits'(burst_first_q[slot][0]) : '0;
      ack_state[slot][0].error = ack[slot] && ack_error_i[slot];
    end
  end

  logic [Streams-1:0][SeqBits-1:0] issued_seq;
  logic [Streams-1:0][SeqBits-1:0] accepted_seq;

  // Issue position of each stream's ring on each port, which the unit does not use while the
  // stream has no ring set: free between the stream's issued and accepted counts.
  crn_ring_issue_t [Streams-1:0][Ports-1:0] ring_issue;

  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      issued_seq[s]   = SeqBits'(issued_q[s]);
      accepted_seq[s] = SeqBits'(accepted_q[s]);
      for (int unsigned port = 0; port < Ports; port++) begin
        ring_issue[s][port].owes = owes_pick_i[s][port];
        ring_issue[s][port].seq = SeqBits'(
            (issue_pick_i[s][port] < issued_q[s]) ? issued_q[s] :
            (issue_pick_i[s][port] > accepted_q[s]) ? accepted_q[s] : issue_pick_i[s][port]);
      end
    end
  end

  logic [Streams-1:0] stop_done;
  logic [Streams-1:0] flush_done;
  logic [Streams-1:0] done_error;

  crn_order #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .barrier_valid_i(bar_valid_q),
      .barrier_i      (bar_q),
      .barrier_ready_o(barrier_ready),
      .issued_seq_i   (issued_seq),
      .ring_issue_i   (ring_issue),
      .ctx_i          (ctx),
      .ack_i          (ack_state),
      .arm_i          (arm),
      .accepted_seq_i (accepted_seq),
      .ring_set_i     ('0),
      .entry_pending_i('0),
      .entry_apply_i  ('0),
      .stop_done_o    (stop_done),
      .flush_done_o   (flush_done),
      .done_error_o   (done_error),
      .msg_valid_o    (),
      .msg_o          (),
      .msg_ready_i    (msg_ready_i),
      .msg_room_i     (msg_room_i),
      .stream_fence_i (stream_fence_i),
      .mem_fence_i    ('0),
      .quiet_o        (quiet)
  );

  // One beat of each stream is watched: the free initial value of a register that never changes,
  // which a testbench sets at the start. The harness follows the burst that holds it to its
  // acknowledge. The lowest first beat of an errored burst since the last arm is kept too. A
  // burst below the accepted count at the arm belongs to the acquisition before and marks nothing.
  logic [Streams-1:0][BeatBits-1:0] watched_beat;
  logic [Streams-1:0] beat_formed_q;
  logic [Streams-1:0] beat_acked_q;
  logic [Streams-1:0][SlotIdxBits-1:0] beat_slot_q;
  logic [Streams-1:0] beat_place_q;
  logic [Streams-1:0] errored_q;
  logic [Streams-1:0][BeatBits-1:0] errored_first_q;

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    watched_beat <= watched_beat;
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_formed_q <= '0;
      beat_acked_q  <= '0;
      beat_slot_q   <= '0;
      beat_place_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < Streams; s++) begin
        if (beat_formed_q[s] && !beat_acked_q[s] && ack[beat_slot_q[s]]) begin
          if (beat_place_q[s]) begin
            beat_place_q[s] <= 1'b0;
          end else begin
            beat_acked_q[s] <= 1'b1;
          end
        end
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (form[slot] && (32'(slot_stream_q[slot]) == s) && !beat_formed_q[s] &&
              ({1'b0, watched_beat[s]} < form_end[slot])) begin
            beat_formed_q[s] <= 1'b1;
            beat_slot_q[s]   <= SlotIdxBits'(slot);
            beat_place_q[s]  <= (burst_count_q[slot] != '0) && !ack[slot];
          end
        end
      end
    end
  end

  logic [Slots-1:0] ack_marks;
  logic [Streams-1:0] errored_next;
  logic [Streams-1:0][BeatBits-1:0] errored_first_next;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      ack_marks[slot] = ack[slot] && ack_error_i[slot] && !arm[slot_stream_q[slot]] &&
          (burst_first_q[slot][0] >= arm_seq_q[slot_stream_q[slot]]);
    end
    for (int unsigned s = 0; s < Streams; s++) begin
      errored_next[s] = errored_q[s] && !arm[s];
      errored_first_next[s] = errored_first_q[s];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (ack_marks[slot] && (32'(slot_stream_q[slot]) == s) &&
            (!errored_next[s] || (burst_first_q[slot][0] < errored_first_next[s]))) begin
          errored_next[s] = 1'b1;
          errored_first_next[s] = burst_first_q[slot][0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q <= '0;
      errored_first_q <= '0;
    end else begin
      errored_q <= errored_next;
      errored_first_q <= errored_first_next;
    end
  end

  // One barrier of each stream is watched, chosen when it is handed over, with the number of
  // barriers ahead of it in the unit. The completion after those must be its own.
  logic [Streams-1:0] done;
  logic [Streams-1:0][QueueCountBits-1:0] open_q;
  logic [Streams-1:0] watched_q;
  logic [Streams-1:0][QueueCountBits-1:0] ahead_q;
  logic [Streams-1:0][BeatBits-1:0] watched_covered_q;
  logic [Streams-1:0] watched_flush_q;
  logic [Streams-1:0] watched_done;
  logic [Streams-1:0] covered_acked;
  logic [Streams-1:0] covered_errored;
  logic [Streams-1:0] kind_matches;

  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      done[s] = stop_done[s] || flush_done[s];
      watched_done[s] = done[s] && watched_q[s] && (ahead_q[s] == '0);
      covered_acked[s] = beat_acked_q[s] || (watched_beat[s] >= watched_covered_q[s]);
      covered_errored[s] = errored_q[s] && (errored_first_q[s] < watched_covered_q[s]);
      kind_matches[s] = (flush_done[s] == watched_flush_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      watched_q <= '0;
      ahead_q <= '0;
      watched_covered_q <= '0;
      watched_flush_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Streams; s++) begin
        open_q[s] <= open_q[s] + QueueCountBits'(push[s]) - QueueCountBits'(done[s]);
        if (done[s] && watched_q[s]) begin
          if (ahead_q[s] != '0) begin
            ahead_q[s] <= ahead_q[s] - 1'b1;
          end else begin
            watched_q[s] <= 1'b0;
          end
        end
        if (push[s] && watch_i[s] && (!watched_q[s] || watched_done[s])) begin
          watched_q[s] <= 1'b1;
          ahead_q[s] <= open_q[s] - QueueCountBits'(done[s]);
          watched_covered_q[s] <= bar_q[s].covered[BeatBits-1:0];
          watched_flush_q[s] <= bar_q[s].flush;
        end
      end
    end
  end

  // Invariants that make the checks inductive. They relate the unit's queue, pointers and error
  // state to the harness's own view and hold in every reachable state.
  localparam int unsigned Depth = 8;
  localparam int unsigned PtrBits = $clog2(Depth);

  logic [Streams-1:0] env_ok;
  logic [Streams-1:0] queue_ok;
  logic [Streams-1:0] error_ok;
  logic [Streams-1:0][QueueCountBits-1:0] watched_place;
  logic [Streams-1:0] dut_errored;
  logic [Streams-1:0][SeqBits-1:0] dut_errored_first;

  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      // harness
      env_ok[s] = (issued_q[s] <= accepted_q[s]) && (bar_floor_q[s] <= accepted_q[s]) &&
          (arm_seq_q[s] <= bar_floor_q[s]) &&
          (!bar_valid_q[s] || (bar_q[s].covered == SeqBits'(bar_floor_q[s]))) &&
          (!bar_valid_q[s] || (bar_q[s].source != BarContain)) &&
          (!errored_q[s] || ((errored_first_q[s] >= arm_seq_q[s]) &&
                             (errored_first_q[s] < issued_q[s]))) &&
          (beat_formed_q[s] == (watched_beat[s] < issued_q[s])) &&
          (!beat_acked_q[s] || beat_formed_q[s]);
      if (beat_formed_q[s] && !beat_acked_q[s]) begin
        env_ok[s] = env_ok[s] && slot_valid_q[beat_slot_q[s]] &&
            (32'(slot_stream_q[beat_slot_q[s]]) == s) &&
            (burst_count_q[beat_slot_q[s]] > 2'(beat_place_q[s])) &&
            (burst_first_q[beat_slot_q[s]][beat_place_q[s]] <= watched_beat[s]) &&
            ({1'b0, watched_beat[s]} <=
             {1'b0, burst_first_q[beat_slot_q[s]][beat_place_q[s]]} +
                 (BeatBits + 1)'(burst_long_q[beat_slot_q[s]][beat_place_q[s]]));
      end
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        env_ok[s] = env_ok[s] && (32'(slot_stream_q[slot]) < Streams);
        if (32'(slot_stream_q[slot]) == s) begin
          env_ok[s] = env_ok[s] && (burst_count_q[slot] <= 2'(InFlight)) &&
              ((burst_count_q[slot] == '0) || slot_valid_q[slot]);
          if (burst_count_q[slot] != '0) begin
            env_ok[s] = env_ok[s] &&
                ({1'b0, burst_first_q[slot][0]} + (BeatBits + 1)'(burst_long_q[slot][0]) <
                 {1'b0, issued_q[s]});
          end
          if (burst_count_q[slot] == 2'd2) begin
            env_ok[s] = env_ok[s] &&
                ({1'b0, burst_first_q[slot][0]} + (BeatBits + 1)'(burst_long_q[slot][0]) <
                 {1'b0, burst_first_q[slot][1]}) &&
                ({1'b0, burst_first_q[slot][1]} + (BeatBits + 1)'(burst_long_q[slot][1]) <
                 {1'b0, issued_q[s]});
          end
        end
      end

      // queue of the unit
      watched_place[s] = ahead_q[s] - QueueCountBits'(done[s]);
      queue_ok[s] = (QueueCountBits'(dut.waiting_q[s]) + QueueCountBits'(done[s]) == open_q[s]) &&
          (dut.waiting_q[s] <= dut.held_q[s]) && (32'(dut.held_q[s]) <= Depth) &&
          (dut.contain_q[s] == '0) && !dut.lost_q[s] && !dut.ring_set_q[s] &&
          !dut.lost_mark_q[s] && !dut.lost_cover_q[s] && !dut.loss_merged_q[s] &&
          (dut.loss_valid_q == '0) &&
          (PtrBits'(dut.tail_q[s] - dut.eval_q[s]) == PtrBits'(dut.waiting_q[s])) &&
          (PtrBits'(dut.tail_q[s] - dut.send_q[s]) == PtrBits'(dut.held_q[s])) &&
          (dut.arm_seq_q[s] == SeqBits'(arm_seq_q[s]));
      for (int unsigned d = 0; d < Depth; d++) begin
        if (d < 32'(dut.waiting_q[s])) begin
          queue_ok[s] = queue_ok[s] &&
              (dut.covered_q[s][PtrBits'(dut.eval_q[s] + d)] <= SeqBits'(bar_floor_q[s])) &&
              (dut.entry_q[s][PtrBits'(dut.eval_q[s] + d)].source != BarContain);
          if (d + 1 < 32'(dut.waiting_q[s])) begin
            queue_ok[s] = queue_ok[s] && (dut.covered_q[s][PtrBits'(dut.eval_q[s] + d)] <=
                                          dut.covered_q[s][PtrBits'(dut.eval_q[s] + d + 1)]);
          end
        end
      end
      if (watched_q[s] && !watched_done[s]) begin
        queue_ok[s] = queue_ok[s] && (watched_place[s] < QueueCountBits'(dut.waiting_q[s])) &&
            (dut.covered_q[s][PtrBits'(dut.eval_q[s] + watched_place[s])] ==
             SeqBits'(watched_covered_q[s])) &&
            (dut.entry_q[s][PtrBits'(dut.eval_q[s] + watched_place[s])].flush ==
             watched_flush_q[s]);
      end

      // errors held in the unit, in its input stage, its holds per port and its kept mark,
      // against the harness's lowest errored burst
      dut_errored[s] = dut.write_error_valid_q[s];
      dut_errored_first[s] = dut.write_error_seq_q[s];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (dut.error_pending_q[s][slot] && (dut.error_seq_q[s][slot] >= dut.arm_seq_q[s]) &&
            (!dut_errored[s] || (dut.error_seq_q[s][slot] < dut_errored_first[s]))) begin
          dut_errored[s] = 1'b1;
          dut_errored_first[s] = dut.error_seq_q[s][slot];
        end
        if (dut.slot_valid_q[slot] && dut.slot_error_q[slot] &&
            (32'(dut.slot_stream_q[slot]) == s) && (dut.slot_oldest_q[slot] >= dut.arm_seq_q[s]) &&
            (!dut_errored[s] || (dut.slot_oldest_q[slot] < dut_errored_first[s]))) begin
          dut_errored[s] = 1'b1;
          dut_errored_first[s] = dut.slot_oldest_q[slot];
        end
      end
      error_ok[s] = (dut_errored[s] == errored_q[s]) &&
          (!errored_q[s] || (dut_errored_first[s] == SeqBits'(errored_first_q[s]))) &&
          (!dut.write_error_valid_q[s] || (dut.write_error_seq_q[s] >= dut.arm_seq_q[s]));
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        // The bursts of a stream on one port are answered in issue order, even across a change of
        // the context's stream, so a held error is older than what the port still owes the stream.
        if (dut.error_pending_q[s][slot]) begin
          error_ok[s] = error_ok[s] && (dut.error_seq_q[s][slot] < SeqBits'(issued_q[s]));
          if ((32'(slot_stream_q[slot]) == s) && (burst_count_q[slot] != '0)) begin
            error_ok[s] = error_ok[s] &&
                (dut.error_seq_q[s][slot] < SeqBits'(burst_first_q[slot][0]));
          end
          if (dut.slot_valid_q[slot] && dut.slot_error_q[slot] &&
              (32'(dut.slot_stream_q[slot]) == s)) begin
            error_ok[s] = error_ok[s] && (dut.error_seq_q[s][slot] < dut.slot_oldest_q[slot]);
          end
        end
        if (dut.slot_error_q[slot]) begin
          error_ok[s] = error_ok[s] &&
              ((burst_count_q[slot] == '0) ||
               (dut.slot_oldest_q[slot] < SeqBits'(burst_first_q[slot][0])));
        end
      end
    end
  end

`ifdef FORMAL
  // a completion names an open barrier, and the watched one completes in its turn, after all its
  // covered writes, with their error
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        assert (env_ok[s]);
        assert (queue_ok[s]);
        assert (error_ok[s]);
        assert (!done[s] || (open_q[s] != '0));
        if (watched_done[s]) begin
          assert (kind_matches[s]);
          assert (covered_acked[s]);
          assert (done_error[s] == covered_errored[s]);
        end
      end
    end
  end
`else
  for (genvar s = 0; s < Streams; s++) begin : gen_sva
    invariants_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        env_ok[s] && queue_ok[s] && error_ok[s]);
    completes_open_barrier :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done[s] |-> open_q[s] != '0);
    completes_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) watched_done[s] |-> kind_matches[s]);
    completes_after_covered_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) watched_done[s] |-> covered_acked[s]);
    error_from_covered_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        watched_done[s] |-> done_error[s] == covered_errored[s]);
  end
`endif

endmodule
