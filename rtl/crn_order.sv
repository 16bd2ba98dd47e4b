module crn_order #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    localparam int unsigned Streams = Cfg.acq_ports,
    localparam int unsigned Ports = Cfg.mem_ports,
    localparam int unsigned Ctxs = Cfg.port_max_circuits
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  [Streams-1:0] barrier_valid_i,
    input  crn_pkg::crn_barrier_t [Streams-1:0] barrier_i,
    output logic                  [Streams-1:0] barrier_ready_o,

    input logic                     [Streams-1:0][crn_pkg::SeqBits-1:0] issued_seq_i,
    input crn_pkg::crn_ring_issue_t [Streams-1:0][           Ports-1:0] ring_issue_i,
    input crn_pkg::crn_circ_ctx_t   [  Ports-1:0][            Ctxs-1:0] ctx_i,
    input crn_pkg::crn_ack_state_t  [  Ports-1:0][            Ctxs-1:0] ack_i,
    input logic                     [Streams-1:0]                       arm_i,
    input logic                     [Streams-1:0][crn_pkg::SeqBits-1:0] accepted_seq_i,
    input logic                     [Streams-1:0]                       ring_set_i,
    input logic                     [Streams-1:0]                       entry_pending_i,
    input logic                     [Streams-1:0]                       entry_apply_i,

    output logic [Streams-1:0] stop_done_o,
    output logic [Streams-1:0] flush_done_o,
    output logic [Streams-1:0] done_error_o,

    output logic                  msg_valid_o,
    output crn_pkg::crn_ctl_msg_t msg_o,
    input  logic                  msg_ready_i,
    input  logic    [Streams-1:0] msg_room_i,

    input  logic [Streams-1:0] stream_fence_i,
    input  logic [  Ports-1:0] mem_fence_i,
    output logic [Streams-1:0] quiet_o
);

  import crn_pkg::*;

  localparam int unsigned Depth = 8;
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned Slots = Ports * Ctxs;

  typedef struct packed {
    logic flush;
    crn_barrier_src_e source;
    logic [MsgTagBits-1:0] tag;
    logic error;
  } entry_t;

  // input samples, all taken in the same cycle so the floor sees one snapshot
  logic [Streams-1:0][SeqBits-1:0] issued_q;
  crn_ring_issue_t [Streams-1:0][Ports-1:0] ring_issue_q;
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][StreamBits-1:0] slot_stream_q;
  logic [Slots-1:0] slot_pending_q;
  logic [Slots-1:0][SeqBits-1:0] slot_oldest_q;
  logic [Slots-1:0] slot_timeout_q;
  logic [Slots-1:0] slot_error_q;
  logic [Streams-1:0] ring_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_set_q <= '0;
      issued_q <= '0;
      ring_issue_q <= '0;
      slot_valid_q <= '0;
      slot_stream_q <= '0;
      slot_pending_q <= '0;
      slot_oldest_q <= '0;
      slot_timeout_q <= '0;
      slot_error_q <= '0;
    end else begin
      // An accepted change shows its ring set before its hand-over, which the sample waits for.
      // The sample also takes the entry handed over, because a fence in that cycle can pend the
      // next entry at once.
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        if (!entry_pending_i[stream] || entry_apply_i[stream]) begin
          ring_set_q[stream] <= ring_set_i[stream];
        end
      end
      issued_q   <= issued_seq_i;
      ring_issue_q <= ring_issue_i;
      for (int unsigned port = 0; port < Ports; port++) begin
        for (int unsigned ctx = 0; ctx < Ctxs; ctx++) begin
          slot_valid_q[port*Ctxs+ctx]   <= ctx_i[port][ctx].valid;
          slot_stream_q[port*Ctxs+ctx]  <= ctx_i[port][ctx].stream;
          slot_pending_q[port*Ctxs+ctx] <= ack_i[port][ctx].pending;
          slot_oldest_q[port*Ctxs+ctx]  <= ack_i[port][ctx].oldest;
          slot_timeout_q[port*Ctxs+ctx] <= ack_i[port][ctx].timeout;
          slot_error_q[port*Ctxs+ctx]   <= ack_i[port][ctx].error;
        end
      end
    end
  end

  // barrier queues
  entry_t [Streams-1:0][Depth-1:0] entry_q;
  logic [Streams-1:0][Depth-1:0][SeqBits-1:0] covered_q;
  logic [Streams-1:0][PtrBits-1:0] tail_q;
  logic [Streams-1:0][PtrBits-1:0] eval_q;
  logic [Streams-1:0][PtrBits-1:0] send_q;
  logic [Streams-1:0][CountBits-1:0] held_q;
  logic [Streams-1:0][CountBits-1:0] waiting_q;
  logic [Streams-1:0][CountBits-1:0] contain_q;
  logic [Streams-1:0] lost_q;

  logic [Streams-1:0] push;
  logic [Streams-1:0] complete;
  logic [Streams-1:0] complete_error;
  logic [Streams-1:0] done_error;
  logic [Streams-1:0] retire;
  logic [Streams-1:0] timeout_seen;

  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      barrier_ready_o[stream] = (held_q[stream] != CountBits'(Depth));
    end
  end

  assign push = barrier_valid_i & barrier_ready_o;

  // covered count of each stream's head barrier, kept apart for timing
  logic [Streams-1:0][SeqBits-1:0] head_covered_q;
  logic [Streams-1:0] head_fresh_q;

  // floor terms against the head barrier
  logic [Streams-1:0] issued_ok_q;
  logic [Slots-1:0] slot_ok_q;
  logic [Slots-1:0] slot_valid_d_q;
  logic [Slots-1:0][StreamBits-1:0] slot_stream_d_q;

  // Each slot is compared with the head of every stream and the stream then picks one bit, which
  // keeps the select of the context's stream out of the 64-bit compare.
  logic [Slots-1:0][Streams-1:0] slot_reached;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        slot_reached[slot][stream] = (slot_oldest_q[slot] >= head_covered_q[stream]);
      end
    end
  end

  // a failed memory port loses the writes of every stream with a context on it
  logic [Ports-1:0] mem_fence_q;
  logic [Slots-1:0] slot_lost;
  logic [Slots-1:0] slot_ring_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_fence_q <= '0;
    end else begin
      mem_fence_q <= mem_fence_i;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_lost[slot] = slot_valid_q[slot] && (slot_timeout_q[slot] || mem_fence_q[slot/Ctxs]);
      slot_ring_set[slot] = ring_set_q[slot_stream_q[slot]];
    end
  end

  // A lost ring of a stream with a ring set no longer holds its barriers, whose error then comes
  // from the lost mark below. A stream without one completes them at once, as the lost flag says.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_ok_q <= '0;
      slot_ok_q <= '0;
      slot_valid_d_q <= '0;
      slot_stream_d_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        issued_ok_q[stream] <= (issued_q[stream] >= head_covered_q[stream]);
      end
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_ok_q[slot] <= !slot_pending_q[slot] || slot_reached[slot][slot_stream_q[slot]] ||
            (slot_lost[slot] && slot_ring_set[slot]);
      end
      slot_valid_d_q  <= slot_valid_q;
      slot_stream_d_q <= slot_stream_q;
    end
  end

  // Lost rings. A ring of a stream with a ring set that is lost, by the fence of its port or by
  // a response timeout of its context, marks the stream at its first write not acknowledged: the
  // oldest outstanding burst, else the ring's own issue position while it owes beats. A ring that
  // owes none marks nothing. Each loss waits in its slot until the stream takes it, one slot a
  // cycle, and the stream keeps the lowest position until it is armed again. Unlike a write error,
  // a loss below the arm position is kept, because every beat from there on is lost on that ring
  // too.
  //
  // An arm drops every loss that the inputs showed before it: those waiting in a slot, the one
  // merged in the arm's cycle and the one sampled in that cycle. A loss shown in the arm's own
  // cycle reaches the slots a cycle later and is kept.
  logic [Slots-1:0] slot_lost_q;
  logic [Slots-1:0] loss_valid_q;
  logic [Slots-1:0][StreamBits-1:0] loss_stream_q;
  logic [Slots-1:0][SeqBits-1:0] loss_seq_q;
  logic [Slots-1:0] loss_take;
  logic [Streams-1:0] loss_merge;
  logic [Streams-1:0][SeqBits-1:0] loss_merge_seq;
  logic [Streams-1:0] loss_merged_q;
  logic [Streams-1:0] loss_busy;
  logic [Streams-1:0] lost_mark_q;
  logic [Streams-1:0][SeqBits-1:0] lost_seq_q;
  logic [Streams-1:0] lost_cover_q;
  logic [Slots-1:0] slot_owes;
  logic [Slots-1:0][SeqBits-1:0] slot_issue_seq;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_owes[slot] = ring_issue_q[slot_stream_q[slot]][slot/Ctxs].owes;
      slot_issue_seq[slot] = ring_issue_q[slot_stream_q[slot]][slot/Ctxs].seq;
    end
  end

  always_comb begin
    loss_take = '0;
    loss_merge = '0;
    loss_merge_seq = '0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (!loss_merge[stream] && loss_valid_q[slot] &&
            (loss_stream_q[slot] == StreamBits'(stream))) begin
          loss_merge[stream] = 1'b1;
          loss_merge_seq[stream] = loss_seq_q[slot];
          loss_take[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      loss_busy[stream] = loss_merge[stream] || loss_merged_q[stream];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_lost_q <= '0;
      loss_valid_q <= '0;
      loss_stream_q <= '0;
      loss_seq_q <= '0;
      loss_merged_q <= '0;
      lost_mark_q <= '0;
      lost_seq_q <= '0;
      lost_cover_q <= '0;
    end else begin
      slot_lost_q <= slot_lost;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (slot_lost[slot] && !slot_lost_q[slot] && slot_ring_set[slot] &&
            (slot_pending_q[slot] || slot_owes[slot]) && !arm_i[slot_stream_q[slot]]) begin
          loss_valid_q[slot] <= 1'b1;
          loss_stream_q[slot] <= slot_stream_q[slot];
          loss_seq_q[slot] <= slot_pending_q[slot] ? slot_oldest_q[slot] : slot_issue_seq[slot];
        end else if (loss_take[slot] || (loss_valid_q[slot] && arm_i[loss_stream_q[slot]])) begin
          loss_valid_q[slot] <= 1'b0;
        end
      end
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        if (arm_i[stream]) begin
          lost_mark_q[stream] <= 1'b0;
        end else if (loss_merge[stream] && (!lost_mark_q[stream] ||
                                            (loss_merge_seq[stream] < lost_seq_q[stream]))) begin
          lost_mark_q[stream] <= 1'b1;
          lost_seq_q[stream]  <= loss_merge_seq[stream];
        end
        loss_merged_q[stream] <= loss_merge[stream];
        lost_cover_q[stream]  <= lost_mark_q[stream] &&
            (lost_seq_q[stream] < head_covered_q[stream]);
      end
    end
  end

  // An arm is judged against the timeouts shown in its own cycle, which the samples show a cycle
  // later, so those are also taken straight from the inputs.
  logic [Streams-1:0] timeout_now;

  always_comb begin
    timeout_seen = '0;
    timeout_now  = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (slot_valid_q[slot] && (slot_timeout_q[slot] || mem_fence_q[slot/Ctxs])) begin
        timeout_seen[slot_stream_q[slot]] = 1'b1;
      end
      if (ctx_i[slot/Ctxs][slot%Ctxs].valid &&
          (ack_i[slot/Ctxs][slot%Ctxs].timeout || mem_fence_i[slot/Ctxs])) begin
        timeout_now[ctx_i[slot/Ctxs][slot%Ctxs].stream] = 1'b1;
      end
    end
  end

  // Write errors. Each stream keeps, for each memory port, the first sequence number of an
  // errored burst until the merge takes it, one port per stream and cycle. The hold is per stream
  // and not per context because a context can pass to another stream while an error of the first
  // waits. A stream keeps the lowest number since it was armed, and its barriers wait while a
  // merge is under way, so none completes ahead of its error. A burst below the first beat
  // accepted since the arm belongs to the previous acquisition and is not marked.
  logic [Streams-1:0][Ports-1:0] error_pending_q;
  logic [Streams-1:0][Ports-1:0][SeqBits-1:0] error_seq_q;
  logic [Streams-1:0][Ports-1:0] error_new;
  logic [Streams-1:0][Ports-1:0][SeqBits-1:0] error_new_seq;
  logic [Streams-1:0][Ports-1:0] error_take;
  logic [Streams-1:0] merge_valid;
  logic [Streams-1:0][SeqBits-1:0] merge_seq;
  logic [Streams-1:0] write_error_valid_q;
  logic [Streams-1:0][SeqBits-1:0] write_error_seq_q;
  logic [Streams-1:0] write_error_merged_q;
  logic [Streams-1:0] write_error_cover_q;
  logic [Streams-1:0] error_busy;
  logic [Streams-1:0][SeqBits-1:0] arm_seq_q;
  logic [Streams-1:0][SeqBits-1:0] arm_start;
  logic [Streams-1:0] merge_keep;
  logic [Streams-1:0] merge_lower;
  logic [Streams-1:0][Ports-1:0] error_stale;
  logic [Streams-1:0][Ports-1:0] error_load;

  // a stream holds at most one context of a port, so at most one matches
  always_comb begin
    error_new = '0;
    error_new_seq = '0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        for (int unsigned ctx = 0; ctx < Ctxs; ctx++) begin
          if (slot_valid_q[port*Ctxs+ctx] && slot_error_q[port*Ctxs+ctx] &&
              (slot_stream_q[port*Ctxs+ctx] == StreamBits'(stream))) begin
            error_new[stream][port] = 1'b1;
            error_new_seq[stream][port] = slot_oldest_q[port*Ctxs+ctx];
          end
        end
      end
    end
  end

  always_comb begin
    error_take  = '0;
    merge_valid = '0;
    merge_seq   = '0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (!merge_valid[stream] && error_pending_q[stream][port]) begin
          merge_valid[stream] = 1'b1;
          merge_seq[stream] = error_seq_q[stream][port];
          error_take[stream][port] = 1'b1;
        end
      end
      error_busy[stream] = merge_valid[stream] || write_error_merged_q[stream];
      arm_start[stream] = arm_i[stream] ? accepted_seq_i[stream] : arm_seq_q[stream];
      merge_keep[stream] = merge_valid[stream] && (merge_seq[stream] >= arm_start[stream]);
      merge_lower[stream] = !write_error_valid_q[stream] || arm_i[stream] ||
          (merge_seq[stream] < write_error_seq_q[stream]);
    end
  end

  // A held error of an earlier acquisition gives way to a new one, which would be lost otherwise
  // while the merge serves another port of the stream.
  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        error_stale[stream][port] = error_seq_q[stream][port] < arm_start[stream];
        error_load[stream][port] = error_new[stream][port] &&
            (!error_pending_q[stream][port] || error_take[stream][port] ||
             error_stale[stream][port]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_pending_q <= '0;
      write_error_valid_q <= '0;
      write_error_merged_q <= '0;
      write_error_cover_q <= '0;
      arm_seq_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        for (int unsigned port = 0; port < Ports; port++) begin
          if (error_load[stream][port]) begin
            error_pending_q[stream][port] <= 1'b1;
          end else if (error_take[stream][port]) begin
            error_pending_q[stream][port] <= 1'b0;
          end
        end
        if (merge_keep[stream] && merge_lower[stream]) begin
          write_error_valid_q[stream] <= 1'b1;
        end else if (arm_i[stream]) begin
          write_error_valid_q[stream] <= 1'b0;
        end
        if (arm_i[stream]) begin
          arm_seq_q[stream] <= accepted_seq_i[stream];
        end
        write_error_merged_q[stream] <= merge_valid[stream];
        write_error_cover_q[stream]  <= write_error_valid_q[stream] &&
            (write_error_seq_q[stream] < head_covered_q[stream]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (error_load[stream][port]) begin
          error_seq_q[stream][port] <= error_new_seq[stream][port];
        end
      end
      if (merge_keep[stream] && merge_lower[stream]) begin
        write_error_seq_q[stream] <= merge_seq[stream];
      end
    end
  end

  // completion
  logic [Streams-1:0] floor_ok;

  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      floor_ok[stream] = issued_ok_q[stream] && !head_fresh_q[stream] && !error_busy[stream] &&
          !loss_busy[stream];
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (slot_valid_d_q[slot] && (slot_stream_d_q[slot] == StreamBits'(stream)) &&
            !slot_ok_q[slot]) begin
          floor_ok[stream] = 1'b0;
        end
      end
      complete_error[stream] = lost_q[stream] || (contain_q[stream] != '0);
      complete[stream] = (waiting_q[stream] != '0) && (complete_error[stream] || floor_ok[stream]);
      done_error[stream] = complete_error[stream] || write_error_cover_q[stream] ||
          lost_cover_q[stream];
    end
  end

  // Completion messages. A stream is offered only while its queue in the control network has room,
  // so a module that withholds its credits holds back only its own messages. The room does not
  // yet show the message in the output register, so its stream waits a cycle.
  logic [StreamBits-1:0] rr_q;
  logic msg_load;
  logic [StreamBits-1:0] msg_stream;
  logic msg_found;
  logic [Streams-1:0] sendable;
  logic [Streams-1:0] silent;

  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      sendable[stream] = (held_q[stream] != waiting_q[stream]) &&
          (entry_q[stream][send_q[stream]].source != BarContain) && !stream_fence_i[stream] &&
          msg_room_i[stream] && !(msg_valid_o && (msg_o.dst == NodeBits'(stream)));
      silent[stream] = (held_q[stream] != waiting_q[stream]) &&
          ((entry_q[stream][send_q[stream]].source == BarContain) || stream_fence_i[stream]);
    end
  end

  // round robin from the stream after the last one sent
  logic [Streams-1:0] after_last;

  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      after_last[stream] = sendable[stream] && (StreamBits'(stream) > rr_q);
    end
    msg_found  = 1'b0;
    msg_stream = '0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      if (!msg_found && after_last[stream]) begin
        msg_found  = 1'b1;
        msg_stream = StreamBits'(stream);
      end
    end
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      if (!msg_found && sendable[stream]) begin
        msg_found  = 1'b1;
        msg_stream = StreamBits'(stream);
      end
    end
  end

  assign msg_load = msg_found && (!msg_valid_o || msg_ready_i);

  always_comb begin
    retire = silent;
    if (msg_load) begin
      retire[msg_stream] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_o <= 1'b0;
      msg_o <= '0;
      rr_q <= '0;
    end else if (msg_load) begin
      msg_valid_o <= 1'b1;
      msg_o.opcode <= entry_q[msg_stream][send_q[msg_stream]].flush ? OpFlushDone : OpStopDone;
      msg_o.src <= NodeOrder;
      msg_o.dst <= NodeBits'(msg_stream);
      msg_o.tag <= entry_q[msg_stream][send_q[msg_stream]].tag;
      msg_o.payload <= PayloadBits'(entry_q[msg_stream][send_q[msg_stream]].error);
      rr_q <= msg_stream;
    end else if (msg_ready_i) begin
      msg_valid_o <= 1'b0;
    end
  end

  // queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      tail_q <= '0;
      eval_q <= '0;
      send_q <= '0;
      held_q <= '0;
      waiting_q <= '0;
      contain_q <= '0;
      lost_q <= '0;
      head_fresh_q <= '0;
      stop_done_o <= '0;
      flush_done_o <= '0;
      done_error_o <= '0;
    end else begin
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        if (push[stream]) begin
          entry_q[stream][tail_q[stream]].flush <= barrier_i[stream].flush;
          entry_q[stream][tail_q[stream]].source <= barrier_i[stream].source;
          entry_q[stream][tail_q[stream]].tag <= barrier_i[stream].tag;
          entry_q[stream][tail_q[stream]].error <= 1'b0;
          tail_q[stream] <= tail_q[stream] + 1'b1;
        end
        if (complete[stream]) begin
          entry_q[stream][eval_q[stream]].error <= done_error[stream];
          eval_q[stream] <= eval_q[stream] + 1'b1;
        end
        if (retire[stream]) begin
          send_q[stream] <= send_q[stream] + 1'b1;
        end

        held_q[stream] <= held_q[stream] + CountBits'(push[stream]) - CountBits'(retire[stream]);
        waiting_q[stream] <= waiting_q[stream] + CountBits'(push[stream]) -
            CountBits'(complete[stream]);
        contain_q[stream] <= contain_q[stream] +
            CountBits'(push[stream] && (barrier_i[stream].source == BarContain)) -
            CountBits'(complete[stream] &&
                       (entry_q[stream][eval_q[stream]].source == BarContain));

        // a timeout of a port holding writes loses them until the stream is armed again
        if (arm_i[stream]) begin
          lost_q[stream] <= timeout_now[stream] && !ring_set_q[stream];
        end else if (timeout_seen[stream] && !ring_set_q[stream]) begin
          lost_q[stream] <= 1'b1;
        end

        head_fresh_q[stream] <= complete[stream] || (push[stream] && (waiting_q[stream] == '0));

        stop_done_o[stream]  <= complete[stream] && !entry_q[stream][eval_q[stream]].flush;
        flush_done_o[stream] <= complete[stream] && entry_q[stream][eval_q[stream]].flush;
        done_error_o[stream] <= complete[stream] && done_error[stream];
      end
    end
  end

  // covered counts
  logic [Streams-1:0][PtrBits-1:0] head_next;

  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      head_next[stream] = complete[stream] ? eval_q[stream] + 1'b1 : eval_q[stream];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      if (push[stream]) begin
        covered_q[stream][tail_q[stream]] <= barrier_i[stream].covered;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_covered_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        if (push[stream] && (tail_q[stream] == head_next[stream])) begin
          head_covered_q[stream] <= barrier_i[stream].covered;
        end else begin
          head_covered_q[stream] <= covered_q[stream][head_next[stream]];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      quiet_o[stream] = (held_q[stream] == '0);
    end
  end

`ifndef SYNTHESIS
  for (genvar stream = 0; stream < Streams; stream++) begin : gen_sva
    queue_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (held_q[stream] <= CountBits'(Depth)) && (waiting_q[stream] <= held_q[stream]));

    no_push_when_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push[stream] |-> (held_q[stream] != CountBits'(Depth)));

    contain_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) contain_q[stream] <= waiting_q[stream]);

    head_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (waiting_q[stream] != '0) |-> (head_covered_q[stream] == covered_q[stream][eval_q[stream]]));

    // the stream places its barriers in order of their covered counts
    covered_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push[stream] && (held_q[stream] != '0) |->
        barrier_i[stream].covered >= covered_q[stream][tail_q[stream]-1'b1]);

    one_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(stop_done_o[stream] && flush_done_o[stream]) &&
        (!done_error_o[stream] || stop_done_o[stream] || flush_done_o[stream]));

    // an arm taken while no context of the stream shows a timeout ends the loss
    arm_ends_loss :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        arm_i[stream] && !timeout_now[stream] |=> !lost_q[stream]);

    // a barrier over the first write of a lost ring never completes with success
    no_success_over_lost_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        complete[stream] && !loss_busy[stream] && lost_mark_q[stream] &&
        (lost_seq_q[stream] < head_covered_q[stream]) |-> done_error[stream]);
  end

  for (genvar port = 0; port < Ports; port++) begin : gen_port_sva
    // the circuit table gives a stream at most one context of a port
    for (genvar first = 0; first < Ctxs; first++) begin : gen_first
      for (genvar second = first + 1; second < Ctxs; second++) begin : gen_second
        one_context_per_port :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ctx_i[port][first].valid && ctx_i[port][second].valid |->
            (ctx_i[port][first].stream != ctx_i[port][second].stream));
      end
    end

    // a stream's writes on one port are answered in issue order, whichever context held them
    for (genvar stream = 0; stream < Streams; stream++) begin : gen_stream
      error_port_in_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          error_new[stream][port] && error_pending_q[stream][port] &&
          !error_take[stream][port] && !error_stale[stream][port] |->
          (error_new_seq[stream][port] >= error_seq_q[stream][port]));
    end
  end

  for (genvar stream = 0; stream < Streams; stream++) begin : gen_mark_sva
    // a kept write error belongs to the acquisition since the last arm
    error_since_arm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_error_valid_q[stream] |-> (write_error_seq_q[stream] >= arm_seq_q[stream]));
  end

  msg_offered_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_load |-> msg_room_i[msg_stream]);

  msg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_o && !msg_ready_i |=> msg_valid_o && $stable(
      msg_o
  ));

  msg_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_o |-> (msg_o.src == NodeOrder) && (32'(msg_o.dst) < Streams));

  inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {barrier_valid_i, arm_i, msg_ready_i}
  ));
`endif

endmodule
