module tb_crn_ctl_net;
  import crn_pkg::*;

`ifdef CRN_CFG_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int unsigned Acq = Cfg.acq_ports;
  localparam int unsigned Pe = Cfg.pe_ports;
  localparam int unsigned EventClasses = 1 + Pe;
  localparam int unsigned PacedClasses = 2 + Pe;
  localparam int unsigned Sources = 3;
  localparam int unsigned Dests = Acq + Pe;
  localparam int unsigned ClassHost = 0;

  // figures of the specification
  localparam int unsigned TrigLatency = 8;
  localparam int unsigned QueueDepth = Cfg.ctl_queue_depth;
  localparam int unsigned DefaultInterval = 20;
  localparam int unsigned DefaultDepth = 4;

  // a message to a destination with credit leaves within this many cycles of acceptance:
  // one cycle into its queue, a full queue ahead of it served in round robin among
  // three queues, and the output register
  localparam int unsigned PairBound = 2 + Sources * QueueDepth;
  localparam longint WatchdogCycles = 100000;
  localparam int unsigned HistSize = 16;

  logic clk;
  logic rst_n;

  logic [Acq-1:0] resp_valid;
  crn_ctl_msg_t [Acq-1:0] resp_msg;
  logic [Acq-1:0] resp_ready;
  logic [Acq-1:0][EventClasses-1:0] event_valid;
  crn_ctl_msg_t [Acq-1:0][EventClasses-1:0] event_msg;
  logic [Acq-1:0][EventClasses-1:0] event_ready;
  logic [Acq-1:0][PacedClasses-1:0] pace_req;
  logic [Acq-1:0][PacedClasses-1:0] pace_grant;
  logic [Sources-1:0] in_valid;
  crn_ctl_msg_t [Sources-1:0] in_msg;
  logic [Sources-1:0] in_ready;
  logic [Acq-1:0] acq_ctl_valid;
  crn_acq_ctl_t [Acq-1:0] acq_ctl;
  logic [Acq-1:0] acq_ctl_credit;
  logic [Pe-1:0] pe_ctl_valid;
  crn_ctl_msg_t [Pe-1:0] pe_ctl_msg;
  logic [Pe-1:0] pe_ctl_ready;
  logic host_rsp_valid;
  crn_ctl_msg_t host_rsp_msg;
  logic host_event_valid;
  crn_ctl_msg_t host_event_msg;
  logic host_event_ready;
  logic trig_valid;
  logic [63:0] trig_event;
  logic [Acq-1:0] acq_trig_sent;
  logic [63:0] acq_trig_ts;
  logic [BucketSources-1:0] bucket_hold;
  crn_sw_cfg_t sw_cfg;

  // containment hooks
  logic [Acq-1:0] fence = '0;
  logic [Acq-1:0] clear = '0;
  logic [Acq-1:0] quiet;
  logic [Pe-1:0] pe_fence = '0;
  logic [Pe-1:0] pe_quiet;

  crn_ctl_net #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .resp_valid_i      (resp_valid),
      .resp_msg_i        (resp_msg),
      .resp_ready_o      (resp_ready),
      .event_valid_i     (event_valid),
      .event_msg_i       (event_msg),
      .event_ready_o     (event_ready),
      .pace_req_i        (pace_req),
      .pace_grant_o      (pace_grant),
      .host_req_valid_i  (in_valid[0]),
      .host_req_msg_i    (in_msg[0]),
      .host_req_ready_o  (in_ready[0]),
      .order_valid_i     (in_valid[1]),
      .order_msg_i       (in_msg[1]),
      .order_ready_o     (in_ready[1]),
      .contain_valid_i   (in_valid[2]),
      .contain_msg_i     (in_msg[2]),
      .contain_ready_o   (in_ready[2]),
      .acq_ctl_valid_o   (acq_ctl_valid),
      .acq_ctl_o         (acq_ctl),
      .acq_ctl_credit_i  (acq_ctl_credit),
      .pe_ctl_valid_o    (pe_ctl_valid),
      .pe_ctl_msg_o      (pe_ctl_msg),
      .pe_ctl_ready_i    (pe_ctl_ready),
      .host_rsp_valid_o  (host_rsp_valid),
      .host_rsp_msg_o    (host_rsp_msg),
      .host_event_valid_o(host_event_valid),
      .host_event_msg_o  (host_event_msg),
      .host_event_ready_i(host_event_ready),
      .trig_valid_i      (trig_valid),
      .trig_event_i      (trig_event),
      .acq_trig_sent_o   (acq_trig_sent),
      .acq_trig_ts_o     (acq_trig_ts),
      .bucket_hold_o     (bucket_hold),
      .sw_cfg_i          (sw_cfg),
      .fence_i           (fence),
      .clear_i           (clear),
      .quiet_o           (quiet),
      .pe_fence_i        (pe_fence),
      .pe_quiet_o        (pe_quiet)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // run state
  int unsigned seed;
  int errors;
  longint cycle;
  longint since_reset;
  longint serial;
  int unsigned interval;
  int unsigned depth;
  // each bucket's own settings; port 0 and the host use interval and depth
  int unsigned src_interval[BucketSources];
  int unsigned src_depth[BucketSources];

  // stimulus knobs
  int trig_percent;
  int trig_burst_left;
  int src_percent[Sources];
  int resp_percent;
  int event_percent;
  int pace_percent;
  int credit_percent;
  int pe_ready_percent[Pe];
  int host_event_ready_percent;
  int stalled_link;
  bit check_pairs;
  bit check_event_wait;
  int fill_left[Sources];
  int fill_dest[Sources];

  // source models
  bit src_held[Sources];
  crn_ctl_msg_t src_msg[Sources];
  bit resp_held[Acq];
  crn_ctl_msg_t resp_cur[Acq];
  bit event_held[Acq][EventClasses];
  crn_ctl_msg_t event_cur[Acq][EventClasses];
  int event_wait[Acq][EventClasses];
  int owed[Acq][PacedClasses];

  // module models of the control links
  int mod_depth[Acq];
  int mod_used[Acq];
  int mod_return[Acq];
  int mod_delay[Acq];
  int switch_credits[Acq];

  // containment: the fence as the link saw it in the previous cycle
  bit fenced_prev[Acq];
  bit pe_fenced_prev[Pe];
  longint dropped_for_fence;

  // scoreboards
  crn_ctl_msg_t pair_expect[Sources][Dests][$];
  longint pair_time[Sources][Dests][$];
  int occupancy[Sources][Dests];
  crn_ctl_msg_t event_expect[Acq][EventClasses][$];
  bit rsp_pending;
  crn_ctl_msg_t rsp_expect;
  bit hist_valid[HistSize];
  logic [63:0] hist_data[HistSize];

  // bucket models, each timer counting from reset and never restarted by a write
  int tokens[Acq];
  int host_tokens;
  int timer_count[BucketSources];
  int pace_wait[Acq][PacedClasses];
  longint host_first_accept;
  longint first_grant[Acq];

  // measurements
  longint triggers_seen;
  longint link_trig_words[Acq];
  longint port_trig_count[Acq];
  longint words_delivered;
  longint pace_grants[Acq];
  longint host_accepts;
  longint rsp_delivered;
  longint max_pair_latency;
  longint last_latency[Dests];

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic int dest_index(logic [NodeBits-1:0] node);
    if (node < NodeBits'(Acq)) return int'(node);
    if (node == NodePe0) return Acq;
    if (node == NodePe1) return Acq + 1;
    return -1;
  endfunction

  function automatic logic [NodeBits-1:0] dest_node(int d);
    return (d < Acq) ? NodeBits'(d) : NodeBits'(NodePe0) + NodeBits'(d - Acq);
  endfunction

  function automatic crn_ctl_msg_t new_msg(logic [NodeBits-1:0] src, logic [NodeBits-1:0] dst);
    crn_ctl_msg_t m;
    case ($urandom_range(
        0, 3
    ))
      0: m.opcode = OpRegRead;
      1: m.opcode = OpRegWrite;
      2: m.opcode = OpStopDone;
      default: m.opcode = OpEvent;
    endcase
    m.src = src;
    m.dst = dst;
    m.tag = MsgTagBits'($urandom);
    m.payload = PayloadBits'(serial);
    serial++;
    return m;
  endfunction

  function automatic int pick_dest();
    int d;
    do begin
      d = $urandom_range(0, Dests - 1);
    end while (d == stalled_link || (pe_ready_percent[0] == 0 && d == Acq));
    return d;
  endfunction

  function automatic void clear_models();
    for (int x = 0; x < Sources; x++) begin
      src_held[x]  = 1'b0;
      fill_left[x] = 0;
      fill_dest[x] = 0;
      for (int d = 0; d < Dests; d++) begin
        pair_expect[x][d].delete();
        pair_time[x][d].delete();
        occupancy[x][d] = 0;
      end
    end
    for (int s = 0; s < Acq; s++) begin
      resp_held[s] = 1'b0;
      for (int c = 0; c < EventClasses; c++) begin
        event_held[s][c] = 1'b0;
        event_expect[s][c].delete();
        event_wait[s][c] = 0;
      end
      for (int k = 0; k < PacedClasses; k++) begin
        owed[s][k] = 0;
        pace_wait[s][k] = 0;
      end
      mod_depth[s] = $urandom_range(1, 8);
      mod_used[s] = 0;
      mod_return[s] = mod_depth[s];
      mod_delay[s] = $urandom_range(0, 20);
      switch_credits[s] = 0;
      tokens[s] = src_depth[s];
    end
    host_tokens = src_depth[BucketHost];
    for (int x = 0; x < BucketSources; x++) timer_count[x] = 0;
    rsp_pending = 1'b0;
    for (int h = 0; h < HistSize; h++) begin
      hist_valid[h] = 1'b0;
    end
    trig_burst_left = 0;
    since_reset = 0;
  endfunction

  function automatic void drive_idle();
    resp_valid = '0;
    resp_msg = '0;
    event_valid = '0;
    event_msg = '0;
    pace_req = '0;
    in_valid = '0;
    in_msg = '0;
    acq_ctl_credit = '0;
    pe_ctl_ready = '0;
    host_event_ready = 1'b0;
    trig_valid = 1'b0;
    trig_event = '0;
  endfunction

  // one cycle of stimulus, driven on the falling edge
  task automatic step();
    @(negedge clk);
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    // trigger input, with back to back bursts
    if (trig_burst_left == 0 && $urandom_range(0, 99) < trig_percent) begin
      trig_burst_left = ($urandom_range(0, 3) == 0) ? $urandom_range(2, 12) : 1;
    end
    trig_valid = (trig_burst_left != 0);
    trig_event = {$urandom, $urandom};
    if (trig_burst_left != 0) trig_burst_left--;

    // registers, ordering and containment sources
    for (int x = 0; x < Sources; x++) begin
      if (!src_held[x]) begin
        if (fill_left[x] != 0) begin
          src_msg[x]  = new_msg(NodeBits'(NodeHost) + NodeBits'(x), dest_node(fill_dest[x]));
          src_held[x] = 1'b1;
          fill_left[x]--;
        end else if ($urandom_range(0, 99) < src_percent[x]) begin
          src_msg[x]  = new_msg(NodeBits'(NodeHost) + NodeBits'(x), dest_node(pick_dest()));
          src_held[x] = 1'b1;
        end
      end
      in_valid[x] = src_held[x];
      in_msg[x]   = src_msg[x];
    end

    // acquisition class queues
    for (int s = 0; s < Acq; s++) begin
      if (!resp_held[s] && $urandom_range(0, 99) < resp_percent) begin
        resp_cur[s] = new_msg(NodeBits'(s), NodeBits'(NodeHost));
        resp_cur[s].opcode = OpRegReadResp;
        resp_held[s] = 1'b1;
      end
      resp_valid[s] = resp_held[s];
      resp_msg[s]   = resp_cur[s];
      for (int c = 0; c < EventClasses; c++) begin
        if (!event_held[s][c] && $urandom_range(0, 99) < event_percent) begin
          event_cur[s][c] = new_msg(
              NodeBits'(s),
              (c == ClassHost) ? NodeBits'(NodeHost) : NodeBits'(NodePe0) + NodeBits'(c - 1)
          );
          event_cur[s][c].opcode = OpEvent;
          event_held[s][c] = 1'b1;
        end
        event_valid[s][c] = event_held[s][c];
        event_msg[s][c]   = event_cur[s][c];
      end
      for (int k = 0; k < PacedClasses; k++) begin
        if ($urandom_range(0, 99) < pace_percent) owed[s][k]++;
        pace_req[s][k] = (owed[s][k] != 0);
      end
    end

    // modules take words and return credits, and a module held in reset starts again
    for (int a = 0; a < Acq; a++) begin
      if (clear[a]) begin
        mod_used[a] = 0;
        mod_return[a] = mod_depth[a];
        mod_delay[a] = 0;
        acq_ctl_credit[a] = 1'b0;
        continue;
      end
      if (mod_used[a] != 0 && a != stalled_link && $urandom_range(0, 99) < credit_percent) begin
        mod_used[a]--;
        mod_return[a]++;
      end
      if (mod_delay[a] != 0) begin
        mod_delay[a]--;
        acq_ctl_credit[a] = 1'b0;
      end else begin
        acq_ctl_credit[a] = (mod_return[a] != 0) && (a != stalled_link) &&
            ($urandom_range(0, 99) < credit_percent);
        if (acq_ctl_credit[a]) mod_return[a]--;
      end
    end

    for (int q = 0; q < Pe; q++) begin
      pe_ctl_ready[q] = ($urandom_range(0, 99) < pe_ready_percent[q]);
    end
    host_event_ready = ($urandom_range(0, 99) < host_event_ready_percent);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // reset in the middle of whatever runs. The first cycle after it carries a trigger and a
  // host request, which must both come through.
  task automatic reset_now(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (cycles) @(negedge clk);
    clear_models();
    rst_n = 1'b1;
    trig_valid = 1'b1;
    trig_event = {$urandom, $urandom};
    src_msg[0] = new_msg(NodeBits'(NodeHost), NodeBits'(0));
    src_held[0] = 1'b1;
    in_valid[0] = 1'b1;
    in_msg[0] = src_msg[0];
  endtask

  // credits of each control link: the switch's, a word on the link, a pulse on its way and the
  // module's entries held and owed add up to the module's depth
  for (genvar a = 0; a < Acq; a++) begin : gen_credit_sva
    link_credits_conserved :
    assert property (@(posedge clk) disable iff (!rst_n || clear[a])
        int'(dut.credit_q[a]) + int'(acq_ctl_valid[a] && !acq_ctl[a].trig) + int'(acq_ctl_credit[a]) +
        mod_used[a] + mod_return[a] == mod_depth[a]);
  end

  // monitor: reads every signal as it was in the cycle that this edge ends
  always @(posedge clk) begin
    if (!rst_n) begin
      if (acq_ctl_valid != '0 || pe_ctl_valid != '0 || host_rsp_valid || host_event_valid ||
          acq_trig_sent != '0) begin
        fail("valid output during reset");
      end
      for (int a = 0; a < Acq; a++) fenced_prev[a] = 1'b0;
      for (int q = 0; q < Pe; q++) pe_fenced_prev[q] = 1'b0;
    end else begin
      apply_depths();
      check_trigger();
      check_links();
      check_host_rsp();
      check_events();
      check_sources();
      check_pacing();
      since_reset++;
      for (int a = 0; a < Acq; a++) begin
        if (fence[a] && !fenced_prev[a]) begin
          for (int x = 0; x < Sources; x++) begin
            dropped_for_fence += pair_expect[x][a].size();
            pair_expect[x][a].delete();
            pair_time[x][a].delete();
            occupancy[x][a] = 0;
          end
        end
        if (clear[a]) switch_credits[a] = 0;
        fenced_prev[a] = fence[a];
      end
      // an engine's queues are emptied at its fence; only its output register keeps a message
      for (int q = 0; q < Pe; q++) begin
        if (pe_fence[q] && !pe_fenced_prev[q]) begin
          for (int x = 0; x < Sources; x++) begin
            int keep;
            keep = (pe_ctl_valid[q] && !pe_ctl_ready[q] &&
                    int'(pe_ctl_msg[q].src) - int'(NodeHost) == x) ? 1 : 0;
            while (pair_expect[x][Acq+q].size() > keep) begin
              void'(pair_expect[x][Acq+q].pop_back());
              void'(pair_time[x][Acq+q].pop_back());
              dropped_for_fence++;
            end
            occupancy[x][Acq+q] = 0;
          end
        end
        pe_fenced_prev[q] = pe_fence[q];
      end
    end
    cycle++;
  end

  function automatic void check_trigger();
    int unsigned slot;
    bit expect_valid;
    logic [63:0] expect_data;
    slot = int'((since_reset + HistSize - TrigLatency) % HistSize);
    expect_valid = (since_reset >= TrigLatency) && hist_valid[slot];
    expect_data = hist_data[slot];
    // a word goes out only to a link fenced neither in the cycle it was loaded nor in this one
    for (int a = 0; a < Acq; a++) begin
      if (expect_valid && (fenced_prev[a] || fence[a])) begin
        if (acq_ctl_valid[a]) fail($sformatf("link %0d: word sent to a fenced module", a));
      end else if (expect_valid) begin
        if (!(acq_ctl_valid[a] && acq_ctl[a].trig && acq_ctl[a].data == expect_data)) begin
          fail($sformatf("link %0d: trigger word missing or wrong", a));
        end
      end else if (acq_ctl_valid[a] && acq_ctl[a].trig) begin
        fail($sformatf("link %0d: trigger word without a trigger", a));
      end
      // the port's trigger count steps with exactly the words its link sends
      if (acq_trig_sent[a] != (expect_valid && !fenced_prev[a] && !fence[a])) begin
        fail($sformatf("link %0d: trigger sent %0b, expected %0b", a, acq_trig_sent[a],
                       expect_valid && !fenced_prev[a] && !fence[a]));
      end
      if (acq_ctl_valid[a] && acq_ctl[a].trig) link_trig_words[a]++;
      if (acq_trig_sent[a]) port_trig_count[a]++;
    end
    if (expect_valid && acq_trig_ts != expect_data) begin
      fail("trigger timestamp output wrong");
    end
    if (expect_valid) triggers_seen++;
    slot = int'(since_reset % HistSize);
    hist_valid[slot] = trig_valid;
    hist_data[slot] = trig_event;
  endfunction

  function automatic void check_links();
    for (int a = 0; a < Acq; a++) begin
      if (acq_ctl_credit[a]) switch_credits[a]++;
      if (acq_ctl_valid[a] && !acq_ctl[a].trig && fenced_prev[a]) begin
        fail($sformatf("link %0d: message sent to a fenced module", a));
      end else if (acq_ctl_valid[a] && !acq_ctl[a].trig) begin
        crn_ctl_msg_t m;
        int x;
        longint latency;
        m = acq_ctl[a].data;
        x = int'(m.src) - int'(NodeHost);
        switch_credits[a]--;
        mod_used[a]++;
        words_delivered++;
        if (switch_credits[a] < 0) fail($sformatf("link %0d: message word without a credit", a));
        if (mod_used[a] > mod_depth[a]) fail($sformatf("link %0d: module queue overrun", a));
        if (m.dst != NodeBits'(a)) begin
          fail($sformatf("link %0d: message for node %0d", a, m.dst));
        end else if (x < 0 || x >= Sources || pair_expect[x][a].size() == 0) begin
          fail($sformatf("link %0d: unexpected message from node %0d", a, m.src));
        end else begin
          if (pair_expect[x][a][0] != m) begin
            fail($sformatf("link %0d: source %0d out of order", a, x));
          end
          latency = since_reset - pair_time[x][a][0];
          last_latency[a] = latency;
          if (latency > max_pair_latency) max_pair_latency = latency;
          if (check_pairs && a != stalled_link && latency > PairBound) begin
            fail($sformatf("link %0d: source %0d held %0d cycles", a, x, latency));
          end
          void'(pair_expect[x][a].pop_front());
          void'(pair_time[x][a].pop_front());
          occupancy[x][a]--;
        end
      end
    end
  endfunction

  function automatic void check_host_rsp();
    logic [Acq-1:0] taken;
    if (host_rsp_valid != rsp_pending || (rsp_pending && host_rsp_msg != rsp_expect)) begin
      fail("host response not delivered the cycle after it was taken");
    end
    if (host_rsp_valid) rsp_delivered++;
    taken = resp_valid & resp_ready;
    if (!$onehot0(taken)) fail("two responses taken in one cycle");
    if (resp_valid != '0 && taken == '0) fail("a waiting response was not taken");
    rsp_pending = 1'b0;
    for (int s = 0; s < Acq; s++) begin
      if (taken[s]) begin
        rsp_pending  = 1'b1;
        rsp_expect   = resp_msg[s];
        resp_held[s] = 1'b0;
      end
    end
  endfunction

  function automatic void deliver_event(int s, int c, crn_ctl_msg_t m, string where);
    if (s < 0 || s >= Acq || event_expect[s][c].size() == 0) begin
      fail($sformatf("%s: unexpected event from node %0d", where, s));
    end else begin
      if (event_expect[s][c][0] != m) fail($sformatf("%s: events of %0d out of order", where, s));
      void'(event_expect[s][c].pop_front());
    end
  endfunction

  function automatic void check_events();
    for (int s = 0; s < Acq; s++) begin
      for (int c = 0; c < EventClasses; c++) begin
        if (event_ready[s][c] && !event_valid[s][c]) fail("event ready without valid");
        if (event_valid[s][c] && event_ready[s][c]) begin
          event_expect[s][c].push_back(event_msg[s][c]);
          event_held[s][c] = 1'b0;
          event_wait[s][c] = 0;
        end else if (event_valid[s][c]) begin
          event_wait[s][c]++;
          // with the egress free, a class waits at most one round of the other ports
          if (check_event_wait && c == ClassHost && event_wait[s][c] > Acq + 1) begin
            fail($sformatf("host event of port %0d held back", s));
          end
        end else begin
          event_wait[s][c] = 0;
        end
      end
    end
    if (host_event_valid && host_event_ready) begin
      deliver_event(int'(host_event_msg.src), ClassHost, host_event_msg, "host event");
    end
    for (int q = 0; q < Pe; q++) begin
      if (pe_ctl_valid[q] && pe_ctl_ready[q]) begin
        crn_ctl_msg_t m;
        int x;
        m = pe_ctl_msg[q];
        x = int'(m.src) - int'(NodeHost);
        if (m.src < NodeBits'(Acq)) begin
          deliver_event(int'(m.src), 1 + q, m, $sformatf("pe%0d", q));
        end else if (x < 0 || x >= Sources || pair_expect[x][Acq+q].size() == 0) begin
          fail($sformatf("pe%0d: unexpected message from node %0d", q, m.src));
        end else begin
          if (pair_expect[x][Acq+q][0] != m)
            fail($sformatf("pe%0d: source %0d out of order", q, x));
          void'(pair_expect[x][Acq+q].pop_front());
          void'(pair_time[x][Acq+q].pop_front());
          occupancy[x][Acq+q]--;
        end
      end
    end
  endfunction

  // a depth in force this cycle takes the tokens above it
  function automatic void apply_depths();
    for (int s = 0; s < Acq; s++) begin
      if (tokens[s] > int'(src_depth[s])) tokens[s] = src_depth[s];
    end
    if (host_tokens > int'(src_depth[BucketHost])) host_tokens = src_depth[BucketHost];
  endfunction

  // a token at the end of every cycle in which the count plus one is at least the interval
  function automatic bit timer_tick(int x);
    bit tick;
    tick = timer_count[x] + 1 >= int'(src_interval[x]);
    timer_count[x] = tick ? 0 : timer_count[x] + 1;
    return tick;
  endfunction

  // a bucket register write, in force in the cycle being driven
  function automatic void set_bucket(int x, int new_interval, int new_depth);
    sw_cfg.bucket_interval[x] = 8'(new_interval);
    sw_cfg.bucket_depth[x] = 4'(new_depth);
    src_interval[x] = (new_interval == 0) ? 1 : new_interval;
    src_depth[x] = (new_depth == 0) ? 1 : new_depth;
  endfunction

  function automatic void check_sources();
    for (int x = 0; x < Sources; x++) begin
      int d;
      if (!in_valid[x]) continue;
      d = dest_index(in_msg[x].dst);
      if (d < 0) begin
        fail("testbench sent to an unknown node");
        continue;
      end
      if (in_ready[x]) begin
        if (x == 0) begin
          if (host_tokens == 0) fail("host request taken with an empty bucket");
          host_accepts++;
          if (host_first_accept < 0) host_first_accept = since_reset;
        end
        src_held[x] = 1'b0;
        // a message for a fenced module is taken and dropped
        if ((d < int'(Acq) && fence[d]) || (d >= int'(Acq) && pe_fence[d-int'(Acq)])) begin
          dropped_for_fence++;
          continue;
        end
        pair_expect[x][d].push_back(in_msg[x]);
        pair_time[x][d].push_back(since_reset);
        occupancy[x][d]++;
      end else if ((x != 0 || host_tokens != 0) && occupancy[x][d] < int'(QueueDepth)) begin
        fail($sformatf("source %0d refused with room in its queue for %0d", x, d));
      end
    end
  endfunction

  function automatic void check_pacing();
    bit tick;
    for (int s = 0; s < Acq; s++) begin
      int spent;
      spent = 0;
      tick = timer_tick(s);
      if (!$onehot0(pace_grant[s])) fail($sformatf("port %0d: two paced grants", s));
      if ((pace_grant[s] & ~pace_req[s]) != '0)
        fail($sformatf("port %0d: grant without request", s));
      if (tokens[s] == 0 && pace_grant[s] != '0) fail($sformatf("port %0d: grant past bucket", s));
      if (tokens[s] != 0 && pace_req[s] != '0 && pace_grant[s] == '0) begin
        fail($sformatf("port %0d: token and request but no grant", s));
      end
      if (bucket_hold[s] != (pace_req[s] != '0 && tokens[s] == 0))
        fail($sformatf("port %0d: bucket hold %0b", s, bucket_hold[s]));
      for (int k = 0; k < PacedClasses; k++) begin
        if (pace_grant[s][k]) begin
          owed[s][k]--;
          spent = 1;
          pace_grants[s]++;
          if (first_grant[s] < 0) first_grant[s] = since_reset;
          pace_wait[s][k] = 0;
        end else if (pace_req[s][k] && pace_grant[s] != '0) begin
          pace_wait[s][k]++;
          if (pace_wait[s][k] >= PacedClasses) begin
            fail($sformatf("port %0d: paced class %0d passed over", s, k));
          end
        end else if (!pace_req[s][k]) begin
          pace_wait[s][k] = 0;
        end
      end
      tokens[s] = tokens[s] - spent + int'(tick);
      if (tokens[s] > int'(src_depth[s])) tokens[s] = src_depth[s];
    end
    if (bucket_hold[BucketHost] != (in_valid[0] && host_tokens == 0))
      fail($sformatf("host bucket hold %0b", bucket_hold[BucketHost]));
    for (int s = Acq; s < BucketHost; s++) begin
      if (bucket_hold[s]) fail($sformatf("hold of absent port %0d", s));
    end
    tick = timer_tick(BucketHost);
    host_tokens = host_tokens - int'(in_valid[0] && in_ready[0]) + int'(tick);
    if (host_tokens > int'(src_depth[BucketHost])) host_tokens = src_depth[BucketHost];
  endfunction

  function automatic bit drained();
    for (int x = 0; x < Sources; x++) begin
      if (src_held[x]) return 1'b0;
      for (int d = 0; d < Dests; d++) begin
        if (pair_expect[x][d].size() != 0) return 1'b0;
      end
    end
    for (int s = 0; s < Acq; s++) begin
      if (resp_held[s]) return 1'b0;
      for (int c = 0; c < EventClasses; c++) begin
        if (event_held[s][c] || event_expect[s][c].size() != 0) return 1'b0;
      end
    end
    return !rsp_pending;
  endfunction

  function automatic void traffic(int src, int resp, int events, int pace, int credit, int ready,
                                  int trig);
    for (int x = 0; x < Sources; x++) src_percent[x] = src;
    resp_percent   = resp;
    event_percent  = events;
    pace_percent   = pace;
    credit_percent = credit;
    for (int q = 0; q < Pe; q++) pe_ready_percent[q] = ready;
    host_event_ready_percent = ready;
    trig_percent = trig;
  endfunction

  initial begin
    longint grants_before;
    longint rsp_before;
    longint start;
    int refused;
    int waited;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    // the bucket settings: defaults for seed 1, drawn otherwise (0 acts as 1 for both)
    if (seed == 1) begin
      interval = DefaultInterval;
      depth = DefaultDepth;
    end else begin
      interval = $urandom_range(0, 40);
      depth = $urandom_range(0, 15);
    end
    sw_cfg = '0;
    sw_cfg.bucket_interval = {BucketSources{8'(interval)}};
    sw_cfg.bucket_depth = {BucketSources{4'(depth)}};
    for (int x = 1; x < BucketHost; x++) begin
      if (seed != 1) begin
        sw_cfg.bucket_interval[x] = 8'($urandom_range(0, 40));
        sw_cfg.bucket_depth[x] = 4'($urandom_range(0, 15));
      end
    end
    if (interval == 0) interval = 1;
    if (depth == 0) depth = 1;
    for (int x = 0; x < BucketSources; x++) begin
      src_interval[x] = (sw_cfg.bucket_interval[x] == 0) ? 1 : sw_cfg.bucket_interval[x];
      src_depth[x] = (sw_cfg.bucket_depth[x] == 0) ? 1 : sw_cfg.bucket_depth[x];
    end
    $display("tb_crn_ctl_net: seed %0d, bucket interval %0d depth %0d", seed, interval, depth);

    errors = 0;
    cycle = 0;
    serial = 0;
    stalled_link = -1;
    check_pairs = 1'b0;
    check_event_wait = 1'b0;
    triggers_seen = 0;
    words_delivered = 0;
    host_accepts = 0;
    rsp_delivered = 0;
    max_pair_latency = 0;
    host_first_accept = 0;
    for (int s = 0; s < Acq; s++) begin
      pace_grants[s] = 0;
      first_grant[s] = 0;
      link_trig_words[s] = 0;
      port_trig_count[s] = 0;
    end
    // the reset falls after time 0, so that it is an edge whatever state the design starts in
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    drive_idle();
    clear_models();
    traffic(0, 0, 0, 0, 0, 0, 0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // random load with triggers and backpressure everywhere
    traffic(40, 30, 20, 10, 60, 60, 4);
    run(3000);

    // reset in mid-traffic, then the same load again
    reset_now($urandom_range(1, 5));
    run(3000);

    // a stalled link and a stalled engine hold back only their own pairs
    traffic(0, 30, 20, 10, 100, 100, 0);
    run(40);
    for (int a = 0; a < Acq; a++) begin
      mod_return[a] += 8 - mod_depth[a];
      mod_depth[a] = 8;
    end
    stalled_link = $urandom_range(0, Acq - 1);
    pe_ready_percent[0] = 0;
    check_pairs = 1'b1;
    check_event_wait = 1'b1;
    run(2 * PairBound);
    // ordering fills the stalled link's queue and is then refused, while containment fills
    // the engine's queue and carries on to other nodes
    fill_dest[1] = stalled_link;
    fill_left[1] = int'(QueueDepth) + switch_credits[stalled_link] + 1;
    fill_dest[2] = Acq;
    fill_left[2] = QueueDepth;
    run(60);
    if (occupancy[1][stalled_link] != int'(QueueDepth) || fill_left[1] != 0 || !src_held[1]) begin
      fail("stalled link queue did not fill");
    end
    src_percent[2] = 50;
    run(500);
    if (!src_held[1] || occupancy[1][stalled_link] != int'(QueueDepth)) begin
      fail("message for a full queue was taken");
    end

    // the host request queue for the stalled link fills, and a request for it is refused
    // (and withdrawn) while requests for other nodes pass
    src_percent[0] = 0;
    for (int n = 0; n < int'(QueueDepth); n++) begin
      while (src_held[0]) step();
      fill_dest[0] = stalled_link;
      fill_left[0] = 1;
      step();
    end
    while (src_held[0]) step();
    run(interval * depth);
    refused = 0;
    src_msg[0] = new_msg(NodeBits'(NodeHost), NodeBits'(stalled_link));
    src_held[0] = 1'b1;
    repeat (2 * interval + 4) begin
      step();
      if (src_held[0]) refused++;
    end
    if (refused != 2 * int'(interval) + 4) fail("host request for a full queue was taken");
    src_msg[0] = new_msg(NodeBits'(NodeHost), NodeBits'((stalled_link + 1) % Acq));
    waited = 0;
    while (src_held[0]) begin
      step();
      waited++;
      if (waited > int'(interval) + 2) begin
        fail("host request for a free queue held back");
        break;
      end
    end
    src_percent[0] = 40;
    run(500);
    check_pairs = 1'b0;
    check_event_wait = 1'b0;

    // release the stall, and everything queued comes out in order
    stalled_link = -1;
    traffic(30, 30, 20, 10, 80, 80, 3);
    run(1000);

    // pacing at the cap, with responses arriving every cycle
    traffic(20, 100, 10, 100, 80, 80, 2);
    run(20);
    grants_before = pace_grants[0];
    rsp_before = rsp_delivered;
    start = cycle;
    run(20 * interval + 100);
    // a response waited in every cycle, so one came out in every cycle
    if (rsp_delivered - rsp_before < cycle - start - 1) begin
      fail($sformatf(
           "responses held back: %0d in %0d cycles", rsp_delivered - rsp_before, cycle - start));
    end
    $display("tb_crn_ctl_net: port 0 paced grants %0d in %0d cycles, one token per %0d cycles",
             pace_grants[0] - grants_before, cycle - start, interval);

    // drain
    traffic(0, 0, 0, 0, 100, 100, 0);
    for (int s = 0; s < Acq; s++) begin
      for (int k = 0; k < PacedClasses; k++) owed[s][k] = 0;
    end
    waited = 0;
    while (!drained()) begin
      step();
      waited++;
      if (waited > 2000) begin
        fail("traffic did not drain");
        break;
      end
    end
    run(20);

    // an uncontended request reaches its link two cycles after it was taken
    for (int a = 0; a < Acq; a++) begin
      src_msg[0]  = new_msg(NodeBits'(NodeHost), NodeBits'(a));
      src_held[0] = 1'b1;
      while (src_held[0]) step();
      run(4);
      if (last_latency[a] != 2)
        fail($sformatf("link %0d: request took %0d cycles", a, last_latency[a]));
    end

    // containment of one link: its queues are emptied and its messages dropped, no trigger word
    // reaches it, the clear resets its credit count, and it carries messages again afterwards
    begin
      int a;
      a = int'(seed % Acq);
      dropped_for_fence = 0;
      traffic(30, 0, 0, 0, 0, 100, 10);
      run(30);
      fill_dest[1] = a;
      fill_left[1] = 2 * int'(QueueDepth);
      run(2);
      fence[a] = 1'b1;
      run(30);
      traffic(30, 0, 0, 0, 80, 100, 10);
      run(200);
      traffic(0, 0, 0, 0, 80, 100, 0);
      run(20);
      if (!quiet[a]) fail($sformatf("link %0d: not quiet while fenced with nothing left", a));
      if (dropped_for_fence == 0) fail("no message dropped for a fenced module");
      clear[a] = 1'b1;
      run($urandom_range(1, 5));
      if (dut.credit_q[a] != '0) fail($sformatf("link %0d: credit count not cleared", a));
      clear[a] = 1'b0;
      fence[a] = 1'b0;
      traffic(30, 0, 0, 0, 80, 100, 5);
      fill_dest[2] = a;
      fill_left[2] = int'(QueueDepth);
      run(300);
      traffic(0, 0, 0, 0, 100, 100, 0);
      waited = 0;
      while (!drained()) begin
        step();
        waited++;
        if (waited > 2000) begin
          fail("traffic after the containment did not drain");
          break;
        end
      end
      run(20);
      $display("tb_crn_ctl_net: link %0d contained, %0d messages for it dropped", a,
               dropped_for_fence);
    end

    // A trigger with the fence of one link rising, or falling with its clear, one cycle before,
    // in or one cycle after the cycle in which the trigger word shows. The word is sent when the
    // link is fenced neither in that cycle nor in the cycle before, and the port counts exactly
    // that word.
    begin
      int a;
      int expect_words;
      longint words_before;
      longint count_before;
      a = int'((seed + 3) % Acq);
      traffic(0, 0, 0, 0, 100, 100, 0);
      run(20);
      for (int fall = 0; fall < 2; fall++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          if (fall != 0) begin
            fence[a] = 1'b1;
            run(10);
            clear[a] = 1'b1;
            run(4);
          end
          words_before = link_trig_words[a];
          count_before = port_trig_count[a];
          trig_burst_left = 1;
          step();
          for (int k = 1; k <= int'(TrigLatency) + 2; k++) begin
            step();
            if (k == int'(TrigLatency) + offset) begin
              fence[a] = (fall == 0);
              clear[a] = 1'b0;
            end
          end
          run(2);
          expect_words = (fall != 0) ? int'(offset < 0) : int'(offset > 0);
          if (link_trig_words[a] - words_before != expect_words ||
              port_trig_count[a] - count_before != expect_words) begin
            fail($sformatf(
                 "link %0d: fence %s at offset %0d: %0d words sent, %0d counted, expected %0d", a,
                 (fall != 0) ? "fall" : "rise", offset, link_trig_words[a] - words_before,
                 port_trig_count[a] - count_before, expect_words));
          end
          if (fall == 0) begin
            clear[a] = 1'b1;
            run(3);
            clear[a] = 1'b0;
            fence[a] = 1'b0;
          end
          run(20);
        end
      end
      $display("tb_crn_ctl_net: link %0d: trigger words checked at six fence edges", a);
    end

    // containment of an engine that takes nothing: its queues are emptied, so a later port-up
    // notice does not wait behind the ones it left
    begin
      longint dropped_before;
      dropped_before = dropped_for_fence;
      traffic(0, 0, 0, 0, 100, 0, 0);
      pe_ready_percent[0] = 0;
      fill_dest[2] = Acq;
      fill_left[2] = int'(QueueDepth) + 2;
      run(60);
      if (!src_held[2]) fail("containment source not held back by a full queue for pe0");
      pe_fence[0] = 1'b1;
      run(10);
      if (src_held[2]) fail("message for a fenced engine not taken");
      if (!pe_quiet[0]) fail("fenced engine not quiet with its queues empty");
      if (dropped_for_fence <= dropped_before) fail("nothing dropped for the fenced engine");
      pe_fence[0] = 1'b0;
      fill_dest[2] = Acq;
      fill_left[2] = 2;
      run(10);
      pe_ready_percent[0] = 100;
      waited = 0;
      while (!drained()) begin
        step();
        waited++;
        if (waited > 2000) begin
          fail("messages for the engine after its fence did not drain");
          break;
        end
      end
      run(20);
    end

    // Bucket register writes, on the host bucket and on the last port's, with a request waiting
    // at each in every cycle. From a reset at interval 20 and depth 14 both are empty in cycle
    // 1,510, ten cycles after a tick. A write of interval 246 and depth 1 in that cycle w leaves
    // them empty, and their timers, at count w mod 20, add the next token at the end of cycle
    // w + 245 - w mod 20, so both requests are taken in the cycle after.
    begin
      int port;
      longint write_cycle;
      longint expect_cycle;
      longint host_before;
      longint grants_before;

      port = int'(Acq) - 1;
      traffic(0, 0, 0, 0, 100, 100, 0);
      set_bucket(BucketHost, 20, 14);
      set_bucket(port, 20, 14);
      reset_now(2);
      fill_dest[0] = 0;
      fill_left[0] = 1_000_000;
      owed[port][0] = 1_000_000;
      run(1510);
      if (host_tokens != 0 || tokens[port] != 0) fail("buckets not empty before the depth write");
      write_cycle = since_reset;
      expect_cycle = write_cycle + 246 - write_cycle % 20;
      host_first_accept = -1;
      first_grant[port] = -1;
      set_bucket(BucketHost, 246, 1);
      set_bucket(port, 246, 1);
      while ((host_first_accept < 0 || first_grant[port] < 0) &&
             since_reset < write_cycle + 4000) begin
        step();
      end
      if (host_first_accept != expect_cycle) begin
        fail($sformatf("host request taken %0d cycles after the depth was lowered, expected %0d",
                       host_first_accept - write_cycle, expect_cycle - write_cycle));
      end
      if (first_grant[port] != expect_cycle) begin
        fail($sformatf("port %0d: grant %0d cycles after the depth was lowered, expected %0d", port,
                       first_grant[port] - write_cycle, expect_cycle - write_cycle));
      end
      $display("tb_crn_ctl_net: depth lowered in cycle %0d, next host request at %0d, grant at %0d",
               write_cycle, host_first_accept, first_grant[port]);

      // From a reset at interval 20 and depth 2, both hold 2 tokens by cycle 45. A write of depth
      // 15 in cycle 45, with requests from that cycle on, keeps those 2, so requests are taken in
      // cycles 45 and 46 and next in cycle 60, after the token of the tick in cycle 59.
      fill_left[0] = 0;
      owed[port][0] = 0;
      set_bucket(BucketHost, 20, 2);
      set_bucket(port, 20, 2);
      reset_now(2);
      while (since_reset < 44) step();
      fill_left[0] = 1_000_000;
      owed[port][0] = 1_000_000;
      host_before = host_accepts;
      grants_before = pace_grants[port];
      step();
      set_bucket(BucketHost, 20, 15);
      set_bucket(port, 20, 15);
      while (since_reset < 60) step();
      if (host_accepts - host_before != 2 || pace_grants[port] - grants_before != 2) begin
        fail($sformatf("depth raised with 2 tokens: %0d host requests and %0d grants by cycle 59",
                       host_accepts - host_before, pace_grants[port] - grants_before));
      end
      step();
      if (host_accepts - host_before != 3 || pace_grants[port] - grants_before != 3) begin
        fail($sformatf("depth raised with 2 tokens: %0d host requests and %0d grants by cycle 60",
                       host_accepts - host_before, pace_grants[port] - grants_before));
      end

      // An interval lowered below the count plus one: from a reset at interval 40 and depth 1,
      // with requests waiting, the count is 30 in cycle 70. A write of interval 20 in that cycle
      // gives a token at its end, so requests are taken in cycles 71 and 91.
      fill_left[0] = 0;
      owed[port][0] = 0;
      set_bucket(BucketHost, 40, 1);
      set_bucket(port, 40, 1);
      reset_now(2);
      fill_dest[0] = 0;
      fill_left[0] = 1_000_000;
      owed[port][0] = 1_000_000;
      while (since_reset < 70) step();
      host_first_accept = -1;
      first_grant[port] = -1;
      set_bucket(BucketHost, 20, 1);
      set_bucket(port, 20, 1);
      while (since_reset < 72) step();
      if (host_first_accept != 71 || first_grant[port] != 71) begin
        fail($sformatf("interval lowered in cycle 70: host request in cycle %0d, grant in %0d",
                       host_first_accept, first_grant[port]));
      end
      host_first_accept = -1;
      first_grant[port] = -1;
      while (since_reset < 92) step();
      if (host_first_accept != 91 || first_grant[port] != 91) begin
        fail($sformatf("interval lowered in cycle 70: next host request in cycle %0d, grant in %0d",
                       host_first_accept, first_grant[port]));
      end

      fill_left[0] = 0;
      owed[port][0] = 0;
      traffic(0, 0, 0, 0, 100, 100, 0);
      waited = 0;
      while (!drained()) begin
        step();
        waited++;
        if (waited > 2000) begin
          fail("traffic after the bucket writes did not drain");
          break;
        end
      end
    end

    $display("tb_crn_ctl_net: %0d triggers, %0d message words, %0d host requests, %0d responses",
             triggers_seen, words_delivered, host_accepts, rsp_delivered);
    $display("tb_crn_ctl_net: longest queue-to-link time %0d cycles", max_pair_latency);
    if (triggers_seen == 0 || words_delivered == 0 || host_accepts == 0 || rsp_delivered == 0) begin
      fail("a traffic class never ran");
    end
    if (errors != 0) $fatal(1, "tb_crn_ctl_net: %0d errors", errors);
    $display("TEST PASSED crn_ctl_net seed=%0d", seed);
    $finish;
  end

endmodule
