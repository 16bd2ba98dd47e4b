// acquisition module
class acq_module;
  int port;

  localparam int BulkCredits = 8;
  localparam int BarrierCredits = 2;
  localparam int EventCredits = 4;
  localparam int NumEventClasses = 3;

  typedef struct {
    logic [63:0] msg;
    crn_ctl_class_e cls;
    bit raw;
    bit use_credit;
    bit breaks;
    crn_acq_side_t side;
    logic [511:0] data;
  } flit_t;

  typedef struct {
    logic [63:0] msg;
    longint unsigned at;
    int log_index;
  } timed_msg_t;

  typedef struct {
    int tag;
    int index;
    bit write;
    logic [31:0] data;
    longint unsigned arrived;
    longint unsigned sent;
  } mod_access_t;

  // knobs
  bit bulk_on = 0;
  int rate_num = 5;
  int rate_den = 12;
  int pkt_min = 1;
  int pkt_max = 64;
  longint bulk_budget = 0;
  int backlog_limit = 0;
  bit mark_on_trigger = 0;
  int ctl_pos = -1;
  int ctl_gap = 0;
  int rx_depth = 4;
  int mod_time = 8;
  bit mod_resp_error = 0;
  int mod_resp_opcode = 0;
  bit mod_resp_drop = 0;
  int mod_drop_count = 0;
  int mod_resp_extra = 0;
  bit ctl_credit_hold = 0;
  int event_left[NumEventClasses] = '{0, 0, 0};
  int flush_left = 0;
  bit over_limit = 0;
  bit check_bulk_credit_max = 1;
  bit whole_packets = 0;
  int mark_modulo = 0;
  int mark_phase = 0;
  longint unsigned arm_tx = 0;
  longint unsigned last_raw_cycle = 0;
  // first cycle in which a queued raw flit may be on the link
  longint unsigned raw_from = 0;

  // faults and device reset
  bit broken = 0;
  longint unsigned break_cycle = 0;
  longint unsigned dropped_beats = 0;
  bit in_reset = 0;
  int port_resets = 0;
  longint unsigned reset_start = 0;
  longint unsigned reset_end = 0;
  int port_ups = 0;
  longint unsigned first_credit_at = 0;
  longint unsigned port_up_cycle = 0;
  bit expect_port_up = 0;

  // state seen by tests
  longint unsigned tx = 0;
  longint unsigned bulk_sent = 0;
  longint unsigned ctl_sent = 0;
  int bulk_cr = 0;
  int barrier_cr = 0;
  int event_cr[NumEventClasses] = '{0, 0, 0};
  int resp_cr = 0;
  int trig_count = 0;
  longint unsigned trig_cycle[$];
  logic [63:0] trig_word[$];
  timed_msg_t rx_log[$];
  mod_access_t mod_log[$];
  logic [63:0] event_sent[NumEventClasses][$];
  // events sent before a containment reset, which the clear may have dropped
  logic [63:0] event_lost_ok[NumEventClasses][$];
  int event_seq[NumEventClasses] = '{0, 0, 0};
  int barrier_tag = 1;
  int max_backlog = 0;
  longint unsigned last_mark_tx = 0;
  int last_mark_num = -1;

  // private state
  flit_t raw_q[$];
  flit_t ctl_q[$];
  timed_msg_t resp_q[$];
  timed_msg_t rx_q[$];
  mod_access_t pending_access[$];
  logic [31:0] regfile[int];
  int switch_credits = 0;
  int credit_pending = 0;
  int acc = 0;
  bit in_pkt = 0;
  int pkt_len = 0;
  int pkt_sent = 0;
  bit mark_pending = 0;
  int mark_num = 0;
  int ctl_wait = 0;
  int next_len = 0;

  // test interface

  function void send_ctl(logic [63:0] msg, crn_ctl_class_e cls);
    flit_t f;
    f.msg = msg;
    f.cls = cls;
    f.raw = 0;
    f.use_credit = 1;
    f.breaks = 0;
    f.side = '0;
    f.data = '0;
    ctl_q.push_back(f);
  endfunction

  function void send_barrier(bit flush);
    crn_opcode_e op = flush ? OpFlush : OpStop;
    send_ctl(make_msg(op, port, NodeOrder, barrier_tag, '0), ClsBarrier);
    barrier_tag = (barrier_tag % 63) + 1;
  endfunction

  // a flit outside the rules: sent as given, credit spent only when use_credit is set
  function void send_raw(crn_acq_side_t side, logic [511:0] data, bit use_credit, bit breaks = 0);
    flit_t f;
    f.msg = data[63:0];
    f.cls = side.cls;
    f.raw = 1;
    f.use_credit = use_credit;
    f.breaks = breaks;
    f.side = side;
    f.data = data;
    raw_q.push_back(f);
  endfunction

  function bit idle();
    return raw_q.size() == 0 && ctl_q.size() == 0 && resp_q.size() == 0 && pending_access.size() == 0 &&
          !in_pkt && (bulk_budget == 0 || !bulk_on);
  endfunction

  // end the bulk flow at the end of the packet in progress
  function void stop();
    bulk_budget = in_pkt ? longint'(pkt_len - pkt_sent) : 0;
  endfunction

  function int ctl_pending();
    return raw_q.size() + ctl_q.size() + resp_q.size();
  endfunction

  function logic [31:0] reg_value(int index);
    if (regfile.exists(index)) return regfile[index];
    return crn_model_modreg_init(port, index);
  endfunction

  function int class_credit(crn_ctl_class_e cls);
    case (cls)
      ClsResp: return resp_cr;
      ClsBarrier: return barrier_cr;
      ClsEventHost: return event_cr[0];
      ClsEventPe0: return event_cr[1];
      default: return event_cr[2];
    endcase
  endfunction

  function void take_credit(crn_ctl_class_e cls);
    case (cls)
      ClsResp: resp_cr--;
      ClsBarrier: barrier_cr--;
      ClsEventHost: event_cr[0]--;
      ClsEventPe0: event_cr[1]--;
      default: event_cr[2]--;
    endcase
  endfunction

  function void credit_in(string name, ref int count, input int limit);
    count++;
    if (count > limit)
      tb_fail($sformatf("acq %0d: %s credit returned beyond the %0d advertised", port, name, limit
              ));
  endfunction

  function void handle_message(timed_msg_t t);
    crn_ctl_msg_t m;
    mod_access_t  a;
    m = t.msg;
    rx_log.push_back(t);
    case (m.opcode)
      OpRegRead, OpRegWrite: begin
        tb_check(
            m.dst == port && m.src == NodeHost, $sformatf(
            "acq %0d: request %s with src %0d dst %0d", port, opcode_name(m.opcode), m.src, m.dst));
        resp_cr++;
        a.tag = m.tag;
        a.index = m.payload[PayloadIndexLsb+:ModRegIndexBits];
        a.write = m.opcode == OpRegWrite;
        a.data = m.payload[31:0];
        a.arrived = t.at;
        a.sent = 0;
        if (a.write) regfile[a.index] = a.data;
        else a.data = reg_value(a.index);
        if (!mod_resp_drop && mod_drop_count == 0) begin
          pending_access.push_back(a);
        end else begin
          if (!mod_resp_drop) mod_drop_count--;
          mod_log.push_back(a);
        end
      end
      OpStopDone, OpFlushDone: begin
        tb_check(m.src == NodeOrder && m.dst == port, $sformatf(
                 "acq %0d: completion with src %0d dst %0d", port, m.src, m.dst));
        if (crn_model_completion(port, m.opcode == OpFlushDone, m.tag, m.payload[0], 0) != 0)
          tb_fail($sformatf("acq %0d: %s", port, crn_model_error()));
      end
      OpPortUp: begin
        tb_check(m.src == NodeContain && m.dst == port && m.tag == 0 && m.payload == 0, $sformatf(
                 "acq %0d: OpPortUp %016h", port, t.msg));
        tb_check(expect_port_up, $sformatf("acq %0d: OpPortUp with no port reset before it", port));
        expect_port_up = 0;
        port_ups++;
        port_up_cycle = t.at;
      end
      default:
      tb_fail($sformatf("acq %0d: unexpected message %s %016h", port, opcode_name(m.opcode), t.msg
              ));
    endcase
  endfunction

  function logic [63:0] response_of(mod_access_t a);
    logic [43:0] payload = '0;
    payload[PayloadErrorBit] = mod_resp_error;
    if (!a.write) payload[31:0] = a.data;
    if (mod_resp_opcode != 0)
      return make_msg(crn_opcode_e'(mod_resp_opcode), port, NodeHost, a.tag, payload);
    return make_msg(a.write ? OpRegWriteResp : OpRegReadResp, port, NodeHost, a.tag, payload);
  endfunction

  function void model_flit(bit ctl, logic [63:0] msg, longint unsigned beat_tx, bit mark, int num);
    crn_ctl_msg_t m;
    int accepted;
    // the fence drops every flit from the second cycle after the break on
    if (broken && cycle >= break_cycle + 1) begin
      if (!ctl) dropped_beats++;
      return;
    end
    if (!ctl) begin
      accepted = crn_model_bulk(port, beat_tx, mark, num);
      return;
    end
    m = msg;
    if (m.opcode == OpStop || m.opcode == OpFlush)
      crn_model_barrier(port, m.opcode == OpFlush, BarSrcModule, m.tag);
  endfunction

  function new(int p);
    port = p;
  endfunction

  function void reset();
    bulk_cr = 0;
    barrier_cr = 0;
    event_cr = '{0, 0, 0};
    resp_cr = 0;
    switch_credits = 0;
    credit_pending = rx_depth;
    rx_q.delete();
    resp_q.delete();
    pending_access.delete();
    raw_q.delete();
    ctl_q.delete();
    in_pkt = 0;
    pkt_sent = 0;
    next_len = 0;
    acc = 0;
    mark_pending = 0;
    trig_count = 0;
    broken = 0;
  endfunction

  // the port reset output: the module drops its state and waits for the credits again
  function void device_reset(bit low);
    if (low && !in_reset) begin
      port_resets++;
      reset_start = cycle;
      first_credit_at = 0;
    end
    if (!low && in_reset) begin
      reset_end = cycle;
      expect_port_up = 1;
    end
    in_reset = low;
    if (low) begin
      port_reset();
      mod_resp_drop = 0;
    end
  endfunction

  // a reset from containment: the module starts again as after the global reset
  function void port_reset();
    reset();
    for (int c = 0; c < NumEventClasses; c++) begin
      for (int i = 0; i < event_sent[c].size(); i++) event_lost_ok[c].push_back(event_sent[c][i]);
      event_sent[c].delete();
    end
  endfunction

  function void step(input crn_acq_credit_t credit, input logic ctl_valid, input crn_acq_ctl_t ctl,
                     output logic valid, output logic [511:0] data, output crn_acq_side_t side,
                     output logic ctl_credit);
    valid = 1'b0;
    data = '0;
    side = '0;
    ctl_credit = 1'b0;
    begin
      flit_t f;
      bit sent = 0;
      logic [511:0] beat;
      crn_acq_side_t sb;
      timed_msg_t t;

      // credits from the switch
      if (credit.bulk && first_credit_at == 0) first_credit_at = cycle;
      if (credit.bulk) credit_in("bulk", bulk_cr, check_bulk_credit_max ? BulkCredits : 1 << 30);
      if (credit.barrier) credit_in("barrier", barrier_cr, BarrierCredits);
      if (credit.event_host) credit_in("event host", event_cr[0], EventCredits);
      if (credit.event_pe0) credit_in("event pe0", event_cr[1], EventCredits);
      if (credit.event_pe1) credit_in("event pe1", event_cr[2], EventCredits);

      // control link words
      if (ctl_valid) begin
        if (ctl.trig) begin
          trig_cycle.push_back(cycle);
          trig_word.push_back(ctl.data);
          crn_model_trigger(port, trig_count, ctl.data);
          if (mark_on_trigger) begin
            mark_pending = 1;
            mark_num = trig_count;
          end
          trig_count++;
        end else begin
          if (switch_credits <= 0)
            tb_fail($sformatf(
                    "acq %0d: message %016h on the control link without a credit", port, ctl.data));
          switch_credits--;
          t.msg = ctl.data;
          t.at = cycle;
          t.log_index = -1;
          rx_q.push_back(t);
        end
      end

      // receive queue, one message a cycle
      if (rx_q.size() > 0 && rx_q[0].at < cycle) begin
        handle_message(rx_q.pop_front());
        credit_pending++;
      end
      if (credit_pending > 0 && !ctl_credit_hold) begin
        ctl_credit = 1'b1;
        credit_pending--;
        switch_credits++;
      end else begin
        ctl_credit = 1'b0;
      end

      // register responses after the module time
      if (pending_access.size() > 0 && cycle >= pending_access[0].arrived + longint'(mod_time)) begin
        t.msg = response_of(pending_access[0]);
        t.at = cycle + longint'(mod_resp_extra);
        t.log_index = mod_log.size();
        resp_q.push_back(t);
        mod_log.push_back(pending_access.pop_front());
      end

      // rate accumulator
      if (bulk_on && bulk_budget != 0) begin
        acc += rate_num;
        if (acc > 4096 * rate_den) acc = 4096 * rate_den;
        if (acc / rate_den > max_backlog) max_backlog = acc / rate_den;
        if (backlog_limit > 0 && acc / rate_den > backlog_limit && !over_limit) begin
          tb_fail($sformatf(
                  "acq %0d: module backlog passed %0d beats, link credits came back too slowly",
                  port,
                  backlog_limit
                  ));
          over_limit = 1;
        end
        if (acc / rate_den < backlog_limit / 2) over_limit = 0;
      end else begin
        acc = 0;
      end
      if (ctl_wait > 0) ctl_wait--;

      // flushes at the bucket's pace when asked
      if (flush_left > 0 && ctl_q.size() == 0 && barrier_cr > 0) begin
        send_barrier(1);
        flush_left--;
      end

      // pick the flit of the next cycle
      if (raw_q.size() > 0 && cycle + 1 >= raw_from) begin
        f = raw_q.pop_front();
        last_raw_cycle = cycle;
        if (f.breaks && !broken) begin
          broken = 1;
          break_cycle = cycle + 1;
        end
        if (f.use_credit) begin
          if (f.side.ctl) take_credit(f.side.cls);
          else bulk_cr--;
        end
        valid = 1'b1;
        data  = f.data;
        side  = f.side;
        sent  = 1;
      end else if (resp_q.size() > 0 && resp_q[0].at <= cycle && resp_cr > 0) begin
        t = resp_q.pop_front();
        resp_cr--;
        mod_log[t.log_index].sent = cycle + 1;
        sb = '0;
        sb.ctl = 1'b1;
        sb.cls = ClsResp;
        sb.first = 1'b1;
        sb.last = 1'b1;
        valid = 1'b1;
        data = {448'(0), t.msg};
        side = sb;
        ctl_sent++;
        sent = 1;
      end else if (ctl_q.size() > 0 && ctl_wait == 0 && class_credit(
              ctl_q[0].cls
          ) > 0 && (ctl_pos < 0 || (in_pkt ? pkt_sent : 0) == ctl_pos)) begin
        f = ctl_q.pop_front();
        take_credit(f.cls);
        if (f.cls >= ClsEventHost) event_sent[int'(f.cls)-int'(ClsEventHost)].push_back(f.msg);
        sb = '0;
        sb.ctl = 1'b1;
        sb.cls = f.cls;
        sb.first = 1'b1;
        sb.last = 1'b1;
        valid = 1'b1;
        data = {448'(0), f.msg};
        side = sb;
        model_flit(1, f.msg, 0, 0, 0);
        ctl_sent++;
        ctl_wait = ctl_gap;
        sent = 1;
      end else begin
        for (int c = 0; c < NumEventClasses && !sent; c++) begin
          if (event_left[c] > 0 && event_cr[c] > 0) begin
            logic [43:0] payload;
            logic [63:0] msg;
            int dst = c == 0 ? NodeHost : (c == 1 ? NodePe0 : NodePe1);
            payload = {4'(c), 40'(event_seq[c])};
            msg = make_msg(OpEvent, port, dst, event_seq[c] % 64, payload);
            event_seq[c]++;
            event_left[c]--;
            event_cr[c]--;
            event_sent[c].push_back(msg);
            sb = '0;
            sb.ctl = 1'b1;
            sb.cls = crn_ctl_class_e'(int'(ClsEventHost) + c);
            sb.first = 1'b1;
            sb.last = 1'b1;
            valid = 1'b1;
            data = {448'(0), msg};
            side = sb;
            ctl_sent++;
            sent = 1;
          end
        end
      end
      if (!in_pkt && next_len == 0) begin
        next_len = $urandom_range(pkt_max, pkt_min);
        if (bulk_budget > 0 && bulk_budget < next_len) next_len = int'(bulk_budget);
      end
      if (!sent && bulk_on && bulk_budget != 0 && bulk_cr > 0 &&
          (in_pkt || !whole_packets ? acc >= rate_den : acc >= rate_den * next_len)) begin
        if (!in_pkt) begin
          in_pkt   = 1;
          pkt_sent = 0;
          pkt_len  = next_len;
          next_len = 0;
          if (bulk_budget > 0 && bulk_budget < pkt_len) pkt_len = int'(bulk_budget);
        end
        crn_model_beat_data(port, tx, beat);
        sb = '0;
        sb.first = pkt_sent == 0;
        sb.last = pkt_sent == pkt_len - 1;
        if (mark_pending && (mark_modulo == 0 || (tx - arm_tx) % longint'(mark_modulo) == longint'(mark_phase)))
        begin
          sb.mark = 1'b1;
          sb.trig_id = TrigIdBits'(mark_num);
          last_mark_tx = tx;
          last_mark_num = mark_num;
          mark_pending = 0;
        end
        model_flit(0, '0, tx, sb.mark, mark_num);
        valid = 1'b1;
        data  = beat;
        side  = sb;
        acc -= rate_den;
        bulk_cr--;
        tx++;
        bulk_sent++;
        if (bulk_budget > 0) bulk_budget--;
        pkt_sent++;
        if (pkt_sent == pkt_len) begin
          in_pkt   = 0;
          pkt_sent = 0;
        end
        sent = 1;
      end
      if (!sent) begin
        valid = 1'b0;
        side  = '0;
      end
    end
  endfunction

endclass
