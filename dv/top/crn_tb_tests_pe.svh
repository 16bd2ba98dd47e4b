// copies to the processing engines, streams by engine
int copy_pe[A] = '{default: -1};

// engines that free every entry at once and return its credit up to `delay` cycles later
function automatic void pe_live(int delay = 3);
  void'($value$plusargs("credit_delay=%d", delay));
  for (int e = 0; e < P; e++) begin
    pe_h[e].withhold = 0;
    pe_h[e].withhold_bulk = 0;
    pe_h[e].withhold_ctl = 0;
    pe_h[e].stall = 0;
    pe_h[e].drain_num = 1;
    pe_h[e].drain_den = 1;
    pe_h[e].delay_min = 0;
    pe_h[e].delay_max = delay;
  end
endfunction

// a stream with or without a processing copy, committed through the registers
task automatic pe_stream_config(int s, int port, int pe, longint unsigned base, longint unsigned size,
                                int post = 0, int slots = 27);
  stream_config(s, port, base, size, post, slots, 0, pe);
  copy_pe[s] = pe;
endtask

// arm, and start the model's copy at the first beat after the arm
task automatic pe_stream_arm(int s);
  stream_arm(s);
  crn_model_pe_copy(s, copy_pe[s], crn_model_query(s, QArmSeq));
endtask

// streams 2p and 2p+1 on memory port p; `copies` gives the engine of each stream, -1 for none
task automatic pe_setup(int copies[A], longint unsigned size = 64 * 1024);
  for (int s = 0; s < A; s++) begin
    crn_model_allow_gaps(s, 0);
    pe_stream_config(s, s / 2, copies[s],
                     64'h0100_0000 * longint'(s % 2 + 1) + 64'h10_0000 * longint'(s), size);
  end
  for (int s = 0; s < A; s++) pe_stream_arm(s);
endtask

// a stop from the module among its bulk beats, then the bulk flow ends
task automatic pe_stop_streams(int mask);
  for (int s = 0; s < A; s++)
    if (mask[s]) begin
      acq_h[s].send_barrier(0);
      stop_bulk(s);
    end
endtask

// wait for every copy to be sent out, then check what each engine saw against the model
task automatic pe_finish(longint unsigned timeout = 30000);
  longint unsigned start = cycle;
  longint unsigned last_flit = cycle;
  longint unsigned flits = 0;
  bit done;
  do begin
    @(posedge clk);
    done = 1;
    for (int s = 0; s < A; s++)
      if (copy_pe[s] >= 0 && crn_model_pe_query(s, PqNext) != crn_model_query(s, QAccepted)) done = 0;
    for (int e = 0; e < P; e++) if (!pe_h[e].idle()) done = 0;
    if (pe_h[0].flits + pe_h[1].flits != flits) begin
      flits = pe_h[0].flits + pe_h[1].flits;
      last_flit = cycle;
    end
  end while (!done && cycle - last_flit < 3000 && cycle - start < timeout);
  repeat (100) @(posedge clk);
  for (int s = 0; s < A; s++) begin
    if (copy_pe[s] < 0) continue;
    if (crn_model_pe_final(s) != 0) tb_fail(crn_model_pe_error());
    else checks++;
    $display(
        "%s: stream %0d to pe%0d: %0d beats accepted, %0d delivered in %0d packets (%0d short), %0d undelivered, %0d gap events, %0d aborts, %0d beats dropped from memory",
        test_name, s, copy_pe[s], crn_model_query(s, QAccepted) - crn_model_pe_query(s, PqStart),
        crn_model_pe_query(s, PqDelivered), crn_model_pe_query(s, PqPackets), crn_model_pe_query(
        s, PqShortPackets), crn_model_pe_query(s, PqUndelivered), crn_model_pe_query(s, PqGapEvents),
        crn_model_pe_query(s, PqAborts), crn_model_pe_query(s, PqMemDropped));
  end
  for (int e = 0; e < P; e++)
    $display(
        "%s: pe%0d idle cycles between packets, 0 to 6 and more: %0d %0d %0d %0d %0d %0d %0d %0d",
        test_name, e, pe_h[e].idle_between[0], pe_h[e].idle_between[1], pe_h[e].idle_between[2],
        pe_h[e].idle_between[3], pe_h[e].idle_between[4], pe_h[e].idle_between[5],
        pe_h[e].idle_between[6], pe_h[e].idle_between[7]);
  for (int e = 0; e < P; e++) begin
    tb_check(pe_h[e].events_owed() == 0, $sformatf(
             "pe%0d: %0d module events sent to it were never delivered", e, pe_h[e].events_owed()));
    if (!pe_h[e].withhold && !pe_h[e].stall) begin
      repeat (pe_h[e].delay_max + 4) @(posedge clk);
      tb_check(pe_h[e].bulk_held == pe_h[e].bulk_credits && pe_h[e].ctl_held == pe_h[e].ctl_credits,
               $sformatf(
               "pe%0d: the switch holds %0d bulk and %0d control credits at the end, %0d and %0d advertised",
               e,
               pe_h[e].bulk_held,
               pe_h[e].ctl_held,
               pe_h[e].bulk_credits,
               pe_h[e].ctl_credits
               ));
    end
  end
endtask

// at the end of every test: once the engines are idle, every copy against the model, and the module
// events owed to an engine that takes them
task automatic pe_check_all();
  longint unsigned start = cycle;
  longint unsigned last_flit = cycle;
  longint unsigned flits = pe_h[0].flits + pe_h[1].flits;
  while (cycle - last_flit < 300 && cycle - start < 5000) begin
    @(posedge clk);
    if (pe_h[0].flits + pe_h[1].flits != flits || !pe_h[0].idle() || !pe_h[1].idle()) begin
      flits = pe_h[0].flits + pe_h[1].flits;
      last_flit = cycle;
    end
  end
  for (int s = 0; s < A; s++)
    if (crn_model_pe_final(s) != 0) tb_fail(crn_model_pe_error());
  for (int e = 0; e < P; e++)
    if (!pe_h[e].withhold && !pe_h[e].withhold_ctl && !pe_h[e].stall)
      tb_check(pe_h[e].events_owed() == 0, $sformatf(
               "pe%0d: %0d module events sent to it were never delivered", e, pe_h[e].events_owed()));
endtask

// expected copies are exact: no gap event, every beat delivered
function automatic void pe_expect_whole(int s, string why);
  tb_check(crn_model_pe_query(s, PqUndelivered) == 0 && crn_model_pe_query(s, PqGapEvents) == 0,
           $sformatf(
           "%s: stream %0d copy to pe%0d has %0d undelivered beats and %0d gap events",
           why,
           s,
           copy_pe[s],
           crn_model_pe_query(
               s, PqUndelivered
           ),
           crn_model_pe_query(
               s, PqGapEvents
           )
           ));
endfunction

function automatic pe_sample_t pe_sample();
  pe_sample_t r;
  r.at = cycle;
  for (int s = 0; s < A; s++) begin
    r.written[s] = crn_model_query(s, QWritten);
    r.received[s] = pe_h[0].beats_of[s] + pe_h[1].beats_of[s];
  end
  for (int e = 0; e < P; e++) r.events[e] = pe_h[e].ctl_flits;
  return r;
endfunction

function automatic real rate_of(longint unsigned a, longint unsigned b, longint unsigned cycles);
  return real'(b - a) / real'(cycles);
endfunction

// compare two windows: memory streams and the copies in `mask` must change by under `limit`
function automatic void pe_compare(string label, pe_sample_t b0, pe_sample_t b1, pe_sample_t w0,
                                   pe_sample_t w1, int mask, real limit);
  for (int s = 0; s < A; s++) begin
    real base = rate_of(b0.written[s], b1.written[s], b1.at - b0.at);
    real now = rate_of(w0.written[s], w1.written[s], w1.at - w0.at);
    real change = base > 0 ? (now - base) / base : 0;
    $display("%s: stream %0d memory %.4f beats per cycle, baseline %.4f, change %.2f%% (make test)",
             label, s, now, base, 100.0 * change);
    tb_check(base > 0.4 && (change < limit && change > -limit), $sformatf(
             "%s: stream %0d memory rate %.4f against %.4f, a change of %.2f%%", label, s, now, base,
             100.0 * change));
    if (mask[s]) begin
      base = rate_of(b0.received[s], b1.received[s], b1.at - b0.at);
      now = rate_of(w0.received[s], w1.received[s], w1.at - w0.at);
      change = base > 0 ? (now - base) / base : 0;
      $display("%s: stream %0d at pe%0d %.4f beats per cycle, baseline %.4f, change %.2f%% (make test)",
               label, s, copy_pe[s], now, base, 100.0 * change);
      tb_check(base > 0.4 && (change < limit && change > -limit), $sformatf(
               "%s: stream %0d copy rate at pe%0d %.4f against %.4f, a change of %.2f%%", label, s,
               copy_pe[s], now, base, 100.0 * change));
    end
  end
endfunction

// (1) copies to both engines at full rate while every stream is written to memory without loss
task automatic test_pe_full_rate();
  int copies[A] = '{0, -1, -1, 0, 1, -1, -1, 1};
  longint unsigned run = 24000;
  int stalls = 2;
  pe_sample_t s0;
  pe_sample_t s1;
  void'($value$plusargs("run=%d", run));
  set_max_cycles(run + 60000);
  pe_live();
  reset_dut();
  wait_link_credits();
  pe_setup(copies);
  for (int s = 0; s < A; s++) begin
    acq_h[s].backlog_limit = 64;
    stream_start(s);
  end
  // +stalls=0 gives no stall, 1 refresh-like stalls only, 2 the stall profile of the specification
  void'($value$plusargs("stalls=%d", stalls));
  if (stalls == 0) memory_mood(40, 120, 100, 1, 1);
  for (int m = 0; m < M && stalls > 0; m++) begin
    target_stalls(m, cycle, run + 4000);
    if (stalls == 1) mem_h[m].stalls.delete();
  end
  repeat (2000) @(posedge clk);
  s0 = pe_sample();
  repeat (run) @(posedge clk);
  s1 = pe_sample();
  pe_stop_streams(8'hff);
  no_stalls();
  wait_quiet();
  pe_finish();
  for (int s = 0; s < A; s++) begin
    real rate = rate_of(s0.received[s], s1.received[s], s1.at - s0.at);
    if (copies[s] < 0) continue;
    pe_expect_whole(s, "pe_full_rate");
    $display("pe_full_rate: stream %0d delivered to pe%0d at %.4f beats per cycle, sent at %.4f (make test)", s,
             copies[s], rate, 5.0 / 12.0);
    tb_check(rate > 0.99 * 5.0 / 12.0, $sformatf(
             "pe_full_rate: stream %0d reached pe%0d at %.4f beats per cycle", s, copies[s], rate));
  end
endtask

// (2) a slow and then a stalled pe0: memory streams and pe1's copies change by under 2%
task automatic test_pe_slow();
  int copies[A] = '{0, -1, -1, 0, 1, -1, -1, 1};
  longint unsigned window = 8000;
  pe_sample_t b0;
  pe_sample_t b1;
  pe_sample_t w0;
  pe_sample_t w1;
  void'($value$plusargs("window=%d", window));
  set_max_cycles(4 * window + 60000);
  pe_live();
  reset_dut();
  wait_link_credits();
  memory_mood(40, 120, 100, 1, 1);
  pe_setup(copies);
  for (int s = 0; s < A; s++) begin
    acq_h[s].backlog_limit = 64;
    stream_start(s);
  end
  repeat (1500) @(posedge clk);
  b0 = pe_sample();
  repeat (window) @(posedge clk);
  b1 = pe_sample();

  // a slow engine frees one entry every four cycles, with credits late by up to 40 cycles
  pe_h[0].drain_num = 1;
  pe_h[0].drain_den = 4;
  pe_h[0].delay_min = 10;
  pe_h[0].delay_max = 40;
  repeat (500) @(posedge clk);
  w0 = pe_sample();
  repeat (window) @(posedge clk);
  w1 = pe_sample();
  pe_compare("pe_slow, pe0 slow", b0, b1, w0, w1, 8'h90, 0.02);

  // a stalled engine frees nothing and holds every credit
  pe_h[0].stall = 1;
  pe_h[0].withhold = 1;
  repeat (500) @(posedge clk);
  w0 = pe_sample();
  repeat (window) @(posedge clk);
  w1 = pe_sample();
  pe_compare("pe_slow, pe0 stalled", b0, b1, w0, w1, 8'h90, 0.02);
  tb_check(w1.received[0] + w1.received[3] - w0.received[0] - w0.received[3] <= 16, $sformatf(
           "pe_slow: a stalled pe0 took %0d beats", w1.received[0] + w1.received[3] - w0.received[0] -
           w0.received[3]));

  // pe0 recovers; every copy must be consistent at the end
  pe_live();
  repeat (3000) @(posedge clk);
  pe_stop_streams(8'hff);
  wait_quiet();
  pe_finish();
  pe_expect_whole(4, "pe_slow");
  pe_expect_whole(7, "pe_slow");
  tb_check(crn_model_pe_query(0, PqGapEvents) > 0 && crn_model_pe_query(3, PqGapEvents) > 0,
           "pe_slow: the copies to a slow and stalled pe0 lost nothing, so no abandonment was tested");
endtask

// (3) control flits at every beat boundary of processing packets, before the last beat included, and
// stops while segments are split by preemption on either link
task automatic test_pe_preempt();
  int copies[A] = '{default: -1};
  int s = $urandom_range(A - 1);
  int other = (s + 1 + $urandom_range(A - 2)) % A;
  int lengths[$] = '{1, 5, 16, 40, 63, 64};
  bit missing = 0;
  set_max_cycles(200000);
  pe_live();
  reset_dut();
  wait_link_credits();
  copies[s] = 0;
  copies[other] = 0;
  for (int k = 0; k < A; k++) crn_model_allow_gaps(k, 0);
  pe_stream_config(s, s / 2, 0, 64'h0600_0000, 64 * 1024);
  pe_stream_config(other, other / 2, 0, 64'h0700_0000, 64 * 1024);
  pe_stream_arm(s);
  pe_stream_arm(other);

  // outbound: events to pe0 from every module at its cap while both copies run
  stream_start(s);
  stream_start(other);
  for (int p = 0; p < A; p++) acq_h[p].event_left[1] = 1 << 30;
  // the packets keep one phase against the calendar at a steady rate, so the rates change in turn
  begin
    longint unsigned start = cycle;
    int rates[4] = '{5, 4, 3, 2};
    int turn = 0;
    do begin
      repeat (500) @(posedge clk);
      missing = 0;
      for (int k = 1; k < 16; k++) if (pe_h[0].preempt_at[k] == 0) missing = 1;
      if ((cycle - start) / 5000 != turn) begin
        turn = int'((cycle - start) / 5000);
        acq_h[s].rate_num = rates[turn % 4];
        acq_h[other].rate_num = rates[(turn + 1) % 4];
      end
    end while ((missing || pe_h[0].preempt_last == 0) && cycle - start < 40000);
    acq_h[s].rate_num = 5;
    acq_h[other].rate_num = 5;
  end
  for (int k = 1; k < 16; k++)
    tb_check(pe_h[0].preempt_at[k] > 0, $sformatf(
             "pe_preempt: no control flit on pe0 after beat %0d of a packet", k));
  tb_check(pe_h[0].preempt_last > 0, "pe_preempt: no control flit on pe0 directly before a last beat");

  // a stop from the module while the copy's packets are being preempted, part way into a segment
  begin
    longint unsigned limit = cycle + 5000;
    while (((acq_h[other].tx - acq_h[other].arm_tx) % 64 < 16 ||
            (acq_h[other].tx - acq_h[other].arm_tx) % 16 != 5 || !pe_h[0].in_pkt) && cycle < limit)
    @(posedge clk);
  end
  acq_h[other].send_barrier(0);
  stop_bulk(other);
  repeat (3000) @(posedge clk);
  for (int p = 0; p < A; p++) acq_h[p].event_left[1] = 0;

  // inbound: control flits at every beat position of packets of the copied stream, then a stop
  // after an event splits a segment
  acq_h[s].whole_packets = 1;
  for (int li = 0; li < lengths.size(); li++) begin
    while (acq_h[s].in_pkt) @(posedge clk);
    acq_h[s].pkt_min = lengths[li];
    acq_h[s].pkt_max = lengths[li];
    for (int k = 0; k < lengths[li]; k++) begin
      acq_h[s].ctl_pos = k;
      if (k % 3 == 0) acq_h[s].send_barrier(1);
      else acq_h[s].send_ctl(make_msg(OpEvent, s, NodePe0, 0, 44'(k)), ClsEventPe0);
      while (acq_h[s].ctl_q.size() > 0) @(posedge clk);
    end
  end
  acq_h[s].pkt_min = 40;
  acq_h[s].pkt_max = 40;

  // the other modules send pe0 events while pe0 holds back its control credits, so that events
  // wait at the link once the switch has spent the credits it holds
  for (int p = 0; p < A; p++) if (p != s) acq_h[p].event_left[1] = 1 << 30;
  pe_h[0].withhold_ctl = 1;
  begin
    longint unsigned limit = cycle + 2000;
    while (pe_h[0].ctl_held > 0 && cycle < limit) @(posedge clk);
    tb_check(pe_h[0].ctl_held == 0, $sformatf(
             "pe_preempt: the switch still holds %0d control credits of pe0 before the stop",
             pe_h[0].ctl_held));
  end
  begin
    // the stop lands 12 beats into a packet of the copy, at beat 24 to 39 of a 40-beat packet,
    // 10 beats after an event inside the same segment
    longint unsigned limit = cycle + 5000;
    longint unsigned phase;
    int stop_pos;
    while (!(acq_h[s].in_pkt && acq_h[s].pkt_len == 40 && acq_h[s].pkt_sent < 8) && cycle < limit)
    @(posedge clk);
    phase = (acq_h[s].tx - longint'(acq_h[s].pkt_sent) - acq_h[s].arm_tx) % 64;
    stop_pos = 24 + int'((20 - phase % 16) % 16);
    acq_h[s].ctl_pos = stop_pos - 10;
    acq_h[s].send_ctl(make_msg(OpEvent, s, NodePe0, 0, 44'hfff), ClsEventPe0);
    while (acq_h[s].ctl_q.size() > 0) @(posedge clk);
    acq_h[s].ctl_pos = stop_pos;
  end
  // pe0 drains one beat in four, so the short packet waits for bulk credits across free slots of
  // the calendar, and gets its control credits back once the short packet has begun
  pe_h[0].drain_num = 1;
  pe_h[0].drain_den = 4;
  acq_h[s].send_barrier(0);
  while (acq_h[s].ctl_q.size() > 0) @(posedge clk);
  acq_h[s].ctl_pos = -1;
  stop_bulk(s);
  begin
    longint unsigned limit = cycle + 5000;
    longint unsigned copied = crn_model_query(s, QAccepted) - crn_model_query(s, QArmSeq);
    longint unsigned short_beats = copied % 64 % 16;
    tb_check(short_beats == 12, $sformatf(
             "pe_preempt: the stop left a short packet of %0d beats, 12 wanted", short_beats));
    while (!(pe_h[0].in_pkt && pe_h[0].pkt_stream == s && pe_h[0].beats_of[s] > copied - short_beats) &&
           cycle < limit)
    @(posedge clk);
    tb_check(pe_h[0].in_pkt && pe_h[0].beats_of[s] < copied, $sformatf(
             "pe_preempt: the short packet of stream %0d was not seen in progress on pe0", s));
    tb_check(pe_h[0].events_owed() > 0, "pe_preempt: no pe0 event waits as the short packet begins");
    pe_h[0].withhold_ctl = 0;
    while (pe_h[0].short_split == 0 && cycle < limit) @(posedge clk);
  end
  for (int p = 0; p < A; p++) acq_h[p].event_left[1] = 0;
  pe_h[0].drain_den = 1;
  wait_quiet();
  pe_finish();
  pe_expect_whole(s, "pe_preempt");
  pe_expect_whole(other, "pe_preempt");
  tb_check(crn_model_pe_query(s, PqShortPackets) > 0 && crn_model_pe_query(other, PqShortPackets) > 0,
           "pe_preempt: a stop fell on a packet boundary, so a copy ended without a short packet");
  tb_check(pe_h[0].short_split > 0, "pe_preempt: no control flit preempted the short packet after a stop");
  $display(
      "pe_preempt: streams %0d and %0d to pe0, %0d control flits, %0d before a last beat, %0d inside a short packet, short packets %0d and %0d (stops at segment beats %0d and %0d)",
      s, other, pe_h[0].ctl_flits, pe_h[0].preempt_last, pe_h[0].short_split, crn_model_pe_query(s, PqShortPackets),
      crn_model_pe_query(other, PqShortPackets), (crn_model_query(s, QAccepted) - crn_model_query(
      s, QArmSeq)) % 64, (crn_model_query(other, QAccepted) - crn_model_query(other, QArmSeq)) % 64);
endtask

// (4) design review R2 with the engines live: pe0 withholds credits while every module sends events
// at its cap; register accesses, host events, pe1 events and flushes keep flowing. With +one_copy
// each engine carries one copy instead of two.
task automatic test_pe_r2();
  int copies[A] = '{0, -1, -1, 0, 1, -1, -1, 1};
  longint unsigned worst = 0;
  longint unsigned flush_worst = 0;
  longint unsigned pe1_events;
  bit one_copy = $test$plusargs("one_copy");
  if (one_copy) begin
    copies[3] = -1;
    copies[7] = -1;
  end
  set_max_cycles(150000);
  pe_live();
  reset_dut();
  wait_link_credits();
  memory_mood(40, 120, 100, 1, 1);
  pe_setup(copies);
  for (int s = 0; s < A; s++) begin
    acq_h[s].backlog_limit = 64;
    for (int c = 0; c < 3; c++) acq_h[s].event_left[c] = 1 << 30;
    stream_start(s);
  end
  start_event_drain();
  repeat (1000) @(posedge clk);
  pe_h[0].stall = 1;
  pe_h[0].withhold = 1;
  repeat (1000) @(posedge clk);
  pe1_events = pe_h[1].ctl_flits;

  // register accesses and flushes of every module while pe0's events back up
  for (int round = 0; round < 4; round++) begin
    modreg_round("pe_r2", 20, worst);
    for (int s = 0; s < A; s++) begin
      longint unsigned sent = cycle;
      int done_before = acq_h[s].rx_log.size();
      bit done = 0;
      acq_h[s].send_barrier(1);
      while (!done && cycle - sent < 8000) begin
        @(posedge clk);
        for (int k = done_before; k < acq_h[s].rx_log.size(); k++) begin
          crn_ctl_msg_t m = acq_h[s].rx_log[k].msg;
          if (m.opcode == OpFlushDone) done = 1;
        end
      end
      tb_check(done, $sformatf("pe_r2: flush of stream %0d not completed in 8000 cycles", s));
      if (cycle - sent > flush_worst) flush_worst = cycle - sent;
    end
  end
  tb_check(acq_h[0].event_cr[1] == 0 || pe_h[0].ctl_flits == 0,
           "pe_r2: pe0 events did not back up while pe0 withheld credits");
  tb_check(pe_h[1].ctl_flits > pe1_events + 100, $sformatf(
           "pe_r2: pe1 took only %0d events while pe0 withheld credits", pe_h[1].ctl_flits - pe1_events));
  expect_errlog_empty("pe_r2: with pe0 withholding credits");
  $display(
      "pe_r2: switch share of a module register access at most %0d cycles, target 24; flush round trips at most %0d cycles; pe1 took %0d events meanwhile (make test)",
      worst, flush_worst, pe_h[1].ctl_flits - pe1_events);

  // pe0 recovers and takes every event in order
  for (int s = 0; s < A; s++) for (int c = 0; c < 3; c++) acq_h[s].event_left[c] = 0;
  pe_live();
  repeat (4000) @(posedge clk);
  pe_stop_streams(8'hff);
  stop_event_drain();
  wait_quiet();
  pe_finish();
  pe_expect_whole(4, "pe_r2");
  if (!one_copy) pe_expect_whole(7, "pe_r2");
endtask

// (5) design review S3: memory stalls until partial segments are discarded while pe0 keeps up
task automatic test_pe_s3();
  int port = $urandom_range(M - 1);
  int length;
  int stalls = 3;
  longint unsigned dropped_before;
  set_max_cycles(120000);
  pe_live();
  reset_dut();
  wait_link_credits();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 1);
  crn_model_allow_gaps(1, 0);
  pe_stream_config(0, port, 0, 64'h0300_0000, 32 * 1024);
  pe_stream_config(1, (port + 1) % M, 1, 64'h0300_0000, 32 * 1024);
  pe_stream_arm(0);
  pe_stream_arm(1);
  stream_start(0);
  stream_start(1);
  repeat (2000) @(posedge clk);
  for (int k = 0; k < stalls; k++) begin
    // stalls begin at different points of a segment, so the buffer fills part way through one
    length = 900 + $urandom_range(1700);
    while ((acq_h[0].tx - acq_h[0].arm_tx) % 64 != longint'((k * 23 + 5) % 64)) @(posedge clk);
    mem_h[port].add_stall(cycle + 1, length);
    $display("pe_s3: port %0d stalls %0d cycles at segment beat %0d", port, length, (k * 23 + 5) % 64);
    repeat (length + 3000) @(posedge clk);
  end
  pe_stop_streams(8'h03);
  wait_quiet();
  pe_finish();
  dropped_before = crn_model_pe_query(0, PqMemDropped);
  tb_check(dropped_before > 0, "pe_s3: the stalls dropped no segment");
  tb_check(crn_model_pe_query(0, PqGapEvents) > 0, "pe_s3: segments dropped and no gap event");
  pe_expect_whole(1, "pe_s3");
  $display(
      "pe_s3: %0d gap records, %0d beats dropped from memory, %0d gap events and %0d undelivered beats at pe0 (make test)",
      crn_model_query(0, QGapCount), crn_model_query(0, QDropCount), crn_model_pe_query(0, PqGapEvents),
      crn_model_pe_query(0, PqUndelivered));
endtask

// (6) every module babbling at its event cap: streams to memory and to the engines keep their rates,
// with two copies per engine or, with +one_copy, one
task automatic test_pe_babble();
  int copies[A] = '{0, -1, -1, 0, 1, -1, -1, 1};
  longint unsigned window = 8000;
  pe_sample_t b0;
  pe_sample_t b1;
  pe_sample_t w0;
  pe_sample_t w1;
  int mask = 8'h99;
  void'($value$plusargs("window=%d", window));
  if ($test$plusargs("one_copy")) begin
    copies[3] = -1;
    copies[7] = -1;
    mask = 8'h11;
  end
  set_max_cycles(3 * window + 60000);
  pe_live();
  reset_dut();
  wait_link_credits();
  memory_mood(40, 120, 100, 1, 1);
  pe_setup(copies);
  for (int s = 0; s < A; s++) begin
    acq_h[s].backlog_limit = 64;
    stream_start(s);
  end
  start_event_drain();
  repeat (1500) @(posedge clk);
  b0 = pe_sample();
  repeat (window) @(posedge clk);
  b1 = pe_sample();
  for (int s = 0; s < A; s++) for (int c = 0; c < 3; c++) acq_h[s].event_left[c] = 1 << 30;
  repeat (500) @(posedge clk);
  w0 = pe_sample();
  repeat (window) @(posedge clk);
  w1 = pe_sample();
  pe_compare("pe_babble", b0, b1, w0, w1, mask, 0.02);
  for (int e = 0; e < P; e++)
    $display("pe_babble: pe%0d took %.4f control flits per cycle while every module babbled (make test)", e,
             rate_of(w0.events[e], w1.events[e], w1.at - w0.at));
  for (int s = 0; s < A; s++) for (int c = 0; c < 3; c++) acq_h[s].event_left[c] = 0;
  pe_stop_streams(8'hff);
  stop_event_drain();
  wait_quiet();
  pe_finish();
  for (int s = 0; s < A; s++) if (copies[s] >= 0) pe_expect_whole(s, "pe_babble");
endtask

// tests of the processing egress; `known` is 0 for any other name
task automatic run_test_pe(string name, output bit known);
  known = 1;
  // a process per test, as in run_test
  case (name)
    "pe_full_rate":
    fork
      test_pe_full_rate();
    join
    "pe_slow":
    fork
      test_pe_slow();
    join
    "pe_preempt":
    fork
      test_pe_preempt();
    join
    "pe_r2":
    fork
      test_pe_r2();
    join
    "pe_s3":
    fork
      test_pe_s3();
    join
    "pe_babble":
    fork
      test_pe_babble();
    join
    default: known = 0;
  endcase
endtask
