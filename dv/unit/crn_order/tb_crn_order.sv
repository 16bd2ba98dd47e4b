module tb_crn_order;
  import crn_pkg::*;

`ifdef CRN_TB_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int Streams = Cfg.acq_ports;
  localparam int Ports = Cfg.mem_ports;
  localparam int Ctxs = Cfg.port_max_circuits;
  localparam int Slots = Ports * Ctxs;
  localparam int Depth = 8;
  localparam int RunCycles = 30000;
  localparam int WatchdogCycles = 60000;
  localparam int MaxErrors = 20;
  // cycles the unit may take to see a change of its inputs
  localparam int SeeCycles = 4;
  // cycles a head barrier may wait once it can complete
  localparam int DueCycles = 6;

  typedef longint unsigned seq_t;

  typedef struct {
    bit flush;
    crn_barrier_src_e source;
    logic [MsgTagBits-1:0] tag;
    seq_t covered;
    longint push_cycle;
  } bar_s;

  typedef struct {
    crn_opcode_e opcode;
    logic [MsgTagBits-1:0] tag;
    bit error;
  } msg_s;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int unsigned seed;
  bit directed;

  logic [Streams-1:0] barrier_valid;
  crn_barrier_t [Streams-1:0] barrier;
  logic [Streams-1:0] barrier_ready;
  logic [Streams-1:0][SeqBits-1:0] issued_seq;
  crn_ring_issue_t [Streams-1:0][Ports-1:0] ring_issue;
  crn_circ_ctx_t [Ports-1:0][Ctxs-1:0] ctx;
  crn_ack_state_t [Ports-1:0][Ctxs-1:0] ack;
  logic [Streams-1:0] arm;
  logic [Streams-1:0] stop_done;
  logic [Streams-1:0] flush_done;
  logic [Streams-1:0] done_error;
  logic msg_valid;
  crn_ctl_msg_t msg;
  logic msg_ready;
  logic [Streams-1:0] msg_room;
  logic [Streams-1:0][SeqBits-1:0] accepted_seq;
  logic [Streams-1:0] ring_set_in;
  logic [Streams-1:0] entry_pending;
  // no hand-over is modelled, so a change is only ever dropped
  logic [Streams-1:0] entry_apply = '0;
  // an accepted change waiting for its hand-over shows its own ring set
  bit pending_change[Streams];
  bit pending_ring_set[Streams];

  // containment hooks
  logic [Streams-1:0] stream_fence = '0;
  logic [Ports-1:0] mem_fence = '0;
  logic [Streams-1:0] quiet;

  crn_order #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .barrier_valid_i(barrier_valid),
      .barrier_i      (barrier),
      .barrier_ready_o(barrier_ready),
      .issued_seq_i   (issued_seq),
      .ring_issue_i   (ring_issue),
      .ctx_i          (ctx),
      .ack_i          (ack),
      .arm_i          (arm),
      .accepted_seq_i (accepted_seq),
      .ring_set_i     (ring_set_in),
      .entry_pending_i(entry_pending),
      .entry_apply_i  (entry_apply),
      .stop_done_o    (stop_done),
      .flush_done_o   (flush_done),
      .done_error_o   (done_error),
      .msg_valid_o    (msg_valid),
      .msg_o          (msg),
      .msg_ready_i    (msg_ready),
      .msg_room_i     (msg_room),
      .stream_fence_i (stream_fence),
      .mem_fence_i    (mem_fence),
      .quiet_o        (quiet)
  );

  // environment: streams, their bursts and the circuit contexts that hold them
  seq_t accepted[Streams];
  seq_t issued[Streams];
  // Issue position of each ring. The random traffic writes every beat to the ring of its home
  // context, so each ring owes beats from the stream's issued count on. The directed cases set
  // rings apart.
  bit ring_apart[Streams][Ports];
  bit ring_owes[Streams][Ports];
  seq_t ring_pos[Streams][Ports];
  int home[Streams];
  bit slot_valid[Slots];
  int slot_stream[Slots];
  bit slot_timeout[Slots];
  bit slot_stalled[Slots];
  longint slot_stall_end[Slots];
  seq_t gap_from[Streams][$];
  seq_t gap_to[Streams][$];
  seq_t burst_start[Slots][$];
  longint burst_due[Slots][$];
  bit burst_error[Slots][$];
  bit error_shown[Slots];

  // reference model
  bar_s queue[Streams][$];
  msg_s expected[Streams][$];
  int held[Streams];
  bit lost[Streams];
  // streams with a ring set: a lost context marks the stream at its oldest unacknowledged write
  bit ring_set[Streams];
  bit lost_mark[Streams];
  seq_t lost_seq[Streams];
  bit slot_lost_seen[Slots];
  bit lost_mark_old[Streams];
  bit new_mark[Streams];
  seq_t new_seq[Streams];
  seq_t lost_seq_old[Streams];
  longint any_arm_cycle[Streams];
  longint lost_cycle[Streams];
  longint arm_cycle[Streams];
  longint timeout_cycle[Streams];
  bit write_error[Streams];
  seq_t arm_seq[Streams];
  bit room_block[Streams];
  bit last_valid;
  bit last_taken;
  logic [Streams-1:0] last_room;
  int dir_done[Streams];
  int dir_error[Streams];
  seq_t write_error_seq[Streams];
  longint write_error_cycle[Streams];
  int contain_recent[Streams];
  longint head_cycle[Streams];
  longint due_cycle[Streams];
  bit offer[Streams];
  bar_s offer_bar[Streams];

  // traffic mix
  int accept_percent;
  int barrier_percent;
  int issue_percent;
  int ready_percent;
  int stall_percent;
  int timeout_percent;
  int move_percent;
  int contain_percent;
  int arm_percent;
  int jump_percent;
  int error_permille;
  int active_streams;

  // statistics
  int unsigned n_done;
  int unsigned n_error;
  int unsigned n_msgs;
  int unsigned n_moves;
  int unsigned n_timeouts;
  int unsigned n_contains;
  int unsigned n_jumps;
  int unsigned n_full;
  int unsigned n_resets;
  int unsigned n_long_waits;
  int unsigned n_write_errors;
  int unsigned n_error_covered;
  int unsigned n_error_clean;
  int unsigned n_ring_losses;
  int unsigned n_lost_covered;
  int unsigned n_lost_clean;

  task automatic fail(string what);
    errors++;
    $error("tb_crn_order cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) $fatal(1, "tb_crn_order: stopped after %0d errors", errors);
  endtask

  function automatic seq_t rand_seq();
    return {$urandom, $urandom};
  endfunction

  function automatic crn_ring_issue_t ring_issue_of(int stream, int port);
    crn_ring_issue_t issue;
    issue.owes = ring_apart[stream][port] ? ring_owes[stream][port] : 1'b1;
    issue.seq  = ring_apart[stream][port] ? ring_pos[stream][port] : issued[stream];
    return issue;
  endfunction

  // a context whose writes are lost, by a timeout or the fence of its port
  function automatic bit slot_lost(int slot);
    return slot_valid[slot] && (slot_timeout[slot] || mem_fence[slot/Ctxs]);
  endfunction

  // the acknowledged floor as the specification defines it; a lost ring of a stream with a ring
  // set holds no barrier
  function automatic seq_t floor_of(int stream);
    seq_t floor = issued[stream];
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && slot_stream[slot] == stream && burst_start[slot].size() != 0 &&
          !(ring_set[stream] && slot_lost(slot)) && burst_start[slot][0] < floor) begin
        floor = burst_start[slot][0];
      end
    end
    return floor;
  endfunction

  function automatic bit contain_waiting(int stream, longint until_cycle);
    for (int i = 0; i < queue[stream].size(); i++) begin
      if (queue[stream][i].source == BarContain && queue[stream][i].push_cycle <= until_cycle)
        return 1;
    end
    return 0;
  endfunction

  function automatic int slot_of(int stream);
    int found = -1;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && slot_stream[slot] == stream && !slot_timeout[slot]) found = slot;
    end
    if (home[stream] >= 0 && slot_valid[home[stream]]) found = home[stream];
    return found;
  endfunction

  function automatic int slots_held(int stream);
    int count = 0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && slot_stream[slot] == stream) count++;
    end
    return count;
  endfunction

  // the circuit table never gives a stream two contexts of one port
  function automatic bit port_held(int stream, int port);
    for (int c = 0; c < Ctxs; c++) begin
      if (slot_valid[port*Ctxs+c] && slot_stream[port*Ctxs+c] == stream) return 1;
    end
    return 0;
  endfunction

  // a free context on a port where the stream holds none, searched from the top or the bottom
  function automatic int free_slot(int stream, bit from_top, int avoid_port);
    for (int k = 0; k < Slots; k++) begin
      int slot = from_top ? Slots - 1 - k : k;
      if (!slot_valid[slot] && !port_held(stream, slot / Ctxs) && slot / Ctxs != avoid_port)
        return slot;
    end
    return -1;
  endfunction

  task automatic env_reset();
    for (int stream = 0; stream < Streams; stream++) begin
      // a few streams start far up the sequence space, past bit 63 too
      case ($urandom_range(
          0, 3
      ))
        0: accepted[stream] = 0;
        1: accepted[stream] = rand_seq() & 64'h7fff_ffff_ffff_0000;
        2: accepted[stream] = 64'h7fff_ffff_ffff_fff0;
        default: accepted[stream] = 64'hff00_0000_0000_0000 | seq_t'($urandom);
      endcase
      issued[stream] = accepted[stream];
      for (int port = 0; port < Ports; port++) ring_apart[stream][port] = 0;
      gap_from[stream].delete();
      gap_to[stream].delete();
      queue[stream].delete();
      expected[stream].delete();
      held[stream] = 0;
      lost[stream] = 0;
      lost_cycle[stream] = 0;
      // streams 0 and 1 keep one ring for the containment hooks and the directed cases
      ring_set[stream] = (stream == 2 || stream == 3) ? 1 : (stream > 3 && $urandom_range(0, 1));
      lost_mark[stream] = 0;
      lost_seq[stream] = 0;
      lost_mark_old[stream] = 0;
      lost_seq_old[stream] = 0;
      pending_change[stream] = 0;
      pending_ring_set[stream] = 0;
      any_arm_cycle[stream] = -1000;
      arm_cycle[stream] = -1000;
      timeout_cycle[stream] = -1000;
      write_error[stream] = 0;
      write_error_seq[stream] = 0;
      arm_seq[stream] = 0;
      room_block[stream] = 0;
      write_error_cycle[stream] = -1000;
      contain_recent[stream] = 0;
      head_cycle[stream] = cycle;
      due_cycle[stream] = -1;
      offer[stream] = 0;
      home[stream] = -1;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      slot_valid[slot]   = 0;
      slot_stream[slot]  = 0;
      slot_timeout[slot] = 0;
      slot_stalled[slot] = 0;
      burst_start[slot].delete();
      burst_due[slot].delete();
      burst_error[slot].delete();
      error_shown[slot] = 0;
      slot_lost_seen[slot] = 0;
    end
    // one context per active stream, the rest are free for moves
    for (int stream = 0; stream < active_streams; stream++) begin
      slot_valid[stream] = 1;
      slot_stream[stream] = stream;
      home[stream] = stream;
    end
  endtask

  // a long run of beats dropped with their segments
  task automatic jump(int stream, seq_t beats);
    gap_from[stream].push_back(accepted[stream]);
    accepted[stream] += beats;
    gap_to[stream].push_back(accepted[stream]);
    n_jumps++;
  endtask

  // drive the inputs for the coming cycle
  task automatic drive();
    for (int stream = 0; stream < Streams; stream++) begin
      issued_seq[stream] = issued[stream];
      for (int port = 0; port < Ports; port++) ring_issue[stream][port] = ring_issue_of(stream, port);
      ring_set_in[stream] = pending_change[stream] ? pending_ring_set[stream] : ring_set[stream];
      entry_pending[stream] = pending_change[stream];
      accepted_seq[stream] = accepted[stream];
      msg_room[stream] = !room_block[stream] && $urandom_range(0, 99) < ready_percent;
      barrier_valid[stream] = offer[stream];
      barrier[stream] = '0;
      if (offer[stream]) begin
        barrier[stream].flush = offer_bar[stream].flush;
        barrier[stream].source = offer_bar[stream].source;
        barrier[stream].tag = offer_bar[stream].tag;
        barrier[stream].covered = offer_bar[stream].covered;
      end
    end
    for (int port = 0; port < Ports; port++) begin
      for (int c = 0; c < Ctxs; c++) begin
        int slot = port * Ctxs + c;
        ctx[port][c] = '0;
        ack[port][c] = '0;
        ctx[port][c].valid = slot_valid[slot];
        ctx[port][c].stream = StreamBits'(slot_stream[slot]);
        ctx[port][c].slots = 5'd27;
        ack[port][c].pending = burst_start[slot].size() != 0;
        ack[port][c].oldest = burst_start[slot].size() != 0 ? burst_start[slot][0] : '0;
        ack[port][c].timeout = slot_timeout[slot];
        ack[port][c].error = error_shown[slot];
      end
    end
    // the network takes a message while its destination queue has room
    msg_ready = msg_valid ? msg_room[msg.dst] : 1'b1;
  endtask

  // an error response marks the stream only for a burst of the acquisition since the last arm
  task automatic take_error(int slot);
    int stream = slot_stream[slot];
    if (burst_start[slot][0] >= arm_seq[stream] &&
        (!write_error[stream] || burst_start[slot][0] < write_error_seq[stream])) begin
      write_error_seq[stream] = burst_start[slot][0];
      write_error[stream] = 1;
    end
    write_error_cycle[stream] = cycle;
    error_shown[slot] = 0;
    n_write_errors++;
    void'(burst_start[slot].pop_front());
    void'(burst_due[slot].pop_front());
    void'(burst_error[slot].pop_front());
  endtask

  // one cycle of stimulus, in the state after the clock edge
  task automatic stimulus(bit quiet);
    arm = '0;
    for (int stream = 0; stream < active_streams; stream++) begin
      int slot;

      // beats accepted, and now and then a long run of dropped beats
      if (!quiet && home[stream] >= 0 && $urandom_range(0, 99) < accept_percent) begin
        accepted[stream] += $urandom_range(1, 4);
      end
      if (!quiet && home[stream] >= 0 && $urandom_range(0, 999) < jump_percent) begin
        jump(stream, 64'h1_0000_0000 + $urandom_range(0, 300));
      end

      // a barrier at the current place
      if (!offer[stream] && !quiet && $urandom_range(0, 99) < barrier_percent) begin
        offer[stream] = 1;
        offer_bar[stream].flush = $urandom_range(0, 1);
        offer_bar[stream].covered = accepted[stream];
        offer_bar[stream].tag = '0;
        case ($urandom_range(
            0, 9
        ))
          0, 1: offer_bar[stream].source = BarRegister;
          2: offer_bar[stream].source = BarPostTrigger;
          default: begin
            offer_bar[stream].source = BarModule;
            offer_bar[stream].tag = MsgTagBits'($urandom);
          end
        endcase
        if ($urandom_range(0, 999) < contain_percent) begin
          offer_bar[stream].source = BarContain;
          offer_bar[stream].flush = 0;
          offer_bar[stream].tag = '0;
        end
      end

      // a burst formed from the head descriptor: issued count and context move together
      slot = slot_of(stream);
      if (slot >= 0 && issued[stream] < accepted[stream] && burst_start[slot].size() < 16 &&
          $urandom_range(
              0, 99
          ) < issue_percent) begin
        seq_t len = accepted[stream] - issued[stream];
        if (len > 16) len = $urandom_range(1, 16);
        // a run of dropped beats goes out as one gap record
        if (gap_from[stream].size() != 0 && gap_from[stream][0] == issued[stream]) begin
          len = gap_to[stream][0] - issued[stream];
          void'(gap_from[stream].pop_front());
          void'(gap_to[stream].pop_front());
        end else if (gap_from[stream].size() != 0 && issued[stream] + len > gap_from[stream][0]) begin
          len = gap_from[stream][0] - issued[stream];
        end
        burst_start[slot].push_back(issued[stream]);
        burst_due[slot].push_back(cycle + $urandom_range(4, 60));
        burst_error[slot].push_back($urandom_range(0, 999) < error_permille);
        issued[stream] += len;
      end

      // the stream moves to a free context
      if (!quiet && slot >= 0 && slots_held(
              stream
          ) == 1 && $urandom_range(
              0, 999
          ) < move_percent) begin
        int free = free_slot(stream, 0, -1);
        if (free >= 0) begin
          slot_valid[free] = 1;
          slot_stream[free] = stream;
          slot_timeout[free] = 0;
          home[stream] = free;
          n_moves++;
        end
      end


    end

    // write responses, stalls, timeouts and retiring contexts
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_stalled[slot] && cycle >= slot_stall_end[slot]) slot_stalled[slot] = 0;
      if (!quiet && !slot_stalled[slot] && $urandom_range(0, 999) < stall_percent) begin
        slot_stalled[slot]   = 1;
        slot_stall_end[slot] = cycle + $urandom_range(50, 700);
      end
      // an error response is shown for one cycle with its burst still the oldest
      if (error_shown[slot]) begin
        take_error(slot);
      end else if (slot_valid[slot] && !slot_timeout[slot] && !slot_stalled[slot] &&
          burst_start[slot].size() != 0 && burst_due[slot][0] <= cycle) begin
        if (burst_error[slot][0]) begin
          error_shown[slot] = 1;
        end else begin
          void'(burst_start[slot].pop_front());
          void'(burst_due[slot].pop_front());
          void'(burst_error[slot].pop_front());
        end
      end
      if (!quiet && slot_valid[slot] && !slot_timeout[slot] && burst_start[slot].size() != 0 &&
          $urandom_range(
              0, 9999
          ) < timeout_percent) begin
        timeout_cycle[slot_stream[slot]] = cycle;
        slot_timeout[slot] = 1;
        n_timeouts++;
      end
      // a timed-out context is cleared by its port's containment after a while
      if (slot_timeout[slot] && $urandom_range(0, 199) == 0) begin
        timeout_cycle[slot_stream[slot]] = cycle;
        slot_timeout[slot] = 0;
        burst_start[slot].delete();
        burst_due[slot].delete();
        burst_error[slot].delete();
        if (home[slot_stream[slot]] == slot) home[slot_stream[slot]] = -1;
        slot_valid[slot] = 0;
      end
      // an old context retires once its writes are acknowledged
      if (slot_valid[slot] && !slot_timeout[slot] && home[slot_stream[slot]] != slot &&
          burst_start[slot].size() == 0) begin
        slot_valid[slot] = 0;
      end
    end

    for (int stream = 0; stream < active_streams; stream++) begin
      // an arm is kept clear of a timeout the unit may not have seen yet
      if (!quiet && $urandom_range(
              0, 999
          ) < arm_percent && cycle - timeout_cycle[stream] > 8 &&
              cycle - write_error_cycle[stream] > 8) begin
        arm[stream] = 1;
      end
    end

    // a stream without a context gets one back when it is armed and a context is free
    for (int stream = 0; stream < active_streams; stream++) begin
      if (home[stream] < 0 && (arm[stream] || !lost[stream])) begin
        int free = free_slot(stream, 0, -1);
        if (free >= 0) begin
          slot_valid[free] = 1;
          slot_stream[free] = stream;
          home[stream] = free;
        end
      end
    end
  endtask

  // check what the unit did in the cycle that ends now
  task automatic check();
    // a message is loaded only for a destination whose queue had room
    if (msg_valid && (!last_valid || last_taken) && int'(msg.dst) < Streams &&
        !last_room[msg.dst]) begin
      fail($sformatf("message to node %0d offered while its queue was full", msg.dst));
    end
    last_taken = msg_valid && msg_ready;
    last_valid = msg_valid;
    last_room = msg_room;

    for (int stream = 0; stream < Streams; stream++) begin
      bit   done = stop_done[stream] || flush_done[stream];
      seq_t floor = floor_of(stream);

      if (done) dir_done[stream]++;
      if (done_error[stream]) dir_error[stream]++;

      if (done_error[stream] && !done)
        fail($sformatf("stream %0d: error without completion", stream));
      if (stop_done[stream] && flush_done[stream])
        fail($sformatf("stream %0d: two completions", stream));

      if (done) begin
        if (queue[stream].size() == 0) begin
          fail($sformatf("stream %0d: completion with no barrier waiting", stream));
        end else begin
          bar_s head = queue[stream][0];
          bit   contained = contain_waiting(stream, cycle - 1);
          bit   lost_now = lost[stream] || (cycle - arm_cycle[stream] <= SeeCycles);
          bit   lost_cover = ring_set[stream] && lost_mark[stream] && lost_seq[stream] < head.covered;
          // a barrier completing just after an arm may still see the mark of the acquisition before
          bit   lost_cover_old = ring_set[stream] && lost_mark_old[stream] &&
              lost_seq_old[stream] < head.covered && cycle - any_arm_cycle[stream] <= SeeCycles;
          bit   covered_error = (write_error[stream] && write_error_seq[stream] < head.covered) ||
              lost_cover;
          if (flush_done[stream] != head.flush) begin
            fail($sformatf(
                 "stream %0d: %s completion for a %s",
                 stream,
                 flush_done[stream] ? "flush" : "stop",
                 head.flush ? "flush" : "stop"
                 ));
          end
          if (lost_cover && done_error[stream]) n_lost_covered++;
          if (ring_set[stream] && lost_mark[stream] && !lost_cover && !done_error[stream])
            n_lost_clean++;
          if (covered_error && done_error[stream]) n_error_covered++;
          if (write_error[stream] && !covered_error && !done_error[stream]) n_error_clean++;
          if (covered_error && !done_error[stream]) begin
            fail($sformatf(
                 "stream %0d: barrier %0h completed with success, write %0h got an error",
                 stream,
                 head.covered,
                 write_error_seq[stream]
                 ));
          end
          if (done_error[stream]) begin
            if (!contained && !lost_now && !covered_error && !lost_cover_old) begin
              fail($sformatf(
                   "stream %0d: error completion of barrier %0h, floor %0h",
                   stream,
                   head.covered,
                   floor
                   ));
            end
            n_error++;
          end else begin
            if (floor < head.covered) begin
              fail($sformatf(
                   "stream %0d: barrier %0h completed ahead of floor %0h",
                   stream,
                   head.covered,
                   floor
                   ));
            end
            if (lost[stream] && cycle - lost_cycle[stream] > SeeCycles) begin
              fail($sformatf("stream %0d: success after writes were lost", stream));
            end
            if (contain_waiting(stream, cycle - SeeCycles)) begin
              fail($sformatf("stream %0d: success while the port is contained", stream));
            end
          end
          if (head.source != BarContain) begin
            expected[stream].push_back('{opcode: head.flush ? OpFlushDone : OpStopDone,
                                       tag: head.tag, error: done_error[stream]});
          end else begin
            held[stream]--;
            contain_recent[stream] = 3 * Depth;
          end
          void'(queue[stream].pop_front());
          head_cycle[stream] = cycle;
          due_cycle[stream]  = -1;
          n_done++;
        end
      end

      // the head barrier completes soon once it can
      if (queue[stream].size() != 0) begin
        bar_s head = queue[stream][0];
        bit   can = floor >= head.covered || lost[stream] || contain_waiting(stream, cycle);
        if (head.covered > floor && head.covered - floor > 64'h1_0000_0000) n_long_waits++;
        if (!can) begin
          due_cycle[stream] = -1;
        end else if (due_cycle[stream] < 0) begin
          due_cycle[stream] = cycle > head_cycle[stream] ? cycle : head_cycle[stream];
        end else if (cycle - due_cycle[stream] > DueCycles) begin
          fail($sformatf(
               "stream %0d: barrier %0h not completed %0d cycles after it could",
               stream,
               head.covered,
               cycle - due_cycle[stream]
               ));
          due_cycle[stream] = cycle;
        end
      end

      // barrier hand-over; a message in the output register has left the queue already, and a
      // completed containment barrier leaves it a little later than its completion
      begin
        int unsent = held[stream] - int'(msg_valid && msg.dst == NodeBits'(stream));
        int slack = contain_recent[stream] != 0 ? Depth : 0;
        if (barrier_ready[stream] && unsent > Depth - 1) begin
          fail($sformatf("stream %0d: ready with %0d barriers held", stream, unsent));
        end
        if (!barrier_ready[stream] && unsent + slack < Depth) begin
          fail($sformatf("stream %0d: not ready with %0d barriers held", stream, unsent));
        end
        if (contain_recent[stream] != 0) contain_recent[stream]--;
      end
      if (!barrier_ready[stream] && offer[stream]) n_full++;
      if (barrier_valid[stream] && barrier_ready[stream]) begin
        bar_s entry = offer_bar[stream];
        entry.push_cycle = cycle;
        if (queue[stream].size() == 0) head_cycle[stream] = cycle + 1;
        if (entry.source == BarContain) n_contains++;
        queue[stream].push_back(entry);
        held[stream]++;
        offer[stream] = 0;
      end
    end

    // completion messages
    if (msg_valid && msg_ready) begin
      int stream = int'(msg.dst);
      if (msg.src != NodeOrder || stream >= Streams) begin
        fail($sformatf("message from node %0d to node %0d", msg.src, msg.dst));
      end else if (expected[stream].size() == 0) begin
        fail($sformatf("stream %0d: message with no completion", stream));
      end else begin
        msg_s want = expected[stream].pop_front();
        if (msg.opcode != want.opcode || msg.tag != want.tag || msg.payload != PayloadBits'(want.error)) begin
          fail($sformatf(
               "stream %0d: message %s tag %0d payload %0h, expected %s tag %0d error %0d",
               stream,
               msg.opcode.name(),
               msg.tag,
               msg.payload,
               want.opcode.name(),
               want.tag,
               want.error
               ));
        end
        held[stream]--;
        n_msgs++;
      end
    end

    // lost writes as the unit sees them, kept when shown in the cycle of an arm
    for (int stream = 0; stream < Streams; stream++) new_mark[stream] = 0;
    for (int slot = 0; slot < Slots; slot++) begin
      int stream = slot_stream[slot];
      // a lost ring marks the stream at its oldest outstanding write, else at its own issue
      // position while it owes beats
      if (ring_set[stream] && slot_lost(slot) && !slot_lost_seen[slot]) begin
        crn_ring_issue_t issue = ring_issue_of(stream, slot / Ctxs);
        bit marks = burst_start[slot].size() != 0 || issue.owes;
        seq_t at = burst_start[slot].size() != 0 ? burst_start[slot][0] : issue.seq;
        if (marks && (!new_mark[stream] || at < new_seq[stream])) begin
          new_mark[stream] = 1;
          new_seq[stream]  = at;
        end
        n_ring_losses++;
      end
      slot_lost_seen[slot] = slot_lost(slot);
      if (!ring_set[stream] && slot_valid[slot] && slot_timeout[slot] && !lost[slot_stream[slot]]) begin
        lost[slot_stream[slot]] = 1;
        lost_cycle[slot_stream[slot]] = cycle;
      end
    end
    for (int stream = 0; stream < Streams; stream++) begin
      bit timed_out = 0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_valid[slot] && slot_timeout[slot] && slot_stream[slot] == stream) timed_out = 1;
      end
      if (arm[stream] && !timed_out) begin
        lost[stream] = 0;
        arm_cycle[stream] = cycle;
      end
      if (arm[stream]) begin
        lost_mark_old[stream] = lost_mark[stream];
        lost_seq_old[stream] = lost_seq[stream];
        any_arm_cycle[stream] = cycle;
        lost_mark[stream] = 0;
        write_error[stream] = 0;
        arm_seq[stream] = accepted[stream];
      end
      if (new_mark[stream] && (!lost_mark[stream] || new_seq[stream] < lost_seq[stream])) begin
        lost_mark[stream] = 1;
        lost_seq[stream]  = new_seq[stream];
      end
    end
  endtask

  // containment hooks, after the random traffic has drained: a fenced stream completes its
  // barriers without a message, and the fence of a memory port completes the barriers of its
  // streams with an error
  task automatic contain_hooks();
    int s;
    int slot;
    int port;
    int msgs;
    int dones;
    int errs;
    int waited;
    msg_s got;
    ready_percent = 100;
    s = 0;
    slot = home[s];
    if (slot < 0 || !slot_valid[slot]) begin
      fail("stream 0 has no context for the containment steps");
      return;
    end
    port = slot / Ctxs;

    // fenced stream: a flush whose writes are all acknowledged
    @(negedge clk);
    stream_fence[s] = 1'b1;
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h11, covered: floor_of(s), push_cycle: 0};
    drive();
    msgs = 0;
    dones = 0;
    repeat (60) begin
      @(posedge clk);
      cycle++;
      if (barrier_valid[s] && barrier_ready[s]) offer[s] = 0;
      if (flush_done[s] || stop_done[s]) dones++;
      if (msg_valid && msg_ready && msg.dst == NodeBits'(s)) msgs++;
      @(negedge clk);
      drive();
    end
    if (dones != 1) fail($sformatf("fenced stream: %0d completions of one flush", dones));
    if (msgs != 0) fail($sformatf("fenced stream: %0d completion messages sent", msgs));
    if (!quiet[s]) fail("fenced stream not quiet with its barrier completed");
    stream_fence[s] = 1'b0;

    // failed memory port: a stop waits on a stalled write there and completes with an error
    burst_start[slot].push_back(issued[s]);
    burst_due[slot].push_back(cycle + 100000);
    slot_stalled[slot] = 1;
    slot_stall_end[slot] = cycle + 100000;
    accepted[s] += 16;
    issued[s] += 16;
    offer[s] = 1;
    offer_bar[s] = '{flush: 0, source: BarModule, tag: 6'h12, covered: issued[s], push_cycle: 0};
    drive();
    repeat (40) begin
      @(posedge clk);
      cycle++;
      if (barrier_valid[s] && barrier_ready[s]) offer[s] = 0;
      if (stop_done[s]) fail("stop completed with its write unacknowledged");
      @(negedge clk);
      drive();
    end
    mem_fence[port] = 1'b1;
    dones = 0;
    errs = 0;
    msgs = 0;
    waited = 0;
    repeat (60) begin
      @(posedge clk);
      cycle++;
      if (stop_done[s]) begin
        dones++;
        if (done_error[s]) errs++;
        if (dones == 1) waited = 0;
      end else if (dones == 0) begin
        waited++;
      end
      if (msg_valid && msg_ready && msg.dst == NodeBits'(s)) begin
        msgs++;
        if (msg.opcode != OpStopDone || msg.tag != 6'h12 || msg.payload != PayloadBits'(1))
          fail($sformatf("failed port: message %s tag %0h payload %0h", msg.opcode.name(),
                         msg.tag, msg.payload));
      end
      @(negedge clk);
      drive();
    end
    if (dones != 1 || errs != 1)
      fail($sformatf("failed port: %0d completions, %0d with error, expected one with error",
                     dones, errs));
    if (msgs != 1) fail($sformatf("failed port: %0d completion messages", msgs));
    if (waited > 16) fail($sformatf("failed port: stop completed %0d cycles after the fence",
                                    waited));
    mem_fence[port] = 1'b0;
    n_contains++;
  endtask

  // one cycle of a directed case: the inputs set so far hold for the cycle, then the unit is checked
  task automatic step(int cycles);
    repeat (cycles) begin
      drive();
      @(posedge clk);
      cycle++;
      check();
      @(negedge clk);
      arm = '0;
    end
  endtask

  // offer a barrier whose writes are all acknowledged, once the previous one was handed over
  task automatic offer_clean(int stream, int tag, inout int count);
    if (!offer[stream]) begin
      offer[stream] = 1;
      offer_bar[stream] = '{
          flush: 1,
          source: BarModule,
          tag: MsgTagBits'(tag),
          covered: floor_of(stream),
          push_cycle: 0
      };
      count++;
    end
  endtask

  // Module 0 withholds its control-link credits, so its queue in the network stays full. The
  // completions of stream 1 must still leave and its barriers must keep being handed over.
  task automatic directed_withheld_credits();
    int blocked = 0;
    int other = 1;
    int sent_blocked = 0;
    int sent_other = 0;
    int waited = 0;
    ready_percent = 100;
    @(negedge clk);
    room_block[blocked] = 1;
    dir_done[other] = 0;
    for (int k = 0; k < 400; k++) begin
      if (sent_blocked < Depth + 4) offer_clean(blocked, 32 + sent_blocked, sent_blocked);
      if (sent_other < 3 * Depth) offer_clean(other, 16 + sent_other, sent_other);
      step(1);
    end
    if (dir_done[other] != 3 * Depth || offer[other] || queue[other].size() != 0 ||
        expected[other].size() != 0) begin
      fail($sformatf(
           "withheld credits: stream %0d completed %0d of %0d barriers, %0d messages still owed",
           other,
           dir_done[other],
           3 * Depth,
           expected[other].size()
           ));
    end
    if (held[blocked] != Depth || barrier_ready[blocked]) begin
      fail($sformatf("withheld credits: stream %0d holds %0d barriers, ready %0d", blocked,
                     held[blocked], barrier_ready[blocked]));
    end

    // the module returns its credits and the held messages leave in order
    room_block[blocked] = 0;
    while ((offer[blocked] || queue[blocked].size() != 0 || expected[blocked].size() != 0) &&
           waited < 400) begin
      step(1);
      waited++;
    end
    if (waited >= 400) fail("withheld credits: stream 0 did not drain after its credits returned");
  endtask

  // Stream 1 is re-armed while its old port still owes a write of the previous acquisition. An
  // error response to that write must not mark the new acquisition, and an error of a burst of
  // the new acquisition must.
  task automatic directed_rearm_error();
    int s = 1;
    int old_slot = -1;
    int new_slot = -1;
    seq_t owed;
    seq_t fresh;
    ready_percent = 100;
    @(negedge clk);

    // the stream's writes so far are acknowledged and its contexts retire
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && slot_stream[slot] == s) begin
        burst_start[slot].delete();
        burst_due[slot].delete();
        burst_error[slot].delete();
        error_shown[slot] = 0;
        slot_valid[slot] = 0;
      end
    end
    home[s] = -1;
    step(4);

    old_slot = free_slot(s, 1, -1);
    if (old_slot >= 0) new_slot = free_slot(s, 1, old_slot / Ctxs);
    if (old_slot < 0 || new_slot < 0) begin
      fail("re-arm: no two free contexts");
      return;
    end

    // previous acquisition, a write owed on the old port
    slot_valid[old_slot] = 1;
    slot_stream[old_slot] = s;
    slot_timeout[old_slot] = 0;
    owed = issued[s];
    burst_start[old_slot].push_back(owed);
    burst_due[old_slot].push_back(cycle + 100000);
    burst_error[old_slot].push_back(1);
    accepted[s] += 4;
    issued[s] += 4;
    step(4);

    // committed to a new port and armed, then beats of the new acquisition written there
    slot_valid[new_slot] = 1;
    slot_stream[new_slot] = s;
    slot_timeout[new_slot] = 0;
    home[s] = new_slot;
    arm[s] = 1;
    step(1);
    accepted[s] += 8;
    burst_start[new_slot].push_back(issued[s]);
    burst_due[new_slot].push_back(cycle);
    burst_error[new_slot].push_back(0);
    issued[s] += 8;
    step(3);
    void'(burst_start[new_slot].pop_front());
    void'(burst_due[new_slot].pop_front());
    void'(burst_error[new_slot].pop_front());
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h21, covered: accepted[s], push_cycle: 0};
    step(10);

    // the old port answers the owed write with SLVERR and its context retires
    dir_done[s]  = 0;
    dir_error[s] = 0;
    error_shown[old_slot] = 1;
    step(1);
    take_error(old_slot);
    slot_valid[old_slot] = 0;
    step(30);
    if (dir_done[s] != 1 || dir_error[s] != 0) begin
      fail($sformatf("re-arm: %0d completions, %0d with error, after an error of write %0h owed before the arm",
                     dir_done[s], dir_error[s], owed));
    end

    // an error of the new acquisition still marks the stream
    fresh = issued[s];
    accepted[s] += 4;
    burst_start[new_slot].push_back(fresh);
    burst_due[new_slot].push_back(cycle);
    burst_error[new_slot].push_back(1);
    issued[s] += 4;
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h22, covered: accepted[s], push_cycle: 0};
    step(4);
    dir_done[s]  = 0;
    dir_error[s] = 0;
    error_shown[new_slot] = 1;
    step(1);
    take_error(new_slot);
    step(30);
    if (dir_done[s] != 1 || dir_error[s] != 1) begin
      fail($sformatf("re-arm: %0d completions, %0d with error, after an error of write %0h",
                     dir_done[s], dir_error[s], fresh));
    end
    home[s] = -1;
    slot_valid[new_slot] = 0;
    step(4);
  endtask

  // Stream 1 is re-armed while two contexts each owe a write of the previous acquisition. Both
  // answer SLVERR in the same cycle, and the second context answers a write of the new acquisition
  // with SLVERR in the next cycle, while its first error still waits for the merge. The barrier
  // that covers the new write must complete with an error.
  task automatic directed_rearm_error_held();
    int s = 1;
    int first_slot = -1;
    int second_slot = -1;
    seq_t fresh;
    ready_percent = 100;
    @(negedge clk);

    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && slot_stream[slot] == s) begin
        burst_start[slot].delete();
        burst_due[slot].delete();
        burst_error[slot].delete();
        error_shown[slot] = 0;
        slot_valid[slot] = 0;
      end
    end
    home[s] = -1;
    step(4);

    // the first context is merged first, so the second is the one whose error waits
    first_slot = free_slot(s, 0, -1);
    if (first_slot >= 0) second_slot = free_slot(s, 0, first_slot / Ctxs);
    if (first_slot < 0 || second_slot < 0) begin
      fail("held re-arm error: no two free contexts");
      return;
    end

    // previous acquisition, one write owed on each context
    for (int k = 0; k < 2; k++) begin
      int slot = (k == 0) ? first_slot : second_slot;
      slot_valid[slot] = 1;
      slot_stream[slot] = s;
      slot_timeout[slot] = 0;
      burst_start[slot].push_back(issued[s]);
      burst_due[slot].push_back(cycle + 100000);
      burst_error[slot].push_back(1);
      accepted[s] += 4;
      issued[s] += 4;
    end
    home[s] = second_slot;
    step(4);

    // armed, then a write of the new acquisition behind the owed one on the second context
    arm[s] = 1;
    step(1);
    fresh = issued[s];
    accepted[s] += 4;
    burst_start[second_slot].push_back(fresh);
    burst_due[second_slot].push_back(cycle + 100000);
    burst_error[second_slot].push_back(1);
    issued[s] += 4;
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h24, covered: accepted[s], push_cycle: 0};
    step(6);

    // both owed writes fail together, then the new one on the second context
    dir_done[s]  = 0;
    dir_error[s] = 0;
    error_shown[first_slot] = 1;
    error_shown[second_slot] = 1;
    step(1);
    take_error(first_slot);
    take_error(second_slot);
    error_shown[second_slot] = 1;
    step(1);
    take_error(second_slot);
    step(30);
    if (dir_done[s] != 1 || dir_error[s] != 1) begin
      fail($sformatf("held re-arm error: %0d completions, %0d with error, after an error of write %0h",
                     dir_done[s], dir_error[s], fresh));
    end

    home[s] = -1;
    slot_valid[first_slot] = 0;
    slot_valid[second_slot] = 0;
    step(4);
  endtask

  // Stream 1 moves to a second context while a write below its barrier is still owed on the
  // first. A write past the barrier gets an error response first, and the barrier must still
  // complete with success once the owed write is acknowledged.
  task automatic directed_later_error();
    int s = 1;
    int old_slot = -1;
    int new_slot = -1;
    seq_t later;
    ready_percent = 100;
    @(negedge clk);

    old_slot = free_slot(s, 1, -1);
    if (old_slot >= 0) new_slot = free_slot(s, 1, old_slot / Ctxs);
    if (old_slot < 0 || new_slot < 0 || home[s] >= 0) begin
      fail("later error: no two free contexts");
      return;
    end

    // a write owed on the first context, and the barrier that covers it
    slot_valid[old_slot] = 1;
    slot_stream[old_slot] = s;
    slot_timeout[old_slot] = 0;
    home[s] = old_slot;
    arm[s] = 1;
    step(1);
    accepted[s] += 4;
    burst_start[old_slot].push_back(issued[s]);
    burst_due[old_slot].push_back(cycle + 100000);
    burst_error[old_slot].push_back(0);
    issued[s] += 4;
    offer[s] = 1;
    offer_bar[s] = '{flush: 0, source: BarModule, tag: 6'h23, covered: accepted[s], push_cycle: 0};
    step(4);

    // the stream moves on and its next write fails
    slot_valid[new_slot] = 1;
    slot_stream[new_slot] = s;
    slot_timeout[new_slot] = 0;
    home[s] = new_slot;
    later = issued[s];
    accepted[s] += 4;
    burst_start[new_slot].push_back(later);
    burst_due[new_slot].push_back(cycle);
    burst_error[new_slot].push_back(1);
    issued[s] += 4;
    step(4);
    dir_done[s]  = 0;
    dir_error[s] = 0;
    error_shown[new_slot] = 1;
    step(1);
    take_error(new_slot);
    step(10);
    if (dir_done[s] != 0) fail("later error: barrier completed before its write was acknowledged");

    // the owed write is acknowledged and its context retires
    void'(burst_start[old_slot].pop_front());
    void'(burst_due[old_slot].pop_front());
    void'(burst_error[old_slot].pop_front());
    slot_valid[old_slot] = 0;
    step(30);
    if (dir_done[s] != 1 || dir_error[s] != 0) begin
      fail($sformatf("later error: %0d completions, %0d with error, after an error of write %0h",
                     dir_done[s], dir_error[s], later));
    end

    // a new acquisition clears the error
    home[s] = -1;
    slot_valid[new_slot] = 0;
    arm[s] = 1;
    step(4);
  endtask

  // Stream 1 holds contexts on two ports. The lower port answers an error in every cycle, so the
  // merge keeps serving it, while the upper port answers the stream's last write there with an
  // error and retires. After the circuit table's four idle cycles and a reservation, the upper
  // context passes to stream 0, whose first write there also fails. Both errors must reach
  // their barriers.
  task automatic directed_handover_error();
    int s = 1;
    int t = 0;
    int low_slot;
    int high_slot;
    int run = 24;
    seq_t handed;
    ready_percent = 100;
    @(negedge clk);

    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && slot_stream[slot] == s) begin
        burst_start[slot].delete();
        burst_due[slot].delete();
        burst_error[slot].delete();
        error_shown[slot] = 0;
        slot_valid[slot] = 0;
      end
    end
    home[s] = -1;
    step(4);

    // the upper context on a port where stream 0 holds none, the lower one on a port below it;
    // where the traffic left too few free, the idle contexts of the other streams are freed first
    for (int attempt = 0; attempt < 2; attempt++) begin
      high_slot = -1;
      low_slot = -1;
      for (int slot = Slots - 1; slot >= 0 && high_slot < 0; slot--) begin
        if (!slot_valid[slot] && !port_held(t, slot / Ctxs) && slot / Ctxs > 0) high_slot = slot;
      end
      for (int slot = 0; high_slot >= 0 && slot < (high_slot / Ctxs) * Ctxs && low_slot < 0;
           slot++) begin
        if (!slot_valid[slot]) low_slot = slot;
      end
      if ((low_slot >= 0 && high_slot >= 0) || attempt > 0) break;
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_valid[slot] && slot_stream[slot] != s && slot_stream[slot] != t &&
            burst_start[slot].size() == 0 && !slot_timeout[slot]) begin
          if (home[slot_stream[slot]] == slot) home[slot_stream[slot]] = -1;
          slot_valid[slot] = 0;
        end
      end
      step(4);
    end
    if (low_slot < 0 || high_slot < 0) begin
      fail("handover: no free contexts on two ports");
      return;
    end

    // the earlier writes of stream 0 are formed and acknowledged
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && slot_stream[slot] == t) begin
        burst_start[slot].delete();
        burst_due[slot].delete();
        burst_error[slot].delete();
        error_shown[slot] = 0;
      end
    end
    gap_from[t].delete();
    gap_to[t].delete();
    issued[t] = accepted[t];
    step(4);

    // both streams start a new acquisition, so no earlier error marks them
    arm[s] = 1;
    arm[t] = 1;
    step(1);
    if (lost[t] || write_error[t] || write_error[s]) begin
      fail("handover: stream 0 or 1 still marked after the arm");
      return;
    end

    // the stream's writes: one on the upper port, a run on the lower one
    slot_valid[high_slot] = 1;
    slot_stream[high_slot] = s;
    slot_timeout[high_slot] = 0;
    slot_valid[low_slot] = 1;
    slot_stream[low_slot] = s;
    slot_timeout[low_slot] = 0;
    home[s] = low_slot;
    accepted[s] += 4;
    burst_start[high_slot].push_back(issued[s]);
    burst_due[high_slot].push_back(cycle + 100000);
    burst_error[high_slot].push_back(1);
    issued[s] += 4;
    for (int k = 0; k < run; k++) begin
      accepted[s] += 1;
      burst_start[low_slot].push_back(issued[s]);
      burst_due[low_slot].push_back(cycle + 100000);
      burst_error[low_slot].push_back(1);
      issued[s] += 1;
    end
    step(4);

    // the upper port fails the last write there while the lower one starts its run of errors
    dir_done[t]  = 0;
    dir_error[t] = 0;
    for (int k = 0; k < run; k++) begin
      error_shown[low_slot] = 1;
      if (k == 0) error_shown[high_slot] = 1;
      // retiring context freed after four idle cycles, then reserved for stream 0 for a cycle
      if (k == 5) slot_valid[high_slot] = 0;
      if (k == 7) begin
        slot_valid[high_slot] = 1;
        slot_stream[high_slot] = t;
        slot_timeout[high_slot] = 0;
        handed = issued[t];
        accepted[t] += 4;
        burst_start[high_slot].push_back(handed);
        burst_due[high_slot].push_back(cycle + 100000);
        burst_error[high_slot].push_back(1);
        issued[t] += 4;
        offer[t] = 1;
        offer_bar[t] = '{flush: 1, source: BarModule, tag: 6'h25, covered: accepted[t], push_cycle: 0};
      end
      if (k == 12) error_shown[high_slot] = 1;
      step(1);
      take_error(low_slot);
      if (k == 0 || k == 12) take_error(high_slot);
    end
    step(30);
    if (dir_done[t] != 1 || dir_error[t] != 1) begin
      fail($sformatf("handover: stream 0 %0d completions, %0d with error, after an error of write %0h",
                     dir_done[t], dir_error[t], handed));
    end

    // the stream's own barrier reports its errors too
    dir_done[s]  = 0;
    dir_error[s] = 0;
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h26, covered: accepted[s], push_cycle: 0};
    step(30);
    if (dir_done[s] != 1 || dir_error[s] != 1) begin
      fail($sformatf("handover: stream 1 %0d completions, %0d with error", dir_done[s],
                     dir_error[s]));
    end

    home[s] = -1;
    slot_valid[low_slot] = 0;
    slot_valid[high_slot] = 0;
    step(4);
  endtask

  // stream s gives up every context and starts a new acquisition with or without a ring set
  task automatic fresh_stream(int s, bit with_ring_set);
    @(negedge clk);
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot] && slot_stream[slot] == s) begin
        slot_valid[slot] = 0;
        slot_timeout[slot] = 0;
        burst_start[slot].delete();
        burst_due[slot].delete();
        burst_error[slot].delete();
      end
    end
    home[s] = -1;
    ring_set[s] = with_ring_set;
    for (int port = 0; port < Ports; port++) ring_apart[s][port] = 0;
    arm[s] = 1;
    step(8);
  endtask

  // a burst of the stream's newest beats written to one ring, answered at cycle due
  task automatic ring_write(int slot, seq_t first, longint due);
    burst_start[slot].push_back(first);
    burst_due[slot].push_back(due);
    burst_error[slot].push_back(0);
  endtask

  // the oldest write of a ring is acknowledged
  task automatic ring_ack(int slot);
    void'(burst_start[slot].pop_front());
    void'(burst_due[slot].pop_front());
    void'(burst_error[slot].pop_front());
  endtask

  // Stream 1 has a ring set with rings on two ports, and every beat is written to both. The
  // rings acknowledge independently, and a flush completes only once the later of the two has
  // acknowledged its covered writes, with success.
  task automatic directed_two_rings();
    int s = 1;
    int ring_a;
    int ring_b;
    seq_t first;
    ready_percent = 100;
    fresh_stream(s, 1);
    ring_a = free_slot(s, 0, -1);
    ring_b = (ring_a >= 0) ? free_slot(s, 1, ring_a / Ctxs) : -1;
    if (ring_a < 0 || ring_b < 0) begin
      fail("two rings: no two free contexts on different ports");
      return;
    end
    slot_valid[ring_a] = 1;
    slot_stream[ring_a] = s;
    slot_valid[ring_b] = 1;
    slot_stream[ring_b] = s;
    home[s] = ring_a;

    for (int round = 0; round < 4; round++) begin
      bit a_first = round[0];
      first = issued[s];
      accepted[s] += 16;
      ring_write(ring_a, first, 0);
      ring_write(ring_b, first, 0);
      issued[s] += 16;
      offer[s] = 1;
      offer_bar[s] = '{flush: 1, source: BarModule, tag: MsgTagBits'(40 + round),
                       covered: issued[s], push_cycle: 0};
      dir_done[s]  = 0;
      dir_error[s] = 0;
      step(20);
      if (dir_done[s] != 0) fail("two rings: flush completed with both rings owing its writes");

      // one ring answers, the other keeps its write outstanding
      ring_ack(a_first ? ring_a : ring_b);
      step(40);
      if (dir_done[s] != 0) begin
        fail($sformatf("two rings: flush completed with the ring on port %0d owing its write",
                       (a_first ? ring_b : ring_a) / Ctxs));
      end

      ring_ack(a_first ? ring_b : ring_a);
      step(20);
      if (dir_done[s] != 1 || dir_error[s] != 0) begin
        fail($sformatf("two rings: %0d completions, %0d with error, after both rings answered",
                       dir_done[s], dir_error[s]));
      end
    end
    fresh_stream(s, 0);
  endtask

  // Stream 1 has rings on two ports. The ring on the second port is lost by the fence of its port
  // with a write outstanding, while the first ring keeps writing. A flush below the lost write
  // completes with success, and every flush above it waits for the first ring and completes
  // with an error, until the stream is armed again.
  task automatic directed_ring_lost();
    int s = 1;
    int ring_a;
    int ring_b;
    int port_b;
    seq_t lost_at;
    ready_percent = 100;
    fresh_stream(s, 1);
    ring_a = free_slot(s, 0, -1);
    ring_b = (ring_a >= 0) ? free_slot(s, 1, ring_a / Ctxs) : -1;
    if (ring_a < 0 || ring_b < 0) begin
      fail("ring lost: no two free contexts on different ports");
      return;
    end
    // The lost ring goes on a port that holds no other stream, so that the fence marks no other
    // stream. The traffic has drained, and the idle streams there other than stream 0 give up
    // their contexts.
    port_b = -1;
    for (int port = Ports - 1; port >= 0 && port_b < 0; port--) begin
      bit idle_port = (port != ring_a / Ctxs) && !port_held(0, port);
      for (int c = 0; c < Ctxs; c++) begin
        if (slot_valid[port*Ctxs+c] && burst_start[port*Ctxs+c].size() != 0) idle_port = 0;
      end
      if (idle_port) port_b = port;
    end
    if (port_b < 0) begin
      fail("ring lost: no port for the lost ring");
      return;
    end
    for (int slot = port_b * Ctxs; slot < port_b * Ctxs + Ctxs; slot++) begin
      if (slot_valid[slot] && home[slot_stream[slot]] == slot) home[slot_stream[slot]] = -1;
      slot_valid[slot] = 0;
    end
    ring_b = port_b * Ctxs;
    slot_valid[ring_a] = 1;
    slot_stream[ring_a] = s;
    slot_valid[ring_b] = 1;
    slot_stream[ring_b] = s;
    home[s] = ring_a;

    // beats 0 to 15 on both rings, acknowledged by the first only, and a flush over them
    accepted[s] += 16;
    ring_write(ring_a, issued[s], 0);
    ring_write(ring_b, issued[s], 0);
    issued[s] += 16;
    ring_ack(ring_a);
    dir_done[s]  = 0;
    dir_error[s] = 0;

    // beats 16 to 31, acknowledged by both
    lost_at = issued[s];
    accepted[s] += 16;
    issued[s] += 16;
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h30, covered: lost_at, push_cycle: 0};
    step(20);
    if (dir_done[s] != 0) fail("ring lost: flush completed with the second ring owing its write");

    // the second ring's oldest write is acknowledged, the next one stays outstanding there
    ring_write(ring_b, lost_at, 0);
    ring_ack(ring_b);
    dir_done[s]  = 0;
    dir_error[s] = 0;
    step(20);
    if (dir_done[s] != 1 || dir_error[s] != 0) begin
      fail($sformatf("ring lost: first flush gave %0d completions, %0d with error",
                     dir_done[s], dir_error[s]));
    end

    // The second port fails with beats 16 to 31 outstanding there, while a change to a single
    // ring waits for its hand-over. The stream keeps its ring set until then.
    pending_change[s] = 1;
    pending_ring_set[s] = 0;
    step(2);
    mem_fence[port_b] = 1'b1;
    step(2);

    // beats 32 to 47 go to the first ring only and stay outstanding, and a flush covers them
    accepted[s] += 16;
    ring_write(ring_a, issued[s], 0);
    issued[s] += 16;
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h31, covered: issued[s], push_cycle: 0};
    dir_done[s]  = 0;
    dir_error[s] = 0;
    step(40);
    if (dir_done[s] != 0) fail("ring lost: flush completed while the live ring owed its write");
    ring_ack(ring_a);
    step(20);
    if (dir_done[s] != 1 || dir_error[s] != 1) begin
      fail($sformatf("ring lost: flush over the lost write gave %0d completions, %0d with error",
                     dir_done[s], dir_error[s]));
    end

    // the change is dropped, and the lost ring's context is freed by the clear of its port, and the
    // mark stays
    pending_change[s] = 0;
    mem_fence[port_b] = 1'b0;
    slot_valid[ring_b] = 0;
    burst_start[ring_b].delete();
    burst_due[ring_b].delete();
    burst_error[ring_b].delete();
    accepted[s] += 8;
    ring_write(ring_a, issued[s], 0);
    issued[s] += 8;
    ring_ack(ring_a);
    offer[s] = 1;
    offer_bar[s] = '{flush: 0, source: BarModule, tag: 6'h32, covered: issued[s], push_cycle: 0};
    dir_done[s]  = 0;
    dir_error[s] = 0;
    step(20);
    if (dir_done[s] != 1 || dir_error[s] != 1) begin
      fail($sformatf("ring lost: later stop gave %0d completions, %0d with error", dir_done[s],
                     dir_error[s]));
    end

    // an arm clears the mark
    arm[s] = 1;
    step(4);
    accepted[s] += 8;
    ring_write(ring_a, issued[s], 0);
    issued[s] += 8;
    ring_ack(ring_a);
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h33, covered: issued[s], push_cycle: 0};
    dir_done[s]  = 0;
    dir_error[s] = 0;
    step(20);
    if (dir_done[s] != 1 || dir_error[s] != 0) begin
      fail($sformatf("ring lost: flush after the arm gave %0d completions, %0d with error",
                     dir_done[s], dir_error[s]));
    end
    fresh_stream(s, 0);
  endtask

  // Stream 1 has rings on two ports, and the context of the first shows a response timeout while
  // it owes nothing, with two beats accepted and none issued, so the loss marks the stream at the
  // issued count. An arm in the next cycle drops that mark, and a stop over the two beats, written
  // and acknowledged on the second ring, completes with success. A loss shown in the cycle of the
  // arm is kept, and the same stop then completes with an error.
  task automatic directed_loss_at_arm();
    int s = 1;
    int ring_a;
    int ring_b;
    seq_t first;
    ready_percent = 100;
    for (int same_cycle = 0; same_cycle < 2; same_cycle++) begin
      fresh_stream(s, 1);
      ring_a = free_slot(s, 0, -1);
      ring_b = (ring_a >= 0) ? free_slot(s, 1, ring_a / Ctxs) : -1;
      if (ring_a < 0 || ring_b < 0) begin
        fail("loss at arm: no two free contexts on different ports");
        return;
      end
      slot_valid[ring_a] = 1;
      slot_stream[ring_a] = s;
      slot_valid[ring_b] = 1;
      slot_stream[ring_b] = s;
      home[s] = ring_b;
      step(4);

      first = issued[s];
      accepted[s] += 2;
      slot_timeout[ring_a] = 1;
      if (same_cycle) arm[s] = 1;
      step(1);
      if (!same_cycle) begin
        arm[s] = 1;
        step(1);
      end
      step(2);

      ring_write(ring_b, first, 0);
      issued[s] += 2;
      ring_ack(ring_b);
      offer[s] = 1;
      offer_bar[s] = '{flush: 0, source: BarModule, tag: MsgTagBits'(50 + same_cycle),
                       covered: issued[s], push_cycle: 0};
      dir_done[s]  = 0;
      dir_error[s] = 0;
      step(20);
      if (dir_done[s] != 1 || dir_error[s] != same_cycle) begin
        fail($sformatf("loss %s the arm: stop gave %0d completions, %0d with error, expected 1, %0d",
                       same_cycle ? "in the cycle of" : "before", dir_done[s], dir_error[s],
                       same_cycle));
      end
    end
    fresh_stream(s, 0);
  endtask

  // A port for a ring that is to be lost, other than avoid_port, where stream 0 holds no context
  // and no context owes a write, so that its fence marks no other stream. The idle contexts there
  // are given up. Returns -1 when there is none.
  function automatic int lone_port(int avoid_port);
    for (int port = Ports - 1; port >= 0; port--) begin
      bit idle_port = (port != avoid_port) && !port_held(0, port);
      for (int c = 0; c < Ctxs; c++) begin
        if (slot_valid[port*Ctxs+c] && burst_start[port*Ctxs+c].size() != 0) idle_port = 0;
      end
      if (idle_port) begin
        for (int slot = port * Ctxs; slot < port * Ctxs + Ctxs; slot++) begin
          if (slot_valid[slot] && home[slot_stream[slot]] == slot) home[slot_stream[slot]] = -1;
          slot_valid[slot] = 0;
        end
        return port;
      end
    end
    return -1;
  endfunction

  // the ring of stream s on a port, apart from the stream's issued count
  task automatic set_ring(int s, int port, bit owes, seq_t pos);
    ring_apart[s][port] = 1;
    ring_owes[s][port] = owes;
    ring_pos[s][port] = pos;
  endtask

  // Stream 1 has rings on two ports. The first lags and has issued none of beats 0 to 15, so the
  // stream's issued count stays at beat 0, while the second has written all 16 and had them
  // acknowledged. The second port is fenced with nothing outstanding there, and a flush after
  // beat 7, which lies between the issued count and the lost ring's own position, must complete
  // with success once the first ring has written its beats. A flush after beat 23, past the lost
  // ring's position, completes with an error.
  task automatic directed_lagging_ring_lost();
    int s = 1;
    int ring_a;
    int ring_b;
    int port_a;
    int port_b;
    seq_t first;
    ready_percent = 100;
    fresh_stream(s, 1);
    ring_a = free_slot(s, 0, -1);
    port_b = (ring_a >= 0) ? lone_port(ring_a / Ctxs) : -1;
    if (ring_a < 0 || port_b < 0) begin
      fail("lagging ring lost: no two ports for the rings");
      return;
    end
    port_a = ring_a / Ctxs;
    ring_b = port_b * Ctxs;
    slot_valid[ring_a] = 1;
    slot_stream[ring_a] = s;
    slot_valid[ring_b] = 1;
    slot_stream[ring_b] = s;
    home[s] = ring_a;

    first = issued[s];
    accepted[s] += 16;
    set_ring(s, port_a, 1, first);
    set_ring(s, port_b, 1, first);
    step(1);
    ring_write(ring_b, first, 0);
    set_ring(s, port_b, 1, first + 16);
    step(4);
    ring_ack(ring_b);
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h34, covered: first + 8, push_cycle: 0};
    dir_done[s]  = 0;
    dir_error[s] = 0;
    step(10);
    if (dir_done[s] != 0) fail("lagging ring lost: flush completed before the first ring wrote");

    mem_fence[port_b] = 1'b1;
    step(6);
    ring_write(ring_a, first, 0);
    set_ring(s, port_a, 1, first + 16);
    issued[s] = first + 16;
    step(4);
    ring_ack(ring_a);
    step(20);
    if (dir_done[s] != 1 || dir_error[s] != 0) begin
      fail($sformatf("lagging ring lost: flush below the lost ring's position gave %0d completions, %0d with error, expected 1, 0",
                     dir_done[s], dir_error[s]));
    end

    // beats 16 to 23 go to the first ring alone, and a flush over them reports the lost ring
    accepted[s] += 8;
    ring_write(ring_a, issued[s], 0);
    issued[s] += 8;
    set_ring(s, port_a, 1, issued[s]);
    dir_done[s]  = 0;
    dir_error[s] = 0;
    offer[s] = 1;
    offer_bar[s] = '{flush: 1, source: BarModule, tag: 6'h35, covered: issued[s], push_cycle: 0};
    step(4);
    ring_ack(ring_a);
    step(20);
    if (dir_done[s] != 1 || dir_error[s] != 1) begin
      fail($sformatf("lagging ring lost: flush past the lost ring's position gave %0d completions, %0d with error, expected 1, 1",
                     dir_done[s], dir_error[s]));
    end

    mem_fence[port_b] = 1'b0;
    slot_valid[ring_b] = 0;
    fresh_stream(s, 0);
  endtask

  // Stream 1 writes beats 0 to 15 to a ring on one port, which lags and has issued none of them,
  // and has a removed ring that still retires on a second port. The removed ring ends at beat 8
  // and has written and had acknowledged every one of its beats, or it ends at beat 12 and has
  // written beats 0 to 7 only. Its port is fenced with nothing outstanding there. Flushes after
  // beat 3 and after beat 15 complete with success once the live ring has written its beats when
  // the removed ring owed nothing, and the second completes with an error when it owed beats 8 to
  // 11.
  task automatic directed_retiring_ring_lost();
    int s = 1;
    int ring_a;
    int ring_b;
    int port_a;
    int port_b;
    seq_t first;
    ready_percent = 100;
    for (int owed = 0; owed < 2; owed++) begin
      fresh_stream(s, 1);
      ring_a = free_slot(s, 0, -1);
      port_b = (ring_a >= 0) ? lone_port(ring_a / Ctxs) : -1;
      if (ring_a < 0 || port_b < 0) begin
        fail("retiring ring lost: no two ports for the rings");
        return;
      end
      port_a = ring_a / Ctxs;
      ring_b = port_b * Ctxs;
      slot_valid[ring_a] = 1;
      slot_stream[ring_a] = s;
      slot_valid[ring_b] = 1;
      slot_stream[ring_b] = s;
      home[s] = ring_a;

      first = issued[s];
      accepted[s] += 16;
      set_ring(s, port_a, 1, first);
      set_ring(s, port_b, 1, first);
      step(1);
      ring_write(ring_b, first, 0);
      set_ring(s, port_b, owed, first + 8);
      step(4);
      ring_ack(ring_b);
      offer[s] = 1;
      offer_bar[s] = '{flush: 1, source: BarModule, tag: MsgTagBits'(54 + 2 * owed),
                       covered: first + 4, push_cycle: 0};
      step(2);
      offer[s] = 1;
      offer_bar[s] = '{flush: 1, source: BarModule, tag: MsgTagBits'(55 + 2 * owed),
                       covered: first + 16, push_cycle: 0};
      dir_done[s]  = 0;
      dir_error[s] = 0;
      step(10);
      if (dir_done[s] != 0) fail("retiring ring lost: flush completed before the live ring wrote");

      mem_fence[port_b] = 1'b1;
      step(6);
      ring_write(ring_a, first, 0);
      set_ring(s, port_a, 1, first + 16);
      issued[s] = first + 16;
      step(4);
      ring_ack(ring_a);
      step(20);
      if (dir_done[s] != 2 || dir_error[s] != owed) begin
        fail($sformatf("retiring ring lost %s: %0d completions, %0d with error, expected 2, %0d",
                       owed ? "owing beats" : "owing nothing", dir_done[s], dir_error[s], owed));
      end
      mem_fence[port_b] = 1'b0;
      slot_valid[ring_b] = 0;
    end
    fresh_stream(s, 0);
  endtask

  // Stream 1 has one ring and no ring set. Its context shows a response timeout for a few cycles
  // and is then cleared by the containment of its port. An arm in the first cycle without the
  // timeout starts a new acquisition without the loss, and a flush over new writes completes
  // with success. An arm in the last cycle of the timeout keeps the loss, and the flush completes
  // with an error.
  task automatic directed_arm_after_timeout();
    int s = 1;
    int slot;
    ready_percent = 100;
    for (int same_cycle = 0; same_cycle < 2; same_cycle++) begin
      fresh_stream(s, 0);
      slot = free_slot(s, 0, -1);
      if (slot < 0) begin
        fail("arm after timeout: no free context");
        return;
      end
      slot_valid[slot] = 1;
      slot_stream[slot] = s;
      home[s] = slot;
      accepted[s] += 4;
      ring_write(slot, issued[s], cycle + 100000);
      issued[s] += 4;
      step(4);

      slot_timeout[slot] = 1;
      step(3);
      if (same_cycle) begin
        arm[s] = 1;
        step(1);
      end
      slot_timeout[slot] = 0;
      slot_valid[slot] = 0;
      burst_start[slot].delete();
      burst_due[slot].delete();
      burst_error[slot].delete();
      home[s] = -1;
      if (!same_cycle) arm[s] = 1;
      step(1);
      step(4);

      slot = free_slot(s, 0, -1);
      if (slot < 0) begin
        fail("arm after timeout: no free context after the clear");
        return;
      end
      slot_valid[slot] = 1;
      slot_stream[slot] = s;
      home[s] = slot;
      accepted[s] += 4;
      ring_write(slot, issued[s], 0);
      issued[s] += 4;
      dir_done[s]  = 0;
      dir_error[s] = 0;
      offer[s] = 1;
      offer_bar[s] = '{flush: 1, source: BarModule, tag: MsgTagBits'(58 + same_cycle),
                       covered: issued[s], push_cycle: 0};
      step(4);
      ring_ack(slot);
      step(20);
      if (dir_done[s] != 1 || dir_error[s] != same_cycle) begin
        fail($sformatf("arm %s: flush gave %0d completions, %0d with error, expected 1, %0d",
                       same_cycle ? "in the last cycle of a timeout" : "after a timeout ended",
                       dir_done[s], dir_error[s], same_cycle));
      end
    end
    fresh_stream(s, 0);
  endtask

  function automatic bit drained();
    for (int stream = 0; stream < Streams; stream++) begin
      if (queue[stream].size() != 0 || expected[stream].size() != 0 || offer[stream]) return 0;
    end
    return !msg_valid;
  endfunction

  task automatic set_mix(int phase);
    accept_percent = 40;
    barrier_percent = 6;
    issue_percent = 50;
    ready_percent = 80;
    stall_percent = 2;
    timeout_percent = 0;
    move_percent = 4;
    contain_percent = 0;
    arm_percent = 2;
    jump_percent = 2;
    error_permille = 2;
    case (phase % 5)
      1: begin
        ready_percent   = 10;
        barrier_percent = 30;
      end
      2: begin
        timeout_percent = 40;
        contain_percent = 30;
        arm_percent = 8;
      end
      3: begin
        stall_percent  = 20;
        jump_percent   = 20;
        issue_percent  = 90;
        error_permille = 30;
      end
      4: begin
        ready_percent = 100;
        barrier_percent = 15;
        move_percent = 20;
      end
      default: ;
    endcase
  endtask

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    cycle = 0;
    active_streams = Streams > 6 ? 6 : Streams - 1;
    set_mix(0);
    rst_n = 0;
    env_reset();
    drive();
    arm = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    // a barrier in the first cycle after reset, on every stream
    for (int stream = 0; stream < active_streams; stream++) begin
      offer[stream] = 1;
      offer_bar[stream] = '{
          flush: 1,
          source: BarRegister,
          tag: '0,
          covered: accepted[stream],
          push_cycle: 0
      };
    end
    drive();

    // +directed runs only the directed cases after the first barriers
    directed = $test$plusargs("directed");
    for (int phase = 0; cycle < RunCycles && !directed; phase++) begin
      set_mix(phase);
      repeat (RunCycles / 10) begin
        @(posedge clk);
        cycle++;
        check();
        @(negedge clk);
        if (cycle == 40) begin
          // a long gap: an old write held while the count runs 2^32 beats past it
          slot_stalled[home[0]]   = 1;
          slot_stall_end[home[0]] = cycle + 1500;
          jump(0, 64'h1_0000_0011);
          stimulus(0);
        end else if (phase == 6 && cycle % 1000 == 0) begin
          // reset in mid-traffic, and a barrier in its first cycle after
          rst_n = 0;
          env_reset();
          drive();
          repeat (2) @(negedge clk);
          rst_n = 1;
          n_resets++;
          for (int stream = 0; stream < active_streams; stream++) begin
            offer[stream] = 1;
            offer_bar[stream] = '{
                flush: 0,
                source: BarModule,
                tag: MsgTagBits'(stream),
                covered: accepted[stream],
                push_cycle: 0
            };
          end
        end else begin
          stimulus(0);
        end
        drive();
      end
    end

    // drain
    ready_percent = 100;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_stalled[slot] = 0;
    end
    while (!drained()) begin
      if (cycle == RunCycles + 5000) begin
        for (int stream = 0; stream < Streams; stream++) begin
          $display(
              "stream %0d: %0d queued, %0d messages, offer %0d ready %0d, floor %0h issued %0h accepted %0d home %0d lost %0d",
              stream, queue[stream].size(), expected[stream].size(), offer[stream],
              barrier_ready[stream], floor_of(stream), issued[stream], accepted[stream],
              home[stream], lost[stream]);
          if (queue[stream].size() != 0) $display("  head %0h", queue[stream][0].covered);
        end
      end
      @(posedge clk);
      cycle++;
      check();
      @(negedge clk);
      stimulus(1);
      drive();
    end
    repeat (10) begin
      @(posedge clk);
      cycle++;
      check();
    end
    // A stream left without a context by the traffic still holds accepted beats that were never
    // issued. They are written and acknowledged at once, so that every directed case starts from
    // a stream whose barriers can complete.
    @(negedge clk);
    for (int stream = 0; stream < Streams; stream++) begin
      if (issued[stream] < accepted[stream]) issued[stream] = accepted[stream];
    end
    step(8);
    directed_withheld_credits();
    directed_rearm_error();
    directed_rearm_error_held();
    directed_later_error();
    directed_handover_error();
    directed_two_rings();
    directed_ring_lost();
    directed_loss_at_arm();
    directed_lagging_ring_lost();
    directed_retiring_ring_lost();
    directed_arm_after_timeout();
    contain_hooks();

    $display(
        "tb_crn_order: %0d completions (%0d with error), %0d messages, %0d moves, %0d timeouts, %0d containments, %0d jumps, %0d cycles waiting past a gap, %0d cycles with the queue full, %0d resets",
        n_done, n_error, n_msgs, n_moves, n_timeouts, n_contains, n_jumps, n_long_waits, n_full,
        n_resets);
    $display(
        "tb_crn_order: %0d write error responses, %0d completions covering one, %0d clean completions after one",
        n_write_errors, n_error_covered, n_error_clean);
    $display(
        "tb_crn_order: %0d rings lost, %0d completions covering a lost write, %0d clean completions after a loss",
        n_ring_losses, n_lost_covered, n_lost_clean);
    if (!directed && (n_done < 500 || n_error == 0 || n_moves == 0 || n_timeouts == 0 || n_full == 0 ||
        n_jumps == 0 || n_long_waits == 0 || n_resets == 0 || n_error_covered == 0 ||
        n_error_clean == 0)) begin
      fail("traffic did not reach every case");
    end
    if (!directed && active_streams > 3 &&
        (n_ring_losses == 0 || n_lost_covered == 0 || n_lost_clean == 0)) begin
      fail("traffic did not reach every case of a lost ring");
    end
    if (errors != 0) $fatal(1, "tb_crn_order: %0d errors", errors);
    $display("TEST PASSED crn_order seed=%0d", seed);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_crn_order: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
