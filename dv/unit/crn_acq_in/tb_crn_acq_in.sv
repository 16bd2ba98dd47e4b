module tb_crn_acq_in;

  import crn_pkg::*;

  localparam crn_cfg_t Cfg = CrnCfgFull;
  localparam int unsigned StreamId = 3;
  localparam int unsigned BulkCredits = Cfg.bulk_credits;
  localparam int unsigned RespCredits = Cfg.resp_credits;
  localparam int unsigned BufBeats = Cfg.seg_buf_beats;
  localparam int unsigned BacklogBits = $clog2(BufBeats) + 1;
  localparam int unsigned PacedClasses = 4;
  localparam int unsigned EventClasses = 3;
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned PhaseWatchdog = 200_000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned MaxOutstanding = 48;
  localparam int unsigned Rings = Cfg.mem_ports;

  int unsigned paced_depth[PacedClasses] = '{
      Cfg.barrier_credits,
      Cfg.event_credits,
      Cfg.event_credits,
      Cfg.event_credits
  };

  // dut
  logic clk;
  logic rst_n;
  logic link_valid;
  logic [DataBits-1:0] link_data;
  crn_acq_side_t link_side;
  crn_acq_credit_t link_credit;
  logic resp_valid;
  crn_ctl_msg_t resp_msg;
  logic resp_ready;
  logic [EventClasses-1:0] event_valid;
  crn_ctl_msg_t [EventClasses-1:0] event_msg;
  logic [EventClasses-1:0] event_ready;
  logic barrier_valid;
  crn_barrier_t barrier;
  logic barrier_ready;
  logic [PacedClasses-1:0] pace_req;
  logic [PacedClasses-1:0] pace_grant;
  logic trig_sent;
  logic [63:0] trig_ts;
  crn_circ_entry_t entry_next;
  logic entry_pending;
  logic entry_apply;
  logic arm;
  logic stop;
  logic flush;
  logic [1:0] reg_return;
  logic [Rings-1:0] desc_valid;
  crn_desc_t [Rings-1:0] desc;
  logic [Rings-1:0] issue;
  logic [Rings-1:0][4:0] issue_beats;
  logic [Rings-1:0][BacklogBits-1:0] backlog;
  logic [Rings-1:0] wdat_valid;
  logic [Rings-1:0][DataBits-1:0] wdat_data;
  logic [Rings-1:0] wdat_last;
  logic [Rings-1:0] wdat_ready;
  logic [Cfg.mem_ports-1:0] port_busy;
  logic [SeqBits-1:0] accepted_seq;
  logic [SeqBits-1:0] issued_seq;
  crn_ring_issue_t [Rings-1:0] ring_issue;
  logic stop_done;
  logic done_error;
  crn_stream_state_e state;
  crn_trig_rec_t trig_rec;
  logic [31:0] stat_discard;
  crn_acq_stat_t stat;

  // containment hooks
  logic fence = 1'b0;
  logic clear = 1'b0;
  logic teardown = 1'b0;
  logic [Rings-1:0] ring_lost = '0;
  crn_ack_state_t [Rings-1:0] ring_ack = '0;
  logic [Cfg.mem_ports-1:0] mem_fence = '0;
  logic [Cfg.mem_ports-1:0] mem_quiet = '0;
  logic quiet;
  // a processing copy taken at random keeps the read port shared with the memory reader
  logic pe_pkt_ready;
  logic [4:0] pe_pkt_len;
  logic pe_beat_valid;
  logic [1:0] pe_gap_valid;
  logic pe_abort;
  logic pe_take;
  logic pe_pop;
  int pe_owed;

  assign pe_pop = pe_beat_valid && pe_take && (pe_owed != 0);

  always_ff @(posedge clk) begin
    pe_take <= ($urandom_range(0, 3) != 0);
    if (!rst_n || pe_abort) pe_owed <= 0;
    else pe_owed <= pe_owed + ((pe_pkt_ready && pe_take) ? int'(pe_pkt_len) : 0) - int'(pe_pop);
  end

  crn_acq_in #(
      .Cfg   (Cfg),
      .Stream(StreamId)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_valid_i   (link_valid),
      .link_data_i    (link_data),
      .link_side_i    (link_side),
      .link_credit_o  (link_credit),
      .resp_valid_o   (resp_valid),
      .resp_msg_o     (resp_msg),
      .resp_ready_i   (resp_ready),
      .event_valid_o  (event_valid),
      .event_msg_o    (event_msg),
      .event_ready_i  (event_ready),
      .barrier_valid_o(barrier_valid),
      .barrier_o      (barrier),
      .barrier_ready_i(barrier_ready),
      .pace_req_o     (pace_req),
      .pace_grant_i   (pace_grant),
      .trig_sent_i    (trig_sent),
      .trig_ts_i      (trig_ts),
      .entry_next_i   (entry_next),
      .entry_pending_i(entry_pending),
      .entry_apply_o  (entry_apply),
      .arm_i          (arm),
      .stop_i         (stop),
      .flush_i        (flush),
      .reg_return_o   (reg_return),
      .desc_valid_o   (desc_valid),
      .desc_o         (desc),
      .issue_i        (issue),
      .issue_beats_i  (issue_beats),
      .backlog_o      (backlog),
      .wdat_valid_o   (wdat_valid),
      .wdat_data_o    (wdat_data),
      .wdat_last_o    (wdat_last),
      .wdat_ready_i   (wdat_ready),
      .port_busy_o    (port_busy),
      .pe_pkt_ready_o (pe_pkt_ready),
      .pe_pkt_port_o  (),
      .pe_pkt_len_o   (pe_pkt_len),
      .pe_backlog_o   (),
      .pe_pkt_grant_i (pe_pkt_ready && pe_take),
      .pe_beat_valid_o(pe_beat_valid),
      .pe_beat_data_o (),
      .pe_beat_pop_i  (pe_pop),
      .pe_abort_o     (pe_abort),
      .pe_gap_valid_o (pe_gap_valid),
      .pe_gap_seq_o   (),
      .pe_gap_ready_i (pe_gap_valid & {2{pe_take}}),
      .pe_fence_i     ('0),
      .pe_busy_o      (),
      .accepted_seq_o (accepted_seq),
      .issued_seq_o   (issued_seq),
      .ring_issue_o   (ring_issue),
      .stop_done_i    (stop_done),
      .done_error_i   (done_error),
      .state_o        (state),
      .trig_rec_o     (trig_rec),
      .stat_discard_o (stat_discard),
      .stat_o         (stat),
      .fence_i        (fence),
      .clear_i        (clear),
      .quiet_o        (quiet),
      .teardown_i     (teardown),
      .ring_lost_i    (ring_lost),
      .ring_ack_i     (ring_ack),
      .mem_fence_i    (mem_fence),
      .mem_quiet_i    (mem_quiet)
  );

  // common

  int unsigned errors;
  longint unsigned cycle;
  longint unsigned epoch_start;
  int unsigned seed;

  function automatic void fail(string what);
    errors++;
    $error("tb_crn_acq_in cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) $fatal(1, "tb_crn_acq_in: stopped after %0d errors", errors);
  endfunction

  // own generator, so a seed gives the same run in every simulator
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + (rand32() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic logic [DataBits-1:0] beat_pattern(longint unsigned uid);
    logic [DataBits-1:0] value;
    longint unsigned mix;
    mix = uid * 64'h9e37_79b9_7f4a_7c15 + 64'h1234_5678;
    value[63:0] = uid;
    value[127:64] = ~uid;
    for (int unsigned word = 2; word < DataBits / 64; word++) begin
      mix = mix ^ (mix >> 29);
      mix = mix * 64'hbf58_476d_1ce4_e5b9 + longint'(word);
      value[word*64+:64] = mix;
    end
    return value;
  endfunction

  // knobs set by the phase sequence
  int unsigned k_bulk_percent;
  int unsigned k_ctl_percent;
  int unsigned k_max_packet;
  bit k_bulk_on;
  bit k_ctl_on;
  bit k_bar_flits_on;
  bit k_random_marks;
  int unsigned k_error_percent;
  int unsigned k_issue_percent;
  int unsigned k_wready_percent;
  int unsigned k_long_stall_percent;
  int unsigned k_long_stall_min;
  int unsigned k_long_stall_max;
  int unsigned k_short_stall_percent;
  int unsigned k_bready_percent;
  int unsigned k_grant_percent;
  int unsigned k_resp_ready_percent;
  int unsigned k_event_ready_percent;
  int unsigned k_trig_gap;
  bit k_wait_bursts;
  bit k_hold_done;
  int unsigned k_done_delay_min;

  // directed steps: no bulk beat past bulk_stop_at, no issue at or past issue_limit
  int unsigned bulk_stop_at;
  longint unsigned issue_limit;

  // record of the link since the last reset, in link order
  typedef struct {
    longint unsigned uid;
    bit mark;
    logic [63:0] ts;
  } sent_beat_t;

  typedef struct {
    int unsigned pos;
    longint unsigned cyc;
    bit stop;
    logic [MsgTagBits-1:0] tag;
    bit contain;
    bit teardown;
    logic [LocalAddrBits-1:0] last_addr;
    logic [MemPortBits-1:0] ring;
  } mod_bar_t;

  typedef struct {
    int unsigned pos;
    longint unsigned cyc;
    bit enable;
    crn_circ_entry_t entry;
    logic [Rings-1:0] live;
  } arm_rec_t;

  typedef struct {
    bit stop;
    longint unsigned cyc;
    int unsigned lo;
    int unsigned hi;
  } reg_bar_t;

  typedef struct {
    crn_circ_entry_t entry;
    int unsigned lo;
    int unsigned hi;
    longint unsigned seq;
    longint unsigned cyc;
  } apply_rec_t;

  // a ring lost with its memory port, at a link position, with the record's address expected
  typedef struct {
    int unsigned pos;
    logic [MemPortBits-1:0] ring;
    logic [MemPortBits-1:0] addr_ring;
    logic [LocalAddrBits-1:0] last_addr;
  } loss_t;

  sent_beat_t sent[$];
  loss_t losses[$];
  mod_bar_t mod_bars[$];
  arm_rec_t arms[$];
  reg_bar_t reg_bars[$];
  apply_rec_t run_applies[$];
  int unsigned bulk_pulses_seen;
  int unsigned sent_hist[$];
  int unsigned wdat_hist[$];

  // observed at the dut outputs
  typedef struct {
    logic [LocalAddrBits-1:0] addr;
    longint unsigned uid;
    logic [MemPortBits-1:0] port;
  } write_t;

  typedef struct {
    longint unsigned seq;
    longint unsigned end_seq;
    logic [LocalAddrBits-1:0] addr;
    logic [MemPortBits-1:0] port;
  } gap_t;

  typedef struct {
    int unsigned cyc;
    int unsigned period;
    int unsigned from_count;
    int unsigned to_count;
  } drop_event_t;

  write_t writes[Rings][longint unsigned];
  gap_t obs_gaps[$];
  gap_t obs_gaps_ring[Rings][$];
  longint unsigned obs_gap_issue[longint unsigned];
  crn_barrier_t obs_bars[$];
  crn_barrier_t obs_reg_bars[$];
  drop_event_t drop_events[$];
  int unsigned drop_period_now;
  int unsigned drop_last;

  // ---------------------------------------------------------------------------------------------
  // link driver; the flit for the next cycle is built here and driven by the clocked block

  int unsigned bulk_cr;
  int unsigned paced_cr[PacedClasses];
  int since_reset;
  bit [PacedClasses-1:0] take_prev;
  int unsigned resp_out;
  bit pkt_open;
  int unsigned pkt_left;
  int unsigned pkt_beats;
  longint unsigned uid_next;
  int unsigned mark_plan[$];
  int unsigned mark_plan_trig[$];
  mod_bar_t bar_plan[$];
  int unsigned bad_bulk_returns;
  int unsigned flits_malformed;
  int unsigned flits_overflow;
  int unsigned ctl_in_packet;

  // statistics events: the port's counts against the flits sent since reset and the model's gaps
  int unsigned ctl_taken[CtlClasses];
  int unsigned preempt_taken;
  int unsigned stat_bulk;
  int unsigned stat_packets;
  int unsigned stat_ctl[CtlClasses];
  int unsigned stat_preempt;
  int unsigned stat_gaps;
  int unsigned stat_gap_beats;
  int unsigned packets_sent;
  int unsigned stat_checks;
  bit rx_open_after_drop;
  int unsigned ctl_before_last;
  int unsigned stop_in_packet;
  int unsigned mid_drops_checked;
  int unsigned first_drops_checked;
  int unsigned merged_gaps;
  int unsigned reg_stops_running;
  int unsigned queue_full_holds;
  int unsigned held_bars_checked;
  int unsigned hold_cycles;
  int unsigned bulk_overflows;
  int unsigned event_overflows;
  int unsigned bulk_zero_cycles;
  bit overlong_packet;
  crn_ctl_msg_t exp_resp[$];
  longint unsigned exp_resp_cycle[$];
  crn_ctl_msg_t exp_event[EventClasses][$];
  logic [63:0] trig_table[$];
  int unsigned trig_wait;

  bit k_junk;
  bit fence_soon;
  // the stream drains the queue of a failed memory port itself
  bit port_lost;
  int unsigned junk_sent;
  logic next_valid;
  logic [DataBits-1:0] next_data;
  crn_acq_side_t next_side;

  // response flits of a directed step, each with whether it must come out
  crn_ctl_msg_t dir_resp[$];
  bit dir_resp_kept[$];

  function automatic crn_ctl_msg_t make_msg(crn_opcode_e opcode);
    crn_ctl_msg_t msg;
    msg.opcode = opcode;
    msg.src = NodeBits'(StreamId);
    msg.dst = NodeHost;
    msg.tag = MsgTagBits'(rand32());
    msg.payload = {PayloadBits'(uid_next), 12'(rand32())};
    uid_next++;
    return msg;
  endfunction

  function automatic void put_flit(logic [DataBits-1:0] data, crn_acq_side_t side);
    next_valid = 1'b1;
    next_data  = data;
    next_side  = side;
  endfunction

  function automatic crn_acq_side_t ctl_side(int unsigned cls);
    crn_acq_side_t side;
    side = '0;
    side.ctl = 1'b1;
    side.cls = crn_ctl_class_e'(cls);
    side.first = 1'b1;
    side.last = 1'b1;
    return side;
  endfunction

  function automatic bit barrier_flit_ready();
    return bar_plan.size() != 0 && bar_plan[0].pos <= sent.size() && paced_cr[0] != 0;
  endfunction

  // one control flit of a class that holds a credit
  function automatic bit send_ctl_flit(bit barriers_allowed);
    crn_ctl_msg_t msg;
    int unsigned  cls;
    int unsigned  tries;
    for (tries = 0; tries < 6; tries++) begin
      cls = pick(0, 4);
      if (cls == 0 && resp_out < RespCredits) break;
      if (cls == 1 && barriers_allowed && barrier_flit_ready()) break;
      if (cls >= 2 && paced_cr[cls-1] != 0) break;
    end
    if (tries == 6) return 1'b0;
    if (cls == 0) begin
      msg = make_msg(chance(50) ? OpRegReadResp : OpRegWriteResp);
      resp_out++;
      exp_resp.push_back(msg);
      exp_resp_cycle.push_back(cycle);
    end else if (cls == 1) begin
      msg = make_msg(bar_plan[0].stop ? OpStop : OpFlush);
      msg.tag = bar_plan[0].tag;
      paced_cr[0]--;
      mod_bars.push_back('{pos: sent.size(), cyc: cycle, stop: bar_plan[0].stop,
                         tag: bar_plan[0].tag, contain: 1'b0, teardown: 1'b0, last_addr: '0, ring: '0});
      void'(bar_plan.pop_front());
    end else begin
      msg = make_msg(OpEvent);
      paced_cr[cls-1]--;
      exp_event[cls-2].push_back(msg);
    end
    if (pkt_open) ctl_in_packet++;
    ctl_taken[cls]++;
    if (pkt_open || rx_open_after_drop) preempt_taken++;
    if (pkt_open && pkt_left == 1) ctl_before_last++;
    if (pkt_open && cls == 1 && msg.opcode == OpStop) stop_in_packet++;
    put_flit({{(DataBits - MsgBits) {1'b1}}, msg}, ctl_side(cls));
    return 1'b1;
  endfunction

  function automatic bit send_bulk_beat();
    crn_acq_side_t side;
    sent_beat_t beat;
    if (bulk_cr == 0 || sent.size() >= bulk_stop_at) return 1'b0;
    side = '0;
    if (!pkt_open) begin
      pkt_left   = overlong_packet ? 65 : pick(1, (pick(0, 3) == 0) ? 64 : k_max_packet);
      pkt_beats  = 0;
      side.first = 1'b1;
    end
    pkt_beats++;
    pkt_left--;
    side.last = (pkt_left == 0);
    pkt_open  = !side.last;
    bulk_cr--;
    if (overlong_packet && pkt_beats == 65) begin
      // the 65th beat of a packet is malformed and dropped; the credit comes back
      overlong_packet = 1'b0;
      // the receiver keeps the packet open after the dropped beat
      rx_open_after_drop = 1'b1;
      bad_bulk_returns++;
      flits_malformed++;
      put_flit(beat_pattern(uid_next++), side);
      return 1'b1;
    end
    beat.uid  = uid_next++;
    beat.mark = 1'b0;
    beat.ts   = '0;
    if (mark_plan.size() != 0 && mark_plan[0] == sent.size()) begin
      beat.mark = 1'b1;
      side.mark = 1'b1;
      side.trig_id = TrigIdBits'(mark_plan_trig[0]);
      beat.ts = trig_table[mark_plan_trig[0]];
      void'(mark_plan.pop_front());
      void'(mark_plan_trig.pop_front());
    end else if (k_random_marks && trig_table.size() != 0 && chance(2)) begin
      side.mark = 1'b1;
      side.trig_id = TrigIdBits'(trig_table.size() - 1);
      beat.mark = 1'b1;
      beat.ts = trig_table[trig_table.size()-1];
    end
    sent.push_back(beat);
    if (side.last) packets_sent++;
    put_flit(beat_pattern(beat.uid), side);
    return 1'b1;
  endfunction

  // a flit the receiver must drop without a trace
  function automatic bit send_bad_flit();
    crn_acq_side_t side;
    crn_ctl_msg_t  msg;
    int unsigned   kind;
    kind = pick(0, 9);
    if (bulk_cr == 0 && chance(50)) kind = 0;
    else if (paced_cr[2] == 0 && chance(50)) kind = 1;
    // an overflow only where no credit can be on its way: the lane is held by the testbench
    if (kind == 0 && !(bulk_zero_cycles >= 8 && hold_cycles >= 8 && k_bready_percent == 0))
      return 1'b0;
    if (kind == 1 && !(paced_cr[2] == 0 && hold_cycles >= 8 && k_event_ready_percent == 0 &&
                       !pace_req[2] && !take_prev[2]))
      return 1'b0;
    msg  = make_msg(OpEvent);
    side = '0;
    case (kind)
      0: begin
        // bulk beat without a credit, framed as the next beat would be
        if (bulk_cr != 0) return 1'b0;
        side.first = !pkt_open;
        side.last  = 1'b1;
        flits_overflow++;
        bulk_overflows++;
        put_flit(beat_pattern(uid_next++), side);
        return 1'b1;
      end
      1: begin
        // event without a credit
        if (paced_cr[2] != 0) return 1'b0;
        side = ctl_side(ClsEventPe0);
        flits_overflow++;
        event_overflows++;
      end
      2: begin
        side = ctl_side(pick(5, 7));
        flits_malformed++;
      end
      3: begin
        // broken control framing on a class with a credit, which comes back
        if (paced_cr[1] == 0) return 1'b0;
        side = ctl_side(ClsEventHost);
        case (pick(
            0, 2
        ))
          0: side.first = 1'b0;
          1: side.last = 1'b0;
          default: side.mark = 1'b1;
        endcase
        paced_cr[1]--;
        flits_malformed++;
      end
      4: begin
        if (paced_cr[3] == 0) return 1'b0;
        side = ctl_side(ClsEventPe1);
        msg.opcode = chance(50) ? OpFlush : OpRegReadResp;
        paced_cr[3]--;
        flits_malformed++;
      end
      5: begin
        if (paced_cr[0] == 0) return 1'b0;
        side = ctl_side(ClsBarrier);
        msg.opcode = chance(50) ? OpEvent : OpStopDone;
        paced_cr[0]--;
        flits_malformed++;
      end
      6: begin
        if (resp_out >= RespCredits) return 1'b0;
        side = ctl_side(ClsResp);
        msg.opcode = chance(50) ? OpEvent : OpRegRead;
        flits_malformed++;
      end
      7: begin
        // bulk lane with a control class
        if (bulk_cr == 0) return 1'b0;
        side.cls   = crn_ctl_class_e'(pick(1, 7));
        side.first = !pkt_open;
        side.last  = 1'b1;
      end
      8: begin
        // first beat inside an open packet
        if (bulk_cr == 0 || !pkt_open) return 1'b0;
        side.first = 1'b1;
        side.last  = 1'b1;
      end
      default: begin
        // continuation beat with no packet open
        if (bulk_cr == 0 || pkt_open) return 1'b0;
        side.first = 1'b0;
        side.last  = 1'b1;
      end
    endcase
    if (kind >= 7) begin
      bulk_cr--;
      bad_bulk_returns++;
      flits_malformed++;
      put_flit(beat_pattern(uid_next++), side);
      return 1'b1;
    end
    put_flit({{(DataBits - MsgBits) {1'b0}}, msg}, side);
    return 1'b1;
  endfunction

  function automatic void build_flit();
    bit done;
    next_valid = 1'b0;
    next_side = '0;
    done = 1'b0;
    // flits of a fenced module, outside the model: the port must drop them
    if (k_junk) begin
      if (chance(60)) begin
        next_side = '0;
        next_side.ctl = chance(30);
        next_side.cls = next_side.ctl ? crn_ctl_class_e'(pick(0, 4)) : ClsResp;
        next_side.first = chance(50);
        next_side.last = next_side.ctl || chance(50);
        next_side.mark = !next_side.ctl && chance(10);
        put_flit(beat_pattern(uid_next++), next_side);
        junk_sent++;
      end
      return;
    end
    if (dir_resp.size() != 0) begin
      if (dir_resp_kept[0]) begin
        ctl_taken[ClsResp]++;
        if (pkt_open || rx_open_after_drop) preempt_taken++;
        resp_out++;
        exp_resp.push_back(dir_resp[0]);
        exp_resp_cycle.push_back(cycle);
      end
      put_flit({{(DataBits - MsgBits) {1'b1}}, dir_resp[0]}, ctl_side(ClsResp));
      void'(dir_resp.pop_front());
      void'(dir_resp_kept.pop_front());
      return;
    end
    if (k_error_percent != 0 && chance(k_error_percent)) done = send_bad_flit();
    if (!done && k_bar_flits_on && barrier_flit_ready() && chance(50)) done = send_ctl_flit(1'b1);
    if (!done && k_ctl_on && chance(k_ctl_percent)) done = send_ctl_flit(k_bar_flits_on);
    if (!done && (k_bulk_on || pkt_open) && chance(k_bulk_percent)) done = send_bulk_beat();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // credits seen at the link, pacing checked cycle by cycle

  function automatic void check_credits();
    logic [PacedClasses-1:0] pulse;
    pulse = {
      link_credit.event_pe1, link_credit.event_pe0, link_credit.event_host, link_credit.barrier
    };
    if (since_reset == 0 && link_credit != '0) fail("credit returned before reset ended");
    if (since_reset >= 1 && since_reset <= int'(BulkCredits) && !link_credit.bulk)
      fail($sformatf("bulk credit not advertised in cycle %0d after reset", since_reset));
    if (link_credit.bulk) begin
      bulk_cr++;
      bulk_pulses_seen++;
      if (bulk_cr > BulkCredits) fail("bulk credits returned beyond the credit count");
    end
    for (int unsigned index = 0; index < PacedClasses; index++) begin
      bit advert;
      bit expected;
      advert   = (since_reset >= 1) && (since_reset <= int'(paced_depth[index]));
      expected = (advert || take_prev[index]) && !fence;
      if (pulse[index] !== expected)
        fail($sformatf(
             "paced class %0d credit pulse %0b, expected %0b", index, pulse[index], expected));
      if (pulse[index]) begin
        paced_cr[index]++;
        if (paced_cr[index] > paced_depth[index])
          fail($sformatf("paced class %0d credits returned beyond its count", index));
      end
      if (pace_grant[index] && !pace_req[index]) fail("testbench granted without a request");
      if (pace_req[index] && advert) fail("pacing requested during the advertisement");
    end
    take_prev = pace_req & pace_grant;
  endfunction

  // control classes out, in order and exactly as sent
  function automatic void check_ctl_out();
    // a response on the link in cycle t is offered in cycle t + 2, sampled one edge later
    if (exp_resp.size() != 0 && cycle >= exp_resp_cycle[0] + 3 && !resp_valid)
      fail("response not offered two cycles after its flit");
    if (resp_valid && (exp_resp.size() == 0 || cycle < exp_resp_cycle[0] + 3))
      fail("response offered before its flit could reach the class fifo");
    if (resp_valid && resp_ready) begin
      if (exp_resp.size() == 0) fail("response delivered that was never sent");
      else begin
        if (resp_msg !== exp_resp[0])
          fail($sformatf("response %h, expected %h", resp_msg, exp_resp[0]));
        void'(exp_resp.pop_front());
        void'(exp_resp_cycle.pop_front());
      end
      if (resp_out == 0) fail("response count underflow");
      else resp_out--;
    end
    for (int unsigned index = 0; index < EventClasses; index++) begin
      if (event_valid[index] && event_ready[index]) begin
        if (exp_event[index].size() == 0) fail($sformatf("event %0d never sent", index));
        else begin
          if (event_msg[index] !== exp_event[index][0])
            fail($sformatf(
                 "event class %0d message %h, expected %h",
                 index,
                 event_msg[index],
                 exp_event[index][0]
                 ));
          void'(exp_event[index].pop_front());
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // memory reader, issuing like the memory bridge: at most 16 beats, never across 4 KiB

  typedef struct {
    longint unsigned seq;
    logic [LocalAddrBits-1:0] addr;
    logic [MemPortBits-1:0] port;
    bit last;
  } out_beat_t;

  // one reader per ring; in a single-ring phase the rings issue in ring order, so one count of
  // issued beats covers them all
  out_beat_t out_q[Rings][$];
  longint unsigned tb_issued;
  longint unsigned ring_issued[Rings];
  // the burst each ring forms in this cycle, the end of its last one, and the highest issue
  // position it has shown since
  longint unsigned burst_first[Rings];
  longint unsigned burst_end[Rings];
  longint unsigned formed_end[Rings];
  bit shown_since[Rings];
  longint unsigned shown_max[Rings];
  int unsigned ring_issue_checked;
  int unsigned ring_issue_apart;
  int unsigned stall_left[Rings];
  int unsigned wdat_count;
  int unsigned wdat_ring[Rings];
  int unsigned long_stalls;
  int unsigned bursts_issued;
  int unsigned gaps_issued;
  int unsigned gaps_total;
  bit k_multi;
  logic [Rings-1:0] k_stall_rings;
  logic [Rings-1:0] k_rings_used;
  int unsigned k_wready_ring[Rings];
  int unsigned k_issue_ring[Rings];

  function automatic int unsigned out_total();
    int unsigned total;
    total = 0;
    for (int unsigned ring = 0; ring < Rings; ring++) total += out_q[ring].size();
    return total;
  endfunction

  function automatic int unsigned wdat_floor();
    int unsigned least;
    least = ~0;
    for (int unsigned ring = 0; ring < Rings; ring++)
    if (k_rings_used[ring] && wdat_ring[ring] < least) least = wdat_ring[ring];
    return (least == ~0) ? wdat_count : least;
  endfunction

  bit ring_dead[Rings];

  // directed control of one ring: no issue, one issue now whatever the knobs, bursts of one beat,
  // and no write data taken
  bit issue_block[Rings];
  bit issue_force[Rings];
  longint unsigned forced_cycle[Rings];
  longint unsigned forced_seq[Rings];
  bit one_beat[Rings];
  bit wdat_block[Rings];

  bit gap_seen[Rings];
  logic [SeqBits-1:0] gap_seen_seq[Rings];
  int unsigned gap_defer[Rings];

  // issue_i describes the head shown in the same cycle, so it is decided mid-cycle
  always @(negedge clk) begin
    issue <= '0;
    issue_beats <= '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (rst_n && cycle != 0 && desc_valid[ring] && out_q[ring].size() < MaxOutstanding &&
          (issue_force[ring] || (stall_left[ring] == 0 && !ring_dead[ring] &&
                                 !issue_block[ring] && chance(
              k_issue_ring[ring] == 0 ? k_issue_percent : k_issue_ring[ring]
          )))) begin
        if (issue_force[ring] && desc[ring].gap) fail($sformatf("ring %0d forced onto a gap", ring));
        if (desc[ring].port != MemPortBits'(ring))
          fail($sformatf("ring %0d shows a descriptor of port %0d", ring, desc[ring].port));
        if (!k_multi && desc[ring].seq != tb_issued)
          fail($sformatf("head descriptor seq %0d, issued so far %0d", desc[ring].seq, tb_issued));
        if (k_multi && desc[ring].seq < ring_issued[ring])
          fail($sformatf("ring %0d head at seq %0d, issued up to %0d", ring, desc[ring].seq,
                         ring_issued[ring]));
        // like a memory bridge, which forms a burst two cycles after the descriptor and may then
        // wait for its grant, a multicast ring sometimes issues a closed gap a few cycles after it
        // first saw it
        if (desc[ring].gap && desc[ring].closed && k_multi &&
            !(gap_seen[ring] && gap_seen_seq[ring] == desc[ring].seq)) begin
          gap_seen[ring] = 1'b1;
          gap_seen_seq[ring] = desc[ring].seq;
          gap_defer[ring] = chance(50) ? pick(1, 3) : 0;
        end
        if (desc[ring].gap && gap_defer[ring] != 0) begin
          gap_defer[ring]--;
        end else if (desc[ring].gap) begin
          if (desc[ring].closed && desc[ring].seq < issue_limit) begin
            gap_t record;
            record = '{seq: desc[ring].seq, end_seq: desc[ring].end_seq, addr: desc[ring].addr,
                       port: MemPortBits'(ring)};
            issue[ring] <= 1'b1;
            issue_beats[ring] <= 5'd1;
            obs_gaps.push_back(record);
            obs_gaps_ring[ring].push_back(record);
            if (!obs_gap_issue.exists(desc[ring].seq)) obs_gap_issue[desc[ring].seq] = cycle + 1;
            if (desc[ring].end_seq <= desc[ring].seq) fail("empty gap descriptor");
            tb_issued = desc[ring].end_seq;
            ring_issued[ring] = desc[ring].end_seq;
            burst_first[ring] = desc[ring].seq;
            burst_end[ring] = desc[ring].end_seq;
            gaps_issued++;
          end
        end else begin
          longint unsigned avail;
          int unsigned to_boundary;
          int unsigned len_max;
          int unsigned len;
          avail = desc[ring].end_seq - desc[ring].seq;
          to_boundary = 64 - int'(desc[ring].addr[11:6]);
          len_max = MaxBurstBeats;
          if (avail < len_max) len_max = int'(avail);
          if (to_boundary < len_max) len_max = to_boundary;
          if (desc[ring].seq >= issue_limit) len_max = 0;
          else if (issue_limit - desc[ring].seq < len_max)
            len_max = int'(issue_limit - desc[ring].seq);
          if (desc[ring].addr[5:0] != '0) fail("descriptor address not beat aligned");
          if (one_beat[ring] && len_max > 1) len_max = 1;
          if (len_max != 0 && (issue_force[ring] ||
              !(k_wait_bursts && len_max < MaxBurstBeats && !desc[ring].closed &&
                avail < to_boundary && chance(
                  80
              )))) begin
            if (issue_force[ring]) begin
              len = len_max;
              forced_cycle[ring] = cycle;
              forced_seq[ring] = desc[ring].seq;
            end else begin
              len = chance(70) ? len_max : pick(1, len_max);
            end
            issue[ring] <= 1'b1;
            issue_beats[ring] <= 5'(len);
            for (int unsigned beat = 0; beat < len; beat++) begin
              out_q[ring].push_back('{seq: desc[ring].seq + beat,
                                      addr: desc[ring].addr + LocalAddrBits'(64 * beat),
                                      port: MemPortBits'(ring), last: (beat == len - 1)});
            end
            tb_issued = desc[ring].seq + len;
            ring_issued[ring] = desc[ring].seq + len;
            burst_first[ring] = desc[ring].seq;
            burst_end[ring] = desc[ring].seq + len;
            bursts_issued++;
          end
        end
      end
      issue_force[ring] = 1'b0;
    end
  end

  // A gap descriptor shown closed stays valid, closed and unchanged until its ring issues it,
  // because a memory bridge issues a burst some cycles after it has seen the descriptor.
  logic [Rings-1:0] seen_closed_gap = '0;
  logic [Rings-1:0][SeqBits-1:0] seen_gap_seq;
  logic [Rings-1:0][SeqBits-1:0] seen_gap_end;

  always @(negedge clk) begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (rst_n && seen_closed_gap[ring] && !issue[ring] && !ring_dead[ring] && !ring_lost[ring] &&
          !(desc_valid[ring] && desc[ring].gap && desc[ring].closed &&
            desc[ring].seq == seen_gap_seq[ring] && desc[ring].end_seq == seen_gap_end[ring]))
        fail($sformatf("ring %0d showed the gap from seq %0d to %0d closed and withdrew it unissued",
                       ring, seen_gap_seq[ring], seen_gap_end[ring]));
      seen_closed_gap[ring] = rst_n && desc_valid[ring] && desc[ring].gap && desc[ring].closed;
      seen_gap_seq[ring] = desc[ring].seq;
      seen_gap_end[ring] = desc[ring].end_seq;
    end
  end

  // A ring's issue position lies at or above the end of every burst it has formed and at or below
  // the first beat of the next one, which it shows in the cycle that burst is formed. A ring in
  // force that is not lost always owes beats.
  function automatic void check_ring_issue();
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (ring_issue[ring].owes) begin
        if (ring_issue[ring].seq > accepted_seq || ring_issue[ring].seq < issued_seq)
          fail($sformatf("ring %0d issue position %0d outside the floor %0d and accepted count %0d",
                         ring, ring_issue[ring].seq, issued_seq, accepted_seq));
        if (ring_issue[ring].seq < formed_end[ring])
          fail($sformatf("ring %0d issue position %0d below the end %0d of its last burst", ring,
                         ring_issue[ring].seq, formed_end[ring]));
        if (!shown_since[ring] || ring_issue[ring].seq > shown_max[ring])
          shown_max[ring] = ring_issue[ring].seq;
        shown_since[ring] = 1'b1;
      end
      if (issue[ring]) begin
        if (!ring_issue[ring].owes || ring_issue[ring].seq != burst_first[ring])
          fail($sformatf("ring %0d forms a burst from %0d and shows owes %0d at %0d", ring,
                         burst_first[ring], ring_issue[ring].owes, ring_issue[ring].seq));
        if (shown_since[ring] && shown_max[ring] > burst_first[ring])
          fail($sformatf("ring %0d showed issue position %0d before its burst from %0d", ring,
                         shown_max[ring], burst_first[ring]));
        if (burst_first[ring] > formed_end[ring]) ring_issue_apart++;
        formed_end[ring] = burst_end[ring];
        shown_since[ring] = 1'b0;
        ring_issue_checked++;
      end
      if (!fence && !clear && entry_in_force.enable && entry_in_force.ring_mask[ring] &&
          !tb_lost[ring] && !ring_issue[ring].owes)
        fail($sformatf("ring %0d in force shows no beat owed", ring));
    end
  endfunction

  function automatic void check_wdat();
    out_beat_t expect_beat;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (!(wdat_valid[ring] && wdat_ready[ring])) continue;
      wdat_count++;
      wdat_ring[ring]++;
      if (out_q[ring].size() == 0) begin
        fail($sformatf("write data beat on ring %0d that was never issued", ring));
        continue;
      end
      expect_beat = out_q[ring].pop_front();
      if (wdat_last[ring] !== expect_beat.last) fail("wdat_last does not mark the burst end");
      // a lost ring sends the beats it issued as filler, for its bridge to drop
      if (ring_dead[ring] && expect_beat.seq >= m_lost_from[ring]) continue;
      if (wdat_data[ring] !== beat_pattern(wdat_data[ring][63:0]))
        fail($sformatf("write data of seq %0d corrupted on ring %0d", expect_beat.seq, ring));
      if (writes[ring].exists(expect_beat.seq))
        fail($sformatf("seq %0d written twice on ring %0d", expect_beat.seq, ring));
      writes[ring][expect_beat.seq] = '{
          addr: expect_beat.addr,
          uid: wdat_data[ring][63:0],
          port: expect_beat.port
      };
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // barrier consumer and completions, in the manner of the ordering unit

  crn_barrier_t ord_q[$];
  int unsigned ord_delay;
  int unsigned flushes_done;

  // every beat below the stream's issue floor and not waiting in a ring's write data counts as
  // acknowledged, so completions follow the floor the ordering unit sees
  function automatic longint unsigned acked_position();
    longint unsigned least;
    least = k_multi ? issued_seq : tb_issued;
    for (int unsigned ring = 0; ring < Rings; ring++)
    if (out_q[ring].size() != 0 && out_q[ring][0].seq < least) least = out_q[ring][0].seq;
    return least;
  endfunction

  function automatic void check_barrier_out();
    if (barrier_valid && barrier_ready) begin
      obs_bars.push_back(barrier);
      ord_q.push_back(barrier);
      if (barrier.source == BarRegister) obs_reg_bars.push_back(barrier);
      if (barrier.covered > accepted_seq) fail("barrier covers beats not yet accepted");
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // requests from the phase sequence

  bit req_arm;
  bit req_stop;
  bit req_flush;
  bit req_entry;
  bit req_trig;
  crn_circ_entry_t req_entry_value;
  bit entry_running;
  longint unsigned pending_cycle;
  longint unsigned apply_seen_cycle;
  crn_circ_entry_t entry_in_force;
  int unsigned applies_seen;
  longint unsigned issued_last;
  // rings lost and not added again since, as the stream sees them
  logic [Rings-1:0] tb_lost;

  function automatic int unsigned processed_floor();
    int floor_value;
    floor_value = int'(bulk_pulses_seen) - int'(BulkCredits) - int'(bad_bulk_returns);
    return (floor_value < 0) ? 0 : floor_value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // per-cycle testbench: sample what the cycle showed, then drive the next cycle

  always @(posedge clk) begin
    // the port numbers exactly the trigger words the module model took
    if (rst_n && dut.u_stream.trig_count_q != TrigIdBits'(trig_table.size()))
      fail($sformatf("trigger count %0d, module took %0d words", dut.u_stream.trig_count_q,
                     trig_table.size()));
    cycle++;
    // the clear of containment ends like a reset, and the module is reset with it
    since_reset = !rst_n ? -1 : clear ? 0 : since_reset + 1;
    if (rst_n && clear) begin
      // every beat sent had left the bulk fifo, and the advertisement starts the count again
      bulk_pulses_seen = sent.size() + bad_bulk_returns;
      bulk_cr = 0;
      foreach (paced_cr[index]) paced_cr[index] = 0;
      take_prev = '0;
      pkt_open = 1'b0;
      pkt_left = 0;
      trig_table.delete();
    end
    sent_hist.push_back(sent.size());
    wdat_hist.push_back(wdat_floor());

    if (!rst_n || clear) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        formed_end[ring] = 0;
        shown_since[ring] = 1'b0;
      end
    end
    if (!rst_n) begin
      issued_last = 0;
      if (link_credit != '0) fail("credit returned in reset");
      if (resp_valid || event_valid != '0 || barrier_valid || desc_valid != '0 ||
          wdat_valid != '0 || pace_req != '0)
        fail("valid output in reset");
    end else begin
      check_credits();
      check_ctl_out();
      check_wdat();
      check_barrier_out();
      if (!clear) check_ring_issue();

      // drop count timeline, cleared at each arm
      if (trig_rec.drop_count != drop_last) begin
        if (trig_rec.drop_count > drop_last)
          drop_events.push_back('{cyc: int'(cycle - epoch_start), period: drop_period_now,
                                from_count: drop_last, to_count: trig_rec.drop_count});
        else if (trig_rec.drop_count != 0) fail("drop count went backwards");
        drop_last = trig_rec.drop_count;
      end
      if (arm && state inside {StIdle, StStopped}) begin
        drop_last = 0;
        drop_period_now++;
      end

      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (desc_valid[ring] && !port_busy[ring]) fail("port_busy clear for a ring with a head");
        if (desc_valid[ring] && desc[ring].end_seq < desc[ring].seq)
          fail("head descriptor ends before it starts");
        if (wdat_valid[ring] && !port_busy[ring]) fail("port_busy clear with write data offered");
      end
      if (!k_multi && issued_seq != tb_issued && issue == '0 && !port_lost)
        fail($sformatf("issued_seq %0d, testbench issued %0d", issued_seq, tb_issued));
      if (issued_seq > accepted_seq) fail("issue floor beyond the accepted beats");
      if (issued_seq < issued_last && !clear) fail("issue floor went backwards");
      issued_last = issued_seq;

      if (entry_apply) begin
        if (!entry_pending) fail("entry applied with nothing pending");
        apply_seen_cycle = cycle;
        applies_seen++;
        entry_in_force = entry_next;
        if (entry_next.enable) tb_lost &= ~entry_next.ring_mask;
        if (entry_running && run_applies.size() != 0) begin
          run_applies[run_applies.size()-1].hi  = sent.size();
          run_applies[run_applies.size()-1].seq = accepted_seq;
          run_applies[run_applies.size()-1].cyc = cycle - 1;
        end
      end
      // a module held in reset by the clear takes no word
      if (trig_sent && !clear) trig_table.push_back(trig_ts);
    end

    if (!rst_n) begin
      link_valid <= 1'b0;
      link_side <= '0;
      resp_ready <= 1'b0;
      event_ready <= '0;
      barrier_ready <= 1'b0;
      pace_grant <= '0;
      wdat_ready <= 1'b0;
      stop_done <= 1'b0;
      arm <= 1'b0;
      stop <= 1'b0;
      flush <= 1'b0;
      trig_sent <= 1'b0;
    end else begin
      build_flit();
      link_valid <= next_valid;
      link_side  <= next_side;
      if (next_valid) link_data <= next_data;

      hold_cycles = (k_bready_percent == 0 || k_event_ready_percent == 0) ? hold_cycles + 1 : 0;
      bulk_zero_cycles = (bulk_cr == 0) ? bulk_zero_cycles + 1 : 0;
      resp_ready <= chance(k_resp_ready_percent);
      for (int unsigned index = 0; index < EventClasses; index++)
      event_ready[index] <= chance(k_event_ready_percent);
      barrier_ready <= chance(k_bready_percent);
      // a grant only where the request cannot have dropped since it was seen
      for (int unsigned index = 0; index < PacedClasses; index++)
      pace_grant[index] <= pace_req[index] && !take_prev[index] && !fence_soon && !fence &&
          chance(k_grant_percent);

      // memory stalls, of every ring on its own
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (stall_left[ring] != 0) begin
          stall_left[ring]--;
        end else if (k_stall_rings[ring] && k_long_stall_percent != 0 &&
                     chance(k_long_stall_percent)) begin
          stall_left[ring] = pick(k_long_stall_min, k_long_stall_max);
          long_stalls++;
        end else if (k_short_stall_percent != 0 && chance(k_short_stall_percent)) begin
          stall_left[ring] = pick(1, 40);
        end
        wdat_ready[ring] <= !wdat_block[ring] && (stall_left[ring] == 0) &&
            chance(k_wready_ring[ring] == 0 ? k_wready_percent : k_wready_ring[ring]);
      end

      // completions in barrier order, at once while a memory port of the stream is lost
      stop_done  <= 1'b0;
      if (ord_q.size() != 0 && (acked_position() >= ord_q[0].covered || port_lost) &&
          !k_hold_done) begin
        if (ord_delay != 0) ord_delay--;
        else begin
          if (!ord_q[0].flush) stop_done <= 1'b1;
          else flushes_done++;
          void'(ord_q.pop_front());
          ord_delay = pick(k_done_delay_min, k_done_delay_min + 12);
        end
      end

      // triggers
      trig_sent <= 1'b0;
      if (req_trig) begin
        trig_sent <= 1'b1;
        trig_ts <= {rand32(), rand32()};
        req_trig = 1'b0;
      end else if (k_trig_gap != 0) begin
        if (trig_wait != 0) trig_wait--;
        else begin
          trig_sent <= 1'b1;
          trig_ts <= {rand32(), rand32()};
          trig_wait = pick(k_trig_gap, 2 * k_trig_gap);
        end
      end

      // register controls
      arm   <= 1'b0;
      stop  <= 1'b0;
      flush <= 1'b0;
      if (req_arm) begin
        arm <= 1'b1;
        req_arm = 1'b0;
        arms.push_back('{pos: sent.size(), cyc: cycle, enable: entry_in_force.enable,
                       entry: entry_in_force, live: entry_in_force.ring_mask & ~tb_lost});
      end
      if (req_stop || req_flush) begin
        stop  <= req_stop;
        flush <= req_flush;
        reg_bars.push_back('{stop: req_stop, cyc: cycle, lo: processed_floor(), hi: sent.size()
                           });
        req_stop  = 1'b0;
        req_flush = 1'b0;
      end
    end
  end

  // configuration hand-over, pending until applied
  always @(posedge clk) begin
    if (!rst_n) begin
    end else if (entry_apply) begin
      entry_pending <= 1'b0;
    end else if (req_entry && !entry_pending) begin
      entry_pending <= 1'b1;
      entry_next <= req_entry_value;
      entry_next.pe_enable <= ($urandom_range(0, 1) != 0);
      entry_next.pe_port <= 1'($urandom_range(0, 1));
      pending_cycle = cycle;
      req_entry = 1'b0;
      if (entry_running)
        run_applies.push_back('{entry: req_entry_value, lo: processed_floor(), hi: ~0, seq: ~0,
                                cyc: ~0});
    end
  end

  // ---------------------------------------------------------------------------------------------
  // reference model, walked in link order at the end of each phase

  typedef enum int {
    FateStored,
    FateDropped,
    FateDiscarded
  } fate_e;

  crn_stream_state_e m_state;
  longint unsigned m_acc;
  int unsigned m_cursor;
  int unsigned m_arm_index;
  int unsigned m_mod_index;
  int unsigned m_reg_index;
  int unsigned m_apply_index;
  int unsigned m_loss_index;
  bit m_handed_gap;
  bit m_after_hand_over;
  int unsigned gaps_across_hand_over;
  int unsigned disables_running;
  int unsigned held_cycles;
  int unsigned held_single;
  int unsigned m_period;
  // rings in force, with every ring's base, size and beat offset from its origin
  logic [Rings-1:0] m_set;
  logic [Rings-1:0] m_force;
  logic [Rings-1:0] m_lost;
  bit m_single;
  crn_circ_entry_t m_cfg;
  logic [LocalAddrBits-1:0] m_base[Rings];
  logic [LocalAddrBits-1:0] m_size[Rings];
  longint unsigned m_roff[Rings];
  longint unsigned m_lost_from[Rings];
  longint unsigned m_lost_to[Rings];
  logic [31:0] m_post;
  longint unsigned m_offset;
  longint unsigned m_post_left;
  fate_e m_seg_fate;
  typedef struct {
    longint unsigned seq;
    longint unsigned end_seq;
    logic [Rings-1:0] rings;
    logic [LocalAddrBits-1:0] addr[Rings];
  } run_t;

  bit m_have_gap;
  run_t m_gap;
  crn_trig_rec_t m_rec;
  longint unsigned m_discard;
  bit m_stopping;
  fate_e m_fate[$];
  int unsigned m_drop_offsets[$];
  int unsigned m_drop_period[$];
  longint unsigned m_drop_seqs[$];
  crn_barrier_t exp_bars[$];
  run_t exp_gaps[$];
  bit m_prev_pending;
  run_t m_prev_gap;
  bit m_cut_seg;
  longint unsigned m_cut_at;
  longint unsigned m_cut_cycle;
  longint unsigned m_seg_start_seq;
  logic [LocalAddrBits-1:0] m_seg_start_addr[Rings];
  int unsigned merged_cuts;
  bit m_seg_bar;
  int unsigned barrier_cuts;

  // segments cut short part way, found from the drop count steps: start seq to cut seq, and the
  // cycle of the cut; that a cut was legal is checked with the drop events
  longint unsigned cut_seq[longint unsigned];
  longint unsigned cut_cycle[longint unsigned];

  function automatic void find_cuts();
    longint unsigned dropped[$];
    bit seen[longint unsigned];
    cut_seq.delete();
    cut_cycle.delete();
    foreach (obs_gaps[index])
    for (longint unsigned seq = obs_gaps[index].seq; seq < obs_gaps[index].end_seq; seq++)
    seen[seq] = 1'b1;
    foreach (seen[seq]) dropped.push_back(seq);
    foreach (drop_events[index]) begin
      drop_event_t drop_event;
      drop_event = drop_events[index];
      if (drop_event.to_count > dropped.size()) begin
        fail("drop count beyond the beats in gap records");
        continue;
      end
      if (drop_event.to_count - drop_event.from_count < 2) continue;
      if (dropped[drop_event.to_count-1] - dropped[drop_event.from_count] !=
          drop_event.to_count - drop_event.from_count - 1)
        fail("beats dropped by one cut are not contiguous");
      cut_seq[dropped[drop_event.from_count]]   = dropped[drop_event.to_count-1];
      cut_cycle[dropped[drop_event.from_count]] = epoch_start + drop_event.cyc - 1;
    end
  endfunction

  function automatic void m_reset();
    m_state = StIdle;
    m_acc = 0;
    m_cursor = 0;
    m_arm_index = 0;
    m_mod_index = 0;
    m_reg_index = 0;
    m_apply_index = 0;
    m_loss_index = 0;
    m_period = 0;
    m_set = '0;
    m_force = '0;
    m_lost = '0;
    m_single = 1'b1;
    m_cfg = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      m_base[ring] = '0;
      m_size[ring] = '0;
      m_roff[ring] = 0;
      m_lost_from[ring] = ~64'd0;
      m_lost_to[ring] = ~64'd0;
    end
    m_post = '0;
    m_offset = 0;
    m_post_left = 0;
    m_seg_fate = FateStored;
    m_have_gap = 1'b0;
    m_prev_pending = 1'b0;
    m_cut_seg = 1'b0;
    m_seg_bar = 1'b0;
    m_rec = '0;
    m_discard = 0;
    m_stopping = 1'b0;
    m_fate.delete();
    m_drop_offsets.delete();
    m_drop_period.delete();
    m_drop_seqs.delete();
    exp_bars.delete();
    exp_gaps.delete();
  endfunction

  function automatic bit m_running();
    return (m_state == StArmed) || (m_state == StTriggered);
  endfunction

  function automatic logic [LocalAddrBits-1:0] m_addr(int unsigned ring);
    return m_base[ring] + LocalAddrBits'(m_roff[ring] * 64);
  endfunction

  function automatic int unsigned entry_port(crn_circ_entry_t entry);
    for (int unsigned ring = 0; ring < Rings; ring++) if (entry.ring_mask[ring]) return ring;
    return 0;
  endfunction

  // a hand-over: between two single-ring entries the ring position moves to the new port, else
  // a ring keeps writing only when it stays with the same base and size
  function automatic void m_hand_over(crn_circ_entry_t entry);
    // a disabled entry has no ring, and the rings keep their geometry for the next arm
    if (!entry.enable) begin
      m_set = '0;
      m_force = '0;
      m_single = !entry.ring_set;
      m_cfg = entry;
      return;
    end
    if (m_single && !entry.ring_set) begin
      int unsigned from;
      int unsigned to;
      from = entry_port(m_cfg);
      to = entry_port(entry);
      m_base[to] = m_base[from];
      m_size[to] = m_size[from];
      m_roff[to] = m_roff[from];
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (!entry.ring_mask[ring]) continue;
        if (!m_single && entry.ring_set && m_cfg.ring_mask[ring] && !m_lost[ring] &&
            m_cfg.ring_base[ring] == entry.ring_base[ring] &&
            m_cfg.ring_size[ring] == entry.ring_size[ring])
          continue;
        m_base[ring] = entry.ring_base[ring];
        m_size[ring] = entry.ring_size[ring];
        m_roff[ring] = 0;
      end
    end
    // a lost ring in the new entry is added again, and written from the hand-over on
    for (int unsigned ring = 0; ring < Rings; ring++)
    if (entry.ring_mask[ring] && m_lost[ring]) m_lost_to[ring] = m_acc;
    m_lost &= ~entry.ring_mask;
    m_set = entry.ring_mask;
    m_force = entry.ring_mask;
    m_single = !entry.ring_set;
    m_cfg = entry;
  endfunction

  // a gap record of a run in every ring of its set, except where the ring was lost first
  function automatic void m_push_run(run_t run);
    exp_gaps.push_back(run);
  endfunction

  // a gap closed by the admission of the next segment stays open to a merge until that segment
  // completes, a barrier or change intervenes, or the gap is issued
  function automatic void m_finish_prev();
    if (m_prev_pending) m_push_run(m_prev_gap);
    m_prev_pending = 1'b0;
  endfunction

  function automatic void m_close_gap();
    m_finish_prev();
    if (m_have_gap) m_push_run(m_gap);
    m_have_gap = 1'b0;
  endfunction

  function automatic void m_admit();
    m_finish_prev();
    if (m_have_gap) begin
      m_prev_gap = m_gap;
      m_prev_pending = 1'b1;
      m_have_gap = 1'b0;
    end
  endfunction

  function automatic void m_cut();
    if (m_prev_pending && obs_gap_issue.exists(
            m_prev_gap.seq
        ) && obs_gap_issue[m_prev_gap.seq] > m_cut_cycle) begin
      m_gap = m_prev_gap;
      m_prev_pending = 1'b0;
      merged_cuts++;
    end else begin
      m_finish_prev();
      m_gap.seq = m_seg_start_seq;
      m_gap.rings = m_set;
      m_gap.addr = m_seg_start_addr;
      m_rec.gap_count++;
    end
    m_gap.end_seq = m_acc + 1;
    m_have_gap = 1'b1;

    // a barrier placed inside the segment ends its run at the cut
    if (m_seg_bar) begin
      m_close_gap();
      barrier_cuts++;
    end
  endfunction

  function automatic void m_emit(bit stop_kind, crn_barrier_src_e source,
                                 logic [MsgTagBits-1:0] tag);
    crn_barrier_t entry;
    entry.flush = !stop_kind;
    entry.source = source;
    entry.tag = tag;
    entry.covered = m_acc;
    exp_bars.push_back(entry);
    if (m_running() && m_offset % 64 != 0 && m_cut_seg && m_acc <= m_cut_at) m_seg_bar = 1'b1;
    m_close_gap();
    if (stop_kind && m_running()) begin
      m_state = StStopping;
      m_stopping = 1'b1;
    end
  endfunction

  function automatic void m_arm(arm_rec_t rec);
    if (!(m_state inside {StIdle, StStopped}) || !rec.enable) return;
    m_state = StArmed;
    m_cfg = rec.entry;
    m_single = !rec.entry.ring_set;
    m_lost = rec.entry.ring_mask & ~rec.live;
    m_set = rec.live;
    m_force = rec.live;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      m_base[ring] = rec.entry.ring_base[ring];
      m_size[ring] = rec.entry.ring_size[ring];
      m_roff[ring] = 0;
    end
    m_post = rec.entry.post_count;
    m_offset = 0;
    while (m_apply_index < run_applies.size() && run_applies[m_apply_index].seq < m_acc)
      m_apply_index++;
    m_rec = '0;
    m_stopping = 1'b0;
    m_seg_bar = 1'b0;
    m_close_gap();
    m_period++;
  endfunction

  // events at link position pos, before the beat at pos: the post-trigger stop first, the
  // rest in the order they reached the stream
  function automatic void m_events(int unsigned pos);
    while (m_loss_index < losses.size() && losses[m_loss_index].pos <= pos) begin
      int unsigned ring;
      ring = losses[m_loss_index].ring;
      m_rec.last_addr[losses[m_loss_index].addr_ring] = losses[m_loss_index].last_addr;
      m_rec.lost[ring] = 1'b1;
      m_lost[ring] = 1'b1;
      m_set[ring] = 1'b0;
      m_loss_index++;
    end
    forever begin
      longint unsigned best_cycle;
      int unsigned best;
      best = 0;
      best_cycle = ~64'd0;
      if (m_state == StTriggered && m_post_left == 0) begin
        m_emit(1'b1, BarPostTrigger, '0);
        continue;
      end
      if (m_mod_index < mod_bars.size() && mod_bars[m_mod_index].pos == pos &&
          mod_bars[m_mod_index].cyc < best_cycle) begin
        best = 1;
        best_cycle = mod_bars[m_mod_index].cyc;
      end
      if (m_arm_index < arms.size() && arms[m_arm_index].pos == pos &&
          arms[m_arm_index].cyc < best_cycle) begin
        best = 2;
        best_cycle = arms[m_arm_index].cyc;
      end
      // a disabled entry taken at this boundary ends a running acquisition with a stop
      if (m_apply_index < run_applies.size() && !run_applies[m_apply_index].entry.enable &&
          run_applies[m_apply_index].seq == m_acc && run_applies[m_apply_index].cyc < best_cycle)
      begin
        best = 4;
        best_cycle = run_applies[m_apply_index].cyc;
      end
      if (m_reg_index < reg_bars.size() && m_reg_index < obs_reg_bars.size() &&
          reg_bars[m_reg_index].cyc < best_cycle) begin
        reg_bar_t rec;
        longint unsigned covered;
        rec = reg_bars[m_reg_index];
        covered = obs_reg_bars[m_reg_index].covered;
        if (covered < m_acc || (covered > m_acc && pos >= rec.hi && !m_running())) begin
          fail($sformatf(
               "register barrier covered %0d, model reached %0d at link position %0d",
               covered,
               m_acc,
               pos
               ));
          m_reg_index++;
          continue;
        end
        if (covered == m_acc && pos >= rec.lo) begin
          best = 3;
          best_cycle = rec.cyc;
        end
      end
      if (best == 0) break;
      if (best == 1) begin
        m_emit(mod_bars[m_mod_index].stop,
               mod_bars[m_mod_index].contain ? BarContain : BarModule,
               mod_bars[m_mod_index].tag);

        m_mod_index++;
      end else if (best == 2) begin
        m_arm(arms[m_arm_index]);
        m_arm_index++;
      end else if (best == 4) begin
        if (m_running()) begin
          if (m_offset % 64 != 0)
            fail($sformatf("disabled entry taken at seq %0d, inside a segment", m_acc));
          m_hand_over(run_applies[m_apply_index].entry);
          m_emit(1'b1, BarPostTrigger, '0);
          disables_running++;
        end else begin
          m_hand_over(run_applies[m_apply_index].entry);
        end
        m_apply_index++;
      end else begin
        if (pos > reg_bars[m_reg_index].hi)
          fail($sformatf(
               "register barrier at link position %0d, later than its pulse (%0d)",
               pos,
               reg_bars[m_reg_index].hi
               ));
        if (obs_reg_bars[m_reg_index].flush == reg_bars[m_reg_index].stop)
          fail("register barrier kind differs from its pulse");
        if (reg_bars[m_reg_index].stop && m_running()) reg_stops_running++;
        m_emit(reg_bars[m_reg_index].stop, BarRegister, '0);
        m_reg_index++;
      end
    end
  endfunction

  function automatic void m_beat(int unsigned pos);
    sent_beat_t beat;
    fate_e fate;
    bit seen_fate;
    bit seg_start;
    beat = sent[pos];
    if (!m_running()) begin
      m_discard++;
      m_fate.push_back(FateDiscarded);
      return;
    end
    seg_start = (m_offset % 64) == 0;

    // a change while running lands on the segment boundary at which the stream applied it
    if (m_apply_index < run_applies.size() && run_applies[m_apply_index].seq == m_acc) begin
      if (!seg_start)
        fail($sformatf("hand-over at seq %0d, inside a segment", m_acc));
      if (pos < run_applies[m_apply_index].lo)
        fail($sformatf("hand-over at link position %0d, before it was committed (%0d)", pos,
                       run_applies[m_apply_index].lo));
      m_handed_gap = m_have_gap;
      m_hand_over(run_applies[m_apply_index].entry);
      m_close_gap();
      m_apply_index++;
      m_after_hand_over = 1'b1;
    end

    // the fate is read from the outputs of every live ring and checked against the rules
    seen_fate = 1'b0;
    fate = FateStored;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      fate_e ring_fate;
      if (!m_set[ring] || (m_acc >= m_lost_from[ring] && m_acc < m_lost_to[ring])) continue;
      if (writes[ring].exists(m_acc)) begin
        ring_fate = FateStored;
        if (writes[ring][m_acc].uid != beat.uid)
          fail($sformatf("seq %0d carries beat %0d on ring %0d, expected beat %0d", m_acc,
                         writes[ring][m_acc].uid, ring, beat.uid));
        if (writes[ring][m_acc].addr != m_addr(ring))
          fail($sformatf("seq %0d written at %h on ring %0d, ring address %h", m_acc,
                         writes[ring][m_acc].addr, ring, m_addr(ring)));
        writes[ring].delete(m_acc);
      end else begin
        ring_fate = FateDropped;
      end
      if (seen_fate && ring_fate != fate)
        fail($sformatf("seq %0d written to some rings of its set only", m_acc));
      fate = ring_fate;
      seen_fate = 1'b1;
    end
    // with no live ring the fate is that of its segment, or stored at a segment start
    if (!seen_fate) fate = seg_start ? FateStored : m_seg_fate;
    if (!seg_start && fate != m_seg_fate)
      fail($sformatf(
           "segment split: seq %0d %s, earlier beats of its segment %s",
           m_acc,
           fate.name(),
           m_seg_fate.name()
           ));
    m_seg_fate = fate;
    if (m_after_hand_over && m_handed_gap && fate == FateDropped) gaps_across_hand_over++;
    m_after_hand_over = 1'b0;

    // gap descriptors as the stream builds them: a segment cut short was stored up to its cut
    if (seg_start) begin
      m_seg_bar = 1'b0;
      m_cut_seg = cut_seq.exists(m_acc);
      if (m_cut_seg) begin
        m_cut_at = cut_seq[m_acc];
        m_cut_cycle = cut_cycle[m_acc];
        m_seg_start_seq = m_acc;
        for (int unsigned ring = 0; ring < Rings; ring++) m_seg_start_addr[ring] = m_addr(ring);
      end
    end else if (cut_seq.exists(m_acc)) begin
      fail($sformatf("segment cut short from seq %0d, which is not a segment start", m_acc));
    end
    if (fate == FateStored || (m_cut_seg && m_acc < m_cut_at)) begin
      if (seg_start) m_admit();
      if (fate == FateStored && m_offset % 64 == 63) m_finish_prev();
    end else if (m_cut_seg && m_acc == m_cut_at) begin
      m_cut();
    end else begin
      m_finish_prev();
      if (!m_have_gap) begin
        m_gap.seq = m_acc;
        m_gap.end_seq = m_acc + 1;
        m_gap.rings = m_set;
        for (int unsigned ring = 0; ring < Rings; ring++) m_gap.addr[ring] = m_addr(ring);
        m_have_gap = 1'b1;
        m_rec.gap_count++;
      end else begin
        m_gap.end_seq = m_acc + 1;
      end
    end
    if (fate == FateDropped) begin
      m_rec.drop_count++;
      m_drop_seqs.push_back(m_acc);
      m_drop_offsets.push_back(int'(m_offset));
      m_drop_period.push_back(m_period);
    end

    if (m_state == StArmed && beat.mark) begin
      m_state = StTriggered;
      m_rec.marked = 1'b1;
      m_rec.timestamp = beat.ts;
      m_rec.trig_rings = m_force;
      for (int unsigned ring = 0; ring < Rings; ring++)
      m_rec.trig_addr[ring] = m_force[ring] ? m_addr(ring) : '0;
      m_post_left = m_post;
    end else if (m_state == StTriggered) begin
      m_post_left--;
    end
    m_rec.last_rings = m_force;
    for (int unsigned ring = 0; ring < Rings; ring++)
    if (m_set[ring]) m_rec.last_addr[ring] = m_addr(ring);
    m_fate.push_back(fate);
    m_acc++;
    m_offset++;
    if (m_offset == 64) m_offset = 0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      m_roff[ring]++;
      if (m_roff[ring] * 64 == m_size[ring]) m_roff[ring] = 0;
    end
  endfunction

  function automatic void m_walk();
    forever begin
      m_events(m_cursor);
      if (m_cursor == sent.size()) break;
      m_beat(m_cursor);
      m_cursor++;
    end
  endfunction

  // barriers with the same covered count may leave in any order
  function automatic bit bar_before(crn_barrier_t a, crn_barrier_t b);
    if (a.covered != b.covered) return a.covered < b.covered;
    return {a.source, a.flush, a.tag} < {b.source, b.flush, b.tag};
  endfunction

  function automatic void sort_bars(ref crn_barrier_t list[$]);
    for (int unsigned outer = 1; outer < list.size(); outer++) begin
      for (
          int unsigned inner = outer; inner > 0 && bar_before(list[inner], list[inner-1]); inner--
      ) begin
        crn_barrier_t held;
        held = list[inner];
        list[inner] = list[inner-1];
        list[inner-1] = held;
      end
    end
  endfunction

  // a segment may be dropped only where the buffer can have been full: at most the beats sent
  // and stored so far, less those already written out, were in it
  function automatic void check_drop_events();
    int unsigned stored_before[$];
    int unsigned count;
    int unsigned period_first [int unsigned];
    count = 0;
    stored_before.push_back(0);
    foreach (m_fate[pos]) begin
      if (m_fate[pos] == FateStored) count++;
      stored_before.push_back(count);
    end
    foreach (m_drop_period[index])
    if (!period_first.exists(m_drop_period[index])) period_first[m_drop_period[index]] = index;
    foreach (drop_events[event_index]) begin
      drop_event_t drop_event;
      int unsigned first_index;
      int unsigned rolled;
      int unsigned sent_then;
      int unsigned wdat_then;
      longint bound;
      drop_event = drop_events[event_index];
      if (!period_first.exists(drop_event.period)) begin
        fail("drop count moved where the model drops nothing");
        continue;
      end
      first_index = period_first[drop_event.period] + drop_event.from_count;
      if (first_index >= m_drop_seqs.size() ||
          first_index + drop_event.to_count - drop_event.from_count > m_drop_seqs.size()) begin
        fail("drop count exceeds the dropped beats");
        continue;
      end
      rolled = drop_event.to_count - drop_event.from_count - 1;
      if (rolled == 0 && m_drop_offsets[first_index] % 64 != 0) continue;
      if (drop_event.cyc < 3) begin
        fail("drop in the first cycles after reset");
        continue;
      end
      if (rolled != 0) mid_drops_checked++;
      else first_drops_checked++;
      sent_then = sent_hist[drop_event.cyc-2];
      wdat_then = wdat_hist[drop_event.cyc-3];
      if (sent_then > m_fate.size()) sent_then = m_fate.size();
      bound = longint'(stored_before[sent_then]) + rolled - wdat_then;
      if (bound < BufBeats)
        fail($sformatf(
             "segment dropped at seq %0d while at most %0d beats were buffered",
             m_drop_seqs[first_index],
             bound
             ));
    end
    drop_events.delete();
  endfunction

  function automatic void check_phase(string name, bit expect_drops, bit expect_no_drops);
    crn_barrier_t got[$];
    crn_barrier_t want[$];
    crn_stream_state_e want_state;
    find_cuts();
    m_cut_seg = 1'b0;
    m_walk();
    m_close_gap();
    if (m_reg_index != reg_bars.size())
      fail($sformatf("%s: %0d register barriers never placed", name, reg_bars.size() - m_reg_index
           ));
    if (m_mod_index != mod_bars.size())
      fail($sformatf("%s: %0d module barriers never placed", name, mod_bars.size() - m_mod_index));
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (writes[ring].size() != 0) begin
        longint unsigned first_seq;
        void'(writes[ring].first(first_seq));
        fail($sformatf("%s: %0d writes on ring %0d of no beat of its set, first seq %0d", name,
                       writes[ring].size(), ring, first_seq));
        writes[ring].delete();
      end
    end

    // barriers
    got  = obs_bars;
    want = exp_bars;
    sort_bars(got);
    sort_bars(want);
    if (got.size() != want.size())
      fail($sformatf("%s: %0d barriers, model %0d", name, got.size(), want.size()));
    for (int unsigned index = 0; index < got.size() && index < want.size(); index++)
    if (got[index] !== want[index])
      fail($sformatf("%s: barrier %0d is %p, model %p", name, index, got[index], want[index]));
    obs_bars.delete();
    exp_bars.delete();

    // statistics events of the port
    begin
      longint unsigned beats;
      beats = 0;
      foreach (exp_gaps[index]) beats += exp_gaps[index].end_seq - exp_gaps[index].seq;
      if (stat_gaps != exp_gaps.size())
        fail($sformatf("%s: %0d gap records counted, model %0d", name, stat_gaps, exp_gaps.size()));
      if (stat_gap_beats != beats)
        fail($sformatf("%s: %0d gap beats counted, model %0d", name, stat_gap_beats, beats));
      if (stat_bulk != sent.size())
        fail($sformatf("%s: %0d bulk beats counted, %0d sent", name, stat_bulk, sent.size()));
      if (stat_packets != packets_sent)
        fail($sformatf("%s: %0d packets counted, %0d sent", name, stat_packets, packets_sent));
      for (int unsigned c = 0; c < CtlClasses; c++) begin
        if (stat_ctl[c] != ctl_taken[c])
          fail($sformatf("%s: %0d control flits of class %0d counted, %0d taken", name,
                         stat_ctl[c], c, ctl_taken[c]));
      end
      if (stat_preempt != preempt_taken)
        fail($sformatf("%s: %0d preemptions counted, %0d sent", name, stat_preempt, preempt_taken));
      stat_gaps = 0;
      stat_gap_beats = 0;
      stat_checks++;
    end

    // gap records of every ring, in ring order, each at the ring's own address
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      gap_t want_gaps[$];
      foreach (exp_gaps[index])
      if (exp_gaps[index].rings[ring] &&
          (exp_gaps[index].seq < m_lost_from[ring] || exp_gaps[index].seq >= m_lost_to[ring]))
        want_gaps.push_back('{seq: exp_gaps[index].seq, end_seq: exp_gaps[index].end_seq,
                              addr: exp_gaps[index].addr[ring], port: MemPortBits'(ring)});
      if (obs_gaps_ring[ring].size() != want_gaps.size())
        fail($sformatf("%s: %0d gap records on ring %0d, model %0d", name,
                       obs_gaps_ring[ring].size(), ring, want_gaps.size()));
      for (int unsigned index = 0;
           index < obs_gaps_ring[ring].size() && index < want_gaps.size(); index++)
      if (obs_gaps_ring[ring][index] != want_gaps[index])
        fail($sformatf("%s: gap record %p, model %p", name, obs_gaps_ring[ring][index],
                       want_gaps[index]));
      obs_gaps_ring[ring].delete();
    end
    if (expect_drops && obs_gaps.size() == 0) fail($sformatf("%s: stalls forced no drop", name));
    foreach (obs_gaps[index]) if (obs_gaps[index].end_seq - obs_gaps[index].seq > 64) merged_gaps++;
    if (expect_no_drops && obs_gaps.size() != 0)
      fail($sformatf("%s: %0d gap records where the reader kept up", name, obs_gaps.size()));
    gaps_total += obs_gaps.size();
    $display("tb_crn_acq_in: %s: %0d beats sent, accepted %0d, %0d gap records, %0d barriers",
             name, sent.size(), m_acc, obs_gaps.size(), got.size());
    obs_gaps.delete();
    exp_gaps.delete();

    check_drop_events();

    // counters and record
    if (accepted_seq != m_acc)
      fail($sformatf("%s: accepted %0d, model %0d", name, accepted_seq, m_acc));
    if (issued_seq != m_acc) fail($sformatf("%s: issued %0d, model %0d", name, issued_seq, m_acc));
    if (stat_discard != 32'(m_discard))
      fail($sformatf("%s: discard count %0d, model %0d", name, stat_discard, m_discard));
    want_state = (m_state == StStopping) ? StStopped : m_state;
    if (state != want_state)
      fail($sformatf("%s: state %s, model %s", name, state.name(), want_state.name()));
    m_rec.done = m_stopping;
    if (trig_rec !== m_rec)
      fail($sformatf("%s: trigger record %p, model %p", name, trig_rec, m_rec));
    if (backlog != '0) fail($sformatf("%s: backlog %h at rest", name, backlog));
    foreach (m_lost_from[ring]) m_lost_from[ring] = ~64'd0;
    foreach (m_lost_to[ring]) m_lost_to[ring] = ~64'd0;
    if (port_busy != '0) fail($sformatf("%s: port_busy %b at rest", name, port_busy));
    m_state = want_state;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_bulk = 0;
      stat_packets = 0;
      stat_preempt = 0;
      stat_gaps = 0;
      stat_gap_beats = 0;
      foreach (stat_ctl[index]) stat_ctl[index] = 0;
    end else begin
      stat_bulk += stat.bulk;
      stat_packets += stat.packet;
      stat_preempt += stat.preempt;
      stat_gaps += stat.gap;
      stat_gap_beats += stat.gap_beats;
      for (int unsigned c = 0; c < CtlClasses; c++) stat_ctl[c] += stat.ctl[c];
      if (stat.packet && !stat.bulk) fail("packet counted without its beat");
      if (stat.seg_drop && stat.gap_beats == 0) fail("segment drop without a dropped beat");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // phase sequence

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic quiet_link();
    k_bulk_on = 1'b0;
    k_bar_flits_on = 1'b0;
    bulk_stop_at = '1;
    while (pkt_open) @(posedge clk);
    while (bulk_cr != BulkCredits) @(posedge clk);
    wait_cycles(4);
  endtask

  function automatic crn_circ_entry_t make_entry(int unsigned port, longint unsigned base,
                                                 longint unsigned size, int unsigned post);
    crn_circ_entry_t value;
    value = '0;
    value.enable = 1'b1;
    value.ring_mask[port] = 1'b1;
    value.ring_base[port] = LocalAddrBits'(base);
    value.ring_size[port] = LocalAddrBits'(size);
    value.post_count = post;
    value.slots = 5'd27;
    return value;
  endfunction

  task automatic set_entry(crn_circ_entry_t value, bit running);
    int unsigned applied;
    applied = applies_seen;
    entry_running = running;
    req_entry_value = value;
    req_entry = 1'b1;
    if (!running) begin
      while (applies_seen == applied) @(posedge clk);
      if (apply_seen_cycle > pending_cycle + 2) fail("entry not applied at once while stopped");
    end
  endtask

  task automatic do_arm();
    req_arm = 1'b1;
    wait_cycles(3);
  endtask

  task automatic register_barrier(bit stop_kind);
    int unsigned seen;
    longint unsigned start;
    seen  = obs_reg_bars.size();
    start = cycle;
    if (stop_kind) req_stop = 1'b1;
    else req_flush = 1'b1;
    while (obs_reg_bars.size() == seen) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: register barrier not placed");
    end
  endtask

  task automatic traffic(int unsigned beats);
    int unsigned target;
    target = sent.size() + beats;
    k_bulk_on = 1'b1;
    k_bar_flits_on = 1'b1;
    while (sent.size() < target) @(posedge clk);
  endtask

  // register barrier slots: every slot a stop or flush takes is given back exactly once
  longint unsigned slots_taken;
  longint unsigned slots_returned;

  always @(posedge clk) begin
    if (!rst_n) begin
      slots_taken = 0;
      slots_returned = 0;
    end else begin
      slots_taken += longint'(stop) + longint'(flush);
      slots_returned += longint'(reg_return);
      if (slots_returned > slots_taken) fail("register slot given back that was never taken");
    end
  end

  task automatic settle(string name);
    longint unsigned start;
    start = cycle;
    quiet_link();
    k_bar_flits_on = 1'b1;
    k_error_percent = 0;
    k_long_stall_percent = 0;
    k_short_stall_percent = 0;
    k_trig_gap = 0;
    k_wait_bursts = 1'b0;
    while (bar_plan.size() != 0) begin
      if (bar_plan[0].pos > sent.size()) begin
        fail($sformatf("%s: planned barrier beyond the traffic", name));
        bar_plan.delete();
      end
      @(posedge clk);
    end
    k_ctl_on = 1'b0;
    while (!(ord_q.size() == 0 && !barrier_valid && desc_valid == '0 && out_total() == 0 &&
             exp_resp.size() == 0 && exp_event[0].size() == 0 && exp_event[1].size() == 0 &&
             exp_event[2].size() == 0 && state != StStopping)) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s did not drain", name);
    end
    wait_cycles(40);
    if (slots_returned != slots_taken)
      fail($sformatf("%s: %0d register slots taken, %0d given back", name, slots_taken,
                     slots_returned));
    for (int unsigned index = 0; index < PacedClasses; index++)
      if (paced_cr[index] != paced_depth[index])
        fail($sformatf("%s: paced class %0d holds %0d credits at rest", name, index, paced_cr[index]
             ));
    if (bulk_cr != BulkCredits) fail($sformatf("%s: bulk credits %0d at rest", name, bulk_cr));
  endtask

  task automatic default_knobs();
    // after a lost ring or a phase of several rings the testbench takes the floor as it stands
    if (port_lost || k_multi) begin
      tb_issued = accepted_seq;
      port_lost = 1'b0;
    end
    k_bulk_percent = 100;
    k_ctl_percent = 15;
    k_max_packet = 64;
    k_bulk_on = 1'b0;
    k_ctl_on = 1'b1;
    k_bar_flits_on = 1'b1;
    k_random_marks = 1'b0;
    k_error_percent = 0;
    k_issue_percent = 80;
    k_wready_percent = 90;
    k_long_stall_percent = 0;
    k_long_stall_min = 300;
    k_long_stall_max = 700;
    k_short_stall_percent = 0;
    k_bready_percent = 70;
    k_grant_percent = 30;
    k_resp_ready_percent = 70;
    k_event_ready_percent = 60;
    k_trig_gap = 0;
    k_wait_bursts = 1'b1;
    k_hold_done = 1'b0;
    k_done_delay_min = 0;
    k_multi = 1'b0;
    k_stall_rings = '1;
    k_rings_used = '0;
    foreach (k_wready_ring[ring]) k_wready_ring[ring] = 0;
    foreach (k_issue_ring[ring]) k_issue_ring[ring] = 0;
    foreach (ring_dead[ring]) ring_dead[ring] = 1'b0;
    foreach (issue_block[ring]) issue_block[ring] = 1'b0;
    foreach (issue_force[ring]) issue_force[ring] = 1'b0;
    foreach (one_beat[ring]) one_beat[ring] = 1'b0;
    foreach (wdat_block[ring]) wdat_block[ring] = 1'b0;
    bulk_stop_at = '1;
    issue_limit = '1;
  endtask

  // a trigger now, then a few more, and a mark of the first on the beat sent the given number
  // of beats from now
  task automatic plan_mark(int unsigned distance);
    int unsigned seen_before;
    int unsigned marked;
    int unsigned later;
    seen_before = trig_table.size();
    req_trig = 1'b1;
    while (trig_table.size() == seen_before) @(posedge clk);
    marked = trig_table.size() - 1;
    later  = chance(50) ? pick(1, 14) : 0;
    for (int unsigned index = 0; index < later; index++) begin
      seen_before = trig_table.size();
      req_trig = 1'b1;
      while (trig_table.size() == seen_before) @(posedge clk);
    end
    mark_plan.push_back(sent.size() + distance);
    mark_plan_trig.push_back(marked);
  endtask

  // reset for hold cycles; the first cycle after it carries an entry, an arm and a trigger
  task automatic epoch_reset(int unsigned hold, crn_circ_entry_t first_entry);
    rst_n <= 1'b0;
    wait_cycles(hold);
    sent.delete();
    packets_sent = 0;
    preempt_taken = 0;
    rx_open_after_drop = 1'b0;
    foreach (ctl_taken[index]) ctl_taken[index] = 0;
    mod_bars.delete();
    losses.delete();
    arms.delete();
    reg_bars.delete();
    run_applies.delete();
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      writes[ring].delete();
      obs_gaps_ring[ring].delete();
      out_q[ring].delete();
      stall_left[ring] = 0;
      ring_issued[ring] = 0;
      wdat_ring[ring] = 0;
    end
    issued_last = 0;
    obs_gaps.delete();
    obs_gap_issue.delete();
    obs_bars.delete();
    obs_reg_bars.delete();
    drop_events.delete();
    drop_period_now = 0;
    drop_last = 0;
    sent_hist.delete();
    wdat_hist.delete();
    bulk_pulses_seen = 0;
    bulk_cr = 0;
    foreach (paced_cr[index]) paced_cr[index] = 0;
    take_prev = '0;
    resp_out = 0;
    pkt_open = 1'b0;
    pkt_left = 0;
    overlong_packet = 1'b0;
    mark_plan.delete();
    mark_plan_trig.delete();
    bar_plan.delete();
    bad_bulk_returns = 0;
    exp_resp.delete();
    exp_resp_cycle.delete();
    foreach (exp_event[index]) exp_event[index].delete();
    trig_table.delete();
    tb_issued  = 0;
    wdat_count = 0;
    ord_q.delete();
    ord_delay = 0;
    req_arm   = 1'b0;
    req_stop  = 1'b0;
    req_flush = 1'b0;
    req_entry = 1'b0;
    req_trig  = 1'b0;
    dir_resp.delete();
    dir_resp_kept.delete();
    entry_in_force = '0;
    tb_lost = '0;
    m_reset();
    @(negedge clk);
    epoch_start = cycle;
    rst_n <= 1'b1;
    entry_pending <= 1'b1;
    entry_next <= first_entry;
    entry_next.pe_enable <= 1'b1;
    pending_cycle = cycle;
    entry_running = 1'b0;
    arm <= 1'b1;
    trig_sent <= 1'b1;
    trig_ts <= {rand32(), rand32()};
    arms.push_back('{pos: 0, cyc: cycle, enable: first_entry.enable, entry: first_entry,
                   live: first_entry.ring_mask});
    @(posedge clk);
    @(negedge clk);
    if (applies_seen == 0 || apply_seen_cycle != epoch_start + 1)
      fail("entry not applied in the first cycle after reset");
    if (trig_table.size() != 1) fail("trigger of the first cycle after reset not seen");
    if (state != StArmed) fail("arm of the first cycle after reset not taken");
  endtask

  // ---------------------------------------------------------------------------------------------
  // directed steps

  // send bulk beats until pos beats were sent since the last reset and the stream took them all
  task automatic beats_to(int unsigned pos);
    longint unsigned start;
    start = cycle;
    bulk_stop_at = pos;
    k_bulk_on = 1'b1;
    while (sent.size() < pos || bulk_cr != BulkCredits) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: beats to %0d not taken", pos);
    end
    k_bulk_on = 1'b0;
    wait_cycles(4);
  endtask

  // a module barrier flit at the current link position, returned as the stream placed it
  task automatic module_barrier(bit stop_kind, logic [MsgTagBits-1:0] tag,
                                output crn_barrier_t got);
    int unsigned seen;
    longint unsigned start;
    seen  = obs_bars.size();
    start = cycle;
    bar_plan.push_back('{default: '0, pos: sent.size(), cyc: 0, stop: stop_kind, tag: tag});
    k_bar_flits_on = 1'b1;
    while (obs_bars.size() == seen) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: module barrier not placed");
    end
    got = obs_bars[obs_bars.size()-1];
  endtask

  task automatic wait_flushes(int unsigned count, int unsigned limit, output bit done);
    longint unsigned start;
    start = cycle;
    while (flushes_done < count && cycle - start < limit) @(posedge clk);
    done = (flushes_done >= count);
  endtask

  task automatic trigger_now(output int unsigned number);
    int unsigned seen;
    seen = trig_table.size();
    req_trig = 1'b1;
    while (trig_table.size() == seen) @(posedge clk);
    number = trig_table.size() - 1;
  endtask

  function automatic void directed_result(string name, int unsigned errors_before);
    if (errors == errors_before) $display("tb_crn_acq_in: directed %s: passed", name);
    else $display("tb_crn_acq_in: directed %s: FAILED, %0d errors", name, errors - errors_before);
  endfunction

  // B2: a flush after beat 4 of an admitted segment, then beat 10 finds the buffer full, and no
  // later traffic; the gap record of the cut ends the run, so the flush completes
  task automatic directed_flush_in_cut_segment();
    string name;
    int unsigned errors_before;
    longint unsigned base;
    int unsigned arm_pos;
    int unsigned flushes_before;
    crn_barrier_t flush_bar;
    bit done;
    bit found;
    name = "B2 flush inside a segment cut short";
    errors_before = errors;
    default_knobs();
    k_ctl_on = 1'b0;
    k_wait_bursts = 1'b0;
    k_issue_percent = 100;
    k_wready_percent = 100;
    set_entry(make_entry(1, 64'h700_0000, 16 * 4096, 100000), 1'b0);
    base = m_acc;
    issue_limit = base + 10;
    do_arm();
    arm_pos = arms[arms.size()-1].pos;

    // ten beats written, so the fifth segment is admitted with ten entries free
    beats_to(arm_pos + 20);
    begin
      longint unsigned start;
      start = cycle;
      while (tb_issued < base + 10 || out_total() != 0) begin
        @(posedge clk);
        if (cycle - start > 1000) $fatal(1, "tb_crn_acq_in: %s: reader did not write", name);
      end
    end
    beats_to(arm_pos + 4 * 64 + 5);
    flushes_before = flushes_done;
    module_barrier(1'b0, 6'h15, flush_bar);
    if (flush_bar.covered != base + 4 * 64 + 5)
      fail($sformatf(
           "%s: flush covers %0d, expected %0d", name, flush_bar.covered, base + 4 * 64 + 5));
    beats_to(arm_pos + 4 * 64 + 16);
    if (trig_rec.drop_count != 16)
      fail($sformatf("%s: %0d beats dropped, expected 16", name, trig_rec.drop_count));

    // no traffic from here on; the reader runs again
    issue_limit = '1;
    wait_flushes(flushes_before + 1, 4000, done);
    if (!done) begin
      fail($sformatf("%s: flush covering %0d never completed", name, flush_bar.covered));
      register_barrier(1'b0);
    end
    found = 1'b0;
    foreach (obs_gaps[index])
      if (obs_gaps[index].seq == base + 4 * 64) begin
        found = 1'b1;
        if (obs_gaps[index].end_seq != base + 4 * 64 + 11)
          fail($sformatf(
               "%s: gap record of the cut segment ends at %0d, expected %0d",
               name,
               obs_gaps[index].end_seq,
               base + 4 * 64 + 11
               ));
      end
    if (!found) fail($sformatf("%s: no gap record starts at the cut segment", name));
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b1, 1'b0);
    directed_result(name, errors_before);
  endtask

  // B1: beats dropped with their segments, then a flush and no later traffic
  task automatic directed_flush_after_drops();
    string name;
    int unsigned errors_before;
    longint unsigned base;
    int unsigned arm_pos;
    int unsigned flushes_before;
    crn_barrier_t flush_bar;
    bit done;
    bit found;
    name = "B1 flush after dropped beats";
    errors_before = errors;
    default_knobs();
    k_ctl_on = 1'b0;
    k_wait_bursts = 1'b0;
    k_issue_percent = 100;
    set_entry(make_entry(3, 64'h740_0000, 16 * 4096, 100000), 1'b0);
    base = m_acc;
    issue_limit = base;
    do_arm();
    arm_pos = arms[arms.size()-1].pos;
    beats_to(arm_pos + 4 * 64 + 70);
    flushes_before = flushes_done;
    module_barrier(1'b0, 6'h2b, flush_bar);
    if (flush_bar.covered != base + 4 * 64 + 70)
      fail($sformatf(
           "%s: flush covers %0d, expected %0d", name, flush_bar.covered, base + 4 * 64 + 70));
    issue_limit = '1;
    wait_flushes(flushes_before + 1, 4000, done);
    if (!done) begin
      fail($sformatf("%s: flush covering %0d never completed", name, flush_bar.covered));
      register_barrier(1'b0);
    end
    found = 1'b0;
    foreach (obs_gaps[index])
      if (obs_gaps[index].seq == base + 4 * 64) begin
        found = 1'b1;
        if (obs_gaps[index].end_seq != base + 4 * 64 + 70)
          fail($sformatf(
               "%s: gap record ends at %0d, expected %0d",
               name,
               obs_gaps[index].end_seq,
               base + 4 * 64 + 70
               ));
      end
    if (!found) fail($sformatf("%s: no gap record of the dropped beats was issued", name));
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b1, 1'b0);
    directed_result(name, errors_before);
  endtask

  // S1: a memory stall of thousands of cycles at full rate drops over a thousand beats into one
  // merged gap; a flush then covers every accepted beat
  task automatic directed_long_stall();
    string name;
    int unsigned errors_before;
    longint unsigned base;
    int unsigned arm_pos;
    int unsigned flushes_before;
    int unsigned beats;
    crn_barrier_t flush_bar;
    bit done;
    bit found;
    name = "S1 sequence numbers over a long stall";
    errors_before = errors;
    beats = 3000;
    default_knobs();
    k_ctl_on = 1'b0;
    k_wait_bursts = 1'b0;
    set_entry(make_entry(0, 64'h780_0000, 8 * 4096, 100000), 1'b0);
    base = m_acc;
    do_arm();
    arm_pos = arms[arms.size()-1].pos;
    foreach (stall_left[ring]) stall_left[ring] = 8000;
    beats_to(arm_pos + beats);
    flushes_before = flushes_done;
    register_barrier(1'b0);
    flush_bar = obs_reg_bars[obs_reg_bars.size()-1];
    if (stall_left[0] == 0) fail($sformatf("%s: the stall ended before the flush", name));
    if (flush_bar.covered != base + beats)
      fail($sformatf("%s: flush covers %0d, expected %0d", name, flush_bar.covered, base + beats));
    if (trig_rec.drop_count != beats - BufBeats || trig_rec.gap_count != 1)
      fail($sformatf(
           "%s: %0d beats dropped in %0d gaps, expected %0d in one",
           name,
           trig_rec.drop_count,
           trig_rec.gap_count,
           beats - BufBeats
           ));
    wait_flushes(flushes_before + 1, 12000, done);
    if (!done) fail($sformatf("%s: flush covering %0d never completed", name, flush_bar.covered));
    found = 1'b0;
    foreach (obs_gaps[index])
      if (obs_gaps[index].seq == base + BufBeats) begin
        found = 1'b1;
        if (obs_gaps[index].end_seq != base + beats)
          fail($sformatf(
               "%s: gap record ends at %0d, expected %0d",
               name,
               obs_gaps[index].end_seq,
               base + beats
               ));
        if (obs_gaps[index].addr != LocalAddrBits'(64'h780_0000 + BufBeats * 64))
          fail($sformatf("%s: gap record at %h", name, obs_gaps[index].addr));
      end
    if (!found) fail($sformatf("%s: no gap record from the first dropped beat", name));
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b1, 1'b0);
    directed_result(name, errors_before);
  endtask

  // the record's addresses as the legacy registers show them: the lowest ring of each mask
  function automatic logic [LocalAddrBits-1:0] rec_trig_addr();
    for (int unsigned ring = 0; ring < Rings; ring++)
    if (trig_rec.trig_rings[ring]) return trig_rec.trig_addr[ring];
    return '0;
  endfunction

  function automatic logic [LocalAddrBits-1:0] rec_last_addr();
    for (int unsigned ring = 0; ring < Rings; ring++)
    if (trig_rec.last_rings[ring]) return trig_rec.last_addr[ring];
    return '0;
  endfunction

  // S4: the mark names a trigger that is not the latest one, also across an arm
  task automatic check_record(string name, int unsigned trigger, logic [LocalAddrBits-1:0] addr);
    if (!trig_rec.marked) fail($sformatf("%s: no trigger beat recorded", name));
    if (trig_rec.timestamp != trig_table[trigger])
      fail($sformatf(
           "%s: timestamp %h, trigger %0d has %h",
           name,
           trig_rec.timestamp,
           trigger,
           trig_table[trigger]
           ));
    if (rec_trig_addr() != addr)
      fail($sformatf("%s: trigger beat at %h, expected %h", name, rec_trig_addr(), addr));
  endtask

  task automatic directed_trigger_pairing();
    string name;
    int unsigned errors_before;
    int unsigned arm_pos;
    int unsigned first;
    int unsigned later;
    name = "S4 trigger pairing";
    errors_before = errors;
    default_knobs();
    k_ctl_on = 1'b0;
    set_entry(make_entry(2, 64'h7c0_0000, 4 * 4096, 30), 1'b0);

    // a later trigger arrives before the marked beat of the first
    do_arm();
    arm_pos = arms[arms.size()-1].pos;
    beats_to(arm_pos + 40);
    trigger_now(first);
    trigger_now(later);
    trigger_now(later);
    mark_plan.push_back(sent.size());
    mark_plan_trig.push_back(first);
    beats_to(arm_pos + 100);
    check_record({name, ", later trigger first"}, first, LocalAddrBits'(64'h7c0_0000 + 40 * 64));
    settle(name);
    check_phase(name, 1'b0, 1'b0);

    // a trigger one cycle before the arm, marked on the first beat after it
    @(negedge clk);
    req_trig = 1'b1;
    @(negedge clk);
    req_arm = 1'b1;
    @(negedge clk);
    first = trig_table.size() - 1;
    wait_cycles(3);
    if (state != StArmed) fail($sformatf("%s: arm after a trigger not taken", name));
    arm_pos = arms[arms.size()-1].pos;
    mark_plan.push_back(sent.size());
    mark_plan_trig.push_back(first);
    beats_to(arm_pos + 50);
    check_record({name, ", trigger before the arm"}, first, LocalAddrBits'(64'h7c0_0000));
    settle(name);
    check_phase(name, 1'b0, 1'b0);

    // a trigger in the cycle of the arm
    @(negedge clk);
    req_trig = 1'b1;
    req_arm  = 1'b1;
    @(negedge clk);
    first = trig_table.size() - 1;
    wait_cycles(3);
    arm_pos = arms[arms.size()-1].pos;
    mark_plan.push_back(sent.size() + 3);
    mark_plan_trig.push_back(first);
    beats_to(arm_pos + 50);
    check_record({name, ", trigger with the arm"}, first, LocalAddrBits'(64'h7c0_0000 + 3 * 64));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // S4 after a reset: more than 16 triggers before the mark, so the trigger numbers wrap
  task automatic directed_trigger_wrap();
    string name;
    int unsigned errors_before;
    int unsigned number;
    name = "S4 trigger numbers wrap";
    errors_before = errors;
    default_knobs();
    k_ctl_on = 1'b0;
    epoch_reset(3, make_entry(1, 64'h7d0_0000, 4 * 4096, 10));
    beats_to(20);
    for (int unsigned index = 0; index < 21; index++) trigger_now(number);
    if (number != 21) fail($sformatf("%s: trigger %0d is the last, expected 21", name, number));
    if (trig_table[18] == trig_table[2]) fail($sformatf("%s: triggers 2 and 18 alike", name));
    mark_plan.push_back(sent.size());
    mark_plan_trig.push_back(18);
    beats_to(60);
    check_record(name, 18, LocalAddrBits'(64'h7d0_0000 + 20 * 64));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // responses that find their fifo full are dropped; the rest leave in order
  task automatic directed_response_fifo_full();
    string name;
    int unsigned errors_before;
    name = "response fifo full";
    errors_before = errors;
    default_knobs();
    k_ctl_on = 1'b0;
    k_resp_ready_percent = 0;
    wait_cycles(4);
    if (resp_valid) fail($sformatf("%s: response fifo not empty at the start", name));
    for (int unsigned index = 0; index < RespCredits + 2; index++) begin
      dir_resp.push_back(make_msg(chance(50) ? OpRegReadResp : OpRegWriteResp));
      dir_resp_kept.push_back(index < RespCredits);
    end
    while (dir_resp.size() != 0) @(posedge clk);
    wait_cycles(10);
    k_resp_ready_percent = 100;
    wait_cycles(10);
    if (exp_resp.size() != 0)
      fail($sformatf("%s: %0d responses not delivered", name, exp_resp.size()));

    // and the fifo takes responses again once drained
    dir_resp.push_back(make_msg(OpRegReadResp));
    dir_resp_kept.push_back(1'b1);
    wait_cycles(10);
    if (exp_resp.size() != 0) fail($sformatf("%s: response after the drain lost", name));
    directed_result(name, errors_before);
  endtask

  // containment in mid-acquisition: the fence drops flits and returns no credit, the containment
  // stop is placed after every beat received, the port is quiet once the stream has stopped and
  // its beats are written, and after the clear the credits are advertised as after reset and a
  // new acquisition runs
  task automatic directed_containment();
    string name;
    int unsigned errors_before;
    longint unsigned start;
    int unsigned accepted_at_fence;
    name = "containment";
    errors_before = errors;
    default_knobs();
    k_bulk_percent = 100;
    k_issue_percent = 30;
    set_entry(make_entry(3, 64'h700_0000, 8 * 4096, 100000), 1'b0);
    do_arm();
    traffic(400);
    k_bulk_on = 1'b0;
    k_bar_flits_on = 1'b0;
    k_ctl_on = 1'b0;
    start = cycle;
    while (pkt_open || exp_resp.size() != 0 || exp_event[0].size() != 0 ||
           exp_event[1].size() != 0 || exp_event[2].size() != 0 || bar_plan.size() != 0) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: link did not stop", name);
    end
    @(negedge clk);
    while (link_valid) @(negedge clk);
    // the control network grants no token for a fenced port
    fence_soon = 1'b1;
    @(negedge clk);
    accepted_at_fence = int'(accepted_seq);
    fence = 1'b1;
    fence_soon = 1'b0;
    mod_bars.push_back('{pos: sent.size(), cyc: cycle, stop: 1'b1, tag: '0, contain: 1'b1,
                       teardown: 1'b0, last_addr: '0, ring: '0});
    k_junk = 1'b1;
    start = cycle;
    @(posedge clk);
    while (!quiet) begin
      @(posedge clk);
      if (link_credit != '0) fail($sformatf("%s: credit returned while fenced", name));
      if (pace_req != '0) fail($sformatf("%s: token requested while fenced", name));
      if (resp_valid || event_valid != '0) fail($sformatf("%s: message passed on while fenced", name));
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: port never quiet", name);
    end
    if (accepted_at_fence == int'(accepted_seq))
      $display("tb_crn_acq_in: %s: bulk fifo was empty at the fence", name);
    if (state != StStopped) fail($sformatf("%s: quiet with the stream %s", name, state.name()));
    if (junk_sent == 0) fail($sformatf("%s: no flit sent while fenced", name));
    k_junk = 1'b0;
    wait_cycles(pick(0, 10));
    if (!quiet) fail($sformatf("%s: quiet fell while the port stayed fenced", name));
    @(negedge clk);
    clear = 1'b1;
    repeat (pick(1, 6)) @(negedge clk);
    clear = 1'b0;
    fence = 1'b0;
    @(negedge clk);
    if (quiet) fail($sformatf("%s: quiet after the fence fell", name));
    settle(name);
    check_phase(name, 1'b0, 1'b0);

    // the port runs a new acquisition after the clear
    default_knobs();
    set_entry(make_entry(0, 64'h780_0000, 4 * 4096, 100000), 1'b0);
    do_arm();
    traffic(300);
    register_barrier(1'b1);
    settle("acquisition after containment");
    check_phase("acquisition after containment", 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // The trigger count around a containment. The port counts on trig_sent alone, whatever its
  // fence, so pulses come in the cycle before the fence rises, in the cycle it rises and while
  // fenced, although the control network sends no word to a fenced port, then in the last cycle
  // of the clear and in the first cycle after it. The module is in reset during the clear and
  // takes no word, so the word after the clear is trigger 0, and a beat marked with it records
  // that word's timestamp.
  task automatic directed_trigger_at_fence();
    string name;
    int unsigned errors_before;
    int unsigned number;
    int unsigned arm_pos;
    longint unsigned start;
    name = "trigger count at a fence";
    errors_before = errors;
    default_knobs();
    k_ctl_on = 1'b0;
    set_entry(make_entry(1, 64'h7e0_0000, 4 * 4096, 100000), 1'b0);
    do_arm();
    arm_pos = arms[arms.size()-1].pos;
    beats_to(arm_pos + 20);
    trigger_now(number);
    quiet_link();

    // a word before the fence and one in the cycle the fence rises
    @(negedge clk);
    while (link_valid) @(negedge clk);
    req_trig = 1'b1;
    @(negedge clk);
    req_trig = 1'b1;
    fence_soon = 1'b1;
    @(negedge clk);
    fence = 1'b1;
    fence_soon = 1'b0;
    mod_bars.push_back('{pos: sent.size(), cyc: cycle, stop: 1'b1, tag: '0, contain: 1'b1,
                       teardown: 1'b0, last_addr: '0, ring: '0});
    @(negedge clk);
    if (trig_table.size() != number + 3)
      fail($sformatf("%s: %0d words by the fence, expected %0d", name, trig_table.size(),
                     number + 3));

    // a word while fenced
    wait_cycles(3);
    trigger_now(number);
    start = cycle;
    while (!quiet) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: port never quiet", name);
    end
    if (state != StStopped) fail($sformatf("%s: quiet with the stream %s", name, state.name()));

    // a word in the last cycle of the clear and one in the first cycle after it
    @(negedge clk);
    clear = 1'b1;
    repeat (pick(0, 4)) @(negedge clk);
    req_trig = 1'b1;
    @(negedge clk);
    req_trig = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    fence = 1'b0;
    @(negedge clk);
    if (trig_table.size() != 1)
      fail($sformatf("%s: %0d words after the clear, expected 1", name, trig_table.size()));
    settle(name);
    check_phase(name, 1'b0, 1'b0);

    // the next acquisition marks trigger 0
    set_entry(make_entry(2, 64'h7f0_0000, 4 * 4096, 20), 1'b0);
    do_arm();
    arm_pos = arms[arms.size()-1].pos;
    beats_to(arm_pos + 10);
    mark_plan.push_back(sent.size());
    mark_plan_trig.push_back(0);
    beats_to(arm_pos + 60);
    check_record(name, 0, LocalAddrBits'(64'h7f0_0000 + 10 * 64));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // ring address of the beat before the first unacknowledged one, from the ring geometry
  function automatic logic [LocalAddrBits-1:0] acked_addr(longint unsigned oldest,
                                                        longint unsigned origin,
                                                        longint unsigned base,
                                                        longint unsigned ring_beats);
    if (oldest <= origin) return '0;
    return LocalAddrBits'(base + ((oldest - 1 - origin) % ring_beats) * 64);
  endfunction

  // A ring is lost with its memory port: the reader stops issuing a cycle before the circuit
  // table's pulse, the beats staged for it are thrown away with the pulse, and the model skips
  // the ring from its first beat not written. With teardown set it is the stream's last ring.
  // The record's address is expected in the ring of addr_ring, the ring in force of a single-ring
  // stream, which also reports the losses of its retiring rings.
  task automatic lose_ring_into(int unsigned ring, longint unsigned oldest,
                                logic [LocalAddrBits-1:0] want, bit last_ring,
                                int unsigned addr_ring);
    lose_ring_with('{pending: 1'b1, oldest: oldest, timeout: 1'b0, error: 1'b0}, ring, want,
                   last_ring, addr_ring, 1'b0, '0);
  endtask

  // The loss with the ring's acknowledge state as given. With hand_over set, the entry handed is
  // pending from the cycle of the pulse, as the circuit table hands a ring set without the lost
  // ring, so that a stream at a segment boundary applies it in that cycle.
  longint unsigned loss_cycle;

  task automatic lose_ring_with(crn_ack_state_t ack, int unsigned ring,
                                logic [LocalAddrBits-1:0] want, bit last_ring,
                                int unsigned addr_ring, bit hand_over,
                                crn_circ_entry_t handed);
    @(negedge clk);
    ring_dead[ring] = 1'b1;
    if (hand_over) set_entry(handed, 1'b1);
    @(negedge clk);
    loss_start(ack, ring, want, last_ring, addr_ring);
    @(negedge clk);
    loss_end(ring);
  endtask

  // the pulse, driven from a falling edge for the cycle it is in, and its end a cycle later
  function automatic void loss_start(crn_ack_state_t ack, int unsigned ring,
                                     logic [LocalAddrBits-1:0] want, bit last_ring,
                                     int unsigned addr_ring);
    // the floor passes the lost ring's beats, which the testbench never issued
    if (!k_multi) port_lost = 1'b1;
    ring_lost[ring] = 1'b1;
    loss_cycle = cycle + 1;
    tb_lost[ring] = 1'b1;
    ring_ack[ring] = ack;
    teardown = last_ring;
    losses.push_back('{pos: sent.size(), ring: MemPortBits'(ring),
                       addr_ring: MemPortBits'(addr_ring), last_addr: want});
    if (last_ring)
      mod_bars.push_back('{pos: sent.size(), cyc: cycle, stop: 1'b1, tag: '0, contain: 1'b1,
                         teardown: 1'b1, last_addr: want, ring: MemPortBits'(ring)});
  endfunction

  function automatic void loss_end(int unsigned ring);
    ring_lost[ring] = 1'b0;
    ring_ack[ring] = '0;
    teardown = 1'b0;
    m_lost_from[ring] = (out_q[ring].size() != 0) ? out_q[ring][0].seq :
        k_multi ? ring_issued[ring] : tb_issued;
    if (desc_valid[ring]) fail($sformatf("ring %0d still shows a descriptor after its loss", ring));
  endfunction

  task automatic lose_ring(int unsigned ring, longint unsigned oldest,
                           logic [LocalAddrBits-1:0] want, bit last_ring);
    lose_ring_into(ring, oldest, want, last_ring, ring);
  endtask

  task automatic wait_record(string name);
    longint unsigned start;
    start = cycle;
    while (!trig_rec.done) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: record never final", name);
    end
  endtask

  // teardown for the failed memory port of the one ring: a containment stop at the current
  // position, and the record's last address is the ring address of the last acknowledged beat,
  // computed here from the ring geometry
  task automatic directed_teardown(bit none_acked);
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned acked;
    longint unsigned ring_beats;
    longint unsigned base;
    logic [LocalAddrBits-1:0] want;
    name = none_acked ? "teardown, nothing acknowledged" : "teardown of a failed memory port";
    errors_before = errors;
    default_knobs();
    base = 64'h90_0000 + 64'h1000 * longint'(pick(0, 15));
    ring_beats = 64 * longint'(pick(1, 3));
    set_entry(make_entry(2, base, ring_beats * 64, 100000), 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(pick(300, 600));
    quiet_link();
    acked = none_acked ? arm_acc : arm_acc + longint'(pick(1, int'(accepted_seq - arm_acc)));
    want = acked_addr(acked, arm_acc, base, ring_beats);
    lose_ring(2, acked, want, 1'b1);
    wait_record(name);
    if (rec_last_addr() != want || trig_rec.lost != 4'b0100)
      fail($sformatf("%s: last address %h, lost %b when final, expected %h (acknowledged %0d, arm %0d)",
                     name, rec_last_addr(), trig_rec.lost, want, acked, arm_acc));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // U4: a single-ring stream loses its ring and, two cycles apart, a retiring ring of an older
  // port. The record keeps the lowest unacknowledged position of both, so the later loss lowers
  // it (older last) or leaves it alone (older first), and LAST_ADDR is in the live ring.
  task automatic directed_two_failures(bit older_first);
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned span;
    longint unsigned older;
    longint unsigned newer;
    longint unsigned ring_beats;
    longint unsigned base;
    int unsigned port;
    int unsigned retiring;
    logic [LocalAddrBits-1:0] want_first;
    logic [LocalAddrBits-1:0] want;
    name = older_first ? "two failures, older first" : "two failures, older last";
    errors_before = errors;
    default_knobs();
    base = 64'ha0_0000 + 64'h1000 * longint'(pick(0, 15));
    ring_beats = 64 * longint'(pick(1, 3));
    port = pick(0, Cfg.mem_ports - 1);
    retiring = (port + pick(1, Cfg.mem_ports - 1)) % Cfg.mem_ports;
    set_entry(make_entry(port, base, ring_beats * 64, 100000), 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(pick(300, 600));
    quiet_link();
    span  = accepted_seq - arm_acc;
    older = arm_acc + longint'(pick(1, int'(span / 2)));
    newer = arm_acc + longint'(pick(int'(span / 2) + 1, int'(span)));
    want  = acked_addr(older, arm_acc, base, ring_beats);
    want_first = older_first ? want : acked_addr(newer, arm_acc, base, ring_beats);
    lose_ring_into(port, older_first ? older : newer, want_first, 1'b1, port);
    if (trig_rec.done) fail($sformatf("%s: record final before the second failure", name));
    lose_ring_into(retiring, older_first ? newer : older, want, 1'b0, port);
    wait_record(name);
    if (rec_last_addr() != want)
      fail($sformatf("%s: last address %h when final, expected %h (oldest %0d and %0d, arm %0d)",
                     name, rec_last_addr(), want, older, newer, arm_acc));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // Two rings of different sizes are lost two cycles apart, before the record is final. Each
  // ring's last address is found from its own geometry, one ring after the other, and the
  // record becomes final only after both.
  task automatic directed_two_rings_lost(bit lower_first);
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned span;
    longint unsigned oldest[2];
    longint unsigned ring_beats[2];
    longint unsigned base[2];
    int unsigned port[2];
    logic [LocalAddrBits-1:0] want[2];
    crn_circ_entry_t entry;
    name = lower_first ? "two rings lost, lower port first" : "two rings lost, higher port first";
    errors_before = errors;
    default_knobs();
    k_multi = 1'b1;
    // two rings take two read cycles a beat, so the link runs below half rate
    k_bulk_percent = 40;
    port[0] = pick(0, 2);
    port[1] = pick(port[0] + 1, 3);
    k_rings_used = '0;
    entry = '0;
    entry.enable = 1'b1;
    entry.ring_set = 1'b1;
    entry.post_count = 100000;
    entry.slots = 5'd13;
    for (int unsigned index = 0; index < 2; index++) begin
      base[index] = 64'ha0_0000 + 64'h10_0000 * index + 64'h1000 * longint'(pick(0, 15));
      ring_beats[index] = 64 * longint'(pick(1, 5));
      entry.ring_mask[port[index]] = 1'b1;
      entry.ring_base[port[index]] = LocalAddrBits'(base[index]);
      entry.ring_size[port[index]] = LocalAddrBits'(ring_beats[index] * 64);
      k_rings_used[port[index]] = 1'b1;
    end
    set_entry(entry, 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(pick(300, 600));
    quiet_link();
    span = accepted_seq - arm_acc;
    for (int unsigned index = 0; index < 2; index++) begin
      oldest[index] = arm_acc + longint'(pick(0, int'(span)));
      want[index] = acked_addr(oldest[index], arm_acc, base[index], ring_beats[index]);
    end
    // the first loss leaves the other ring, the second is the stream's last ring
    if (lower_first) begin
      lose_ring(port[0], oldest[0], want[0], 1'b0);
      if (trig_rec.done) fail($sformatf("%s: record final after one loss", name));
      lose_ring(port[1], oldest[1], want[1], 1'b1);
    end else begin
      lose_ring(port[1], oldest[1], want[1], 1'b0);
      lose_ring(port[0], oldest[0], want[0], 1'b1);
    end
    wait_record(name);
    for (int unsigned index = 0; index < 2; index++)
    if (trig_rec.last_addr[port[index]] != want[index] || !trig_rec.lost[port[index]])
      fail($sformatf("%s: ring %0d last address %h when final, expected %h (oldest %0d, arm %0d)",
                     name, port[index], trig_rec.last_addr[port[index]], want[index],
                     oldest[index], arm_acc));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  function automatic bit all_issued();
    if (!k_multi) return tb_issued == accepted_seq;
    for (int unsigned ring = 0; ring < Rings; ring++)
    if (k_rings_used[ring] && ring_issued[ring] != accepted_seq) return 1'b0;
    return 1'b1;
  endfunction

  // every accepted beat issued and sent, so that an acknowledge state with nothing pending is
  // that of a quiet ring
  task automatic wait_all_issued(string name);
    longint unsigned start;
    start = cycle;
    // the reader issues a short burst of an open segment too
    k_wait_bursts = 1'b0;
    while (out_total() != 0 || backlog != '0 || !all_issued()) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog)
        $fatal(1, "tb_crn_acq_in: %s: beats never issued (%0d beats out, backlog %h)", name,
               out_total(), backlog);
    end
    wait_cycles(4);
  endtask

  // A single-ring stream loses its ring with no write pending, so the position is the stream's
  // issue floor and the last address is that of the last beat issued.
  task automatic directed_teardown_nothing_pending();
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned ring_beats;
    longint unsigned base;
    int unsigned port;
    logic [LocalAddrBits-1:0] want;
    name = "teardown, nothing pending";
    errors_before = errors;
    default_knobs();
    base = 64'h98_0000 + 64'h1000 * longint'(pick(0, 15));
    ring_beats = 64 * longint'(pick(1, 3));
    port = pick(0, Cfg.mem_ports - 1);
    set_entry(make_entry(port, base, ring_beats * 64, 100000), 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(pick(300, 600));
    quiet_link();
    wait_all_issued(name);
    want = acked_addr(tb_issued, arm_acc, base, ring_beats);
    lose_ring_with('0, port, want, 1'b1, port, 1'b0, '0);
    wait_record(name);
    if (rec_last_addr() != want || trig_rec.lost != (4'b0001 << port))
      fail($sformatf("%s: last address %h, lost %b when final, expected %h (issued %0d, arm %0d)",
                     name, rec_last_addr(), trig_rec.lost, want, tb_issued, arm_acc));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // One ring of a ring set is lost with no write pending while the stream rests at a segment
  // boundary, and an entry without it is pending from the cycle of the pulse, so the stream applies
  // it at once. It is the circuit table's own entry, which keeps the ring's base and size, or with
  // cleared set a change committed earlier that removes the ring and clears them, so that the
  // stream starts the lost ring again elsewhere. The last address is still that of the ring's last
  // issued beat, from the origin and geometry of the arm. The other ring runs on to a stop.
  task automatic directed_ring_lost_nothing_pending(bit cleared);
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned ring_beats[2];
    longint unsigned base[2];
    longint unsigned issued_at_loss;
    int unsigned port[2];
    int unsigned into_segment;
    int unsigned applied;
    logic [LocalAddrBits-1:0] want;
    crn_circ_entry_t entry;
    crn_circ_entry_t handed;
    name = cleared ? "ring lost with nothing pending at a change that clears it" :
        "ring lost with nothing pending at a hand-over";
    errors_before = errors;
    default_knobs();
    k_multi = 1'b1;
    k_bulk_percent = 40;
    port[0] = pick(0, 3);
    port[1] = (port[0] + pick(1, 3)) % 4;
    k_rings_used = '0;
    entry = '0;
    entry.enable = 1'b1;
    entry.ring_set = 1'b1;
    entry.post_count = 100000;
    entry.slots = 5'd13;
    for (int unsigned index = 0; index < 2; index++) begin
      base[index] = 64'hb8_0000 + 64'h10_0000 * index + 64'h1000 * longint'(pick(0, 15));
      ring_beats[index] = 64 * longint'(pick(1, 5));
      entry.ring_mask[port[index]] = 1'b1;
      entry.ring_base[port[index]] = LocalAddrBits'(base[index]);
      entry.ring_size[port[index]] = LocalAddrBits'(ring_beats[index] * 64);
      k_rings_used[port[index]] = 1'b1;
    end
    set_entry(entry, 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(64 * pick(3, 8));
    quiet_link();
    // the link stops at the next segment boundary, maybe inside a packet
    into_segment = int'((accepted_seq - arm_acc) % 64);
    if (into_segment != 0) beats_to(sent.size() + 64 - into_segment);
    if ((accepted_seq - arm_acc) % 64 != 0)
      fail($sformatf("%s: %0d beats accepted since the arm, not at a boundary", name,
                     accepted_seq - arm_acc));
    wait_all_issued(name);
    issued_at_loss = ring_issued[port[0]];
    want = acked_addr(issued_at_loss, arm_acc, base[0], ring_beats[0]);
    handed = entry;
    handed.ring_mask[port[0]] = 1'b0;
    if (cleared) begin
      handed.ring_base[port[0]] = '0;
      handed.ring_size[port[0]] = '0;
    end
    applied = applies_seen;
    lose_ring_with('0, port[0], want, 1'b0, port[0], 1'b1, handed);
    k_rings_used[port[0]] = 1'b0;
    if (applies_seen == applied || apply_seen_cycle != loss_cycle)
      fail($sformatf("%s: the hand-over was not applied in the cycle of the pulse", name));
    bulk_stop_at = '1;
    traffic(pick(100, 300));
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    if (trig_rec.last_addr[port[0]] != want || trig_rec.lost != (4'b0001 << port[0]))
      fail($sformatf("%s: ring %0d last address %h, lost %b, expected %h (issued %0d, arm %0d)",
                     name, port[0], trig_rec.last_addr[port[0]], trig_rec.lost, want,
                     issued_at_loss, arm_acc));
    directed_result(name, errors_before);
  endtask

  // the memory port of the stream's ring fails while the stream is stopping under its
  // acquisition port's containment stop, so no teardown reaches the stream, and the record still
  // reports the last acknowledged beat
  task automatic directed_mem_fail_while_stopping();
    string name;
    int unsigned errors_before;
    longint unsigned start;
    longint unsigned arm_acc;
    longint unsigned acked;
    longint unsigned ring_beats;
    longint unsigned base;
    int unsigned port;
    logic [LocalAddrBits-1:0] want;
    name = "memory port failed while stopping";
    errors_before = errors;
    default_knobs();
    port = pick(0, Cfg.mem_ports - 1);
    base = 64'h98_0000 + 64'h1000 * longint'(pick(0, 15));
    ring_beats = 64 * longint'(pick(1, 3));
    set_entry(make_entry(port, base, ring_beats * 64, 100000), 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(pick(300, 600));
    quiet_link();
    k_ctl_on = 1'b0;
    start = cycle;
    while (pkt_open || exp_resp.size() != 0 || exp_event[0].size() != 0 ||
           exp_event[1].size() != 0 || exp_event[2].size() != 0 || bar_plan.size() != 0) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: link did not stop", name);
    end
    @(negedge clk);
    while (link_valid) @(negedge clk);

    // containment of the acquisition port, its stop held open
    k_hold_done = 1'b1;
    fence_soon = 1'b1;
    @(negedge clk);
    acked = arm_acc + longint'(pick(1, int'(accepted_seq - arm_acc)));
    want = acked_addr(acked, arm_acc, base, ring_beats);
    fence = 1'b1;
    fence_soon = 1'b0;
    mod_bars.push_back('{pos: sent.size(), cyc: cycle, stop: 1'b1, tag: '0, contain: 1'b1,
                       teardown: 1'b1, last_addr: want, ring: MemPortBits'(port)});
    k_junk = 1'b1;
    start = cycle;
    while (state != StStopping) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: stream never stopping", name);
    end

    // the memory port fails with the stop still open
    repeat (pick(1, 8)) @(negedge clk);
    if (trig_rec.done) fail($sformatf("%s: record final with the stop held", name));
    lose_ring(port, acked, want, 1'b0);
    repeat (pick(2, 6) - 2) @(negedge clk);
    k_hold_done = 1'b0;
    wait_record(name);
    if (rec_last_addr() != want)
      fail($sformatf("%s: last address %h when final, expected %h (acknowledged %0d, arm %0d)",
                     name, rec_last_addr(), want, acked, arm_acc));
    start = cycle;
    while (!quiet) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: port never quiet", name);
    end
    k_junk = 1'b0;
    @(negedge clk);
    clear = 1'b1;
    repeat (pick(1, 6)) @(negedge clk);
    clear = 1'b0;
    fence = 1'b0;
    @(negedge clk);
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    foreach (ring_dead[ring]) ring_dead[ring] = 1'b0;
    // the floor passed the lost ring's beats that were never issued
    tb_issued = accepted_seq;
    port_lost = 1'b0;
    directed_result(name, errors_before);
  endtask

  // the ring of a single-ring stream is lost with descriptors and beats queued for it: it leaves
  // the descriptor queue and the buffer at once, the issue floor reaches every accepted beat, and
  // the port is quiet under its own fence once the containment stop has completed
  task automatic directed_mem_port_lost();
    string name;
    int unsigned errors_before;
    longint unsigned start;
    longint unsigned accepted_at_loss;
    int unsigned port;
    name = "memory port lost with descriptors queued";
    errors_before = errors;
    port = pick(0, Cfg.mem_ports - 1);
    default_knobs();
    k_issue_percent = 20;
    set_entry(make_entry(port, 64'ha0_0000, 8 * 4096, 100000), 1'b0);
    do_arm();
    traffic(pick(100, 300));
    // long enough in some runs to fill the buffer, so that gap records are queued too
    k_issue_percent = 0;
    traffic(pick(30, 400));
    k_bulk_on = 1'b0;
    k_bar_flits_on = 1'b0;
    k_ctl_on = 1'b0;
    start = cycle;
    while (pkt_open || exp_resp.size() != 0 || exp_event[0].size() != 0 ||
           exp_event[1].size() != 0 || exp_event[2].size() != 0 || bar_plan.size() != 0) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: link did not stop", name);
    end
    @(negedge clk);
    while (link_valid) @(negedge clk);
    // beats still in the bulk fifo reach the stream
    repeat (20) @(negedge clk);
    accepted_at_loss = accepted_seq;
    if (accepted_at_loss == issued_seq) fail($sformatf("%s: no beat queued at the loss", name));
    if (!desc_valid[port]) fail($sformatf("%s: no descriptor shown before the loss", name));

    port_lost = 1'b1;
    lose_ring(port, tb_issued, '0, 1'b1);
    losses[losses.size()-1].last_addr = '0;
    start = cycle;
    // the beats issued before the loss still leave, as filler for the fenced bridge, and then the
    // ring holds nothing
    repeat (200) begin
      if (out_q[port].size() == 0) break;
      @(negedge clk);
    end
    if (out_q[port].size() != 0)
      fail($sformatf("%s: %0d issued beats never sent", name, out_q[port].size()));
    repeat (3) begin
      @(negedge clk);
      if (desc_valid != '0) fail($sformatf("%s: descriptor of the lost ring offered", name));
      if (port_busy[port]) fail($sformatf("%s: lost ring still holds entries", name));
    end
    // the entries it leaves behind are removed one a cycle from the oldest
    repeat (16) @(negedge clk);
    if (issued_seq != accepted_at_loss)
      fail($sformatf("%s: issue floor %0d after the loss, %0d accepted", name, issued_seq,
                     accepted_at_loss));

    // the containment stop of the acquisition port, and the port is quiet once it completed
    @(negedge clk);
    fence_soon = 1'b1;
    @(negedge clk);
    fence = 1'b1;
    fence_soon = 1'b0;
    while (!quiet) begin
      @(posedge clk);
      if (desc_valid != '0) fail($sformatf("%s: descriptor of the lost ring offered", name));
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: port never quiet", name);
    end
    if (issued_seq != accepted_at_loss || accepted_seq != accepted_at_loss)
      fail($sformatf("%s: issued %0d, accepted %0d, %0d accepted at the loss", name, issued_seq,
                     accepted_seq, accepted_at_loss));
    if (backlog != '0) fail($sformatf("%s: quiet with beats not issued", name));
    $display("tb_crn_acq_in: %s: %0d beats never written, quiet after %0d cycles", name,
             accepted_at_loss - m_lost_from[port], cycle - start);
    if (state != StStopped) fail($sformatf("%s: quiet with the stream %s", name, state.name()));
    if (port_busy != '0) fail($sformatf("%s: quiet with descriptors queued", name));
    @(negedge clk);
    clear = 1'b1;
    repeat (pick(1, 6)) @(negedge clk);
    clear = 1'b0;
    fence = 1'b0;
    foreach (ring_dead[ring]) ring_dead[ring] = 1'b0;

    // a fresh run on the same port
    default_knobs();
    epoch_reset(pick(1, 4), make_entry(port, 64'hb0_0000, 4 * 4096, 100000));
    traffic(300);
    register_barrier(1'b1);
    settle("acquisition after a lost memory port");
    check_phase("acquisition after a lost memory port", 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // ---------------------------------------------------------------------------------------------
  // several rings

  // An entry with the rings of mask, ring m at base + 16 MiB * m with segments[m] segments (one
  // where that is 0). The pairs of ports outside the mask are filled too, as the registers hold
  // them, so that a ring added with the pair it had while unused still starts at the hand-over.
  function automatic crn_circ_entry_t ring_entry(logic [Rings-1:0] mask, longint unsigned base,
                                                 int unsigned segments[Rings], int unsigned post);
    crn_circ_entry_t value;
    value = '0;
    value.enable = 1'b1;
    value.ring_set = 1'b1;
    value.ring_mask = mask;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      value.ring_base[ring] = LocalAddrBits'(base + 64'h100_0000 * ring);
      value.ring_size[ring] = LocalAddrBits'(((segments[ring] == 0) ? 1 : segments[ring]) * 4096);
    end
    value.post_count = post;
    value.slots = 5'd13;
    return value;
  endfunction

  // ring 0 stalls until segments are being dropped, and stays stalled past the next hand-over
  task automatic stall_until_drops();
    int unsigned drops_before;
    longint unsigned start;
    drops_before = trig_rec.drop_count;
    start = cycle;
    stall_left[0] = 2500;
    while (trig_rec.drop_count == drops_before) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: stall dropped nothing");
    end
  endtask

  // a change while running, waited for until the stream has applied it
  task automatic hand_over(crn_circ_entry_t value);
    int unsigned applied;
    longint unsigned start;
    applied = applies_seen;
    start = cycle;
    set_entry(value, 1'b1);
    while (applies_seen == applied) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: hand-over never applied");
    end
    k_rings_used |= value.ring_mask;
  endtask

  // The read port serves the wanting ring whose next beat is the oldest in the buffer, in
  // round-robin order among rings at the same position, and the processing reader only in a
  // cycle that no ring takes. The rule is recomputed here from the rings' positions.
  logic [$clog2(Rings)-1:0] rr_model;
  int unsigned oldest_checks;
  int unsigned oldest_ties;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_model = '0;
    end else begin
      logic [Rings-1:0] wanting;
      logic [Rings-1:0] granted;
      logic [Rings-1:0] expect_grant;
      int unsigned best;
      int unsigned ties;
      wanting = dut.u_segbuf.want;
      granted = dut.u_segbuf.grant;
      best = 0;
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        int unsigned age;
        age = int'(9'(dut.u_segbuf.write_ptr_q - dut.u_segbuf.read_ptr_q[ring]));
        if (wanting[ring] && age > best) best = age;
      end
      ties = 0;
      expect_grant = '0;
      for (int unsigned step = 0; step < Rings; step++) begin
        logic [$clog2(Rings)-1:0] ring;
        ring = rr_model + ($clog2(Rings))'(step);
        if (wanting[ring] &&
            int'(9'(dut.u_segbuf.write_ptr_q - dut.u_segbuf.read_ptr_q[ring])) == best) begin
          if (expect_grant == '0) expect_grant[ring] = 1'b1;
          ties++;
        end
      end
      if (granted != expect_grant)
        fail($sformatf("read port granted %b, oldest first gives %b (wanting %b)", granted,
                       expect_grant, wanting));
      if (wanting != '0 && $countones(wanting) > 1) oldest_checks++;
      if (ties > 1) oldest_ties++;
      for (int unsigned ring = 0; ring < Rings; ring++)
      if (expect_grant[ring]) rr_model = ($clog2(Rings))'(ring + 1);
      if (dut.u_segbuf.pe_read_i && granted != '0) fail("processing read in a ring's read cycle");
      if ((dut.u_desc.head_held & dut.u_desc.has_q) != '0) begin
        held_cycles++;
        // with one ring at most 48 issued beats wait unread, far below the 192 that let the
        // rule act, so a single-ring stream issues exactly as without it
        if (!k_multi) begin
          held_single++;
          fail("the ring of a single-ring stream held back from its open segment");
        end
      end
    end
  end

  task automatic phase_rings_of_sizes();
    string name;
    crn_circ_entry_t entry;
    name = "three rings of different sizes";
    default_knobs();
    k_multi = 1'b1;
    k_bulk_percent = 28;
    k_short_stall_percent = 2;
    k_wready_ring = '{95, 60, 80, 75};
    entry = ring_entry(4'b1011, 64'h800_0000, '{2, 5, 0, 3}, 1500);
    k_rings_used = entry.ring_mask;
    set_entry(entry, 1'b0);
    do_arm();
    for (int unsigned index = 0; index < 4; index++)
      bar_plan.push_back('{default: '0, pos: sent.size() + 100 + index * 300, cyc: 0, stop: 1'b0,
                         tag: MsgTagBits'(index + 50)});
    traffic(700);
    plan_mark(150);
    traffic(2200);
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    if (trig_rec.trig_rings != entry.ring_mask) fail($sformatf("%s: trigger rings %b", name,
                                                               trig_rec.trig_rings));
  endtask

  // M1: one ring's memory port stalls long enough to drop segments while the other ring keeps
  // writing; every ring holds each segment whole or its gap record
  task automatic phase_one_ring_stalled();
    string name;
    crn_circ_entry_t entry;
    name = "one ring stalled past the buffer";
    default_knobs();
    k_multi = 1'b1;
    k_bulk_percent = 40;
    k_long_stall_percent = 1;
    k_long_stall_min = 700;
    k_long_stall_max = 1500;
    k_stall_rings = 4'b0100;
    k_wait_bursts = 1'b0;
    entry = ring_entry(4'b0110, 64'h900_0000, '{0, 3, 7, 0}, 100000);
    k_rings_used = entry.ring_mask;
    set_entry(entry, 1'b0);
    do_arm();
    for (int unsigned index = 0; index < 8; index++)
      bar_plan.push_back('{default: '0, pos: sent.size() + 200 + index * 500, cyc: 0, stop: 1'b0,
                         tag: MsgTagBits'(index + 8)});
    traffic(5000);
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b1, 1'b0);
  endtask

  // M3: hand-overs add, remove and re-base rings while one ring's long stalls drop segments on
  // both sides, and change between one ring and a ring set in both directions
  task automatic phase_hand_overs();
    string name;
    crn_circ_entry_t entry;
    name = "hand-overs with gaps on both sides";
    default_knobs();
    k_multi = 1'b1;
    k_bulk_percent = 30;
    k_long_stall_percent = 1;
    k_long_stall_min = 800;
    k_long_stall_max = 1600;
    k_stall_rings = 4'b0001;
    entry = ring_entry(4'b0011, 64'ha00_0000, '{4, 2, 3, 0}, 100000);
    k_rings_used = entry.ring_mask;
    set_entry(entry, 1'b0);
    do_arm();
    traffic(pick(500, 900));
    // ring 1 re-based, ring 2 added, ring 0 kept
    entry = ring_entry(4'b0111, 64'ha00_0000, '{4, 2, 3, 0}, 100000);
    entry.ring_base[1] = LocalAddrBits'(64'ha80_0000 + 64'h1000 * longint'(pick(0, 7)));
    stall_until_drops();
    hand_over(entry);
    traffic(pick(500, 900));
    // ring 1 removed, ring 3 added
    entry.ring_mask = 4'b1101;
    entry.ring_base[3] = LocalAddrBits'(64'ha90_0000);
    entry.ring_size[3] = LocalAddrBits'(5 * 4096);
    stall_until_drops();
    hand_over(entry);
    traffic(pick(500, 900));
    // one ring on port 2, every ring of the new entry counts as added
    hand_over(make_entry(2, 64'hac0_0000, 2 * 4096, 100000));
    traffic(pick(300, 600));
    // and back to a ring set
    hand_over(ring_entry(4'b0011, 64'had0_0000, '{1, 3, 0, 0}, 100000));
    traffic(pick(500, 900));
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b1, 1'b0);
  endtask

  // a ring is lost in traffic, the others go on without losing a beat to it
  task automatic phase_ring_lost();
    string name;
    crn_circ_entry_t entry;
    longint unsigned arm_acc;
    longint unsigned oldest;
    logic [LocalAddrBits-1:0] want;
    int unsigned lost_ring;
    name = "ring lost in traffic";
    default_knobs();
    k_multi = 1'b1;
    k_bulk_percent = 28;
    entry = ring_entry(4'b1101, 64'hb00_0000, '{3, 0, 2, 4}, 100000);
    k_rings_used = entry.ring_mask;
    set_entry(entry, 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(pick(300, 700));
    lost_ring = chance(50) ? 2 : 3;
    // the lost ring's bridge stalls across the loss, so the writer passes over the beats that the
    // ring still owes it and their burst ends must survive
    k_wready_ring[lost_ring] = 1;
    while (out_q[lost_ring].size() < 16) @(posedge clk);
    oldest = arm_acc + longint'(pick(0, int'(ring_issued[lost_ring] - arm_acc)));
    want = acked_addr(oldest, arm_acc, 64'hb00_0000 + 64'h100_0000 * lost_ring,
                      64 * ((lost_ring == 2) ? 2 : 4));
    lose_ring(lost_ring, oldest, want, 1'b0);
    k_rings_used[lost_ring] = 1'b0;
    traffic(pick(600, 1200));
    // After bring-up the ring is committed again with the same base and size, and is added. The
    // commit is made in the ring's first segment, so that the hand-over falls where a ring kept
    // since the arm would not be at its base.
    while (out_q[lost_ring].size() != 0) @(posedge clk);
    k_wready_ring[lost_ring] = 0;
    ring_dead[lost_ring] = 1'b0;
    while (((accepted_seq - arm_acc) / 64) % ((lost_ring == 2) ? 2 : 4) != 0 ||
           (accepted_seq - arm_acc) % 64 == 0 || (accepted_seq - arm_acc) % 64 > 32)
      @(posedge clk);
    hand_over(entry);
    traffic(pick(400, 800));
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    if (trig_rec.lost != (4'b0001 << lost_ring))
      fail($sformatf("%s: lost rings %b", name, trig_rec.lost));
  endtask

  // M4: both rings of a stream move to two other ports while their own ports stall; the moved
  // rings drain first, oldest beats first, and no beat of any ring is lost
  task automatic phase_move_during_stall();
    string name;
    crn_circ_entry_t entry;
    name = "both rings moved during a stall";
    default_knobs();
    k_multi = 1'b1;
    k_bulk_percent = 40;
    k_wready_percent = 95;
    k_issue_percent = 95;
    k_wait_bursts = 1'b0;
    entry = ring_entry(4'b0011, 64'hc00_0000, '{4, 4, 0, 0}, 100000);
    k_rings_used = entry.ring_mask;
    set_entry(entry, 1'b0);
    do_arm();
    traffic(pick(300, 600));
    stall_left[0] = 300;
    stall_left[1] = 300;
    hand_over(ring_entry(4'b1100, 64'hc00_0000, '{0, 0, 3, 5}, 100000));
    traffic(1500);
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b0, 1'b1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // lost rings of a ring set at the edges of the pulse

  // two rings on two random ports, each with its own base and size
  int unsigned pair_port[2];
  longint unsigned pair_base[2];
  longint unsigned pair_beats[2];

  function automatic crn_circ_entry_t pair_entry(longint unsigned region);
    crn_circ_entry_t entry;
    pair_port[0] = pick(0, 3);
    pair_port[1] = (pair_port[0] + pick(1, 3)) % 4;
    entry = '0;
    entry.enable = 1'b1;
    entry.ring_set = 1'b1;
    entry.post_count = 100000;
    entry.slots = 5'd13;
    for (int unsigned index = 0; index < 2; index++) begin
      pair_base[index] = region + 64'h10_0000 * index + 64'h1000 * longint'(pick(0, 15));
      pair_beats[index] = 64 * longint'(pick(1, 5));
      entry.ring_mask[pair_port[index]] = 1'b1;
      entry.ring_base[pair_port[index]] = LocalAddrBits'(pair_base[index]);
      entry.ring_size[pair_port[index]] = LocalAddrBits'(pair_beats[index] * 64);
    end
    return entry;
  endfunction

  task automatic pair_start(longint unsigned region, output longint unsigned arm_acc);
    crn_circ_entry_t entry;
    default_knobs();
    k_multi = 1'b1;
    k_bulk_percent = 40;
    k_wait_bursts = 1'b0;
    entry = pair_entry(region);
    k_rings_used = entry.ring_mask;
    set_entry(entry, 1'b0);
    do_arm();
    arm_acc = accepted_seq;
  endtask

  task automatic pair_finish(string name, int unsigned errors_before);
    k_bulk_percent = 40;
    traffic(pick(100, 300));
    register_barrier(1'b1);
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // A burst formed from a grant taken before the fence is issued in the first fence cycle, the
  // cycle before the pulse, and dropped by the fenced bridge. The acknowledge state at the pulse is
  // that of the cycle before it, with nothing pending, so the last address is that of the beat
  // before the burst.
  task automatic directed_burst_at_fence();
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned start;
    longint unsigned first_seq;
    int unsigned index;
    int unsigned ring;
    logic [LocalAddrBits-1:0] want;
    name = "ring lost after a burst issued in the first fence cycle";
    errors_before = errors;
    pair_start(64'hc8_0000, arm_acc);
    traffic(pick(200, 500));
    quiet_link();
    wait_all_issued(name);
    index = pick(0, 1);
    ring = pair_port[index];
    issue_block[ring] = 1'b1;
    traffic(pick(20, 120));
    quiet_link();
    start = cycle;
    while (!desc_valid[ring] || desc[ring].gap || desc[ring].end_seq == desc[ring].seq) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: no beat to issue", name);
    end
    if (out_q[ring].size() != 0) fail($sformatf("%s: beats outstanding before the burst", name));
    first_seq = ring_issued[ring];
    want = acked_addr(first_seq, arm_acc, pair_base[index], pair_beats[index]);
    wdat_block[ring] = 1'b1;
    @(posedge clk);
    issue_force[ring] = 1'b1;
    @(negedge clk);
    ring_dead[ring] = 1'b1;
    @(negedge clk);
    if (forced_cycle[ring] != cycle - 1 || forced_seq[ring] != first_seq)
      fail($sformatf("%s: burst from %0d not issued in the cycle before the pulse", name,
                     first_seq));
    loss_start('0, ring, want, 1'b0, ring);
    @(negedge clk);
    loss_end(ring);
    wdat_block[ring] = 1'b0;
    k_rings_used[ring] = 1'b0;
    wait_record_calc(name);
    if (trig_rec.last_addr[ring] != want)
      fail($sformatf("%s: ring %0d last address %h, expected %h (burst from %0d, arm %0d)", name,
                     ring, trig_rec.last_addr[ring], want, first_seq, arm_acc));
    pair_finish(name, errors_before);
  endtask

  // The same for the one ring of a single-ring stream, whose position is the issue floor, and which
  // is its last ring.
  task automatic directed_burst_at_fence_single();
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned start;
    longint unsigned first_seq;
    longint unsigned ring_beats;
    longint unsigned base;
    int unsigned port;
    logic [LocalAddrBits-1:0] want;
    name = "single ring lost after a burst issued in the first fence cycle";
    errors_before = errors;
    default_knobs();
    k_wait_bursts = 1'b0;
    base = 64'hf0_0000 + 64'h1000 * longint'(pick(0, 15));
    ring_beats = 64 * longint'(pick(1, 3));
    port = pick(0, Cfg.mem_ports - 1);
    set_entry(make_entry(port, base, ring_beats * 64, 100000), 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(pick(200, 500));
    quiet_link();
    wait_all_issued(name);
    issue_block[port] = 1'b1;
    traffic(pick(20, 120));
    quiet_link();
    start = cycle;
    while (!desc_valid[port] || desc[port].gap || desc[port].end_seq == desc[port].seq) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: no beat to issue", name);
    end
    first_seq = tb_issued;
    want = acked_addr(first_seq, arm_acc, base, ring_beats);
    wdat_block[port] = 1'b1;
    @(posedge clk);
    issue_force[port] = 1'b1;
    @(negedge clk);
    ring_dead[port] = 1'b1;
    @(negedge clk);
    if (forced_cycle[port] != cycle - 1 || forced_seq[port] != first_seq)
      fail($sformatf("%s: burst from %0d not issued in the cycle before the pulse", name,
                     first_seq));
    loss_start('0, port, want, 1'b1, port);
    @(negedge clk);
    loss_end(port);
    wdat_block[port] = 1'b0;
    wait_record(name);
    if (rec_last_addr() != want)
      fail($sformatf("%s: last address %h when final, expected %h (burst from %0d, arm %0d)", name,
                     rec_last_addr(), want, first_seq, arm_acc));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // the lost-ring calculation of the stream has finished
  task automatic wait_record_calc(string name);
    longint unsigned start;
    start = cycle;
    while (dut.u_stream.fail_pending) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: loss never worked out", name);
    end
  endtask

  // A ring removed by a hand-over still owes beats before it and is lost while its context
  // retires. Its last address is from the origin and geometry it was written with, whatever the
  // new entry holds for its port.
  task automatic directed_removed_ring_lost();
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned oldest;
    int unsigned index;
    int unsigned ring;
    logic [LocalAddrBits-1:0] want;
    crn_circ_entry_t entry;
    name = "removed ring lost while it retires";
    errors_before = errors;
    pair_start(64'hd0_0000, arm_acc);
    entry = entry_in_force;
    traffic(pick(200, 500));
    index = pick(0, 1);
    ring = pair_port[index];
    issue_block[ring] = 1'b1;
    // the new entry's pair of the removed port is cleared or names another ring
    entry.ring_mask[ring] = 1'b0;
    if (chance(50)) begin
      entry.ring_base[ring] = '0;
      entry.ring_size[ring] = '0;
    end else begin
      entry.ring_base[ring] = LocalAddrBits'(pair_base[index] + 64'h8_0000);
    end
    hand_over(entry);
    quiet_link();
    while (out_q[ring].size() != 0) @(posedge clk);
    if (ring_issued[ring] <= arm_acc) fail($sformatf("%s: nothing issued on the ring", name));
    oldest = arm_acc + longint'(pick(1, int'(ring_issued[ring] - arm_acc)));
    want = acked_addr(oldest, arm_acc, pair_base[index], pair_beats[index]);
    lose_ring_with('{pending: 1'b1, oldest: oldest, timeout: 1'b0, error: 1'b0}, ring, want, 1'b0,
                   ring, 1'b0, '0);
    k_rings_used[ring] = 1'b0;
    wait_record_calc(name);
    if (trig_rec.last_addr[ring] != want || !trig_rec.lost[ring])
      fail($sformatf("%s: ring %0d last address %h, lost %b, expected %h (oldest %0d, arm %0d)",
                     name, ring, trig_rec.last_addr[ring], trig_rec.lost, want, oldest, arm_acc));
    pair_finish(name, errors_before);
  endtask

  // A ring's port stalls while it holds the buffer with one-beat bursts issued and unread, and it
  // is lost in a cycle that would have found the buffer full, so that the beat is stored at its
  // read position. The beats it issued still leave with their burst ends.
  task automatic directed_write_over_lost_ring();
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned start;
    longint unsigned oldest;
    int unsigned index;
    int unsigned ring;
    logic [LocalAddrBits-1:0] want;
    logic [7:0] read_index;
    name = "beat stored over a lost ring's next read";
    errors_before = errors;
    pair_start(64'hd8_0000, arm_acc);
    index = pick(0, 1);
    ring = pair_port[index];
    one_beat[ring] = 1'b1;
    traffic(pick(100, 300));
    wdat_block[ring] = 1'b1;
    k_bulk_percent = 100;
    start = cycle;
    while (!(dut.u_segbuf.unread_o[ring] && !dut.u_segbuf.pending_q[ring] &&
             trig_rec.drop_count != 0)) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: buffer never full", name);
    end
    ring_dead[ring] = 1'b1;
    // a beat of an admitted segment, or a segment's first beat, that the ring's hold would drop
    start = cycle;
    forever begin
      @(negedge clk);
      if (dut.u_segbuf.owes_all == (4'b0001 << ring) && dut.u_stream.accept &&
          (dut.u_stream.mid_drop || dut.u_stream.first))
        break;
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: buffer never full", name);
    end
    oldest = out_q[ring][0].seq;
    want = acked_addr(oldest, arm_acc, pair_base[index], pair_beats[index]);
    read_index = dut.u_segbuf.read_ptr_q[ring][7:0];
    loss_start('{pending: 1'b1, oldest: oldest, timeout: 1'b0, error: 1'b0}, ring, want, 1'b0, ring);
    @(posedge clk);
    if (!(dut.u_segbuf.wr_i && dut.u_segbuf.write_ptr_q[7:0] == read_index &&
          dut.u_segbuf.unread_o[ring]))
      fail($sformatf("%s: no beat stored at the lost ring's read position in the pulse", name));
    @(negedge clk);
    loss_end(ring);
    wdat_block[ring] = 1'b0;
    k_rings_used[ring] = 1'b0;
    start = cycle;
    while (out_q[ring].size() != 0) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: beats never sent", name);
    end
    pair_finish(name, errors_before);
  endtask

  // The stop that entered Stopping completes in the cycle of a ring's pulse. The record becomes
  // final only once that ring's last address is in it.
  task automatic directed_stop_done_at_loss();
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned start;
    longint unsigned oldest;
    longint unsigned back;
    int unsigned index;
    int unsigned ring;
    logic [LocalAddrBits-1:0] want;
    name = "stop completed in the cycle of a lost ring's pulse";
    errors_before = errors;
    pair_start(64'he0_0000, arm_acc);
    traffic(pick(200, 500));
    quiet_link();
    wait_all_issued(name);
    index = pick(0, 1);
    ring = pair_port[index];
    // written beats the memory has not acknowledged, fewer than the ring holds
    back = ring_issued[ring] - arm_acc - 1;
    if (back > 63) back = 63;
    oldest = ring_issued[ring] - longint'(pick(1, int'(back)));
    want = acked_addr(oldest, arm_acc, pair_base[index], pair_beats[index]);
    k_hold_done = 1'b1;
    register_barrier(1'b1);
    start = cycle;
    while (ord_q.size() == 0 || state != StStopping) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: stop not placed", name);
    end
    if (ord_q.size() != 1 || ord_q[0].flush) fail($sformatf("%s: the stop is not alone", name));
    @(negedge clk);
    ord_delay = 0;
    k_hold_done = 1'b0;
    @(negedge clk);
    if (!stop_done) fail($sformatf("%s: the stop did not complete in the cycle of the pulse", name));
    ring_dead[ring] = 1'b1;
    loss_start('{pending: 1'b1, oldest: oldest, timeout: 1'b0, error: 1'b0}, ring, want, 1'b0, ring);
    @(negedge clk);
    loss_end(ring);
    k_rings_used[ring] = 1'b0;
    wait_record(name);
    if (trig_rec.last_addr[ring] != want)
      fail($sformatf("%s: record final with ring %0d last address %h, expected %h", name, ring,
                     trig_rec.last_addr[ring], want));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // A gap run of both rings is open while one ring's stalled port holds the buffer, the other ring
  // is lost, and the next segment, admitted without the lost ring, is cut short and joins the run.
  int unsigned lost_ring_merges;

  always @(posedge clk) begin
    if (rst_n && dut.u_desc.merge &&
        dut.u_desc.set_q[dut.u_desc.prev] != dut.u_desc.set_q[dut.u_desc.tail])
      lost_ring_merges++;
  end

  task automatic directed_merge_after_loss();
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned start;
    longint unsigned oldest;
    int unsigned index;
    int unsigned ring;
    int unsigned slow;
    int unsigned merges_before;
    logic [LocalAddrBits-1:0] want;
    name = "segment merged into a run after a ring of the run was lost";
    errors_before = errors;
    merges_before = lost_ring_merges;
    pair_start(64'he8_0000, arm_acc);
    index = pick(0, 1);
    ring = pair_port[index];
    slow = pair_port[1-index];
    traffic(pick(100, 300));
    wdat_block[slow] = 1'b1;
    k_bulk_percent = 100;
    start = cycle;
    while (!(dut.u_desc.tail_open_gap_o && dut.u_desc.set_q[dut.u_desc.tail][ring] &&
             trig_rec.drop_count != 0)) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: no gap run", name);
    end
    oldest = arm_acc + longint'(pick(0, int'(ring_issued[ring] - arm_acc)));
    want = acked_addr(oldest, arm_acc, pair_base[index], pair_beats[index]);
    lose_ring_with('{pending: 1'b1, oldest: oldest, timeout: 1'b0, error: 1'b0}, ring, want, 1'b0,
                   ring, 1'b0, '0);
    k_rings_used[ring] = 1'b0;
    // every segment admitted is cut short at the slow ring's hold and joins the run
    start = cycle;
    while (lost_ring_merges == merges_before && cycle - start < 20000) @(posedge clk);
    if (lost_ring_merges == merges_before)
      fail($sformatf("%s: no segment joined the run of the lost ring", name));
    wdat_block[slow] = 1'b0;
    pair_finish(name, errors_before);
  endtask

  // ---------------------------------------------------------------------------------------------
  // the run

  // A ring of seven segments is lost with its oldest unacknowledged beat past the next multiple
  // of 2^16 above its origin, so that the distance from the origin carries between the 16-bit
  // parts of the sequence number, and a segment count other than a power of two takes every bit
  // of it.
  task automatic directed_lost_past_part();
    string name;
    int unsigned errors_before;
    longint unsigned arm_acc;
    longint unsigned boundary;
    longint unsigned oldest;
    int unsigned index;
    int unsigned ring;
    logic [LocalAddrBits-1:0] want;
    crn_circ_entry_t entry;
    name = "ring lost past a 16-bit part of the sequence number from its origin";
    errors_before = errors;
    default_knobs();
    k_multi = 1'b1;
    k_bulk_percent = 40;
    k_wait_bursts = 1'b0;
    entry = pair_entry(64'he8_0000);
    index = pick(0, 1);
    ring = pair_port[index];
    pair_beats[index] = 64 * 7;
    entry.ring_size[ring] = LocalAddrBits'(pair_beats[index] * 64);
    k_rings_used = entry.ring_mask;
    set_entry(entry, 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    boundary = ((arm_acc >> 16) + 1) << 16;
    traffic(int'(boundary - arm_acc) + pick(200, 600));
    quiet_link();
    wait_all_issued(name);
    if (ring_issued[ring] <= boundary + 1)
      fail($sformatf("%s: ring %0d issued up to %0d only, the case needs beats past %0d", name,
                     ring, ring_issued[ring], boundary));
    oldest = boundary + 1 + longint'(pick(0, int'(ring_issued[ring] - boundary - 2)));
    want = acked_addr(oldest, arm_acc, pair_base[index], pair_beats[index]);
    lose_ring_with('{pending: 1'b1, oldest: oldest, timeout: 1'b0, error: 1'b0}, ring, want, 1'b0,
                   ring, 1'b0, '0);
    k_rings_used[ring] = 1'b0;
    wait_record_calc(name);
    if (trig_rec.last_addr[ring] != want)
      fail($sformatf("%s: ring %0d last address %h, expected %h (oldest %0d, arm %0d)", name, ring,
                     trig_rec.last_addr[ring], want, oldest, arm_acc));
    pair_finish(name, errors_before);
  endtask

  // A disabled entry taken while the stream runs ends the acquisition at its segment boundary as a
  // stop does. The stop covers the beats accepted before the boundary, every later beat is
  // discarded, and no ring is in force from the boundary on, so the rings write their older beats
  // and then owe none. An arm is ignored while the entry is in force.
  task automatic directed_disable_running(bit multi);
    string name;
    int unsigned errors_before;
    crn_circ_entry_t entry;
    crn_circ_entry_t disabled;
    longint unsigned arm_acc;
    longint unsigned taken_at;
    int unsigned discard_before;
    name = multi ? "disable of a running ring set" : "disable of a running stream";
    errors_before = errors;
    default_knobs();
    // about 5 beats in 12 cycles, as a module at the rate of one circuit
    k_bulk_percent = 42;
    if (multi) begin
      k_multi = 1'b1;
      entry = ring_entry(4'b0101, 64'h1000_0000, '{4, 0, 3, 0}, 100000);
    end else begin
      entry = make_entry(2, 64'h1000_0000, 4 * 4096, 100000);
    end
    k_rings_used = entry.ring_mask;
    set_entry(entry, 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    traffic(pick(100, 400));
    disabled = entry;
    disabled.enable = 1'b0;
    hand_over(disabled);
    taken_at = accepted_seq;
    discard_before = stat_discard;
    if ((taken_at - arm_acc) % 64 != 0)
      fail($sformatf("%s: taken at seq %0d, inside a segment", name, taken_at));
    if (!(state inside {StStopping, StStopped}))
      fail($sformatf("%s: stream %s after the hand-over", name, state.name()));

    // the module keeps sending
    traffic(300);
    if (accepted_seq != taken_at)
      fail($sformatf("%s: %0d beats accepted after the hand-over", name, accepted_seq - taken_at));
    if (stat_discard - discard_before < 290)
      fail($sformatf("%s: %0d beats discarded of the 300 sent after the hand-over", name,
                     stat_discard - discard_before));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    for (int unsigned ring = 0; ring < Rings; ring++)
      if (ring_issue[ring].owes)
        fail($sformatf("%s: ring %0d still owes beats from %0d", name, ring, ring_issue[ring].seq));
    if (!trig_rec.done) fail($sformatf("%s: trigger record not final", name));

    do_arm();
    wait_cycles(20);
    if (state != StStopped) fail($sformatf("%s: arm taken with the entry disabled", name));

    // enabled again, the stream is armed and writes from the ring bases
    set_entry(entry, 1'b0);
    do_arm();
    traffic(pick(100, 300));
    register_barrier(1'b1);
    settle(name);
    check_phase({name, ", enabled again"}, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // A register stop reaches the stream in the cycle in which it takes a disabled entry at a
  // segment boundary. The disable stop is placed first and moves the stream to Stopping, and the
  // register stop follows with the same covered count.
  task automatic directed_disable_with_stop();
    string name;
    int unsigned errors_before;
    crn_circ_entry_t entry;
    crn_circ_entry_t disabled;
    int unsigned seen;
    longint unsigned start;
    name = "disable and register stop in one cycle";
    errors_before = errors;
    default_knobs();
    k_ctl_on = 1'b0;
    entry = make_entry(0, 64'h7e0_0000, 2 * 4096, 100000);
    set_entry(entry, 1'b0);
    do_arm();
    beats_to(sent.size() + 64 * pick(1, 3));
    seen = obs_bars.size();
    disabled = entry;
    disabled.enable = 1'b0;
    @(negedge clk);
    set_entry(disabled, 1'b1);
    req_stop = 1'b1;
    start = cycle;
    while (obs_bars.size() < seen + 2) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: barriers not placed", name);
    end
    if (apply_seen_cycle - 1 != reg_bars[reg_bars.size()-1].cyc)
      fail($sformatf("%s: entry taken in cycle %0d, stop pulse in cycle %0d", name,
                     apply_seen_cycle - 1, reg_bars[reg_bars.size()-1].cyc));
    if (obs_bars[seen].source != BarPostTrigger || obs_bars[seen].flush ||
        obs_bars[seen+1].source != BarRegister || obs_bars[seen+1].flush ||
        obs_bars[seen].covered != obs_bars[seen+1].covered)
      fail($sformatf("%s: barriers %p then %p", name, obs_bars[seen], obs_bars[seen+1]));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // The acquisition port is fenced while its bulk FIFO holds beats on both sides of a segment
  // boundary, and the circuit table hands the disabled entry in the next cycle. The beats received
  // before the fence still go to the ring in force, and the containment stop alone ends the
  // acquisition.
  task automatic directed_fence_disabled();
    string name;
    int unsigned errors_before;
    crn_circ_entry_t entry;
    crn_circ_entry_t disabled;
    int unsigned arm_pos;
    int unsigned target;
    longint unsigned start;
    longint unsigned accepted_at_fence;
    name = "fence with the entry disabled across a boundary";
    errors_before = errors;
    default_knobs();
    k_ctl_on = 1'b0;
    entry = make_entry(1, 64'h7c0_0000, 4 * 4096, 100000);
    set_entry(entry, 1'b0);
    do_arm();
    arm_pos = sent.size();
    beats_to(arm_pos + 64 * pick(1, 3) - 3);

    // a third register flush waits for a slot while the placed ones are held, and holds the bulk
    // lane, so that eight beats wait in the bulk fifo, five of them past the boundary
    k_bready_percent = 0;
    for (int unsigned index = 0; index < 3; index++) begin
      req_flush = 1'b1;
      wait_cycles(3);
    end
    target = sent.size() + BulkCredits;
    bulk_stop_at = target;
    k_bulk_on = 1'b1;
    start = cycle;
    while (sent.size() < target) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: fifo not filled", name);
    end
    k_bulk_on = 1'b0;
    @(negedge clk);
    while (link_valid) @(negedge clk);
    if (bulk_cr != 0) fail($sformatf("%s: %0d bulk credits left with the lane held", name, bulk_cr));

    fence_soon = 1'b1;
    @(negedge clk);
    accepted_at_fence = accepted_seq;
    fence = 1'b1;
    fence_soon = 1'b0;
    mod_bars.push_back('{pos: sent.size(), cyc: cycle, stop: 1'b1, tag: '0, contain: 1'b1,
                       teardown: 1'b0, last_addr: '0, ring: '0});
    disabled = entry;
    disabled.enable = 1'b0;
    set_entry(disabled, 1'b1);
    k_bready_percent = 70;
    start = cycle;
    @(posedge clk);
    while (!quiet) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: port never quiet", name);
    end
    if (accepted_seq != accepted_at_fence + BulkCredits)
      fail($sformatf("%s: %0d of the %0d beats in the bulk fifo accepted", name,
                     accepted_seq - accepted_at_fence, BulkCredits));
    if (state != StStopped) fail($sformatf("%s: quiet with the stream %s", name, state.name()));
    start = cycle;
    while (entry_pending || entry_in_force.enable) begin
      @(posedge clk);
      if (cycle - start > 20) $fatal(1, "tb_crn_acq_in: %s: entry not taken when stopped", name);
    end
    @(negedge clk);
    clear = 1'b1;
    repeat (pick(1, 6)) @(negedge clk);
    clear = 1'b0;
    fence = 1'b0;
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  // The memory port of the one ring fails while the stream stands at a segment boundary, and the
  // circuit table hands the disabled entry in the cycle of the pulse. The containment stop ends
  // the acquisition, and the stream places no stop of its own for the disabled entry.
  task automatic directed_teardown_disabled();
    string name;
    int unsigned errors_before;
    crn_circ_entry_t entry;
    crn_circ_entry_t disabled;
    longint unsigned arm_acc;
    longint unsigned acked;
    longint unsigned start;
    int unsigned applied;
    logic [LocalAddrBits-1:0] want;
    name = "teardown with the entry disabled at a boundary";
    errors_before = errors;
    default_knobs();
    entry = make_entry(2, 64'h98_0000, 2 * 4096, 100000);
    set_entry(entry, 1'b0);
    do_arm();
    arm_acc = accepted_seq;
    beats_to(sent.size() + 64 * pick(2, 5));
    if ((accepted_seq - arm_acc) % 64 != 0)
      fail($sformatf("%s: %0d beats accepted, not a segment boundary", name, accepted_seq - arm_acc));
    acked = arm_acc + longint'(pick(1, int'(accepted_seq - arm_acc)));
    want = acked_addr(acked, arm_acc, 64'h98_0000, 128);
    disabled = entry;
    disabled.enable = 1'b0;
    applied = applies_seen;
    lose_ring_with('{pending: 1'b1, oldest: acked, timeout: 1'b0, error: 1'b0}, 2, want, 1'b1, 2,
                   1'b1, disabled);
    start = cycle;
    while (applies_seen == applied) begin
      @(posedge clk);
      if (cycle - start > PhaseWatchdog) $fatal(1, "tb_crn_acq_in: %s: entry never taken", name);
    end
    wait_record(name);
    if (rec_last_addr() != want)
      fail($sformatf("%s: last address %h, expected %h", name, rec_last_addr(), want));
    settle(name);
    check_phase(name, 1'b0, 1'b0);
    directed_result(name, errors_before);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = $get_initial_random_seed();
    rng_state = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9_7f4a_7c15);
    void'(rand32());
    cycle = 0;
    errors = 0;
    uid_next = 1;
    applies_seen = 0;
    clk = 1'b0;
    // high first, so that the first reset is a falling edge the flops see
    rst_n = 1'b1;
    link_valid = 1'b0;
    link_side = '0;
    link_data = '0;
    entry_next = '0;
    entry_pending = 1'b0;
    issue = 1'b0;
    issue_beats = '0;
    done_error = 1'b0;
    trig_ts = '0;
    default_knobs();
    run_phases();
    $display(
        "tb_crn_acq_in: %0d bursts, %0d gap records, %0d long stalls, %0d control flits inside packets, %0d malformed and %0d overflow flits",
        bursts_issued, gaps_total, long_stalls, ctl_in_packet, flits_malformed, flits_overflow);
    $display(
        "tb_crn_acq_in: %0d control flits before a packet's last beat, %0d stops inside packets, %0d merged gaps, drops checked: %0d cut short, %0d at a first beat",
        ctl_before_last, stop_in_packet, merged_gaps, mid_drops_checked, first_drops_checked);
    $display("tb_crn_acq_in: statistics events checked at %0d phase ends", stat_checks);
    $display("tb_crn_acq_in: ring issue positions checked at %0d bursts, %0d of them apart from the ring's previous burst",
             ring_issue_checked, ring_issue_apart);
    if (ring_issue_checked == 0) fail("no ring issue position was checked at a burst");
    if (stat_checks == 0) fail("statistics events were never checked");
    // every scenario must have been reached, or the run proves nothing about it
    if (held_bars_checked == 0) fail("placed barriers were never held");
    if (bulk_overflows == 0) fail("no bulk beat was sent without a credit");
    if (event_overflows == 0) fail("no event was sent without a credit");
    if (flits_malformed == 0) fail("no malformed flit was sent");
    if (ctl_before_last == 0) fail("no control flit before a packet's last beat");
    if (stop_in_packet == 0) fail("no stop inside a packet");
    if (mid_drops_checked == 0) fail("no segment cut short by a full buffer");
    if (first_drops_checked == 0) fail("no segment dropped at its first beat");
    if (merged_gaps == 0) fail("no gap record over more than one segment");
    if (reg_stops_running == 0) fail("no register stop of a running stream");
    $display(
        "tb_crn_acq_in: %0d cut segments merged into the gap before them, %0d ended by a barrier inside them",
        merged_cuts, barrier_cuts);
    if (merged_cuts == 0) fail("no cut segment merged into the gap before it");
    $display("tb_crn_acq_in: read port: %0d cycles with several rings wanting, %0d ties",
             oldest_checks, oldest_ties);
    if (oldest_checks == 0) fail("no read cycle with several rings wanting");
    if (oldest_ties == 0) fail("no read cycle with rings tied on the oldest position");
    $display("tb_crn_acq_in: %0d hand-overs with dropped beats on both sides, %0d cycles a ring waited for room in its open segment",
             gaps_across_hand_over, held_cycles);
    if (gaps_across_hand_over == 0) fail("no hand-over with dropped beats on both sides");
    if (held_cycles == 0) fail("no ring waited for room in the segment being filled");
    if (disables_running < 2) fail("a disabled entry ended fewer than two running acquisitions");
    $display("tb_crn_acq_in: %0d of them with one ring", held_single);
    if (errors == 0) $display("TEST PASSED crn_acq_in seed=%0d", seed);
    else $fatal(1, "tb_crn_acq_in: %0d errors", errors);
    $finish;
  end

  initial begin
    forever #1 clk = ~clk;
  end

  initial begin
    wait (cycle > Watchdog);
    $fatal(1, "tb_crn_acq_in: cycle watchdog expired at cycle %0d", cycle);
  end

  task automatic run_phases();
    int unsigned accepted_now;

    // phase 1: arm in the first cycle after reset, full rate, reader keeps up, post-trigger stop
    default_knobs();
    epoch_reset(5, make_entry(1, 64'h40_0000, 16 * 4096, 300));
    traffic(700);
    plan_mark(40);
    traffic(1200);
    settle("full rate, post-trigger stop");
    check_phase("full rate, post-trigger stop", 1'b0, 1'b1);

    // phase 2: module flushes between beats of packets, register flushes, module stop
    default_knobs();
    k_bulk_percent = 70;
    k_short_stall_percent = 3;
    k_issue_percent = 60;
    k_random_marks = 1'b1;
    k_trig_gap = 150;
    set_entry(make_entry(2, 64'h80_0000, 8 * 4096, 3000), 1'b0);
    do_arm();
    for (int unsigned index = 0; index < 6; index++)
      bar_plan.push_back('{default: '0, pos: sent.size() + 100 + index * 150, cyc: 0, stop: 1'b0,
                         tag: MsgTagBits'(index + 1)});
    traffic(500);
    quiet_link();
    register_barrier(1'b0);
    traffic(600);
    register_barrier(1'b0);
    traffic(300);
    bar_plan.push_back('{default: '0, pos: sent.size() + 37, cyc: 0, stop: 1'b1, tag: 6'h2a});
    traffic(400);
    settle("module and register barriers");
    check_phase("module and register barriers", 1'b0, 1'b0);

    // stops while stopped leave the state alone
    k_ctl_on = 1'b1;
    k_done_delay_min = 6;
    req_stop = 1'b1;
    repeat (40) begin
      @(posedge clk);
      if (state != StStopped) fail("stop while stopped changed the state");
    end
    bar_plan.push_back('{default: '0, pos: sent.size(), cyc: 0, stop: 1'b1, tag: 6'h05});
    k_bar_flits_on = 1'b1;
    repeat (60) begin
      @(posedge clk);
      if (state != StStopped) fail("module stop while stopped changed the state");
    end
    settle("stops while stopped");
    check_phase("stops while stopped", 1'b0, 1'b0);

    // a stop still open when the stream is armed again does not end the next acquisition
    k_ctl_on = 1'b1;
    k_hold_done = 1'b1;
    register_barrier(1'b1);
    do_arm();
    traffic(200);
    quiet_link();
    register_barrier(1'b1);
    if (state != StStopping) fail("register stop did not stop the stream");
    k_hold_done = 1'b0;
    while (!stop_done) @(posedge clk);
    wait_cycles(2);
    if (state != StStopping) fail("completion of an older stop ended the acquisition");
    settle("stop open across an arm");
    check_phase("stop open across an arm", 1'b0, 1'b0);

    // phase 3: long stalls force segment drops on a two-segment ring, trigger on its last beat
    default_knobs();
    k_long_stall_percent = 1;
    k_issue_percent = 90;
    k_max_packet = 16;
    set_entry(make_entry(0, 64'h100_0000, 2 * 4096, 200), 1'b0);
    do_arm();
    for (int unsigned index = 0; index < 14; index++)
      bar_plan.push_back('{default: '0, pos: sent.size() + 150 + index * 290, cyc: 0, stop: 1'b0,
                         tag: MsgTagBits'(index + 40)});
    traffic(1000);
    register_barrier(1'b0);
    traffic(1000);
    quiet_link();
    accepted_now = sent.size() - arms[arms.size()-1].pos;
    plan_mark(127 - (accepted_now % 128) + 3 * 128);
    traffic(2500);
    settle("segment drops and ring wrap");
    check_phase("segment drops and ring wrap", 1'b1, 1'b0);
    if (rec_trig_addr() != 38'h100_0000 + 127 * 64)
      fail("trigger beat not on the ring's last beat");

    // phase 3b: reader held from arming; four segments fill the buffer exactly, the rest of the
    // beats are dropped from a first beat on, in one gap
    default_knobs();
    k_issue_percent = 0;
    k_ctl_percent   = 5;
    set_entry(make_entry(3, 64'h180_0000, 8 * 4096, 100000), 1'b0);
    do_arm();
    bar_plan.push_back('{default: '0, pos: sent.size() + BufBeats + 100, cyc: 0, stop: 1'b0,
                       tag: 6'h33});
    traffic(BufBeats + 3 * 64 + 10);
    quiet_link();
    register_barrier(1'b1);
    accepted_now = sent.size() - arms[arms.size()-1].pos;
    if (trig_rec.drop_count != accepted_now - BufBeats || trig_rec.gap_count != 2)
      fail($sformatf(
           "held reader: %0d beats dropped in %0d gaps, expected %0d in two",
           trig_rec.drop_count,
           trig_rec.gap_count,
           accepted_now - BufBeats
           ));
    k_issue_percent = 80;
    settle("reader held from arming");
    check_phase("reader held from arming", 1'b1, 1'b0);

    // phase 3c: flushes inside a drop run with the reader held fill the descriptor queue, and
    // the link is then held back by its credits until the reader runs again
    default_knobs();
    k_issue_percent = 0;
    k_ctl_percent = 5;
    k_grant_percent = 100;
    k_bready_percent = 100;
    set_entry(make_entry(2, 64'h1c0_0000, 8 * 4096, 100000), 1'b0);
    do_arm();
    for (int unsigned index = 0; index < 20; index++)
      bar_plan.push_back('{default: '0, pos: sent.size() + BufBeats + 10 + 3 * index, cyc: 0,
                         stop: 1'b0, tag: MsgTagBits'(index)});
    k_bulk_on = 1'b1;
    k_bar_flits_on = 1'b1;
    begin
      int unsigned held;
      int unsigned waited;
      held   = 0;
      waited = 0;
      while (held < 100 && waited < 5000) begin
        @(posedge clk);
        held = (bulk_cr == 0) ? held + 1 : 0;
        waited++;
      end
      if (held < 100) fail("a full descriptor queue did not hold the link");
      else queue_full_holds++;
    end
    k_issue_percent = 80;
    traffic(200);
    quiet_link();
    register_barrier(1'b1);
    settle("descriptor queue full");
    check_phase("descriptor queue full", 1'b1, 1'b0);

    // phase 4: port change at a segment boundary while running, register stop in traffic
    default_knobs();
    k_bulk_percent = 90;
    set_entry(make_entry(3, 64'h200_0000, 32 * 4096, 100000), 1'b0);
    do_arm();
    traffic(300);
    set_entry(make_entry(1, 64'h200_0000, 32 * 4096, 100000), 1'b1);
    traffic(600);
    register_barrier(1'b0);
    traffic(200);
    register_barrier(1'b1);
    traffic(200);
    settle("port change and register stop");
    check_phase("port change and register stop", 1'b0, 1'b1);

    // phase 5: malformed and overflow flits mixed into traffic, post count 0
    default_knobs();
    k_error_percent = 4;
    k_short_stall_percent = 2;
    set_entry(make_entry(2, 64'h300_0000, 4 * 4096, 0), 1'b0);
    do_arm();
    traffic(300);
    // placed barriers held back keep their credits and leave the bulk lane running
    k_error_percent = 0;
    k_bready_percent = 0;
    k_event_ready_percent = 0;
    for (int unsigned index = 0; index < 6; index++)
      bar_plan.push_back('{default: '0, pos: sent.size() + 10 + 3 * index, cyc: 0, stop: 1'b0,
                         tag: MsgTagBits'(index + 20)});
    wait_cycles(150);
    begin
      int unsigned sent_before;
      sent_before = sent.size();
      wait_cycles(150);
      if (sent.size() < sent_before + 20)
        fail($sformatf(
             "%0d bulk beats sent in 150 cycles with barriers held", sent.size() - sent_before));
      if (paced_cr[0] != 0 || bar_plan.size() != 6 - int'(Cfg.barrier_credits))
        fail($sformatf(
             "barrier credits %0d, %0d barriers sent, while placed barriers are held",
             paced_cr[0],
             6 - bar_plan.size()
             ));
      held_bars_checked++;
    end
    // a register flush beyond its slots waits and holds the bulk lane: overflows
    for (int unsigned index = 0; index < 3; index++) begin
      req_flush = 1'b1;
      wait_cycles(3);
    end
    k_error_percent = 10;
    wait_cycles(300);
    k_error_percent = 0;
    wait_cycles(4);
    k_bready_percent = 70;
    k_event_ready_percent = 60;
    k_error_percent = 4;
    traffic(500);
    plan_mark(10);
    traffic(200);
    settle("malformed and overflow flits");
    check_phase("malformed and overflow flits", 1'b0, 1'b0);

    // phase 6: module stop right after long stalls, armed twice
    default_knobs();
    k_long_stall_percent = 1;
    set_entry(make_entry(0, 64'h400_0000, 4 * 4096, 5000), 1'b0);
    for (int unsigned round = 0; round < 2; round++) begin
      k_long_stall_percent = 1;
      k_ctl_on = 1'b1;
      do_arm();
      traffic(1500);
      bar_plan.push_back('{default: '0, pos: sent.size() + 20, cyc: 0, stop: 1'b1, tag: 6'h11});
      traffic(100);
      settle("module stop after stalls");
      check_phase("module stop after stalls", 1'b0, 1'b0);
    end

    // directed steps of the design review and the barrier rules
    directed_flush_in_cut_segment();
    directed_flush_after_drops();
    directed_long_stall();
    directed_trigger_pairing();
    directed_response_fifo_full();
    directed_containment();
    directed_trigger_at_fence();
    directed_teardown(1'b0);
    directed_teardown(1'b0);
    directed_teardown(1'b1);
    directed_mem_fail_while_stopping();
    directed_two_failures(1'b1);
    directed_two_failures(1'b0);
    directed_two_rings_lost(1'b1);
    directed_two_rings_lost(1'b0);
    directed_teardown_nothing_pending();
    directed_ring_lost_nothing_pending(1'b0);
    directed_ring_lost_nothing_pending(1'b1);

    // phase 7: a packet of 65 beats, then reset in mid-traffic and a short acquisition
    default_knobs();
    set_entry(make_entry(1, 64'h500_0000, 4 * 4096, 100000), 1'b0);
    do_arm();
    traffic(200);
    quiet_link();
    overlong_packet = 1'b1;
    k_bulk_on = 1'b1;
    while (overlong_packet) @(posedge clk);
    quiet_link();
    k_wait_bursts = 1'b0;
    wait_cycles(100);
    if (backlog != '0) fail("reader left beats unissued");
    register_barrier(1'b1);
    settle("packet of 65 beats");
    check_phase("packet of 65 beats", 1'b0, 1'b1);
    set_entry(make_entry(1, 64'h500_0000, 4 * 4096, 50), 1'b0);
    do_arm();
    k_long_stall_percent = 1;
    traffic(pick(300, 900));
    wait_cycles(pick(0, 40));
    default_knobs();
    epoch_reset(pick(1, 4), make_entry(2, 64'h600_0000, 4 * 4096, 20));
    traffic(300);
    plan_mark(5);
    traffic(100);
    settle("after reset in traffic");
    check_phase("after reset in traffic", 1'b0, 1'b1);
    directed_trigger_wrap();
    directed_mem_port_lost();

    // several rings
    phase_rings_of_sizes();
    phase_one_ring_stalled();
    phase_hand_overs();
    phase_ring_lost();
    phase_move_during_stall();

    // lost rings of a ring set at the edges of the pulse
    directed_burst_at_fence();
    directed_burst_at_fence_single();
    directed_removed_ring_lost();
    directed_write_over_lost_ring();
    directed_stop_done_at_loss();
    directed_merge_after_loss();
    directed_lost_past_part();

    // a disabled entry taken while running
    directed_disable_running(1'b0);
    directed_disable_running(1'b1);
    directed_teardown_disabled();
    directed_fence_disabled();
    directed_disable_with_stop();
  endtask

endmodule
