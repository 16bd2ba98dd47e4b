// every credited lane and class is advertised in full within eight cycles of reset
task automatic wait_link_credits();
  longint unsigned start = cycle;
  bit ready;
  do begin
    @(posedge clk);
    ready = 1;
    for (int p = 0; p < A; p++)
    if (acq_h[p].bulk_cr != 8 || acq_h[p].barrier_cr != 2 || acq_h[p].event_cr[0] != 4 ||
            acq_h[p].event_cr[1] != 4 || acq_h[p].event_cr[2] != 4)
      ready = 0;
  end while (!ready && cycle - start < 200);
  tb_check(ready, "link credits not advertised within 200 cycles of reset");
  tb_check(cycle - start <= 10, $sformatf(
           "link credits advertised %0d cycles after reset, expected 9", cycle - start));
  for (int p = 0; p < A; p++) check_credits_at_end[p] = 1;
endtask

task automatic check_reset_values();
  reg_expect(ra(RegId), 32'h4352_4e53, "ID");
  reg_expect(ra(RegVersion), 32'h0001_0001, "VERSION");
  reg_expect(ra(RegPorts), 32'h0000_3248, "PORTS");
  reg_expect(ra(RegMemTop), 32'h1000_0000, "MEM_TOP");
  reg_expect(ra(RegWeights), 32'h0001_0204, "WEIGHTS");
  reg_expect(ra(RegQuota), 32'h0802_0100, "QUOTA");
  reg_expect(ra(RegMemTimeout), 32'h0000_4000, "MEM_TIMEOUT");
  reg_expect(ra(RegModTimeout), 32'h0000_1000, "MOD_TIMEOUT");
  reg_expect(ra(RegBucket), 32'h0000_0414, "BUCKET");
  reg_expect(ra(RegIrqStatus), 32'h0, "IRQ_STATUS");
  reg_expect(ra(RegIrqEnable), 32'h0, "IRQ_ENABLE");
  reg_expect(ra(RegErrlogCount), 32'h0, "ERRLOG_COUNT");
  reg_expect(ra(RegEventCount), 32'h0, "EVENT_COUNT");
  reg_expect(ra(RegStreamDone), 32'h0, "STREAM_DONE");
  for (int s = 0; s < A; s++) begin
    reg_expect(stream_reg(RegStrCfg, s), 32'h0, $sformatf("stream %0d CFG", s));
    reg_expect(stream_reg(RegStrStatus, s), 32'h0, $sformatf("stream %0d STATUS", s));
    reg_expect(stream_reg(RegStrAcceptedLo, s), 32'h0, $sformatf("stream %0d ACCEPTED_LO", s));
  end
endtask

task automatic wait_irq(int index, longint unsigned timeout);
  longint unsigned start = cycle;
  while (!irq[index] && cycle - start < timeout) @(posedge clk);
  tb_check(irq[index], $sformatf("irq_o[%0d] not raised within %0d cycles", index, timeout));
endtask

// trigger words must reach every port exactly 8 cycles after the trigger input
task automatic check_trigger_delivery(int first, int count);
  for (int n = first; n < first + count; n++) begin
    for (int p = 0; p < A; p++) begin
      if (acq_h[p].trig_cycle.size() <= n) begin
        tb_fail($sformatf(
                "acq %0d received %0d trigger words, expected %0d",
                p,
                acq_h[p].trig_cycle.size(),
                first + count
                ));
        return;
      end
      tb_check(acq_h[p].trig_cycle[n] - u_trig.fired_at[n] == 8, $sformatf(
               "trigger %0d reached acq %0d after %0d cycles, expected 8",
               n,
               p,
               acq_h[p].trig_cycle[n] - u_trig.fired_at[n]
               ));
      tb_check(acq_h[p].trig_word[n] == u_trig.fired_ts[n], $sformatf(
               "trigger %0d word at acq %0d is %h, expected the event %h",
               n,
               p,
               acq_h[p].trig_word[n],
               u_trig.fired_ts[n]
               ));
    end
  end
endtask

task automatic test_stream_one();
  int port = $urandom_range(M - 1);
  longint unsigned base = 64'h0010_0000 + 64'($urandom_range(255)) * 4096;
  longint unsigned size = 64 * 1024;
  int post = 600 + $urandom_range(200);
  longint unsigned latency;
  longint unsigned module_time;
  logic [31:0] value;
  set_max_cycles(80000);
  reset_dut();
  wait_link_credits();
  check_reset_values();
  crn_model_allow_gaps(0, 0);
  stream_config(0, port, base, size, post);
  reg_write(ra(RegIrqEnable), 32'h2);
  stream_arm(0);
  acq_h[0].mark_on_trigger = 1;
  start_bulk(0, -1);
  wait_bulk_sent(0, 1500 + $urandom_range(100));
  u_trig.fire(1);
  wait_irq(1, 20000);
  wait_stream_done(0, 0);
  stop_bulk(0);
  wait_quiet();
  check_trigger_delivery(0, 1);
  check_stream_record(0);
  check_discards(0);
  reg_expect(ra(RegIrqStatus), 32'h0, "IRQ_STATUS after clearing STREAM_DONE", 32'h2);
  readback_ring(0);
  value = $urandom;
  module_access(0, 1, 5, value, latency, module_time);
  module_access(0, 0, 5, 0, latency, module_time);
  module_access(0, 0, 700, 0, latency, module_time);
  $display(
      "stream_one: port %0d, ring %h size %h, %0d beats accepted, trigger at %h, module read %0d cycles",
      port, base, size, crn_model_query(0, QAccepted), crn_model_query(0, QTrigAddr), latency);
endtask

// three streams copied to the engines, which return every credit at once: every accepted beat
// reaches its engine once, in order, with no abort and no gap event
task automatic test_pe_copy();
  int engine[3] = '{0, 1, 0};
  longint unsigned accepted;
  longint unsigned expect_beats[2] = '{0, 0};
  set_max_cycles(120000);
  for (int e = 0; e < P; e++) begin
    pe_h[e].withhold = 0;
    pe_h[e].bulk_credits = 16;
    pe_h[e].ctl_credits = 16;
  end
  reset_dut();
  wait_link_credits();
  for (int s = 0; s < 3; s++) begin
    crn_model_allow_gaps(s, 0);
    stream_config(s, s, 64'h0010_0000 + 64'(s) * 64'h10_0000, 64 * 1024, 1500 + 100 * s, 27, 0,
                  engine[s]);
    stream_arm(s);
    acq_h[s].mark_on_trigger = 1;
  end
  reg_write(ra(RegIrqEnable), 32'h2);
  for (int s = 0; s < 3; s++) start_bulk(s, -1);
  wait_bulk_sent(0, 1200);
  u_trig.fire(1);
  for (int s = 0; s < 3; s++) wait_stream_done(s, 0, 40000);
  for (int s = 0; s < 3; s++) stop_bulk(s);
  wait_quiet();
  repeat (200) @(posedge clk);
  for (int s = 0; s < 3; s++) begin
    accepted = crn_model_query(s, QAccepted);
    expect_beats[engine[s]] += accepted;
    tb_check(pe_h[engine[s]].last_tx[s] == longint'(accepted) - 1, $sformatf(
             "pe copy of stream %0d ends at beat %0d, %0d beats accepted", s,
             pe_h[engine[s]].last_tx[s], accepted));
  end
  for (int e = 0; e < P; e++) begin
    tb_check(pe_h[e].beats == expect_beats[e], $sformatf(
             "pe %0d received %0d beats in completed packets, expected %0d", e, pe_h[e].beats,
             expect_beats[e]));
    tb_check(pe_h[e].aborts == 0 && pe_h[e].gap_events == 0 && pe_h[e].order_errors == 0,
             $sformatf("pe %0d: %0d aborts, %0d gap events, %0d beats out of order", e,
                       pe_h[e].aborts, pe_h[e].gap_events, pe_h[e].order_errors));
  end
  for (int s = 0; s < 3; s++) readback_ring(s);
  $display("pe_copy: %0d and %0d beats delivered to pe0 and pe1", pe_h[0].beats, pe_h[1].beats);
endtask

// pe0 withholds its credits for a while: its copies are abandoned with gap events while the memory
// path and the other engine run on, and module events reach both engines in order
task automatic test_pe_withhold();
  int engine[3] = '{0, 1, 0};
  longint unsigned accepted;
  set_max_cycles(150000);
  for (int e = 0; e < P; e++) begin
    pe_h[e].withhold = 0;
    pe_h[e].bulk_credits = 16;
    pe_h[e].ctl_credits = 16;
  end
  reset_dut();
  wait_link_credits();
  for (int s = 0; s < 3; s++) begin
    crn_model_allow_gaps(s, 0);
    stream_config(s, s, 64'h0020_0000 + 64'(s) * 64'h10_0000, 64 * 1024, 6000, 27, 0, engine[s]);
    stream_arm(s);
    acq_h[s].mark_on_trigger = 1;
    acq_h[s].event_left[1] = 40;
    acq_h[s].event_left[2] = 40;
  end
  for (int s = 0; s < 3; s++) start_bulk(s, -1);
  wait_bulk_sent(0, 1500);
  pe_h[0].withhold = 1;
  repeat (3000) @(posedge clk);
  pe_h[0].withhold = 0;
  u_trig.fire(1);
  for (int s = 0; s < 3; s++) wait_stream_done(s, 0, 60000);
  for (int s = 0; s < 3; s++) stop_bulk(s);
  wait_quiet();
  repeat (500) @(posedge clk);
  accepted = crn_model_query(1, QAccepted);
  tb_check(pe_h[1].beats == accepted && pe_h[1].gap_events == 0, $sformatf(
           "pe1 received %0d beats and %0d gap events, %0d beats accepted", pe_h[1].beats,
           pe_h[1].gap_events, accepted));
  tb_check(pe_h[0].gap_events != 0, "pe0 withheld its credits and got no gap event");
  for (int e = 0; e < P; e++) begin
    tb_check(pe_h[e].order_errors == 0, $sformatf("pe %0d: %0d beats out of order", e,
                                                  pe_h[e].order_errors));
    for (int s = 0; s < 3; s++) begin
      crn_ctl_msg_t seen[$];
      foreach (pe_h[e].event_msgs[k]) if (pe_h[e].event_msgs[k].src == NodeBits'(s)) seen.push_back(pe_h[e].event_msgs[k]);
      tb_check(seen.size() == acq_h[s].event_sent[1+e].size(), $sformatf(
               "pe %0d received %0d events of module %0d, %0d sent", e, seen.size(), s,
               acq_h[s].event_sent[1+e].size()));
      foreach (seen[k]) begin
        if (k < acq_h[s].event_sent[1+e].size())
          tb_check(64'(seen[k]) == acq_h[s].event_sent[1+e][k], $sformatf(
                   "pe %0d event %0d of module %0d differs", e, k, s));
      end
    end
  end
  for (int s = 0; s < 3; s++) readback_ring(s);
  $display("pe_withhold: pe0 %0d beats, %0d aborts, %0d gap events; pe1 %0d beats; %0d and %0d events",
           pe_h[0].beats, pe_h[0].aborts, pe_h[0].gap_events, pe_h[1].beats, pe_h[0].events,
           pe_h[1].events);
endtask

// processing admission and hand-over through the registers: a full engine port, a running copy
// moved to the other engine and then disabled
task automatic test_pe_reconfig();
  longint unsigned accepted;
  longint moved_at;
  set_max_cycles(150000);
  for (int e = 0; e < P; e++) begin
    pe_h[e].withhold = 0;
    pe_h[e].bulk_credits = 16;
    pe_h[e].ctl_credits = 16;
  end
  reset_dut();
  wait_link_credits();
  for (int s = 0; s < 2; s++) begin
    crn_model_allow_gaps(s, 0);
    stream_config(s, s, 64'h0030_0000 + 64'(s) * 64'h10_0000, 64 * 1024, 9000, 27, 0, 0);
  end
  // pe0 holds two circuits, so a third copy to it is refused, whatever its memory port has left
  stream_config(2, 2, 64'h0050_0000, 64 * 1024, 9000, 5, 2, 0);
  stream_config(2, 2, 64'h0050_0000, 64 * 1024, 9000, 5, 0, 1);
  for (int s = 0; s < 2; s++) begin
    stream_arm(s);
    acq_h[s].mark_on_trigger = 1;
    start_bulk(s, -1);
  end
  wait_bulk_sent(0, 1500);
  stream_config(0, 0, 64'h0030_0000, 64 * 1024, 9000, 27, 0, 1);
  wait_bulk_sent(0, 3000);
  stream_config(0, 0, 64'h0030_0000, 64 * 1024, 9000, 27);
  wait_bulk_sent(0, 4500);
  u_trig.fire(1);
  for (int s = 0; s < 2; s++) wait_stream_done(s, 0, 60000);
  for (int s = 0; s < 2; s++) stop_bulk(s);
  wait_quiet();
  repeat (500) @(posedge clk);
  accepted = crn_model_query(1, QAccepted);
  tb_check(pe_h[0].last_tx[1] == longint'(accepted) - 1 && pe_h[0].stream_beats[1] == accepted,
           $sformatf("stream 1: %0d beats on pe0, last %0d, %0d accepted", pe_h[0].stream_beats[1],
                     pe_h[0].last_tx[1], accepted));
  accepted = crn_model_query(0, QAccepted);
  moved_at = pe_h[0].last_tx[0];
  tb_check(moved_at >= 1000 && pe_h[1].last_tx[0] > moved_at &&
           pe_h[1].last_tx[0] < longint'(accepted) - 1000, $sformatf(
           "stream 0 copy: on pe0 up to beat %0d, on pe1 up to beat %0d, %0d accepted", moved_at,
           pe_h[1].last_tx[0], accepted));
  tb_check(pe_h[0].stream_beats[0] + pe_h[1].stream_beats[0] == pe_h[1].last_tx[0] + 1, $sformatf(
           "stream 0 copy: %0d beats on pe0 and %0d on pe1 do not cover beats 0 to %0d",
           pe_h[0].stream_beats[0], pe_h[1].stream_beats[0], pe_h[1].last_tx[0]));
  tb_check((pe_h[1].last_tx[0] + 1) % SegmentBeats == 0 && (moved_at + 1) % SegmentBeats == 0,
           "stream 0 copy moved or ended inside a segment");
  for (int e = 0; e < P; e++)
    tb_check(pe_h[e].aborts == 0 && pe_h[e].gap_events == 0 && pe_h[e].order_errors == 0,
             $sformatf("pe %0d: %0d aborts, %0d gap events, %0d beats out of order", e,
                       pe_h[e].aborts, pe_h[e].gap_events, pe_h[e].order_errors));
  for (int s = 0; s < 2; s++) readback_ring(s);
  $display("pe_reconfig: stream 0 copied to pe0 up to beat %0d, then to pe1 up to beat %0d of %0d",
           moved_at, pe_h[1].last_tx[0], accepted);
endtask

// regions of the requesters, 4 GiB apart in global addresses and 1 GiB apart on every port
function automatic longint unsigned region_of(int requester);
  return 64'h1_0000_0000 * longint'(requester + 1);
endfunction

function automatic void requester_traffic(int r, longint budget, bit narrow, int write_pct = 50,
                                          longint unsigned size = 64'h4_0000);
  axi_h[r].region_base = region_of(r);
  axi_h[r].region_size = size;
  axi_h[r].allow_narrow = narrow;
  axi_h[r].allow_unaligned = narrow;
  axi_h[r].allow_fixed = narrow;
  axi_h[r].allow_wrap = narrow;
  axi_h[r].max_len = narrow ? 63 : 15;
  axi_h[r].write_pct = write_pct;
  axi_h[r].rand_budget = budget;
  axi_h[r].rand_on = 1;
endfunction

function automatic void stop_requesters();
  for (int r = 0; r < 3; r++) axi_h[r].rand_budget = 0;
endfunction

// memory stall profile of the stream target, from cycle `from` for `length` cycles
function automatic void target_stalls(int m, longint unsigned from, longint unsigned length);
  mem_h[m].refresh_period = 3600;
  mem_h[m].refresh_len = 100;
  mem_h[m].refresh_offset = int'((3600 - from % 3600) % 3600);
  mem_h[m].lat_min = 40;
  mem_h[m].lat_max = 120;
  mem_h[m].reorder = 1;
  mem_h[m].aw_ready_pct = 100;
  mem_h[m].w_ready_pct = 100;
  mem_h[m].ar_ready_pct = 100;
  for (longint unsigned t = 1800; t + 450 < length; t += 9000)
  mem_h[m].add_stall(from + (t / 3600) * 3600 + 1850, 450);
endfunction

function automatic void no_stalls();
  for (int m = 0; m < M; m++) begin
    mem_h[m].refresh_period = 0;
    mem_h[m].stalls.delete();
  end
endfunction

// host events are read back in order per source and matched to what each module sent
bit drain_stop = 0;

task automatic drain_host_events();
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  crn_ctl_msg_t msg;
  while (!drain_stop) begin
    reg_read(ra(RegEventCount), count);
    if (count == 0) begin
      repeat (40) @(posedge clk);
      continue;
    end
    reg_read(ra(RegEventLo), low);
    reg_read(ra(RegEventHi), high);
    msg = {high, low};
    events_read++;
    // events ahead of it that were caught by a containment are lost
    if (msg.src < A) begin
      while (acq_h[msg.src].event_lost_ok[0].size() > 0 &&
             acq_h[msg.src].event_lost_ok[0][0] != msg)
        void'(acq_h[msg.src].event_lost_ok[0].pop_front());
    end
    if (msg.src < A && acq_h[msg.src].event_lost_ok[0].size() > 0) begin
      void'(acq_h[msg.src].event_lost_ok[0].pop_front());
    end else if (msg.src >= A || acq_h[msg.src].event_sent[0].size() == 0) begin
      tb_fail($sformatf("host event %016h from no module that sent one", msg));
    end else begin
      logic [63:0] sent = acq_h[msg.src].event_sent[0].pop_front();
      tb_check(msg == sent, $sformatf(
               "host event %016h, expected %016h from module %0d", msg, sent, msg.src));
    end
  end
endtask

task automatic start_event_drain();
  drain_stop = 0;
  fork
    drain_host_events();
  join_none
endtask

task automatic stop_event_drain();
  longint unsigned start = cycle;
  bit empty;
  do begin
    empty = 1;
    for (int p = 0; p < A; p++)
    if (acq_h[p].event_left[0] > 0 || acq_h[p].event_sent[0].size() > 0) empty = 0;
    if (!empty) repeat (50) @(posedge clk);
  end while (!empty && cycle - start < 50000);
  tb_check(empty, "host events not all delivered");
  drain_stop = 1;
  repeat (100) @(posedge clk);
endtask

function automatic void stream_start(int s, longint budget = -1);
  acq_h[s].arm_tx = acq_h[s].tx;
  acq_h[s].rate_num = 5;
  acq_h[s].rate_den = 12;
  acq_h[s].bulk_budget = budget;
  acq_h[s].bulk_on = 1;
endfunction

// error log: pop the head entry and compare cause and port
task automatic expect_errlog(int cause, int port, string what, int detail = -1,
                             longint error_cycle = -1);
  logic [31:0] count;
  logic [31:0] entry;
  logic [31:0] time_value;
  longint unsigned start = cycle;
  do begin
    reg_read(ra(RegErrlogCount), count);
    if (count == 0) repeat (20) @(posedge clk);
  end while (count == 0 && cycle - start < 40000);
  if (count == 0) begin
    tb_fail($sformatf("%s: nothing logged", what));
    return;
  end
  reg_read(ra(RegErrlogEntry), entry);
  reg_read(ra(RegErrlogTime), time_value);
  tb_check(entry[31:28] == 4'(cause) && entry[27:24] == 4'(port), $sformatf(
           "%s: logged cause %0d port %0d detail %h, expected cause %0d port %0d",
           what,
           entry[31:28],
           entry[27:24],
           entry[15:0],
           cause,
           port
           ));
  tb_check(entry[23:16] == 0, $sformatf(
           "%s: %0d errors dropped before this entry", what, entry[23:16]));
  if (detail >= 0)
    tb_check(entry[15:0] == 16'(detail), $sformatf(
             "%s: logged detail %h, expected %h", what, entry[15:0], detail));
  if (error_cycle >= 0)
    tb_check(time_value == 32'(error_cycle), $sformatf(
             "%s: logged at cycle %0d, the flit was in cycle %0d", what, time_value, error_cycle));
endtask

task automatic expect_errlog_empty(string what);
  reg_expect(ra(RegErrlogCount), 32'h0, $sformatf("ERRLOG_COUNT %s", what));
endtask

// streams 2p and 2p+1 on memory port p, rings of `size` bytes
task automatic setup_eight(longint unsigned size, int post);
  for (int s = 0; s < A; s++) begin
    crn_model_allow_gaps(s, 0);
    stream_config(s, s / 2, 64'h0100_0000 * longint'(s % 2 + 1) + 64'h10_0000 * longint'(s), size,
                  post);
  end
  for (int s = 0; s < A; s++) stream_arm(s);
endtask

task automatic wait_all_done(int mask, bit flush, longint unsigned timeout);
  logic [31:0] done;
  longint unsigned start = cycle;
  int seen = 0;
  while ((seen & mask) != mask && cycle - start < timeout) begin
    reg_read(ra(RegStreamDone), done);
    for (int s = 0; s < A; s++) begin
      int bit_index = flush ? 8 + s : s;
      if (mask[s] && !seen[s] && done[bit_index]) begin
        seen[s] = 1'b1;
        tb_check(!done[16+s], $sformatf("stream %0d completed with error", s));
        if (crn_model_completion(s, flush, 0, done[16+s], 1) != 0) tb_fail(crn_model_error());
        reg_write(ra(RegStreamDone), 32'(1) << bit_index);
      end
    end
    if ((seen & mask) != mask) repeat (30) @(posedge clk);
  end
  tb_check((seen & mask) == mask, $sformatf(
           "streams %b of %b completed within %0d cycles", seen, mask, timeout));
endtask

// module register accesses of the host, kept at its bucket cap in stream_eight_flush
int host_accesses = 0;

// stall windows seen on every memory port, counted at their first cycle
int stalls_applied = 0;
bit stall_count_stop = 0;

task automatic count_stalls();
  bit was[M];
  for (int m = 0; m < M; m++) was[m] = mem_h[m].stalled();
  while (!stall_count_stop) begin
    @(posedge clk);
    for (int m = 0; m < M; m++) begin
      bit now = mem_h[m].stalled();
      if (now && !was[m]) stalls_applied++;
      was[m] = now;
    end
  end
endtask

function automatic int flushes_done(int p);
  int count = 0;
  foreach (acq_h[p].rx_log[i]) begin
    crn_ctl_msg_t m = acq_h[p].rx_log[i].msg;
    if (m.opcode == OpFlushDone) count++;
  end
  return count;
endfunction

// With flushes, the stream target as the requirements state it: eight streams at 96 Gb/s, the
// host and both engines saturating every memory port with reads and writes, every module sending
// events to the host and both engines and flushes at its token-bucket cap, host register traffic,
// and the memory stall profile.
task automatic test_stream_eight(bit flushes = 0);
  longint unsigned run = 36000;
  longint unsigned warm = 3000;
  longint unsigned start;
  longint unsigned beats0[3];
  longint unsigned circuit0;
  longint unsigned busy0[M];
  longint unsigned stall0[M];
  longint unsigned checked;
  int flushes_total;
  longint unsigned engine_events[P];
  longint unsigned cap_from;
  void'($value$plusargs("run=%d", run));
  set_max_cycles(run + 60000);
  if (flushes) pe_live();
  reset_dut();
  wait_link_credits();
  setup_eight(32 * 1024, 900);
  for (int s = 0; s < A; s++) begin
    acq_h[s].mark_on_trigger = 1;
    acq_h[s].mark_modulo = 512;
    acq_h[s].mark_phase = 511;
    acq_h[s].backlog_limit = 64;
    acq_h[s].event_left[0] = 1 << 30;
    if (flushes) begin
      acq_h[s].flush_left = 1 << 30;
      acq_h[s].event_left[1] = 1 << 30;
      acq_h[s].event_left[2] = 1 << 30;
    end
    stream_start(s);
  end
  start = cycle;
  for (int m = 0; m < M; m++) target_stalls(m, start, run + 20000);
  for (int r = 0; r < 3; r++) begin
    if (flushes) begin
      axi_h[r].max_rd = 32;
      axi_h[r].max_wr = 32;
      axi_h[r].b_ready_pct = 100;
      axi_h[r].r_ready_pct = 100;
      axi_h[r].w_valid_pct = 100;
      requester_traffic(r, -1, 0, 50, 64'h100_0000);
      axi_h[r].sequential = 1;
    end else begin
      requester_traffic(r, -1, 0);
    end
  end
  start_event_drain();
  if (flushes) begin
    host_cap_stop = 0;
    stall_count_stop = 0;
    fork
      host_control_at_cap();
      count_stalls();
    join_none
  end
  for (int r = 0; r < 3; r++) beats0[r] = axi_h[r].rd_beats + axi_h[r].wr_beats;
  repeat (warm) @(posedge clk);
  for (int m = 0; m < M; m++) begin
    busy0[m]  = mem_h[m].circuit_beats + mem_h[m].requester_write_beats + mem_h[m].read_beats;
    stall0[m] = mem_h[m].stall_cycles;
  end
  cap_from = cycle;
  repeat (run - warm) @(posedge clk);
  if (flushes) begin
    host_cap_rate(cap_from, cycle);
    // every port moved a beat in nearly every cycle it was not stalled
    for (int m = 0; m < M; m++) begin
      longint unsigned busy = mem_h[m].circuit_beats + mem_h[m].requester_write_beats +
          mem_h[m].read_beats - busy0[m];
      longint unsigned open = (run - warm) - (mem_h[m].stall_cycles - stall0[m]);
      $display(
          "stream_eight: memory port %0d moved %0d beats in %0d unstalled cycles, %.3f per cycle (make test)",
          m, busy, open, real'(busy) / real'(open));
      tb_check(
          real'(busy) >= 0.95 * real'(open), $sformatf(
          "memory port %0d moved %0d beats in %0d unstalled cycles, not saturated", m, busy, open));
    end
  end
  u_trig.fire(1);
  wait_all_done(8'hff, 0, 20000);
  for (int r = 0; r < 3; r++)
    $display(
        "stream_eight: requester %0d moved %0d beats in %0d cycles (make test)",
        r,
        axi_h[r].rd_beats + axi_h[r].wr_beats - beats0[r],
        cycle - start
    );
  circuit0 = 0;
  for (int m = 0; m < M; m++) circuit0 += mem_h[m].circuit_beats;
  $display(
      "stream_eight: %0d circuit beats written, %0d stall cycles on port 0, largest module backlog %0d (make test)",
      circuit0, mem_h[0].stall_cycles, acq_h[0].max_backlog);
  stop_requesters();
  host_cap_stop = 1;
  while (host_cap_running) @(posedge clk);
  if (flushes) begin
    // paced classes sent per module against one token every 20 cycles
    for (int s = 0; s < A; s++) begin
      longint unsigned paced = longint'((1 << 30) - acq_h[s].flush_left);
      real rate;
      for (int c = 0; c < 3; c++) paced += longint'((1 << 30) - acq_h[s].event_left[c]);
      rate = real'(paced) * 20.0 / real'(cycle - start);
      $display(
          "stream_eight: module %0d sent %0d flushes and events in %0d cycles, %.3f of its bucket rate (make test)",
          s, paced, cycle - start, rate);
      tb_check(rate > 0.95, $sformatf(
               "module %0d sent control at %.3f of its bucket rate, not at its cap", s, rate));
    end
  end
  for (int s = 0; s < A; s++) begin
    for (int c = 0; c < 3; c++) acq_h[s].event_left[c] = 0;
    acq_h[s].flush_left = 0;
    stop_bulk(s);
  end
  stop_event_drain();
  no_stalls();
  wait_quiet();
  stall_count_stop = 1;
  checked = 0;
  flushes_total = 0;
  for (int s = 0; s < A; s++) begin
    check_stream_record(s);
    tb_check(crn_model_query(s, QTrigAddr) == longint'(rings[s].base + rings[s].size - 64),
             $sformatf("stream %0d trigger beat not on the ring's last address", s));
    tb_check(crn_model_query(s, QWritten) == crn_model_query(s, QAccepted), $sformatf(
             "stream %0d: %0d beats accepted, %0d written",
             s,
             crn_model_query(
                 s, QAccepted
             ),
             crn_model_query(
                 s, QWritten
             )
             ));
    checked += longint'(crn_model_query(s, QWritten));
    flushes_total += flushes_done(s);
  end
  readback_ring(0);
  readback_ring(7, 1);
  if (flushes) begin
    tb_check(flushes_total > 0 && stalls_applied > 0 && host_accesses > 0, $sformatf(
             "%0d flushes completed, %0d stalls applied, %0d host register accesses",
             flushes_total,
             stalls_applied,
             host_accesses
             ));
    $display(
        "stream_eight: %0d beats checked, %0d stalls applied, %0d flushes completed, %0d host module register accesses in %0d cycles (make test)",
        checked, stalls_applied, flushes_total, host_accesses, cycle - start);

    // every event sent to an engine arrived, in order per module
    pe_check_all();
    for (int e = 0; e < P; e++) begin
      longint unsigned sent = 0;
      engine_events[e] = 0;
      for (int s = 0; s < A; s++) begin
        sent += acq_h[s].event_sent[1+e].size();
        engine_events[e] += pe_h[e].events_of[s];
      end
      tb_check(engine_events[e] > 0 && engine_events[e] == sent, $sformatf(
               "pe%0d: %0d module events delivered of %0d sent", e, engine_events[e], sent));
    end
    $display(
        "stream_eight: %0d module events delivered to pe0 and %0d to pe1, %0d host events read (make test)",
        engine_events[0], engine_events[1], events_read);
  end
endtask

// stalls of 1 us and 1.3 us started at many phases of a segment, one circuit per memory port
task automatic test_stall_phase();
  int step = 4;
  int phase[M];
  int length[M];
  int round[M];
  int rounds;
  void'($value$plusargs("phase_step=%d", step));
  rounds = 2 * (64 / step) / M + 1;
  set_max_cycles(longint'(rounds) * 2200 + 40000);
  reset_dut();
  wait_link_credits();
  for (int s = 0; s < M; s++) begin
    crn_model_allow_gaps(s, 0);
    stream_config(s, s, 64'h0200_0000 + 64'h10_0000 * longint'(s), 64 * 1024, 0);
  end
  for (int s = 0; s < M; s++) begin
    stream_arm(s);
    acq_h[s].backlog_limit = 64;
    stream_start(s);
  end
  // the memory takes every request at once outside the stalls
  memory_mood(40, 120, 100, 1, 1);
  for (int m = 0; m < M; m++) round[m] = 0;
  repeat (300) @(posedge clk);
  // each port walks its own share of the phases, 450 and 585 cycles alternately
  for (int r = 0; r < rounds; r++) begin
    for (int m = 0; m < M; m++) begin
      int index = r * M + m;
      phase[m]  = (index / 2 * step) % 64;
      length[m] = index % 2 == 0 ? 450 : 585;
    end
    for (int m = 0; m < M; m++) begin
      longint unsigned limit = cycle + 400;
      while ((acq_h[m].tx - acq_h[m].arm_tx) % 64 != longint'(phase[m]) && cycle < limit)
      @(posedge clk);
      mem_h[m].add_stall(cycle + 1, length[m]);
      $display("stall_phase: port %0d stalls %0d cycles at cycle %0d, phase %0d, backlog %0d", m,
               length[m], cycle, phase[m], backlog[m]);
      peak_backlog[m] = 0;
      // the last round also follows a 1 us stall with a refresh-like one
      if (r == rounds - 1) mem_h[m].add_stall(cycle + 1 + 450 + 30, 100);
    end
    repeat (2000) @(posedge clk);
    for (int m = 0; m < M; m++)
    $display("stall_phase: port %0d peak backlog %0d", m, peak_backlog[m]);
  end
  for (int s = 0; s < M; s++) stop_bulk(s);
  while (!links_quiet()) @(posedge clk);
  repeat (20) @(posedge clk);
  for (int s = 0; s < M; s++) begin
    reg_write(stream_reg(RegStrControl, s), 32'h2);
    crn_model_barrier(s, 0, BarSrcRegister, 0);
  end
  wait_all_done(8'h0f, 0, 20000);
  wait_quiet();
  for (int s = 0; s < M; s++)
    $display(
        "stall_phase: stream %0d accepted %0d beats, largest module backlog %0d (make test)",
        s,
        crn_model_query(
            s, QAccepted
        ),
        acq_h[s].max_backlog
    );
endtask

// a stall the buffer cannot absorb drops whole segments and writes gap records
task automatic test_long_stall();
  int port = $urandom_range(M - 1);
  int length = 1400 + $urandom_range(1200);
  logic [31:0] value;
  set_max_cycles(60000);
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(0, 1);
  crn_model_allow_gaps(1, 0);
  stream_config(0, port, 64'h0300_0000, 32 * 1024, 0);
  stream_config(1, (port + 1) % M, 64'h0300_0000, 32 * 1024, 0);
  stream_arm(0);
  stream_arm(1);
  stream_start(0);
  stream_start(1);
  repeat (2000) @(posedge clk);
  mem_h[port].add_stall(cycle + 1, length);
  repeat (length + 4000) @(posedge clk);
  stop_bulk(0);
  stop_bulk(1);
  wait_quiet();
  for (int s = 0; s < 2; s++) begin
    reg_write(stream_reg(RegStrControl, s), 32'h2);
    crn_model_barrier(s, 0, BarSrcRegister, 0);
  end
  wait_all_done(8'h03, 0, 20000);
  wait_quiet();
  tb_check(crn_model_query(0, QGapCount) > 0, $sformatf("a %0d-cycle stall dropped nothing", length
           ));
  check_stream_record(0, 0);
  check_stream_record(1, 0);
  $display(
      "long_stall: %0d-cycle stall on port %0d, %0d gap records, %0d beats dropped of %0d (make test)",
      length, port, crn_model_query(0, QGapCount), crn_model_query(0, QDropCount), crn_model_query(
      0, QAccepted));
  readback_ring(0);
endtask

// a flush covering a full lap of a small ring must wait for every write of the lap
task automatic test_flush_lap();
  int port = $urandom_range(M - 1);
  set_max_cycles(60000);
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(0, 0);
  stream_config(0, port, 64'h0400_0000, 8 * 1024, 0);
  stream_arm(0);
  stream_start(0);
  repeat (500) @(posedge clk);
  for (int k = 0; k < 3; k++) begin
    mem_h[port].add_stall(cycle + 1, 520);
    repeat (460 + 20 * k) @(posedge clk);
    acq_h[0].send_barrier(1);
    repeat (2500) @(posedge clk);
  end
  // a register flush with the link quiet, after another lap of stall
  stop_bulk(0);
  repeat (200) @(posedge clk);
  acq_h[0].bulk_budget = 200;
  mem_h[port].add_stall(cycle + 1, 600);
  repeat (560) @(posedge clk);
  reg_write(ra(RegStreamDone), 32'hffff_ffff);
  reg_write(stream_reg(RegStrControl, 0), 32'h4);
  crn_model_barrier(0, 1, BarSrcRegister, 0);
  wait_stream_done(0, 1, 20000);
  stop_bulk(0);
  acq_h[0].send_barrier(0);
  wait_quiet();
  reg_expect(ra(RegStreamDone), 32'h0000_0001, "STREAM_DONE after the stop", 32'h0001_0101);
  $display("flush_lap: port %0d, %0d beats accepted", port, crn_model_query(0, QAccepted));
endtask

// a circuit whose write responses never come back times out, which contains its memory port;
// its stop is no success, and with no write acknowledged the stream reports LAST_ADDR 0
task automatic test_no_bresp();
  int port = $urandom_range(M - 1);
  logic [31:0] done;
  logic [31:0] count;
  logic [31:0] entry;
  logic [31:0] time_value;
  logic [31:0] status;
  longint unsigned last_addr;
  set_max_cycles(80000);
  reset_dut();
  wait_link_credits();
  contain_mark(11 + port);
  reg_write(ra(RegMemTimeout), 32'd3000);
  reg_write(ra(RegIrqEnable), 32'h1);
  crn_model_allow_gaps(0, 1);
  crn_model_expect_error(0, 1);
  stream_config(0, port, 64'h0500_0000, 64 * 1024, 0);
  stream_arm(0);
  mem_h[port].drop_b_id = 8'h80;
  stream_start(0, 600);
  wait_bulk_sent(0, 600);
  repeat (50) @(posedge clk);
  acq_h[0].send_barrier(0);
  wait_irq(0, 20000);
  reg_read(ra(RegErrlogCount), count);
  reg_read(ra(RegErrlogEntry), entry);
  reg_read(ra(RegErrlogTime), time_value);
  tb_check(count == 1 && entry == {4'd4, 4'(11 + port), 8'd0, 16'h80}, $sformatf(
           "circuit write response timeout: %0d entries, head %h, expected 1 entry of cause 4, port %0d, detail 80",
           count, entry, 11 + port));
  // the pending stop completes at once, with an error
  begin
    longint unsigned start = cycle;
    do begin
      reg_read(ra(RegStreamDone), done);
      if (!done[0]) repeat (20) @(posedge clk);
    end while (!done[0] && cycle - start < 5000);
  end
  tb_check(
      done[0] && done[16], $sformatf(
      "stop of stream 0 after a memory timeout: STREAM_DONE %h, expected stop and error set", done
      ));
  $display("no_bresp: port %0d, %0d write responses held, STREAM_DONE %h", port,
           mem_h[port].b_held[8'h80], done);
  expect_mem_contained(port, "circuit write response timeout", longint'(time_value), 64);
  reg_read(stream_reg(RegStrStatus, 0), status);
  reg_read64(RegStrLastAddrLo, 0, last_addr);
  tb_check(status[2:0] == 3'(StStopped) && status[3] && last_addr == 0, $sformatf(
           "stream 0 after its memory port failed: STATUS %h, LAST_ADDR %h, expected Stopped, record final, 0",
           status, last_addr));
  expect_errlog_empty("after the containment");
  mem_h[port].drop_b_id = -1;
  settle_check[0] = 0;
endtask

// control flits at every beat position of bulk packets, before the last beat included
task automatic test_preempt();
  int lengths[$] = '{1, 2, 3, 5, 16, 63, 64};
  int s = $urandom_range(A - 1);
  int port = $urandom_range(M - 1);
  longint unsigned latency;
  longint unsigned module_time;
  set_max_cycles(200000);
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(s, 0);
  stream_config(s, port, 64'h0600_0000, 64 * 1024, 0);
  stream_arm(s);
  acq_h[s].whole_packets = 1;
  acq_h[s].arm_tx = acq_h[s].tx;
  start_event_drain();
  for (int li = 0; li < lengths.size(); li++) begin
    acq_h[s].pkt_min = lengths[li];
    acq_h[s].pkt_max = lengths[li];
    start_bulk(s, -1);
    for (int k = 0; k < lengths[li]; k++) begin
      int kind = $urandom_range(2);
      acq_h[s].ctl_pos = k;
      if (kind == 0) acq_h[s].send_barrier(1);
      else if (kind == 1)
        acq_h[s].send_ctl(make_msg(OpEvent, s, NodeHost, 0, 44'(k)), ClsEventHost);
      else begin
        acq_h[s].send_ctl(make_msg(OpEvent, s, NodeHost, 0, 44'(1000 + k)), ClsEventHost);
      end
      while (acq_h[s].ctl_q.size() > 0) @(posedge clk);
    end
    // a register read whose response lands inside a packet
    acq_h[s].ctl_pos = -1;
    module_access(s, 0, li, 0, latency, module_time);
    stop_bulk(s);
    while (acq_h[s].in_pkt) @(posedge clk);
  end
  // a stop in the middle of a segment that a control flit splits
  acq_h[s].pkt_min = 40;
  acq_h[s].pkt_max = 40;
  start_bulk(s, -1);
  wait_bulk_sent(s, acq_h[s].bulk_sent + 100);
  acq_h[s].ctl_pos = 20;
  acq_h[s].send_ctl(make_msg(OpEvent, s, NodeHost, 0, 44'hfff), ClsEventHost);
  while (acq_h[s].ctl_q.size() > 0) @(posedge clk);
  acq_h[s].ctl_pos = 30;
  acq_h[s].send_barrier(0);
  while (acq_h[s].ctl_q.size() > 0) @(posedge clk);
  acq_h[s].ctl_pos = -1;
  repeat (200) @(posedge clk);
  stop_bulk(s);
  stop_event_drain();
  wait_quiet();
  check_discards(s);
  $display("preempt: stream %0d on port %0d, %0d beats accepted, %0d control flits", s, port,
           crn_model_query(s, QAccepted), acq_h[s].ctl_sent);
endtask

task automatic wait_requesters(longint unsigned timeout);
  longint unsigned start = cycle;
  bit busy;
  do begin
    @(posedge clk);
    busy = 0;
    for (int r = 0; r < 3; r++) if (!axi_h[r].idle()) busy = 1;
  end while (busy && cycle - start < timeout);
  tb_check(!busy, $sformatf("requesters still busy after %0d cycles", timeout));
endtask

function automatic void memory_mood(int lat_min, int lat_max, int ready_pct, bit reorder,
                                    bit interleave);
  for (int m = 0; m < M; m++) begin
    mem_h[m].lat_min = lat_min;
    mem_h[m].lat_max = lat_max;
    mem_h[m].aw_ready_pct = ready_pct;
    mem_h[m].w_ready_pct = ready_pct;
    mem_h[m].ar_ready_pct = ready_pct;
    mem_h[m].reorder = reorder;
    mem_h[m].interleave = interleave;
  end
endfunction

// random bursts of every type, size and alignment from all three requesters at once
task automatic test_host_rand();
  longint budget = 1500;
  longint unsigned top_pages = 64'h0080_0000;
  void'($value$plusargs("bursts=%d", budget));
  set_max_cycles(budget * 120 + 50000);
  reset_dut();
  wait_link_credits();
  reg_write(ra(RegMemTop), 32'(top_pages));
  memory_mood(10, 200, 70, 1, 1);
  for (int r = 0; r < 3; r++) begin
    axi_h[r].mem_top_pages = top_pages;
    axi_h[r].id_min = 0;
    axi_h[r].id_max = 7;
    axi_h[r].b_ready_pct = 70;
    axi_h[r].r_ready_pct = 70;
    axi_h[r].w_valid_pct = 80;
    requester_traffic(r, budget, 1);
  end
  wait_requesters(budget * 120);
  // a few bursts above MEM_TOP get DECERR
  for (int r = 0; r < 3; r++) begin
    axi_h[r].push_cmd(1, 1, top_pages * 4096 + 64'h40 * longint'(r), 3, 6, BurstIncr);
    axi_h[r].push_cmd(0, 2, top_pages * 4096 + 64'h1000 * longint'(r), 7, 6, BurstIncr);
  end
  wait_requesters(20000);
  for (int r = 0; r < 3; r++)
    $display(
        "host_rand: requester %0d finished %0d reads and %0d writes, %0d beats checked",
        r,
        axi_h[r].rd_bursts_done,
        axi_h[r].wr_bursts_done,
        axi_h[r].lines_checked
    );
endtask

// same-ID writes to one address against a reordering memory, read back
task automatic test_same_id_wr();
  int pairs = 60;
  longint unsigned addr;
  set_max_cycles(200000);
  reset_dut();
  wait_link_credits();
  memory_mood(5, 400, 90, 1, 1);
  for (int k = 0; k < pairs; k++) begin
    int r = k % 3;
    int id = $urandom_range(7);
    addr = region_of(r) + 64'h1000 * longint'($urandom_range(63)) +
        64'h40 * longint'($urandom_range(60));
    axi_h[r].push_cmd(1, id, addr, $urandom_range(3), 6, BurstIncr);
    axi_h[r].push_cmd(1, id, addr, 0, 6, BurstIncr, k % 2);
    if (k % 4 == 0) axi_h[r].push_cmd(1, id, addr + 8, 0, 3, BurstIncr);
    if (k % 5 == 0) wait_requesters(20000);
  end
  wait_requesters(50000);
  for (int r = 0; r < 3; r++)
    for (int k = 0; k < 64; k++)
      axi_h[r].push_cmd(0, k % 8, region_of(r) + 64'h400 * longint'(k), 15, 6, BurstIncr);
  wait_requesters(50000);
endtask

// one ring on one memory port read back by the host: the rate at 200 cycles of latency, and 32 bursts
// outstanding at a latency that needs more than 32
task automatic readout_pass(int port, int latency, output real rate, output int outstanding);
  longint unsigned first_beat;
  longint unsigned beats;
  memory_mood(latency, latency, 100, 1, 0);
  axi_h[0].r_ready_pct = 100;
  axi_h[0].max_rd = 64;
  mem_h[port].max_reads_outstanding = 0;
  beats = axi_h[0].rd_beats;
  fork
    readback_ring(0);
    begin
      while (axi_h[0].rd_beats == beats) @(posedge clk);
      first_beat = cycle;
    end
  join
  rate = real'(axi_h[0].rd_beats - beats - 1) / real'(cycle - first_beat);
  outstanding = mem_h[port].max_reads_outstanding;
  $display(
      "readout: port %0d at %0d cycles of latency, %0d beats, %.3f beats per cycle after the first, %0d bursts outstanding at most (make test)",
      port, latency, axi_h[0].rd_beats - beats, rate, outstanding);
endtask

task automatic test_readout();
  int  port = $urandom_range(M - 1);
  real rate;
  int  outstanding;
  set_max_cycles(150000);
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(0, 0);
  stream_config(0, port, 64'h0700_0000, 128 * 1024, 0);
  stream_arm(0);
  stream_start(0, 2048);
  wait_bulk_sent(0, 2048);
  stop_bulk(0);
  wait_quiet();
  acq_h[0].send_barrier(0);
  wait_quiet();
  readout_pass(port, 200, rate, outstanding);
  tb_check(rate >= 0.95, $sformatf(
           "readout at 200 cycles of latency ran at %.3f beats per cycle", rate));
  readout_pass(port, 700, rate, outstanding);
  tb_check(
      outstanding == 32, $sformatf(
      "readout at 700 cycles of latency reached %0d bursts outstanding, expected 32", outstanding));
endtask

// two requesters at 32 bursts each, then a third gets a tag within three frees
task automatic test_tags();
  longint unsigned asked;
  longint unsigned frees_before;
  longint unsigned frees = 0;
  int held[4] = '{0, 0, 0, 0};
  bit got = 0;
  set_max_cycles(150000);
  reset_dut();
  wait_link_credits();
  // host and pe0 read from memory port 0 only, so tags free one at a time
  // a port's scheduler spends 16 cycles on each read, so 64 reads take over 1,000 cycles to issue
  memory_mood(1600, 1700, 100, 0, 0);
  for (int r = 0; r < 2; r++) begin
    axi_h[r].max_rd = 64;
    axi_h[r].r_ready_pct = 100;
    for (int k = 0; k < 48; k++)
    axi_h[r].push_cmd(0, k % 4, region_of(r) + 64'h4000 * longint'(k), 15, 6, BurstIncr);
  end
  repeat (1400) @(posedge clk);
  for (int o = 0; o < 4; o++) held[o] = reads_by_owner[o];
  tb_check(held[1] == 32 && held[2] == 32, $sformatf(
           "host and pe0 hold %0d and %0d memory reads, expected 32 each", held[1], held[2]));
  mem_h[1].log_ar = 1;
  mem_h[1].ar_log_addr.delete();
  frees_before = mem_h[0].r_bursts_done;
  axi_h[2].push_cmd(0, 0, region_of(2) + 64'h1000, 15, 6, BurstIncr);
  while (axi_h[2].rd_out.size() == 0) @(posedge clk);
  asked = cycle;
  while (!got && cycle - asked < 8000) begin
    @(posedge clk);
    frees = mem_h[0].r_bursts_done - frees_before;
    got   = mem_h[1].ar_log_addr.size() > 0;
  end
  tb_check(got, "pe1 read never reached memory");
  tb_check(frees <= 3, $sformatf("pe1 got its tag after %0d frees, the target is three", frees));
  tb_check(frees <= 1, $sformatf(
           "pe1 got its tag after %0d frees, the specification gives it the first", frees));
  $display(
      "tags: host and pe0 held %0d and %0d reads, pe1 waited %0d frees (%0d cycles) (make test)",
      held[1], held[2], frees, cycle - asked);
  wait_requesters(80000);
endtask

// module register access latency, alone and under full bulk and event load
task automatic modreg_round(string label, int rounds, ref longint unsigned worst);
  longint unsigned latency;
  longint unsigned module_time;
  for (int k = 0; k < rounds; k++) begin
    int p = $urandom_range(A - 1);
    int index = $urandom_range(1023);
    bit write = $urandom_range(1);
    acq_h[p].mod_time = $urandom_range(40, 1);
    module_access(p, write, index, $urandom, latency, module_time);
    tb_check(latency - module_time <= 24, $sformatf(
             "%s: module %0d register %0d took %0d cycles with %0d of module time, more than 24 in the switch",
             label,
             p,
             index,
             latency,
             module_time
             ));
    if (latency - module_time > worst) worst = latency - module_time;
  end
endtask

task automatic test_modreg();
  longint unsigned worst_idle = 0;
  longint unsigned worst_load = 0;
  longint unsigned worst_queued = 0;
  set_max_cycles(120000);
  reset_dut();
  wait_link_credits();
  for (int p = 0; p < A; p++) begin
    longint unsigned latency;
    longint unsigned module_time;
    module_access(p, 1, p, 32'hc0de_0000 | p, latency, module_time);
    module_access(p, 0, p, 0, latency, module_time);
  end
  modreg_round("idle", 40, worst_idle);
  // full bulk load, every module sending events at its cap, pe0 withholding credits
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) begin
    acq_h[s].event_left[0] = 1 << 30;
    acq_h[s].event_left[1] = 1 << 30;
    stream_start(s);
  end
  pe_h[0].withhold = 1;
  start_event_drain();
  repeat (500) @(posedge clk);
  modreg_round("loaded", 120, worst_load);
  modreg_queued_round("queued", 60, worst_queued);
  for (int s = 0; s < A; s++) begin
    acq_h[s].event_left[0] = 0;
    acq_h[s].event_left[1] = 0;
    stop_bulk(s);
  end
  stop_event_drain();
  host_events_drained = 1;
  $display(
      "modreg: switch share of a module register access %0d cycles idle, %0d cycles under load, %0d cycles under load with accesses queued behind it, target 24 (make test)",
      worst_idle, worst_load, worst_queued);
  for (int s = 0; s < A; s++) acq_h[s].send_barrier(0);
endtask

// module register accesses while the host event store is full and every module's host events back up
task automatic test_modreg_events_full();
  int depth = int'(Cfg.event_fifo_depth);
  int per_module = depth + 4 * int'(Cfg.event_credits) + 8;
  longint unsigned read_before;
  logic [31:0] count;
  longint unsigned start;
  longint unsigned worst = 0;
  bit backed_up;
  set_max_cycles(150000);
  reset_dut();
  wait_link_credits();
  host_events_drained = 0;
  for (int p = 0; p < A; p++) acq_h[p].event_left[0] = per_module;

  // fill the store and wait until every module is out of host event credits
  start = cycle;
  do begin
    repeat (50) @(posedge clk);
    reg_read(ra(RegEventCount), count);
    backed_up = 1;
    for (int p = 0; p < A; p++)
    if (acq_h[p].event_cr[0] != 0 || acq_h[p].event_left[0] == 0) backed_up = 0;
  end while (!(backed_up && count == 32'(depth)) && cycle - start < 20000);
  tb_check(count == 32'(depth), $sformatf(
           "EVENT_COUNT reads %0d with every module sending host events, expected the depth %0d",
           count,
           depth
           ));
  tb_check(backed_up, "host events of some module did not back up behind a full store");

  // every module's registers, reads and writes, with the store full
  for (int round = 0; round < 6; round++)
    for (int p = 0; p < A; p++) begin
      longint unsigned latency;
      longint unsigned module_time;
      int index = $urandom_range(1023);
      bit write = round % 2 == 0;
      acq_h[p].mod_time = $urandom_range(40, 1);
      tb_check(acq_h[p].event_cr[0] == 0 && acq_h[p].event_left[0] > 0, $sformatf(
               "module %0d host events no longer backed up before its register access", p));
      module_access(p, write, index, $urandom, latency, module_time);
      tb_check(latency - module_time <= 24, $sformatf(
               "full event store: module %0d register %0d took %0d cycles with %0d of module time, more than 24 in the switch",
               p,
               index,
               latency,
               module_time
               ));
      if (latency - module_time > worst) worst = latency - module_time;
    end
  reg_expect(ra(RegEventCount), 32'(depth), "EVENT_COUNT after the register accesses");
  expect_errlog_empty("after the register accesses with the event store full");

  // drain: every event once, in order per module
  read_before = events_read;
  start_event_drain();
  stop_event_drain();
  host_events_drained = 1;
  tb_check(events_read - read_before == longint'(A * per_module), $sformatf(
           "%0d host events read back, %0d sent", events_read - read_before, A * per_module));
  reg_expect(ra(RegEventCount), 32'h0, "EVENT_COUNT after the drain");
  $display(
      "modreg_events_full: switch share of a module register access %0d cycles with the event store full (%0d events), target 24 (make test)",
      worst, depth);
endtask

// triggers back to back and under load: exactly 8 cycles, same cycle at every port
task automatic test_trigger();
  int total;
  set_max_cycles(80000);
  reset_dut();
  wait_link_credits();
  u_trig.fire(20, 0);
  repeat (60) @(posedge clk);
  check_trigger_delivery(0, 20);
  setup_eight(64 * 1024, 300);
  for (int s = 0; s < A; s++) begin
    acq_h[s].event_left[0] = 1 << 30;
    stream_start(s);
  end
  start_event_drain();
  repeat (300) @(posedge clk);
  // stream s marks a beat with trigger 20 + s
  for (int k = 0; k < A; k++) begin
    int seen = acq_h[k].trig_count;
    acq_h[k].mark_on_trigger = 1;
    u_trig.fire(1, 0);
    while (acq_h[k].trig_count == seen) @(posedge clk);
    acq_h[k].mark_on_trigger = 0;
    repeat ($urandom_range(30)) @(posedge clk);
  end
  u_trig.fire(10, 3);
  repeat (200) @(posedge clk);
  total = u_trig.count;
  check_trigger_delivery(0, total);
  wait_all_done(8'hff, 0, 20000);
  for (int s = 0; s < A; s++) begin
    acq_h[s].event_left[0] = 0;
    stop_bulk(s);
  end
  stop_event_drain();
  wait_quiet();
  for (int s = 0; s < A; s++) check_stream_record(s);
  $display("trigger: %0d triggers delivered to %0d ports, 8 cycles each (make test)", total, A);
endtask

// containment of a port: its reset is asserted and released, and an acquisition module gets
// OpPortUp and its link credits again
int contain_base[15];
int contain_up_base[A];

function automatic int reset_bit(int port);
  return (port < 10) ? port : port - 1;
endfunction

// the host has no reset output, so clears are counted on the switch's port_clear wire
int host_clears = 0;
int clear_starts[15];
logic [14:0] clear_q = '0;
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (clear_starts[p]) clear_starts[p] = 0;
    host_clears = 0;
  end else begin
    for (int p = 0; p < 15; p++) if (dut.port_clear[p] && !clear_q[p]) clear_starts[p]++;
    if (dut.port_clear[10] && !clear_q[10]) host_clears++;
  end
  clear_q <= rst_n ? dut.port_clear : '0;
end

function automatic int resets_of(int port);
  return (port == 10) ? host_clears : port_resets[reset_bit(port)];
endfunction

function automatic void contain_mark(int port);
  contain_base[port] = resets_of(port);
  if (port < A) contain_up_base[port] = acq_h[port].port_ups;
endfunction

task automatic wait_contained(int port, string what, longint unsigned timeout = 5000);
  longint unsigned start = cycle;
  bit done;
  do begin
    @(posedge clk);
    done = resets_of(port) > contain_base[port] &&
        ((port == 10) ? !dut.port_clear[10] : port_rst_n[reset_bit(port)]);
    if (port < A)
      done &= acq_h[port].port_ups > contain_up_base[port] && acq_h[port].bulk_cr == 8 &&
          acq_h[port].barrier_cr == 2 && acq_h[port].event_cr[0] == 4 &&
          acq_h[port].event_cr[1] == 4 && acq_h[port].event_cr[2] == 4;
  end while (!done && cycle - start < timeout);
  tb_check(done, $sformatf("%s: port %0d not reset and brought up within %0d cycles", what, port,
                           timeout));
  tb_check(resets_of(port) == contain_base[port] + 1, $sformatf(
           "%s: port %0d reset %0d times, expected once", what, port,
           resets_of(port) - contain_base[port]));
  contain_mark(port);
endtask

// credit overflow and malformed flits on one port are logged with cause and port, and contain it
longint raw_at = 0;

task automatic raw_flit(int p, bit ctl, crn_ctl_class_e cls, bit first, bit last, bit mark,
                        logic [63:0] msg, bit use_credit = 1);
  crn_acq_side_t side = '0;
  logic [511:0] data = '0;
  side.ctl   = ctl;
  side.cls   = cls;
  side.first = first;
  side.last  = last;
  side.mark  = mark;
  data[63:0] = msg;
  if (!ctl) crn_model_beat_data(p, 64'hdead_0000 + longint'(cycle), data);
  contain_mark(p);
  acq_h[p].send_raw(side, data, use_credit);
  while (acq_h[p].raw_q.size() > 0) @(posedge clk);
  raw_at = longint'(acq_h[p].last_raw_cycle + 1 - reset_edge_cycle);
  repeat (4) @(posedge clk);
endtask

task automatic test_errors();
  int p = $urandom_range(A - 1);
  int q = (p + 1) % A;
  longint unsigned latency;
  longint unsigned module_time;
  logic [63:0] event_msg;
  set_max_cycles(160000);
  reset_dut();
  wait_link_credits();
  reg_write(ra(RegIrqEnable), 32'h1);
  // a healthy stream on another port keeps running through all of it
  crn_model_allow_gaps(q, 0);
  stream_config(q, q / 2, 64'h0800_0000, 64 * 1024, 0);
  stream_arm(q);
  stream_start(q);
  expect_errlog_empty("before any fault");

  // response with no request outstanding; every fault below contains the port
  raw_flit(p, 1, ClsResp, 1, 1, 0, make_msg(OpRegReadResp, p, NodeHost, 3, '0), 0);
  wait_irq(0, 2000);
  expect_errlog(1, p, "response without request", 5, raw_at);
  wait_contained(p, "response without request");
  reg_write(ra(RegIrqStatus), 32'h1);

  // host events pile up unread until the module has no credit left, then one more
  for (int k = 0; k < 40 && acq_h[p].event_cr[0] > 0; k++) begin
    acq_h[p].event_left[0] = 1;
    repeat (30) @(posedge clk);
  end
  repeat (200) @(posedge clk);
  if (acq_h[p].event_cr[0] == 0) begin
    event_msg = make_msg(OpEvent, p, NodeHost, 0, 44'hbad);
    raw_flit(p, 1, ClsEventHost, 1, 1, 0, event_msg, 0);
    // no credit comes back for it before the containment resets the module
    while (port_resets[p] == contain_base[p] && cycle - longint'(acq_h[p].last_raw_cycle) < 2000) begin
      tb_check(acq_h[p].event_cr[0] == 0, "a credit came back for an event sent without one");
      @(posedge clk);
    end
    expect_errlog(1, p, "event credit overflow", 2, raw_at);
    wait_contained(p, "event credit overflow");
  end else begin
    tb_fail($sformatf(
            "acq %0d still holds %0d host event credits with the event queue unread",
            p,
            acq_h[p].event_cr[0]
            ));
  end
  start_event_drain();
  stop_event_drain();

  // malformed flits, each dropped, logged with its rule and followed by containment
  raw_flit(p, 1, crn_ctl_class_e'(5), 1, 1, 0, make_msg(OpEvent, p, NodeHost, 0, '0), 0);
  expect_errlog(2, p, "control flit of class 5", 2, raw_at);
  wait_contained(p, "control flit of class 5");
  raw_flit(p, 1, ClsEventHost, 0, 1, 0, make_msg(OpEvent, p, NodeHost, 0, '0));
  expect_errlog(2, p, "control flit without first", 3, raw_at);
  wait_contained(p, "control flit without first");
  raw_flit(p, 1, ClsEventHost, 1, 0, 0, make_msg(OpEvent, p, NodeHost, 0, '0));
  expect_errlog(2, p, "control flit without last", 4, raw_at);
  wait_contained(p, "control flit without last");
  raw_flit(p, 1, ClsBarrier, 1, 1, 1, make_msg(OpFlush, p, NodeOrder, 0, '0));
  expect_errlog(2, p, "control flit with a mark", 5, raw_at);
  wait_contained(p, "control flit with a mark");
  raw_flit(p, 0, ClsBarrier, 1, 1, 0, '0);
  expect_errlog(2, p, "bulk beat with a class", 1, raw_at);
  wait_contained(p, "bulk beat with a class");
  raw_flit(p, 0, ClsResp, 1, 0, 0, '0);
  raw_flit(p, 0, ClsResp, 1, 1, 0, '0);
  expect_errlog(2, p, "bulk beat with first inside a packet", 6, raw_at);
  wait_contained(p, "bulk beat with first inside a packet");
  raw_flit(p, 0, ClsResp, 0, 1, 0, '0);
  expect_errlog(2, p, "bulk beat without first outside a packet", 7, raw_at);
  wait_contained(p, "bulk beat without first outside a packet");
  raw_flit(p, 1, ClsBarrier, 1, 1, 0, make_msg(OpEvent, p, NodeOrder, 0, '0));
  expect_errlog(2, p, "event opcode on the barrier class", 9, raw_at);
  wait_contained(p, "event opcode on the barrier class");
  raw_flit(p, 1, ClsEventHost, 1, 1, 0, make_msg(OpFlush, p, NodeHost, 0, '0));
  expect_errlog(2, p, "flush opcode on an event class", 9, raw_at);
  wait_contained(p, "flush opcode on an event class");
  // a response with a wrong opcode to a real request: malformed, dropped, and the access ends
  // with SLVERR at the fence, so no module timeout follows
  reg_write(ra(RegModTimeout), 32'd300);
  acq_h[p].mod_resp_opcode = OpEvent;
  contain_mark(p);
  module_access(p, 0, 33, 0, latency, module_time, RespSlverr);
  acq_h[p].mod_resp_opcode = 0;
  tb_check(latency < 300, $sformatf(
           "access with a malformed response ended after %0d cycles, not at the fence", latency));
  expect_errlog(2, p, "event opcode on the response class", 9);
  wait_contained(p, "event opcode on the response class");
  tb_check(irq[0], "irq_o[0] low with errors logged");
  repeat (400) @(posedge clk);
  expect_errlog_empty("after the malformed flits were read");

  // an engine returning a seventeenth bulk credit, and host bursts that break AXI4 rules; the
  // engine advertises the right count again after its reset
  // the engine model's own limit check is off while it is set above 16 credits
  contain_mark(9);
  pe_h[1].bulk_credits = 17;
  pe_h[1].ctl_credits = 0;
  pe_h[1].bulk_left = 17;
  pe_h[1].withhold = 0;
  repeat (40) @(posedge clk);
  expect_errlog(1, 9, "seventeenth bulk credit from pe1", 0);
  fork
    begin
      while (port_rst_n[9]) @(posedge clk);
      pe_h[1].bulk_credits = 16;
    end
    wait_contained(9, "seventeenth bulk credit from pe1");
  join
  contain_mark(10);
  axi_h[0].push_cmd(1, 5, region_of(0) + 64'hfc0, 1, 6, BurstIncr, 1, RespSlverr);
  wait_requesters(5000);
  expect_errlog(8, 10, "host write crossing 4 KiB", 1);
  wait_contained(10, "host write crossing 4 KiB");
  axi_h[0].push_cmd(0, 6, region_of(0) + 64'h100, 2, 6, BurstWrap, 1, RespSlverr);
  wait_requesters(5000);
  expect_errlog(8, 10, "host WRAP read of 3 beats", 2 << 8 | 2);
  wait_contained(10, "host WRAP read of 3 beats");
  expect_errlog_empty("after the engine and host faults");

  // the port that was contained answers and carries a stream again once committed and armed
  module_access(p, 1, 9, 32'h1234_5678, latency, module_time);
  module_access(p, 0, 9, 0, latency, module_time);
  crn_model_allow_gaps(p, 0);
  stream_config(p, p / 2, 64'h0900_0000, 64 * 1024, 0);
  stream_arm(p);
  stream_start(p, 700);
  wait_bulk_sent(p, 700);
  repeat (2000) @(posedge clk);
  acq_h[p].send_barrier(0);
  stop_bulk(q);
  acq_h[q].send_barrier(0);
  wait_quiet();

  // last: the 65th beat is dropped, and the clear closes the open packet, so a first beat
  // after the containment is taken
  for (int k = 0; k < 65; k++) raw_flit(p, 0, ClsResp, k == 0, k == 64, 0, '0);
  expect_errlog(2, p, "packet of 65 beats", 8, raw_at);
  wait_contained(p, "packet of 65 beats");
  raw_flit(p, 0, ClsResp, 1, 1, 0, '0);
  repeat (200) @(posedge clk);
  expect_errlog_empty("after every fault was read");
  $display("errors: faults on acquisition port %0d, each contained, stream %0d ran throughout", p,
           q);
endtask

// a module that never answers gets SLVERR after MOD_TIMEOUT and is contained; its late answer
// is lost with its reset
task automatic test_mod_timeout();
  int p = $urandom_range(A - 1);
  longint unsigned latency;
  longint unsigned module_time;
  set_max_cycles(60000);
  reset_dut();
  wait_link_credits();
  reg_write(ra(RegModTimeout), 32'd300);
  acq_h[p].mod_resp_drop = 1;
  contain_mark(p);
  module_access(p, 0, 17, 0, latency, module_time, RespSlverr);
  tb_check(latency >= 300 && latency <= 300 + 40, $sformatf(
           "SLVERR after %0d cycles with MOD_TIMEOUT 300", latency));
  expect_errlog(3, p, "module timeout", 17);
  wait_contained(p, "module timeout");
  acq_h[p].mod_resp_drop  = 0;
  acq_h[p].mod_resp_extra = 500;
  module_access(p, 1, 18, 32'h55, latency, module_time, RespSlverr);
  expect_errlog(3, p, "module timeout of a late answer", 18);
  wait_contained(p, "module timeout of a late answer");
  repeat (600) @(posedge clk);
  expect_errlog_empty("after the late answer");
  acq_h[p].mod_resp_extra = 0;
  module_access(p, 0, 18, 0, latency, module_time);
  acq_h[p].mod_resp_error = 1;
  module_access(p, 0, 18, 0, latency, module_time, RespSlverr);
  acq_h[p].mod_resp_error = 0;
  module_access(p, 0, 19, 0, latency, module_time);
  expect_errlog_empty("after the accesses that followed the containment");
  $display("mod_timeout: module %0d, SLVERR after MOD_TIMEOUT, contained twice", p);
endtask

// global reset in mid-traffic, then accesses in the first cycle after it
task automatic test_reset_mid();
  logic [31:0] data;
  logic [1:0] resp;
  longint unsigned released;
  set_max_cycles(120000);
  reset_dut();
  wait_link_credits();
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) begin
    acq_h[s].event_left[0] = 1 << 30;
    stream_start(s);
  end
  for (int r = 0; r < 3; r++) requester_traffic(r, -1, 1);
  repeat (3000 + $urandom_range(500)) @(posedge clk);
  // whatever was in flight is lost to the reset: outstanding writes leave their lines unknown
  for (int r = 0; r < 3; r++) begin
    axi_h[r].rand_budget = 0;
    foreach (axi_h[r].wr_out[i])
    for (longint unsigned a = axi_h[r].wr_out[i].lo / 64 * 64; a < axi_h[r].wr_out[i].hi; a += 64)
    crn_ref_stale(crn_ref_port(a), crn_ref_local(a));
    axi_h[r].aw_pend.delete();
    axi_h[r].ar_pend.delete();
  end
  for (int s = 0; s < A; s++) begin
    acq_h[s].bulk_on = 0;
    acq_h[s].event_left[0] = 0;
    acq_h[s].event_sent[0].delete();
    for (longint unsigned a = 0; a < rings[s].size; a += 64)
    crn_ref_stale(rings[s].port, rings[s].base + a);
    rings[s].used = 0;
  end
  rst_n = 1'b0;
  for (int o = 0; o < 4; o++) reads_by_owner[o] = 0;
  crn_model_reset();
  repeat (5) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  released = cycle;
  fork
    begin
      @(posedge clk);
      u_lite.read(ra(RegId), data, resp);
      tb_check(resp == RespOkay && data == 32'h4352_4e53, $sformatf(
               "first register read after reset: %h resp %0d", data, resp));
    end
    begin
      @(posedge clk);
      axi_h[0].push_cmd(0, 0, region_of(0), 15, 6, BurstIncr);
    end
    begin
      @(posedge clk);
      acq_h[0].bulk_budget = 1;
      acq_h[0].bulk_on = 1;
    end
  join
  wait_link_credits();
  check_reset_values();
  wait_requesters(20000);
  // everything works again
  crn_model_allow_gaps(1, 0);
  stream_config(1, 0, 64'h0a00_0000, 64 * 1024, 100);
  stream_arm(1);
  acq_h[1].mark_on_trigger = 1;
  stream_start(1);
  repeat (500) @(posedge clk);
  u_trig.fire(1);
  wait_all_done(8'h02, 0, 20000);
  stop_bulk(1);
  for (int r = 0; r < 3; r++) requester_traffic(r, 200, 1);
  wait_requesters(40000);
  wait_quiet();
  check_stream_record(1);
  readback_ring(1);
  $display("reset_mid: reset released at cycle %0d, register read in %0d cycles", released,
           u_lite.last_latency);
endtask

// leftover bandwidth of a window: port cycles outside memory stalls less the circuit beats
function automatic longint unsigned dwrr_stall_cycles();
  longint unsigned total = 0;
  for (int m = 0; m < M; m++) total += mem_h[m].stall_cycles;
  return total;
endfunction

function automatic longint unsigned dwrr_circuit_beats();
  longint unsigned total = 0;
  for (int m = 0; m < M; m++) total += mem_h[m].circuit_beats;
  return total;
endfunction

// weights programmed in WEIGHTS, as the share checks expect them
int dwrr_weight[3] = '{4, 2, 1};

// Shares of the leftover memory bandwidth at the weights over 10,000-cycle windows. The expected
// beats of a requester are its weight over the sum of weights times the leftover, which is
// counted at the memory models.
task automatic dwrr_windows(string label, int windows, output longint unsigned beats[3],
                            output longint unsigned leftover_sum);
  longint unsigned start[3];
  longint unsigned held[3];
  longint unsigned got[3];
  longint unsigned stalled;
  longint unsigned port_cycles;
  longint unsigned circuits;
  longint unsigned leftover;
  longint unsigned total;
  int weight_sum = 0;
  for (int r = 0; r < 3; r++) begin
    beats[r] = 0;
    weight_sum += dwrr_weight[r];
  end
  leftover_sum = 0;
  for (int w = 0; w < windows; w++) begin
    for (int r = 0; r < 3; r++) begin
      start[r]   = beats_by_owner[r+1];
      held[r] = axi_h[r].held_back;
    end
    stalled = dwrr_stall_cycles();
    circuits = dwrr_circuit_beats();
    repeat (10000) @(posedge clk);
    port_cycles = longint'(M) * 10000 - (dwrr_stall_cycles() - stalled);
    circuits = dwrr_circuit_beats() - circuits;
    leftover = port_cycles - circuits;
    leftover_sum += leftover;
    total = 0;
    for (int r = 0; r < 3; r++) begin
      got[r] = beats_by_owner[r+1] - start[r];
      total += got[r];
      beats[r] += got[r];
      held[r] = axi_h[r].held_back - held[r];
    end
    $display(
        "dwrr %s window %0d: leftover %0d beats (%0d port cycles, %0d circuit beats), requesters moved %0d (make test)",
        label, w, leftover, port_cycles, circuits, total);
    // Reads and writes granted before a memory stall can complete together after it, so the
    // count can fall short of what was moved, and the leftover was then at least that.
    if (total > leftover) leftover = total;
    for (int r = 0; r < 3; r++) begin
      real expected = real'(dwrr_weight[r]) / real'(weight_sum) * real'(leftover);
      real error = 100.0 * (real'(got[r]) - expected) / expected;
      $display(
          "dwrr %s window %0d: requester %0d %0d beats, expected %.0f, error %.2f%%, %0d cycles with a burst held back (make test)",
          label, w, r, got[r], expected, error, held[r]);
      tb_check(error > -5.0 && error < 5.0, $sformatf(
               "dwrr %s window %0d: requester %0d moved %0d beats, %.2f%% from its %.0f",
               label,
               w,
               r,
               got[r],
               error,
               expected
               ));
      tb_check(held[r] > 9000, $sformatf(
               "dwrr %s window %0d: requester %0d did not saturate, %0d cycles held back",
               label,
               w,
               r,
               held[r]
               ));
    end
  end
endtask

// One port holds back what it takes from the switch. Each other requester's beats per beat of
// leftover bandwidth must stay within 2% of the plain windows, or, where the held port's own
// share falls free, must not fall by 2% and the host's part of the host and pe0 traffic must stay
// within 2%.
task automatic dwrr_isolation(string label, int windows, int held_requester, bit freed,
                              longint unsigned base_beats[3], longint unsigned base_leftover);
  longint unsigned start[3];
  longint unsigned moved[3];
  longint unsigned stalled = dwrr_stall_cycles();
  longint unsigned circuits = dwrr_circuit_beats();
  longint unsigned leftover;
  for (int r = 0; r < 3; r++) start[r] = beats_by_owner[r+1];
  repeat (10000 * windows) @(posedge clk);
  leftover = longint'(M) * 10000 * windows - (dwrr_stall_cycles() - stalled) -
      (dwrr_circuit_beats() - circuits);
  for (int r = 0; r < 3; r++) begin
    real change;
    moved[r] = beats_by_owner[r+1] - start[r];
    change = 100.0 * ((real'(moved[r]) / real'(leftover)) /
                      (real'(base_beats[r]) / real'(base_leftover)) - 1.0);
    $display(
        "dwrr %s: requester %0d moved %0d beats of %0d leftover, %0d of %0d without, change %.2f%% (make test)",
        label, r, moved[r], leftover, base_beats[r], base_leftover, change);
    if (r == held_requester) continue;
    if (freed)
      tb_check(change > -2.0, $sformatf("dwrr %s: requester %0d lost %.2f%%", label, r, -change));
    else
      tb_check(change > -2.0 && change < 2.0, $sformatf(
               "dwrr %s: requester %0d changed by %.2f%%", label, r, change));
  end
  if (freed) begin
    real ratio_before = real'(base_beats[0]) / real'(base_beats[0] + base_beats[1]);
    real ratio_after = real'(moved[0]) / real'(moved[0] + moved[1]);
    real change = 100.0 * (ratio_after - ratio_before) / ratio_before;
    $display(
        "dwrr %s: host part of host and pe0 %.4f, %.4f without, change %.2f%% (make test)",
        label, ratio_after, ratio_before, change);
    tb_check(change > -2.0 && change < 2.0, $sformatf(
             "dwrr %s: host part of host and pe0 moved from %.4f to %.4f",
             label,
             ratio_before,
             ratio_after
             ));
  end
endtask

// circuits take 27 slots each on every port, the requesters share what is left, and streams 0
// and 7 are copied to pe0, streams 2 and 5 to pe1
task automatic dwrr_start();
  int copies[A] = '{0, -1, 1, -1, -1, 1, -1, 0};
  pe_live();
  pe_setup(copies);
  for (int s = 0; s < A; s++) stream_start(s);
  memory_mood(40, 120, 100, 1, 1);
  for (int r = 0; r < 3; r++) begin
    axi_h[r].max_rd = 32;
    axi_h[r].max_wr = 32;
    axi_h[r].b_ready_pct = 100;
    axi_h[r].r_ready_pct = 100;
    axi_h[r].w_valid_pct = 100;
    requester_traffic(r, -1, 0, 50, 64'h100_0000);
    axi_h[r].sequential = 1;
    axi_h[r].saturate = 1;
    if ($test$plusargs("full_bursts")) axi_h[r].fixed_len = 15;
  end
  repeat (3000) @(posedge clk);
endtask

task automatic dwrr_stop();
  stop_requesters();
  for (int s = 0; s < A; s++) stop_bulk(s);
  wait_requesters(40000);
  for (int s = 0; s < A; s++) acq_h[s].send_barrier(0);
endtask

task automatic test_dwrr();
  int windows = 3;
  longint unsigned base_beats[3];
  longint unsigned base_leftover;
  longint unsigned stall_beats[3];
  longint unsigned stall_leftover;
  pe_sample_t b0;
  pe_sample_t b1;
  pe_sample_t w0;
  pe_sample_t w1;
  void'($value$plusargs("windows=%d", windows));
  set_max_cycles(longint'(windows) * 9 * 10000 + 6 * 6000 + 60000);
  reset_dut();
  wait_link_credits();
  dwrr_start();
  b0 = pe_sample();
  dwrr_windows("plain", windows, base_beats, base_leftover);
  b1 = pe_sample();
  for (int m = 0; m < M; m++) begin
    mem_h[m].refresh_period = 3600;
    mem_h[m].refresh_len = 100;
  end
  dwrr_windows("refresh", windows, stall_beats, stall_leftover);
  for (int m = 0; m < M; m++) mem_h[m].refresh_period = 0;

  // pe1 stops taking read data, write responses, then both
  for (int phase = 0; phase < 3; phase++) begin
    string label = phase == 0 ? "pe1 withholding R" : phase == 1 ? "pe1 withholding B" :
        "pe1 withholding R and B";
    axi_h[2].r_ready_pct = phase == 1 ? 100 : 0;
    axi_h[2].b_ready_pct = phase == 0 ? 100 : 0;
    repeat (3000) @(posedge clk);
    dwrr_isolation(label, windows, 2, phase == 2, base_beats, base_leftover);
    axi_h[2].r_ready_pct = 100;
    axi_h[2].b_ready_pct = 100;
    repeat (3000) @(posedge clk);
  end

  // acquisition module 0 holds its control credits back
  acq_h[0].ctl_credit_hold = 1;
  repeat (3000) @(posedge clk);
  dwrr_isolation("acquisition 0 withholding control credits", windows, -1, 0, base_beats,
                 base_leftover);
  acq_h[0].ctl_credit_hold = 0;
  repeat (3000) @(posedge clk);

  // pe1 holds back the flit credits of both lanes, then of the bulk lane only, while streams 2
  // and 5 are copied to it
  for (int phase = 0; phase < 2; phase++) begin
    string label = phase == 0 ? "pe1 withholding flit credits" :
        "pe1 withholding bulk flit credits";
    longint unsigned taken;
    pe_h[1].withhold = phase == 0;
    pe_h[1].withhold_bulk = phase == 1;
    repeat (3000) @(posedge clk);
    w0 = pe_sample();
    dwrr_isolation(label, windows, 2, 0, base_beats, base_leftover);
    w1 = pe_sample();
    pe_compare($sformatf("dwrr %s", label), b0, b1, w0, w1, 8'h81, 0.02);
    taken = w1.received[2] + w1.received[5] - w0.received[2] - w0.received[5];
    tb_check(taken <= 16, $sformatf("dwrr %s: pe1 took %0d beats without giving credits", label,
                                    taken));
    pe_h[1].withhold = 0;
    pe_h[1].withhold_bulk = 0;
    repeat (3000) @(posedge clk);
  end
  dwrr_stop();
  wait_quiet();
  pe_finish();
  for (int s = 0; s < A; s++)
    if (copy_pe[s] == 0) pe_expect_whole(s, "dwrr");
endtask

// WEIGHTS at 1:1:2 and QUANTUM at 32 beats per unit of weight, written before the traffic starts
task automatic test_dwrr_quantum();
  longint unsigned beats[3];
  longint unsigned leftover;
  set_max_cycles(60000);
  reset_dut();
  wait_link_credits();
  dwrr_weight = '{1, 1, 2};
  reg_write(ra(RegWeights), 32'h0002_0101);
  reg_write(32'(crn_setting_addr(0)), 32'h0000_0020);
  reg_expect(32'(crn_setting_addr(0)), 32'h0000_0020, "QUANTUM");
  dwrr_start();
  dwrr_windows("weights 1:1:2, quantum 32", 2, beats, leftover);
  dwrr_stop();
endtask

// memory port containment from the fence and clear wires and the reset output, and the
// cycles of the responses that break the protocol
longint mem_fence_rose[M];
int mem_rst_run[M];
int mem_rst_pulse[M];
int mem_clear_run[M];
int mem_clear_pulse[M];
int mem_rst_apart[M];
int mem_fence_late[M];
int mem_fenced_valid[M];
longint mem_b_at[M];
longint mem_rlast_at[M];
longint mem_r_at[M];
int mem_rlast_id[M];
int mem_r_id[M];
logic [M-1:0] mem_fence_q = '0;
logic [M-1:0] mem_clear_q = '0;
always @(posedge clk) begin
  for (int m = 0; m < M; m++) begin
    bit fence;
    bit clear;
    bit low;
    longint now;
    fence = dut.fence[11+m];
    clear = dut.port_clear[11+m];
    low = !port_rst_n[10+m];
    now = longint'(cycle - reset_edge_cycle);
    if (!rst_n) begin
      mem_fence_rose[m] = -1;
      mem_rst_run[m] = 0;
      mem_rst_pulse[m] = 0;
      mem_clear_run[m] = 0;
      mem_clear_pulse[m] = 0;
      mem_rst_apart[m] = 0;
      mem_fence_late[m] = 0;
      mem_fenced_valid[m] = 0;
      mem_b_at[m] = -1;
      mem_rlast_at[m] = -1;
      mem_r_at[m] = -1;
      fence = 0;
      clear = 0;
    end else begin
      if (fence && !mem_fence_q[m]) mem_fence_rose[m] = now;
      if (low) mem_rst_run[m]++;
      else if (mem_rst_run[m] > 0) begin
        mem_rst_pulse[m] = mem_rst_run[m];
        mem_rst_run[m] = 0;
      end
      if (clear) mem_clear_run[m]++;
      else if (mem_clear_run[m] > 0) begin
        mem_clear_pulse[m] = mem_clear_run[m];
        mem_clear_run[m] = 0;
      end
      if (low != clear || (clear && !fence)) mem_rst_apart[m]++;
      if (!clear && mem_clear_q[m] && fence) mem_fence_late[m]++;
      if (fence && (mem_req[m].aw_valid || mem_req[m].w_valid || mem_req[m].ar_valid))
        mem_fenced_valid[m]++;
      if (mem_rsp[m].b_valid && mem_req[m].b_ready) mem_b_at[m] = now;
      if (mem_rsp[m].r_valid && mem_req[m].r_ready && mem_rsp[m].r.last && mem_rlast_at[m] < 0) begin
        mem_rlast_at[m] = now;
        mem_rlast_id[m] = int'(mem_rsp[m].r.id);
      end
      if (mem_rsp[m].r_valid && mem_req[m].r_ready) begin
        mem_r_at[m] = now;
        mem_r_id[m] = int'(mem_rsp[m].r.id);
      end
    end
    mem_fence_q[m] <= fence;
    mem_clear_q[m] <= clear;
  end
end

// containment of memory port m after an error logged at error_time: the fence one cycle after
// the log's cycle, then exactly one reset of `length` cycles together with the clear, and the
// fence gone with the clear
task automatic expect_mem_contained(int m, string what, longint error_time, int length);
  wait_contained(11 + m, what);
  repeat (2) @(posedge clk);
  tb_check(mem_fence_rose[m] == error_time + 2, $sformatf(
           "%s: fence of port %0d rose in cycle %0d, the error was in cycle %0d", what, 11 + m,
           mem_fence_rose[m], error_time));
  tb_check(mem_rst_pulse[m] == length && mem_clear_pulse[m] == length, $sformatf(
           "%s: port_rst_no[%0d] low for %0d cycles, port clear for %0d, expected %0d", what,
           10 + m, mem_rst_pulse[m], mem_clear_pulse[m], length));
  tb_check(mem_rst_apart[m] == 0, $sformatf(
           "%s: reset output and clear of port %0d apart, or clear unfenced, in %0d cycles", what,
           11 + m, mem_rst_apart[m]));
  tb_check(mem_fence_late[m] == 0 && !dut.fence[11+m], $sformatf(
           "%s: fence of port %0d still high after its clear", what, 11 + m));
  tb_check(mem_fenced_valid[m] == 0, $sformatf(
           "%s: memory port %0d offered a request or W beat in %0d fenced cycles", what, m,
           mem_fenced_valid[m]));
  tb_check(mem_h[m].reads_outstanding == 0 && mem_h[m].writes_outstanding == 0, $sformatf(
           "%s: memory %0d holds %0d reads and %0d writes after its reset", what, m,
           mem_h[m].reads_outstanding, mem_h[m].writes_outstanding));
  $display("%s: port %0d contained, error in cycle %0d, fence from cycle %0d, reset of %0d cycles",
           what, 11 + m,
           error_time, mem_fence_rose[m], mem_rst_pulse[m]);
  mem_rst_apart[m] = 0;
  mem_fence_late[m] = 0;
  mem_fenced_valid[m] = 0;
endtask

// a host read and write on memory port m that the memory holds when the port breaks, so both
// complete with SLVERR; the written lines hold whatever the memory took
task automatic open_on_port(int m, longint unsigned addr, int read_id, int write_id);
  mem_h[m].lat_min = 4000;
  mem_h[m].lat_max = 4000;
  axi_h[0].push_cmd(0, read_id, addr, 3, 6, BurstIncr, 1, RespSlverr);
  axi_h[0].push_cmd(1, write_id, addr + 64'h200, 3, 6, BurstIncr, 1, RespSlverr);
  begin
    longint unsigned start = cycle;
    while ((mem_h[m].reads_outstanding == 0 || mem_h[m].b_ids.size() == 0) && cycle - start < 2000)
      @(posedge clk);
  end
  tb_check(mem_h[m].reads_outstanding == 1 && mem_h[m].b_ids.size() == 1, $sformatf(
           "memory %0d holds %0d reads and %0d written bursts, expected 1 and 1", m,
           mem_h[m].reads_outstanding, mem_h[m].b_ids.size()));
  for (int n = 0; n < 4; n++) begin
    longint unsigned line = addr + 64'h200 + 64 * longint'(n);
    crn_ref_stale(crn_ref_port(line), crn_ref_local(line));
  end
endtask

// inject one B that breaks the protocol and return the cycle it was on the port
task automatic inject_b(int m, int id, output longint at);
  mem_b_at[m] = -1;
  mem_h[m].spurious_b_id = id;
  mem_h[m].unknown_id_count = 1;
  while (mem_b_at[m] < 0) @(posedge clk);
  at = mem_b_at[m];
endtask

// a host write and read on port m after its containment, both OKAY and the data read back
task automatic expect_port_back(int m, string what, longint unsigned addr);
  mem_h[m].lat_min = 40;
  mem_h[m].lat_max = 120;
  axi_h[0].push_cmd(1, 7, addr, 7, 6, BurstIncr);
  wait_requesters(5000);
  axi_h[0].push_cmd(0, 8, addr, 7, 6, BurstIncr);
  wait_requesters(5000);
  tb_check(!dut.fence[11+m], $sformatf("%s: port %0d fenced again", what, 11 + m));
endtask

// the memory stores a write it answers with SLVERR, so the reference follows it
function automatic void mirror_slverr_write(int serial, longint unsigned addr, int len);
  axi_manager::cmd_t c;
  c.write = 1;
  c.addr = addr;
  c.len = len;
  c.size = 6;
  c.burst = BurstIncr;
  c.serial = serial;
  c.full_strb = 1;
  axi_h[0].apply_write(c);
endfunction

// memory responses that break the protocol are logged and contain the port; SLVERR from memory
// is forwarded
task automatic test_mem_errors();
  int m = $urandom_range(M - 1);
  int short_reset = 23;
  logic [31:0] count;
  logic [31:0] entry;
  logic [31:0] time_value;
  longint unsigned addr = region_of(0) + 64'h1000 * longint'(m);
  longint unsigned spare = addr + 64'h4000;
  longint rlast_at;
  longint b_at;
  int resets;
  int slverr_serial;
  set_max_cycles(60000);
  reset_dut();
  wait_link_credits();
  reg_write(ra(RegIrqEnable), 32'h1);

  // unknown ID on B, with a read and a write held by the memory
  open_on_port(m, spare, 5, 6);
  contain_mark(11 + m);
  inject_b(m, 8'h7e, b_at);
  // a read that reaches the fenced port completes with SLVERR too
  axi_h[0].push_cmd(0, 11, spare + 64'h300, 3, 6, BurstIncr, 1, RespSlverr);
  expect_errlog(5, 11 + m, "write response with an ID outside the switch's space", 16'h17e, b_at);
  expect_mem_contained(m, "unknown ID on B", b_at, 64);
  wait_requesters(5000);
  expect_port_back(m, "unknown ID on B", spare + 64'h4000);

  // unexpected B, with a shorter containment reset
  reg_write(32'(crn_setting_addr(1)), 32'(short_reset));
  open_on_port(m, spare + 64'h8000, 9, 10);
  contain_mark(11 + m);
  inject_b(m, 8'h3f, b_at);
  expect_errlog(7, 11 + m, "write response for a tag with no write", 16'h3f, b_at);
  expect_mem_contained(m, "unexpected B", b_at, short_reset);
  wait_requesters(5000);
  expect_port_back(m, "unexpected B", spare + 64'hc000);
  reg_write(32'(crn_setting_addr(1)), 32'h40);

  // memory errors are forwarded, not logged, and contain nothing
  resets = port_resets[10+m];
  mem_h[m].slverr_reads = 1;
  axi_h[0].push_cmd(0, 1, addr, 3, 6, BurstIncr, 1, RespSlverr);
  wait_requesters(5000);
  mem_h[m].slverr_reads  = 0;
  mem_h[m].slverr_writes = 1;
  slverr_serial = axi_h[0].serial;
  axi_h[0].push_cmd(1, 2, addr, 20, 6, BurstIncr, 1, RespSlverr);
  wait_requesters(5000);
  mem_h[m].slverr_writes = 0;
  mirror_slverr_write(slverr_serial, addr, 20);
  expect_errlog_empty("after memory SLVERR");
  tb_check(port_resets[10+m] == resets && !dut.fence[11+m], $sformatf(
           "memory SLVERR contained port %0d", 11 + m));

  // an early RLAST on beat 0 ends the burst, its later beats come with an ID the switch no longer
  // expects, and the port is contained. The host gets beat 0 from memory and SLVERR for the rest
  contain_mark(11 + m);
  mem_rlast_at[m] = -1;
  mem_h[m].bad_rlast_count = 1;
  axi_h[0].push_cmd(0, 3, addr + 64'h400, 3, 6, BurstIncr, 1, -1, 1);
  wait_requesters(5000);
  rlast_at = mem_rlast_at[m];
  repeat (1000) @(posedge clk);
  reg_read(ra(RegErrlogCount), count);
  tb_check(count == 4, $sformatf(
           "early RLAST on a 4-beat read logged %0d entries, expected 4", count));
  for (int k = 0; k < 4 && k < count; k++) begin
    reg_read(ra(RegErrlogEntry), entry);
    reg_read(ra(RegErrlogTime), time_value);
    if (k == 0) begin
      tb_check(
          entry[31:28] == 6 && entry[27:24] == 11 + m && entry[8], $sformatf(
          "early RLAST logged as %h, expected cause 6, port %0d, detail bit 8 set", entry, 11 + m));
      tb_check(entry[15:0] == 16'h100 + 16'(mem_rlast_id[m]), $sformatf(
               "early RLAST logged with detail %h, memory ID %h", entry[15:0], mem_rlast_id[m]));
      tb_check(time_value == 32'(rlast_at), $sformatf(
               "early RLAST logged at cycle %0d, the beat was in cycle %0d", time_value, rlast_at));
    end else begin
      tb_check(entry[31:28] == 5 && entry[27:24] == 11 + m && !entry[8], $sformatf(
               "beat after an early RLAST logged as %h, expected cause 5, port %0d, detail bit 8 clear",
               entry,
               11 + m
               ));
      tb_check(entry[15:0] == 16'(mem_rlast_id[m]), $sformatf(
               "beat after an early RLAST logged with detail %h, memory ID %h", entry[15:0],
               mem_rlast_id[m]));
      tb_check(time_value == 32'(rlast_at + k), $sformatf(
               "beat %0d after an early RLAST logged at cycle %0d, expected %0d", k, time_value,
               rlast_at + k));
    end
  end
  expect_mem_contained(m, "early RLAST", rlast_at, 64);
  axi_h[0].push_cmd(0, 4, addr + 64'h800, 7, 6, BurstIncr);
  wait_requesters(5000);
  expect_errlog_empty("after the early RLAST");

  // an early RLAST on beat 2: beats 0 to 2 from memory, SLVERR for beat 3, which the checker
  // reports as unknown ID
  contain_mark(11 + m);
  mem_rlast_at[m] = -1;
  mem_h[m].bad_rlast_beat = 2;
  mem_h[m].bad_rlast_count = 1;
  axi_h[0].push_cmd(0, 12, addr + 64'hc00, 3, 6, BurstIncr, 1, -1, 3);
  wait_requesters(5000);
  rlast_at = mem_rlast_at[m];
  repeat (200) @(posedge clk);
  expect_errlog(6, 11 + m, "RLAST on beat 2 of 4", 16'h100 | 16'(mem_rlast_id[m]), rlast_at);
  expect_errlog(5, 11 + m, "beat 3 after an RLAST on beat 2", mem_rlast_id[m], rlast_at + 1);
  expect_mem_contained(m, "RLAST on beat 2", rlast_at, 64);
  expect_errlog_empty("after the RLAST on beat 2");
  expect_port_back(m, "RLAST on beat 2", addr + 64'hc00);

  // RLAST missing on the last beat: every beat came from memory, so the read completes normally
  contain_mark(11 + m);
  mem_r_at[m] = -1;
  mem_h[m].bad_rlast_beat = 3;
  mem_h[m].bad_rlast_count = 1;
  axi_h[0].push_cmd(0, 13, addr + 64'he00, 3, 6, BurstIncr);
  wait_requesters(5000);
  rlast_at = mem_r_at[m];
  repeat (200) @(posedge clk);
  mem_h[m].bad_rlast_beat = 0;
  expect_errlog(6, 11 + m, "RLAST missing on the last beat", mem_r_id[m], rlast_at);
  expect_mem_contained(m, "RLAST missing", rlast_at, 64);
  expect_errlog_empty("at the end");
  expect_port_back(m, "RLAST missing", addr + 64'he00);
  $display("mem_errors: port %0d contained 5 times, reset pulses of 64, %0d, 64, 64 and 64 cycles",
           11 + m, short_reset);
endtask


// shadow reconfiguration of running streams: a change on a full port, commits that must be rejected,
// and a move to another port while the old port stalls, with a flush and a stop during the move
task automatic test_reconfig();
  longint unsigned new_base = 64'h0d00_0000;
  int move_from = 1;
  int move_to = 2;
  set_max_cycles(120000);
  reset_dut();
  wait_link_credits();
  for (int s = 0; s < 3; s++) crn_model_allow_gaps(s, 0);
  stream_config(0, 0, 64'h0b00_0000, 32 * 1024, 0);
  stream_config(1, 0, 64'h0c00_0000, 32 * 1024, 0);
  stream_config(2, move_from, 64'h0e00_0000, 32 * 1024, 0);
  for (int s = 0; s < 3; s++) begin
    stream_arm(s);
    stream_start(s);
  end
  repeat (1500) @(posedge clk);

  // a change that keeps stream 0 on its full port is accepted; its ring waits for the next arm
  stream_config(0, 0, new_base, 16 * 1024, 0, 20);
  repeat (500) @(posedge clk);
  stream_config(0, 0, new_base, 16 * 1024, 0, 27);

  // a third circuit on port 0, a slot count out of range and a ring that is not 4 KiB aligned
  commit_trace = $test$plusargs("commit_trace");
  stream_config(2, 0, 64'h0e00_0000, 32 * 1024, 0, 27, RejPortCircuits);
  stream_config(3, 1, 64'h0f00_0000, 32 * 1024, 0, 28, RejSlotRange);
  stream_config(3, 1, 64'h0f00_0800, 32 * 1024, 0, 27, RejRing);
  stream_config(3, 1, 64'h0f00_0000, 64'h1800, 0, 27, RejRing);
  repeat (500) @(posedge clk);

  // move stream 2 while its old port stalls; a flush and then a stop come in during the move
  mem_h[move_from].add_stall(cycle + 1, 400);
  repeat (100) @(posedge clk);
  stream_config(2, move_to, 64'h0e00_0000, 32 * 1024, 0);
  acq_h[2].send_barrier(1);
  repeat (1500) @(posedge clk);
  mem_h[move_from].add_stall(cycle + 1, 300);
  repeat (50) @(posedge clk);
  acq_h[2].send_barrier(1);
  repeat (100) @(posedge clk);
  stop_bulk(2);
  while (!acq_h[2].idle()) @(posedge clk);
  acq_h[2].send_barrier(0);
  repeat (2000) @(posedge clk);

  // stream 0 stops, and arming it again takes the new ring
  stop_bulk(0);
  while (!acq_h[0].idle()) @(posedge clk);
  acq_h[0].send_barrier(0);
  wait_quiet();
  stream_arm(0);
  stream_start(0, 1500);
  wait_bulk_sent(0, acq_h[0].bulk_sent + 1500);
  stop_bulk(0);
  stop_bulk(1);
  while (!acq_h[0].idle() || !acq_h[1].idle()) @(posedge clk);
  acq_h[0].send_barrier(0);
  acq_h[1].send_barrier(0);
  wait_quiet();
  rings[0].base = new_base;
  rings[0].size = 16 * 1024;
  readback_ring(0);
  for (int m = 0; m < M; m++)
    $display("reconfig: port %0d wrote %0d circuit beats", m, mem_h[m].circuit_beats);
endtask

// register port rules: read-back under field masks, byte strobes, read-only and unmapped addresses,
// write-one-to-clear, interrupt enables, and a module window write with partial strobes
task automatic rw_check(logic [31:0] addr, logic [31:0] mask, string name);
  logic [31:0] value;
  logic [31:0] old;
  logic [ 1:0] resp;
  value = $urandom;
  reg_read(addr, old);
  reg_write(addr, value);
  reg_expect(addr, value & mask, $sformatf("%s after writing %h", name, value));
  // only the strobed byte changes
  u_lite.write(addr, ~value, resp, 4'b0010);
  tb_check(resp == RespOkay, $sformatf("%s strobed write resp %0d", name, resp));
  reg_expect(addr, {value[31:16], ~value[15:8], value[7:0]} & mask, $sformatf(
             "%s after a write of byte 1", name));
  reg_write(addr, old);
endtask

// per-port settings and statistics registers, reset values from the register table
task automatic check_settings_and_stats();
  string setting_names[4] = '{"QUANTUM", "CONTAIN_RESET", "PORT_ENABLE", "STATS_SNAPSHOT"};
  logic [31:0] setting_reset[4] = '{32'h0000_0010, 32'h0000_0040, 32'h0000_7fff, 32'h0};
  logic [31:0] setting_mask[4] = '{32'h0000_00ff, 32'h0000_ffff, 32'h0000_7fff, 32'h0};
  int counters[6] = '{12, 11, 6, 5, 2, 1};
  int instances[6] = '{8, 4, 3, 2, 11, 15};
  logic [31:0] value;
  logic [1:0] resp;
  // nothing is contained before the port enables are written
  reg_write(32'(crn_setting_addr(3)), 32'h0000_0020);
  for (int p = 0; p < 15; p++) reg_expect(32'(crn_stats_addr(5, p, 0)), 32'h0, "CONTAINED");
  for (int c = 0; c < 4; c++) begin
    reg_expect(32'(crn_setting_addr(c)), setting_reset[c], setting_names[c]);
    if (setting_mask[c] != 0) rw_check(32'(crn_setting_addr(c)), setting_mask[c], setting_names[c]);
  end
  for (int a = 0; a < 8; a++) begin
    reg_expect(32'(crn_setting_addr(4 + a)), 32'h0000_0414, $sformatf("BUCKET_ACQ%0d", a));
    rw_check(32'(crn_setting_addr(4 + a)), 32'h0000_0fff, $sformatf("BUCKET_ACQ%0d", a));
  end
  // every statistics register reads 0 before its group's first snapshot, or after a clear, and
  // ignores writes
  for (int g = 0; g < 6; g++) begin
    for (int i = 0; i < instances[g]; i++) begin
      if (g == 4 && i >= A && i < 8) continue;
      for (int k = 0; k < counters[g]; k++) begin
        reg_expect(32'(crn_stats_addr(g, i, k)), 32'h0, $sformatf("statistics %0d.%0d.%0d", g, i, k));
      end
    end
  end
  reg_write(32'(crn_stats_addr(0, 0, 0)), 32'hffff_ffff);
  reg_expect(32'(crn_stats_addr(0, 0, 0)), 32'h0, "BULK_BEATS of port 0 after a write");
  u_lite.read(32'(crn_stats_addr(0, 0, 12)), value, resp);
  tb_check(resp == RespSlverr, $sformatf("read past the acquisition counters resp %0d", resp));
  u_lite.read(32'(crn_stats_addr(4, 11, 0)), value, resp);
  tb_check(resp == RespSlverr, $sformatf("read past the control sources resp %0d", resp));
  u_lite.read(32'h0000_3000, value, resp);
  tb_check(resp == RespSlverr, $sformatf("read of unmapped 0x3000 resp %0d", resp));
  // the PORT_ENABLE patterns disabled ports, which were contained and held until enabled again.
  // Once every port is back, each port's CONTAINED counts its sequences, one per clear
  begin
    longint unsigned start = cycle;
    while (dut.fence != '0 && cycle - start < 20000) @(posedge clk);
    tb_check(dut.fence == '0, "ports not back in service after PORT_ENABLE was restored");
  end
  reg_write(32'(crn_setting_addr(3)), 32'h0000_0028);
  for (int p = 0; p < 15; p++)
    reg_expect(32'(crn_stats_addr(5, p, 0)), 32'(clear_starts[p]), $sformatf(
               "CONTAINED of port %0d", p));
  // the processing egress sends nothing, so its group stays at 0
  for (int q = 0; q < 2; q++)
    for (int k = 0; k < 5; k++)
      reg_expect(32'(crn_stats_addr(3, q, k)), 32'h0, $sformatf("processing %0d counter %0d", q, k));
endtask

task automatic test_regs();
  logic [31:0] value;
  logic [1:0] resp;
  int p = $urandom_range(A - 1);
  int log_before;
  set_max_cycles(40000);
  reset_dut();
  wait_link_credits();
  check_reset_values();
  rw_check(ra(RegMemTop), 32'h1fff_ffff, "MEM_TOP");
  rw_check(ra(RegWeights), 32'h00ff_ffff, "WEIGHTS");
  rw_check(ra(RegQuota), 32'h3fff_ffff, "QUOTA");
  rw_check(ra(RegMemTimeout), 32'h000f_ffff, "MEM_TIMEOUT");
  rw_check(ra(RegModTimeout), 32'h000f_ffff, "MOD_TIMEOUT");
  rw_check(ra(RegBucket), 32'h0000_0fff, "BUCKET");
  rw_check(ra(RegIrqEnable), 32'h0000_0007, "IRQ_ENABLE");
  check_settings_and_stats();
  for (int s = 0; s < A; s += 3) begin
    rw_check(stream_reg(RegStrCfg, s), 32'h0000_1f3f, $sformatf("stream %0d CFG", s));
    rw_check(stream_reg(RegStrRingBaseHi, s), 32'h0000_003f, $sformatf("stream %0d RING_BASE_HI", s
             ));
    rw_check(stream_reg(RegStrRingSizeHi, s), 32'h0000_003f, $sformatf("stream %0d RING_SIZE_HI", s
             ));
    rw_check(stream_reg(RegStrPostCount, s), 32'hffff_ffff, $sformatf("stream %0d POST_COUNT", s));
  end

  // read-only registers ignore writes, write-only ones read as 0, holes get SLVERR
  reg_write(ra(RegId), 32'h1234_5678);
  reg_expect(ra(RegId), 32'h4352_4e53, "ID after a write");
  reg_write(ra(RegVersion), 32'h0);
  reg_expect(ra(RegVersion), 32'h0001_0001, "VERSION after a write");
  reg_expect(stream_reg(RegStrCommit, 1), 32'h0, "COMMIT");
  reg_expect(stream_reg(RegStrControl, 1), 32'h0, "CONTROL");
  u_lite.read(32'h0000_000c, value, resp);
  tb_check(resp == RespSlverr, $sformatf("read of unmapped 0x00c resp %0d", resp));
  u_lite.write(32'h0000_0100, 32'h1, resp);
  tb_check(resp == RespSlverr, $sformatf("write of unmapped 0x100 resp %0d", resp));
  u_lite.read(32'h0000_1800, value, resp);
  tb_check(resp == RespSlverr, $sformatf("read of unmapped 0x1800 resp %0d", resp));
  u_lite.read(32'h0001_8000, value, resp);
  tb_check(resp == RespSlverr, $sformatf("read of unmapped 0x18000 resp %0d", resp));

  // an error sets IRQ_STATUS bit 0, which irq_o shows only when enabled, and writing 1 clears it
  reg_write(ra(RegIrqEnable), 32'h0);
  acq_h[p].send_raw(
      '{ctl: 1'b1, cls: ClsResp, first: 1'b1, last: 1'b1, mark: 1'b0, trig_id: '0}, {
      448'(0), make_msg(OpRegReadResp, p, NodeHost, 1, '0)}, 0);
  repeat (20) @(posedge clk);
  reg_expect(ra(RegIrqStatus), 32'h1, "IRQ_STATUS after an error", 32'h1);
  tb_check(!irq[0], "irq_o[0] high with its enable clear");
  reg_write(ra(RegIrqEnable), 32'h1);
  repeat (3) @(posedge clk);
  tb_check(irq[0], "irq_o[0] low with its status and enable set");
  reg_write(ra(RegIrqStatus), 32'h1);
  repeat (3) @(posedge clk);
  tb_check(!irq[0], "irq_o[0] high after IRQ_STATUS bit 0 was cleared");
  expect_errlog(1, p, "response without request", 5);

  // a module window write must strobe every byte
  log_before = acq_h[p].mod_log.size();
  u_lite.write(module_reg(p, 3), 32'hdead_beef, resp, 4'b0111);
  tb_check(resp == RespSlverr, $sformatf("module window write with partial strobes resp %0d", resp
           ));
  repeat (100) @(posedge clk);
  tb_check(acq_h[p].mod_log.size() == log_before,
           "module window write with partial strobes sent a request");
  check_stats_registers();
  $display("regs: register rules checked, %0d accesses", u_lite.accesses);
endtask

// containment of an acquisition port whose stream is running: the beats it accepted are all
// written, its stream ends Stopped with an error and its entry disabled, the port is reset once
// and brought up, and a stream on another port runs on undisturbed
task automatic test_contain_stream();
  int p = $urandom_range(A - 1);
  int q = (p + 3) % A;
  logic [31:0] value;
  set_max_cycles(80000);
  reset_dut();
  wait_link_credits();
  reg_write(ra(RegIrqEnable), 32'h1);
  crn_model_allow_gaps(p, 0);
  crn_model_allow_gaps(q, 0);
  stream_config(p, p % M, 64'h0a00_0000, 64 * 1024, 0);
  stream_config(q, q % M, 64'h0b00_0000, 64 * 1024, 0);
  stream_arm(p);
  stream_arm(q);
  stream_start(p, 1500);
  stream_start(q);
  // the module ends its flow, and the fault follows while its last beats are still on their way
  // to memory
  wait_bulk_sent(p, 1500);
  raw_flit(p, 1, crn_ctl_class_e'(6), 1, 1, 0, make_msg(OpEvent, p, NodeHost, 0, '0), 0);
  expect_errlog(2, p, "control flit of class 6 in a running stream", 2, raw_at);
  wait_contained(p, "control flit of class 6 in a running stream", 20000);
  reg_read(ra(RegStreamDone), value);
  tb_check(value[p] && value[16+p] && !value[8+p], $sformatf(
           "STREAM_DONE %h after the containment of port %0d, expected stop and error", value, p));
  reg_write(ra(RegStreamDone), value);
  reg_read(stream_reg(RegStrStatus, p), value);
  tb_check(value[2:0] == 3'(StStopped) && value[3], $sformatf(
           "stream %0d STATUS %h after its containment, expected Stopped and final", p, value));
  // the entry in force is disabled, so an arm is ignored until software commits again
  reg_write(stream_reg(RegStrControl, p), 32'd1);
  repeat (20) @(posedge clk);
  reg_read(stream_reg(RegStrStatus, p), value);
  tb_check(value[2:0] == 3'(StStopped), $sformatf(
           "stream %0d armed with its entry disabled by containment, STATUS %h", p, value));
  // the other stream was not touched
  repeat (2000) @(posedge clk);
  stop_bulk(q);
  acq_h[q].send_barrier(0);
  wait_quiet();
  check_stream_record(q, 0);
  expect_errlog_empty("after the containment");
  $display("contain_stream: port %0d contained with its stream running, stream %0d undisturbed",
           p, q);
endtask

// Flushes at the module's token-bucket cap through a 1 us stall. The barriers back up, the bulk
// link keeps its full rate, and the module is held back by its barrier credits alone: at the end of
// the stall it has exactly the barriers open that the ordering unit and its credits hold.
// Module 0 withholds its control-link credits while modules 0 and 1 send flushes at their cap.
// Stream 1's completions must keep leaving while stream 0's wait.
task automatic test_withheld_completions();
  localparam int OrderDepth = 8;
  int port0 = $urandom_range(M - 1);
  int port1 = (port0 + 1) % M;
  int open0;
  int open1;
  longint unsigned sent1;
  longint unsigned sent1_at_hold;
  set_max_cycles(40000);
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(0, 0);
  crn_model_allow_gaps(1, 0);
  stream_config(0, port0, 64'h0500_0000, 32 * 1024, 0);
  stream_config(1, port1, 64'h0600_0000, 32 * 1024, 0);
  stream_arm(0);
  stream_arm(1);
  acq_h[0].backlog_limit = 64;
  acq_h[1].backlog_limit = 64;
  stream_start(0);
  stream_start(1);
  acq_h[0].ctl_credit_hold = 1;
  acq_h[0].flush_left = 1 << 30;
  acq_h[1].flush_left = 1 << 30;
  sent1_at_hold = acq_h[1].ctl_sent;
  repeat (3000) @(posedge clk);
  acq_h[1].flush_left = 0;
  sent1 = acq_h[1].ctl_sent - sent1_at_hold;
  repeat (300) @(posedge clk);
  open0 = int'(crn_model_query(0, QBarriers));
  open1 = int'(crn_model_query(1, QBarriers));
  tb_check(open0 >= OrderDepth, $sformatf(
           "withholding module 0 has %0d flushes open, expected its ordering slots full", open0));
  tb_check(sent1 >= 40 && open1 == 0, $sformatf(
           "module 1 sent %0d flushes while module 0 withheld, %0d still open", sent1, open1));

  // module 0 returns its credits and its completions follow
  acq_h[0].flush_left = 0;
  acq_h[0].ctl_credit_hold = 0;
  stop_bulk(0);
  stop_bulk(1);
  wait_quiet();
  tb_check(crn_model_query(0, QBarriers) == 0, $sformatf(
           "stream 0: %0d flushes open after its credits returned", crn_model_query(0, QBarriers)));
  $display("withheld_completions: ports %0d and %0d, %0d flushes of stream 1 completed, %0d of stream 0 open while withholding",
           port0, port1, sent1, open0);
endtask

task automatic test_flush_backup();
  localparam int OrderDepth = 8;
  localparam int BarrierCredits = 2;
  int port = $urandom_range(M - 1);
  longint unsigned stall_at;
  longint unsigned bulk_at_stall;
  longint unsigned bulk_in_stall;
  longint unsigned sent_at_stall;
  int open_at_end;
  int credit_wait = 0;
  set_max_cycles(40000);
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(0, 0);
  stream_config(0, port, 64'h0500_0000, 32 * 1024, 0);
  stream_arm(0);
  acq_h[0].backlog_limit = 64;
  acq_h[0].flush_left = 1 << 30;
  stream_start(0);
  repeat (1500) @(posedge clk);
  stall_at = cycle + 1;
  mem_h[port].add_stall(stall_at, 450);
  bulk_at_stall = acq_h[0].bulk_sent;
  sent_at_stall = acq_h[0].ctl_sent;
  while (cycle < stall_at + 449) begin
    @(posedge clk);
    if (acq_h[0].barrier_cr == 0) credit_wait++;
  end
  open_at_end   = int'(crn_model_query(0, QBarriers));
  bulk_in_stall = acq_h[0].bulk_sent - bulk_at_stall;
  if (acq_h[0].barrier_cr != 0) begin
    tb_fail($sformatf(
            "module holds %0d barrier credits at the end of the stall", acq_h[0].barrier_cr));
  end
  repeat (600) @(posedge clk);
  acq_h[0].flush_left = 0;
  stop_bulk(0);
  wait_quiet();
  reg_write(stream_reg(RegStrControl, 0), 32'h2);
  crn_model_barrier(0, 0, BarSrcRegister, 0);
  wait_all_done(8'h01, 0, 20000);
  wait_quiet();
  tb_check(open_at_end == OrderDepth + BarrierCredits, $sformatf(
           "%0d flushes open at the end of the stall, expected %0d",
           open_at_end,
           OrderDepth + BarrierCredits
           ));
  tb_check(credit_wait > 300, $sformatf(
           "module waited %0d cycles of the stall for a barrier credit", credit_wait));
  tb_check(bulk_in_stall * 12 >= 449 * 5 - 24, $sformatf(
           "%0d bulk beats sent in the 449 cycles of the stall", bulk_in_stall));
  check_stream_record(0, 0);
  $display(
      "flush_backup: port %0d, %0d flushes sent (%0d before the stall), %0d open at the end of the stall, %0d bulk beats in the stall, largest module backlog %0d",
      port, acq_h[0].ctl_sent, sent_at_stall, open_at_end, bulk_in_stall, acq_h[0].max_backlog);

  // The flushes back up again behind stalled writes with the bulk lane quiet, and one more flush
  // without a credit is a credit overflow of the barrier class. It is dropped and logged, and the
  // port is contained.
  stream_arm(0);
  stream_start(0);
  acq_h[0].flush_left = 1 << 30;
  repeat (300) @(posedge clk);
  stall_at = cycle + 1;
  mem_h[port].add_stall(stall_at, 1200);
  repeat (100) @(posedge clk);
  stop_bulk(0);
  while (acq_h[0].bulk_budget != 0 && cycle < stall_at + 1000) @(posedge clk);
  while (!(acq_h[0].bulk_budget == 0 && acq_h[0].barrier_cr == 0 &&
           int'(crn_model_query(0, QBarriers)) == OrderDepth + BarrierCredits) &&
         cycle < stall_at + 1000)
    @(posedge clk);
  acq_h[0].flush_left = 0;
  repeat (20) @(posedge clk);
  if (acq_h[0].barrier_cr == 0) begin
    logic [31:0] done;
    longint unsigned waited_from;
    raw_flit(0, 1, ClsBarrier, 1, 1, 0, make_msg(OpFlush, 0, NodeOrder, 63, '0), 0);
    expect_errlog(1, 0, "flush without a barrier credit", 1, raw_at);
    wait_contained(0, "flush without a barrier credit");
    // the open flushes and the containment stop complete with an error and send no message
    waited_from = cycle;
    do begin
      reg_read(ra(RegStreamDone), done);
      if (!(done[8] && done[0])) repeat (20) @(posedge clk);
    end while (!(done[8] && done[0]) && cycle - waited_from < 20000);
    tb_check(done[8] && done[0] && done[16], $sformatf(
             "contained stream 0 done bits %h, expected its flushes and stop with an error", done));
    reg_write(ra(RegStreamDone), 32'h0001_0101);
    crn_model_expect_error(0, 1);
    if (crn_model_completion(0, 1, 0, 1, 1) != 0) tb_fail(crn_model_error());
    crn_model_expect_error(0, 0);
    wait_quiet();
  end else begin
    tb_fail($sformatf(
            "module holds %0d barrier credits with its flushes backed up", acq_h[0].barrier_cr));
  end
endtask

// completions of stream 0 seen by its module since rx_log entry `from`: flushes with and without error
function automatic void count_completions(int from, output int clean, output int failed);
  clean  = 0;
  failed = 0;
  for (int i = from; i < acq_h[0].rx_log.size(); i++) begin
    crn_ctl_msg_t m = acq_h[0].rx_log[i].msg;
    if (m.opcode == OpFlushDone || m.opcode == OpStopDone) begin
      if (m.payload[0]) failed++;
      else clean++;
    end
  end
endfunction

// SLVERR and DECERR on circuit writes: every barrier that covers the errored write completes with
// an error until the stream is armed again, and the barriers placed before it complete clean. The
// model predicts each completion message.
task automatic test_circuit_errors();
  int port = $urandom_range(M - 1);
  int clean[3];
  int failed[3];
  int from;
  set_max_cycles(60000);
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(0, 0);
  stream_config(0, port, 64'h0600_0000, 32 * 1024, 0);
  for (int round = 0; round < 3; round++) begin
    from = acq_h[0].rx_log.size();
    reg_write(ra(RegStreamDone), 32'hffff_ffff);
    stream_arm(0);
    acq_h[0].flush_left = 1 << 30;
    stream_start(0);
    repeat (800) @(posedge clk);
    if (round < 2) begin
      mem_h[port].circuit_error_decerr = round == 1;
      mem_h[port].circuit_error_count  = 1;
    end
    repeat (1200) @(posedge clk);
    acq_h[0].flush_left = 0;
    stop_bulk(0);
    wait_quiet();
    if (round == 0) begin
      reg_write(stream_reg(RegStrControl, 0), 32'h2);
      crn_model_barrier(0, 0, BarSrcRegister, 0);
    end else begin
      acq_h[0].send_barrier(0);
    end
    wait_stream_done(0, 0, 20000, round < 2);
    wait_quiet();
    check_stream_record(0, 0);
    count_completions(from, clean[round], failed[round]);
    $display("circuit_errors: round %0d, %0d clean and %0d failed completions", round,
             clean[round], failed[round]);
  end
  tb_check(mem_h[port].circuit_errors == 2, $sformatf(
           "%0d circuit error responses sent, expected 2", mem_h[port].circuit_errors));
  for (int round = 0; round < 2; round++)
    tb_check(clean[round] > 0 && failed[round] > 1, $sformatf(
             "round %0d: %0d clean and %0d failed completions", round, clean[round], failed[round]
             ));
  tb_check(failed[2] == 0, $sformatf("%0d failed completions after the arm", failed[2]));
endtask

task automatic run_test(string name);
  // a process per test, because Verilator inlines every task that one process calls into one
  // function, and the C++ compiler takes too long over one function that holds every test
  case (name)
    "stream_one":
    fork
      test_stream_one();
    join
    "pe_copy":
    fork
      test_pe_copy();
    join
    "pe_withhold":
    fork
      test_pe_withhold();
    join
    "pe_reconfig":
    fork
      test_pe_reconfig();
    join
    "stream_eight":
    fork
      test_stream_eight();
    join
    "stream_eight_flush":
    fork
      test_stream_eight(1);
    join
    "stall_phase":
    fork
      test_stall_phase();
    join
    "long_stall":
    fork
      test_long_stall();
    join
    "flush_lap":
    fork
      test_flush_lap();
    join
    "flush_backup":
    fork
      test_flush_backup();
    join
    "withheld_completions":
    fork
      test_withheld_completions();
    join
    "circuit_errors":
    fork
      test_circuit_errors();
    join
    "no_bresp":
    fork
      test_no_bresp();
    join
    "preempt":
    fork
      test_preempt();
    join
    "host_rand":
    fork
      test_host_rand();
    join
    "same_id_wr":
    fork
      test_same_id_wr();
    join
    "readout":
    fork
      test_readout();
    join
    "tags":
    fork
      test_tags();
    join
    "modreg":
    fork
      test_modreg();
    join
    "modreg_events_full":
    fork
      test_modreg_events_full();
    join
    "trigger":
    fork
      test_trigger();
    join
    "errors":
    fork
      test_errors();
    join
    "contain_stream":
    fork
      test_contain_stream();
    join
    "mod_timeout":
    fork
      test_mod_timeout();
    join
    "reset_mid":
    fork
      test_reset_mid();
    join
    "dwrr":
    fork
      test_dwrr();
    join
    "dwrr_quantum":
    fork
      test_dwrr_quantum();
    join
    "mem_errors":
    fork
      test_mem_errors();
    join
    "reconfig":
    fork
      test_reconfig();
    join
    "regs":
    fork
      test_regs();
    join
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask
