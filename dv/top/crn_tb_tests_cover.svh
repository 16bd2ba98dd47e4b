// gap records whose run ends at the stop of its stream
localparam int GapEndStop = 2;

function automatic longint gap_records_to_stop();
  return crn_model_gap_path(0, GapEndStop) + crn_model_gap_path(1, GapEndStop);
endfunction

// three streams behind stalled memory ports, stopped at a segment boundary while their runs of
// dropped beats are open: by the module after a flush, by the post-trigger count and by a register
task automatic test_cover_gap_stop();
  int ports[3];
  int first = $urandom_range(M - 1);
  int post = 64 * (5 + $urandom_range(2)) - 1;
  longint unsigned stall = 5000;
  longint unsigned start;
  longint before_stop = gap_records_to_stop();
  longint before_barrier_stop = crn_model_gap_path(1, GapEndStop);
  set_max_cycles(80000);
  // the length of a packet is drawn while the link is idle, so it is set before the reset
  for (int s = 0; s < 3; s++) begin
    acq_h[s].pkt_min = 64;
    acq_h[s].pkt_max = 64;
  end
  reset_dut();
  wait_link_credits();
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < 3; s++) begin
    ports[s] = (first + s) % M;
    crn_model_allow_gaps(s, 1);
    stream_config(s, ports[s], 64'h0400_0000 + 64'h10_0000 * longint'(s), 64 * 1024,
                  s == 1 ? post : 0);
  end
  for (int s = 0; s < 3; s++) stream_arm(s);
  // packets of 64 beats keep to the segments, and the trigger beat starts one, so every stop ends a
  // segment. A run is open at such a stop, because the segment before it is cut short or dropped.
  acq_h[1].mark_on_trigger = 1;
  acq_h[1].mark_modulo = 64;
  acq_h[1].mark_phase = 0;
  for (int s = 0; s < 3; s++) stream_start(s);
  repeat (1000 + $urandom_range(500)) @(posedge clk);

  // the buffers fill some 650 cycles into the stall, and from then on every segment is cut short or
  // dropped
  start = cycle;
  for (int s = 0; s < 3; s++) mem_h[ports[s]].add_stall(cycle + 1, stall);
  repeat (1000 + $urandom_range(200)) @(posedge clk);
  u_trig.fire(1);
  repeat (300 + $urandom_range(200)) @(posedge clk);
  acq_h[0].send_barrier(1);
  while (acq_h[0].ctl_q.size() > 0) @(posedge clk);
  stop_bulk(2);
  while (!acq_h[2].idle()) @(posedge clk);
  repeat (20) @(posedge clk);
  reg_write(stream_reg(RegStrControl, 2), 32'h2);
  crn_model_barrier(2, 0, BarSrcRegister, 0);
  repeat (600 + $urandom_range(300)) @(posedge clk);
  acq_h[0].ctl_pos = 0;
  acq_h[0].send_barrier(0);
  while (acq_h[0].ctl_q.size() > 0) @(posedge clk);
  acq_h[0].ctl_pos = -1;
  stop_bulk(0);
  while (crn_model_query(1, QState) != StStopping && cycle - start < stall - 1000) @(posedge clk);
  tb_check(cycle - start < stall - 1000, $sformatf(
           "cover_gap_stop: the stops came %0d cycles into a %0d-cycle stall", cycle - start, stall
           ));

  wait_stream_done(0, 1, 40000);
  wait_stream_done(0, 0, 40000);
  wait_stream_done(1, 0, 40000);
  wait_stream_done(2, 0, 40000);
  stop_bulk(1);
  wait_quiet();
  for (int s = 0; s < 3; s++) begin
    check_stream_record(s, s == 1);
    check_discards(s);
    tb_check(crn_model_query(s, QGapCount) > 0, $sformatf(
             "cover_gap_stop: stream %0d dropped nothing in a %0d-cycle stall", s, stall));
  end
  tb_check(gap_records_to_stop() - before_stop == 3, $sformatf(
           "cover_gap_stop: %0d gap records ended at the stop of their stream, expected one for each of 3",
           gap_records_to_stop() - before_stop
           ));
  for (int s = 0; s < 3; s++) readback_ring(s);
  $display(
      "cover_gap_stop: ports %0d %0d %0d, gap records %0d %0d %0d, beats dropped %0d %0d %0d, %0d records ended at a stop, %0d of them begun after a barrier",
      ports[0], ports[1], ports[2], crn_model_query(0, QGapCount), crn_model_query(1, QGapCount),
      crn_model_query(2, QGapCount), crn_model_query(0, QDropCount), crn_model_query(1, QDropCount
      ), crn_model_query(2, QDropCount), gap_records_to_stop() - before_stop, crn_model_gap_path(
      1, GapEndStop) - before_barrier_stop);
endtask

// gap events after every beat position of a packet of another stream on the same link: two copies
// on each engine, engines that free entries slowly or hold back their bulk credits for a while
task automatic test_cover_pe_gap_position();
  localparam int MaxPacket = 16;
  int copies[A] = '{0, 0, 1, 1, -1, -1, -1, -1};
  int seen[MaxPacket];
  int scanned[P];
  bit freeze[P];
  int target[P];
  int phases = 0;
  bit missing;
  longint unsigned start;
  longint unsigned limit = 150000;
  void'($value$plusargs("limit=%d", limit));
  set_max_cycles(limit + 60000);
  pe_live();
  reset_dut();
  wait_link_credits();
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < A; s++) crn_model_allow_gaps(s, 0);
  for (int s = 0; s < 4; s++)
    pe_stream_config(s, s / 2, copies[s], 64'h0500_0000 + 64'h10_0000 * longint'(s), 64 * 1024);
  for (int s = 0; s < 4; s++) pe_stream_arm(s);
  for (int s = 0; s < 4; s++) stream_start(s);
  for (int k = 0; k < MaxPacket; k++) seen[k] = 0;
  for (int e = 0; e < P; e++) scanned[e] = pe_h[e].ctl_log.size();

  start = cycle;
  do begin
    longint unsigned phase_end;
    int wanted[$];
    for (int k = 1; k < MaxPacket; k++) if (seen[k] == 0) wanted.push_back(k);

    // a new pace for each engine and stream
    for (int e = 0; e < P; e++) begin
      pe_h[e].drain_num = 1;
      pe_h[e].drain_den = 2 + $urandom_range(3);
      pe_h[e].delay_min = $urandom_range(10);
      pe_h[e].delay_max = pe_h[e].delay_min + $urandom_range(40);
      pe_h[e].withhold_bulk = 0;
      freeze[e] = $urandom_range(1) == 0;
      target[e] = wanted[$urandom_range(wanted.size()-1)];
    end
    for (int s = 0; s < 4; s++) acq_h[s].rate_num = 3 + $urandom_range(2);

    // A frozen engine withholds its bulk credits once the credits the switch holds take the
    // packet on its link to the target beat. The other copy then falls behind and its gap events
    // arrive inside that packet.
    phase_end = cycle + 1000 + $urandom_range(1000);
    while (cycle < phase_end) begin
      @(posedge clk);
      for (int e = 0; e < P; e++)
      if (freeze[e] && !pe_h[e].withhold_bulk && pe_h[e].in_pkt &&
            pe_h[e].pkt_beats + pe_h[e].bulk_held == target[e])
        pe_h[e].withhold_bulk = 1;
    end
    phases++;
    for (int e = 0; e < P; e++) begin
      for (int i = scanned[e]; i < pe_h[e].ctl_log.size(); i++) begin
        crn_ctl_msg_t m = pe_h[e].ctl_log[i].msg;
        int position = pe_h[e].ctl_log[i].position;
        if (m.opcode == OpGapEvent && position > 0 && position < MaxPacket) seen[position]++;
      end
      scanned[e] = pe_h[e].ctl_log.size();
    end
    missing = 0;
    for (int k = 1; k < MaxPacket; k++) if (seen[k] == 0) missing = 1;
  end while (missing && cycle - start < limit);

  // the engines catch up and every copy is checked against the model
  pe_live();
  for (int s = 0; s < 4; s++) acq_h[s].rate_num = 5;
  repeat (3000) @(posedge clk);
  pe_stop_streams(8'h0f);
  wait_quiet();
  pe_finish();
  for (int k = 1; k < MaxPacket; k++)
    tb_check(
        seen[k] > 0, $sformatf(
        "cover_pe_gap_position: no gap event after beat %0d of a packet in %0d phases", k, phases));
  for (int s = 0; s < 4; s++)
    tb_check(crn_model_pe_query(s, PqGapEvents) > 0, $sformatf(
             "cover_pe_gap_position: the copy of stream %0d to pe%0d lost nothing", s, copies[s]));
  $display(
      "cover_pe_gap_position: %0d phases, gap events after beats 1 to 15: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
      phases, seen[1], seen[2], seen[3], seen[4], seen[5], seen[6], seen[7], seen[8], seen[9],
      seen[10], seen[11], seen[12], seen[13], seen[14], seen[15]);
endtask

// tests that reach cover bins no other test reaches; `known` is 0 for any other name
task automatic run_test_cover(string name, output bit known);
  known = 1;
  // a process per test, as in run_test
  case (name)
    "cover_gap_stop":
    fork
      test_cover_gap_stop();
    join
    "cover_pe_gap_position":
    fork
      test_cover_pe_gap_position();
    join
    default: known = 0;
  endcase
endtask
