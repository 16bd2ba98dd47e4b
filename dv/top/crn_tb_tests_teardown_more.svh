// trigger beat of the post-trigger cases, counted from the arm, and the segment of their hand-over
localparam int TmTrigBeat = 156;
localparam int TmHandSegment = 4;
localparam int TmReasonBusy = 5;
localparam int TmSetStreams = 4;

// the disabled entry committed `low` to `high` beats into a segment, its other fields written
// ahead so that only the commit falls at the phase; returns the model's hand-over
task automatic tm_commit_disable(int s, logic [31:0] cfg_on, int low, int high, string label,
                                 output longint unsigned h);
  longint unsigned arm = crn_model_query(s, QArmSeq);
  longint unsigned at_commit;
  longint unsigned offset;
  reg_write(stream_reg(RegStrCfg, s), cfg_on & ~32'h1);
  mc_wait_phase(s, low, high);
  reg_write(stream_reg(RegStrCommit, s), 32'd1);
  at_commit = crn_model_query(s, QAccepted);
  h = longint'(crn_model_disable(s));
  offset = (at_commit - arm) % 64;
  $display(
      "%s: stream %0d commit of the disabled entry %0d beats into segment %0d, hand-over at beat %0d",
      label, s, offset, (at_commit - arm) / 64, h - arm);
  // the switch takes the commit a few beats after the model, so both place it in the same segment
  // only away from the segment's ends
  tb_check(offset >= 10 && offset <= 54, $sformatf(
           "%s: the commit fell %0d beats into a segment, outside the 10 to 54 the case needs",
           label,
           offset
           ));
endtask

// stop completions of stream s since `from`, waited for until `want` came or the time ran out
task automatic tm_wait_stop_dones(int s, int from, int want, longint unsigned timeout,
                                  output int dones, output int with_tag);
  longint unsigned start = cycle;
  do begin
    @(posedge clk);
    dones = td_stop_dones(s, from, with_tag);
  end while (dones < want && cycle - start < timeout);
  repeat (200) @(posedge clk);
  dones = td_stop_dones(s, from, with_tag);
endtask

// the stream's accepted count, its record and its discards against the model
task automatic tm_check_end(int s, longint unsigned want_accepted, bit trigger, string label);
  tb_check(crn_model_query(s, QAccepted) == want_accepted, $sformatf(
           "%s: stream %0d: the model accepted %0d beats, the case expects %0d",
           label,
           s,
           crn_model_query(
               s, QAccepted
           ),
           want_accepted
           ));
  check_stream_record(s, trigger);
  check_discards(s);
  tb_check(crn_model_query(s, QDiscard) > 0, $sformatf(
           "%s: stream %0d: no beat was sent after the end, so discarding went unchecked", label, s
           ));
endtask

// two new circuits on the port, written ahead and committed in turn: the second gives `reason`
task automatic tm_commit_pair(int port, int reason, string label, output bit placed);
  logic [31:0] status;
  bit accepted;
  td_commit_decided(1, $sformatf("%s, first new circuit", label), accepted);
  placed = accepted;
  if (accepted) begin
    crn_model_configure(1, port, 64'h2000_0000, 16 * 1024, 0);
    rings[1].used  = 1;
    rings[1].port  = port;
    rings[1].base  = 64'h2000_0000;
    rings[1].size  = 16 * 1024;
    rings[1].post  = 0;
    rings[1].slots = 27;
  end
  reg_write(stream_reg(RegStrCommit, 2), 32'd1);
  mc_commit_wait(2, reason, status);
endtask

// stream 0 on a stalled port gets the disabled entry with several segments of its writes owed. The
// stop must wait for them, and the retiring context must keep a second new circuit off the port
// until they are acknowledged
task automatic test_teardown_stall();
  int port = $urandom_range(M - 1);
  logic [31:0] cfg_on = 32'd27 << 8 | 32'(port) << 1 | 32'd1;
  longint unsigned arm;
  longint unsigned h;
  longint unsigned stall_end;
  longint unsigned owed;
  int log_from;
  int dones;
  int with_tag;
  int state;
  bit placed;
  logic [31:0] done;
  mc_entry_t none;
  set_max_cycles(60000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < 3; s++) crn_model_allow_gaps(s, 0);
  stream_config(0, port, 64'h1000_0000, 16 * 1024, 0);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);

  // the two new circuits are written ahead, so that only their commits fall in the stall
  for (int s = 1; s < 3; s++) begin
    longint unsigned base = 64'h1000_0000 * longint'(s + 1);
    reg_write(stream_reg(RegStrCfg, s), cfg_on);
    reg_write(stream_reg(RegStrRingBaseLo, s), base[31:0]);
    reg_write(stream_reg(RegStrRingBaseHi, s), 32'(base[37:32]));
    reg_write(stream_reg(RegStrRingSizeLo, s), 32'(16 * 1024));
    reg_write(stream_reg(RegStrRingSizeHi, s), 32'd0);
    reg_write(stream_reg(RegStrPostCount, s), 32'd0);
  end

  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 128) @(posedge clk);
  mem_h[port].add_stall(cycle + 1, 520);
  stall_end = cycle + 521;
  repeat (230) @(posedge clk);
  log_from = acq_h[0].rx_log.size();
  tm_commit_disable(0, cfg_on, 12, 44, "teardown_stall", h);

  // the hand-over comes inside the stall with several segments still owed
  while (crn_model_query(0, QAccepted) < h && cycle < stall_end) @(posedge clk);
  owed = h - crn_model_query(0, QAcked);
  $display(
      "teardown_stall: hand-over at beat %0d in cycle %0d, %0d cycles before the stall ends, %0d beats owed",
      h - arm, cycle, stall_end - cycle, owed);
  tb_check(cycle + 40 < stall_end && owed >= 128, $sformatf(
           "teardown_stall: the hand-over came %0d cycles before the stall's end with %0d beats owed, the case needs a backlog of two segments",
           longint'(stall_end) - longint'(cycle),
           owed
           ));
  // the model counts a beat when it is sent, the stream a few cycles later
  repeat (30) @(posedge clk);
  stream_state(0, state);
  tb_check(state == StStopping, $sformatf(
           "teardown_stall: stream 0 state %0d after the hand-over, expected Stopping", state));

  // the retiring context still counts on the port
  tm_commit_pair(port, ReasonPortCircuits, "teardown_stall, writes owed", placed);
  reg_read(ra(RegStreamDone), done);
  tb_check(!done[0], $sformatf(
           "teardown_stall: the stop completed with %0d of %0d covered beats acknowledged",
           crn_model_query(
               0, QAcked
           ) - arm,
           h - arm
           ));
  tb_check(crn_model_query(0, QAcked) < h, $sformatf(
           "teardown_stall: every covered write was acknowledged before the second commit was decided, so the case was not placed"
           ));

  // the stop completes once the writes are acknowledged, and the context is then freed
  tm_wait_stop_dones(0, log_from, 1, 20000, dones, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "teardown_stall: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
           dones,
           with_tag
           ));
  mc_wait_done(0, 0);
  repeat (8) @(posedge clk);
  reg_write(stream_reg(RegStrCommit, 2), 32'd1);
  mc_commit_wait(2, ReasonNone, done);
  crn_model_configure(2, port, 64'h3000_0000, 16 * 1024, 0);
  rings[2].used  = 1;
  rings[2].port  = port;
  rings[2].base  = 64'h3000_0000;
  rings[2].size  = 16 * 1024;
  rings[2].post  = 0;
  rings[2].slots = 27;

  stop_bulk(0);
  wait_quiet();
  tm_check_end(0, h, 0, "teardown_stall");
  readback_ring(0);
  if (placed) td_run_new(1, 2, 0, none);
endtask

// one acquisition of the post-trigger cases: the post-trigger stop due `delta` beats from the
// hand-over, and with `extra` 1 a module stop or with 2 a register stop at the hand-over
task automatic tm_post_case(int port, int delta, int extra, string label);
  longint unsigned base = 64'h1000_0000;
  logic [31:0] cfg_on = 32'd27 << 8 | 32'(port) << 1 | 32'd1;
  int post = 256 - TmTrigBeat - 1 + delta;
  longint unsigned arm;
  longint unsigned h;
  longint unsigned trig_addr;
  int log_from;
  int dones;
  int with_tag;
  int want_dones = extra != 0 ? 2 : 1;
  stream_config(0, port, base, 16 * 1024, post);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  acq_h[0].arm_tx = acq_h[0].tx;
  acq_h[0].mark_modulo = 1 << 20;
  acq_h[0].mark_phase = TmTrigBeat;
  acq_h[0].mark_on_trigger = 1;
  u_trig.fire(1);
  repeat (30) @(posedge clk);
  acq_h[0].mark_on_trigger = 0;
  tb_check(acq_h[0].mark_pending, $sformatf("%s: the trigger did not reach module 0", label));

  // with a stop at the hand-over the module sends exactly the beats before it, then pauses
  start_bulk(0, extra != 0 ? 64 * TmHandSegment : -1);
  while (crn_model_query(0, QAccepted) < arm + 64 * (TmHandSegment - 1)) @(posedge clk);
  log_from = acq_h[0].rx_log.size();
  tm_commit_disable(0, cfg_on, 12, 40, label, h);
  tb_check(h == arm + 64 * TmHandSegment, $sformatf(
           "%s: hand-over at beat %0d, the case needs it at %0d", label, h - arm, 64 * TmHandSegment
           ));
  if (extra == 1) begin
    int delay = $urandom_range(0, 2);
    while (acq_h[0].tx - acq_h[0].arm_tx < 64 * TmHandSegment) @(posedge clk);
    repeat (delay) @(posedge clk);
    acq_h[0].send_barrier(0);
    $display("%s: module stop sent %0d cycles after the last beat before the hand-over", label,
             delay);
  end else if (extra == 2) begin
    while (!acq_h[0].idle()) @(posedge clk);
    reg_write(stream_reg(RegStrControl, 0), 32'h2);
    crn_model_barrier(0, 0, BarSrcRegister, 0);
  end
  if (extra != 0) begin
    repeat (40) @(posedge clk);
    start_bulk(0, -1);
  end

  repeat (600) @(posedge clk);
  tm_wait_stop_dones(0, log_from, want_dones, 20000, dones, with_tag);
  tb_check(dones == want_dones && with_tag == (extra == 1 ? 1 : 0), $sformatf(
           "%s: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected %0d (%0d)",
           label,
           dones,
           with_tag,
           want_dones,
           extra == 1 ? 1 : 0
           ));
  mc_wait_done(0, 0);
  stop_bulk(0);
  wait_quiet();

  // the record is that of this acquisition, whose first beat went to the ring's base
  tm_check_end(0, delta < 0 ? h + longint'(delta) : h, 1, label);
  reg_read64(RegStrTrigAddrLo, 0, trig_addr);
  tb_check(crn_model_query(0, QTrigSeq) == arm + TmTrigBeat && trig_addr == base + 64 * TmTrigBeat,
           $sformatf(
           "%s: trigger beat %0d after the arm at ring address %h, expected beat %0d at %h",
           label,
           crn_model_query(
               0, QTrigSeq
           ) - arm,
           trig_addr,
           TmTrigBeat,
           base + 64 * TmTrigBeat
           ));
  readback_ring(0);
endtask

// stream 0 Triggered when the disabled entry is handed over, with the post-trigger stop due one
// beat before, at and one beat after the hand-over, then with a module and a register stop there.
// Every case after the first commits an enabled entry again and arms
task automatic test_teardown_post();
  int port = $urandom_range(M - 1);
  set_max_cycles(90000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  tm_post_case(port, -1, 0, "teardown_post, post-trigger stop one beat before");
  tm_post_case(port, 0, 0, "teardown_post, post-trigger stop at the hand-over");
  tm_post_case(port, 1, 0, "teardown_post, post-trigger stop one beat after");
  tm_post_case(port, 40, 1, "teardown_post, module stop at the hand-over");
  tm_post_case(port, 40, 2, "teardown_post, register stop at the hand-over");
  tm_post_case(port, 0, 1, "teardown_post, module and post-trigger stop at the hand-over");
endtask

// stream 0 with a copy to an engine gets the disabled entry: the copy ends with the last beat
// before the hand-over in whole packets, and the copy can be committed to that engine again
task automatic test_teardown_pe();
  int port = $urandom_range(M - 1);
  int engine = $urandom_range(P - 1);
  logic [31:0] cfg_on = 32'd27 << 8 | 32'h8 | 32'(engine) << 4 | 32'(port) << 1 | 32'd1;
  longint unsigned h;
  longint unsigned arm;
  int log_from;
  int dones;
  int with_tag;
  set_max_cycles(80000);
  mc_begin();
  pe_live();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  pe_stream_config(0, port, engine, 64'h1000_0000, 16 * 1024);
  pe_stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 64 * $urandom_range(2, 5)) @(posedge clk);
  log_from = acq_h[0].rx_log.size();
  tm_commit_disable(0, cfg_on, 12, 44, "teardown_pe", h);
  repeat (800) @(posedge clk);
  tm_wait_stop_dones(0, log_from, 1, 20000, dones, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "teardown_pe: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
           dones,
           with_tag
           ));
  mc_wait_done(0, 0);
  stop_bulk(0);
  wait_quiet();
  pe_check_all();
  tb_check(pe_h[engine].last_tx[0] == longint'(h) - 1, $sformatf(
           "teardown_pe: the copy to pe%0d ends at beat %0d, the last beat before the hand-over is %0d",
           engine,
           pe_h[engine].last_tx[0],
           h - 1
           ));
  pe_expect_whole(0, "teardown_pe");
  tm_check_end(0, h, 0, "teardown_pe");
  readback_ring(0);

  // the copy's context is free again, so the same engine takes the stream once more
  pe_stream_config(0, port, engine, 64'h1100_0000, 16 * 1024);
  pe_stream_arm(0);
  start_bulk(0, 300);
  while (!acq_h[0].idle()) @(posedge clk);
  mc_stop(0);
  wait_quiet();
  check_stream_record(0, 0);
  readback_ring(0);
  $display("teardown_pe: memory port %0d, pe%0d, %0d beats before the hand-over", port, engine,
           h - arm);
endtask

// eight streams, two on every memory port, under requester traffic and memory stalls; each gets
// the disabled entry at a random time, and some are enabled and armed again and stopped later
task automatic test_teardown_random();
  int order[A];
  bit again[A];
  longint unsigned h[A];
  int log_from[A];
  int dones;
  int with_tag;
  logic [31:0] cfg_on;
  set_max_cycles(200000);
  mc_begin();
  memory_mood(30, 150, 90, 1, 1);
  for (int s = 0; s < A; s++) begin
    crn_model_allow_gaps(s, 0);
    order[s] = s;
    again[s] = $urandom_range(1);
  end
  order.shuffle();
  for (int s = 0; s < A; s++)
    stream_config(s, s / 2, 64'h0100_0000 * longint'(s % 2 + 1) + 64'h10_0000 * longint'(s),
                  16 * 1024, 0);
  for (int s = 0; s < A; s++) stream_arm(s);
  for (int r = 0; r < 3; r++) requester_traffic(r, 600, 0);
  for (int s = 0; s < A; s++) start_bulk(s, -1);

  for (int k = 0; k < A; k++) begin
    int s = order[k];
    cfg_on = 32'd27 << 8 | 32'(s / 2) << 1 | 32'd1;
    repeat ($urandom_range(0, 700)) @(posedge clk);
    log_from[s] = acq_h[s].rx_log.size();
    tm_commit_disable(s, cfg_on, 10, 46, "teardown_random", h[s]);
  end

  for (int k = 0; k < A; k++) begin
    int s = order[k];
    tm_wait_stop_dones(s, log_from[s], 1, 30000, dones, with_tag);
    tb_check(dones == 1 && with_tag == 0, $sformatf(
             "teardown_random: module %0d got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
             s,
             dones,
             with_tag
             ));
    mc_wait_done(s, 0);
    stop_bulk(s);
    while (!acq_h[s].idle()) @(posedge clk);
    repeat (30) @(posedge clk);
    tb_check(crn_model_query(s, QAccepted) == h[s], $sformatf(
             "teardown_random: stream %0d: the model accepted %0d beats, its hand-over is at %0d",
             s,
             crn_model_query(
                 s, QAccepted
             ),
             h[s]
             ));
    check_discards(s);

    // enabled and armed again at once, which takes over the context if it still retires
    if (again[s]) begin
      repeat (20) @(posedge clk);
      stream_config(s, s / 2,
                    64'h0100_0000 * longint'(s % 2 + 1) + 64'h10_0000 * longint'(s) + 64'h8000,
                    16 * 1024, 0);
      stream_arm(s);
      start_bulk(s, 200 + $urandom_range(400));
    end
  end

  for (int s = 0; s < A; s++) begin
    if (!again[s]) continue;
    while (!acq_h[s].idle()) @(posedge clk);
    mc_stop(s);
  end
  wait_requesters(100000);
  no_stalls();
  wait_quiet();
  for (int s = 0; s < A; s++) begin
    check_stream_record(s, 0);
    readback_ring(s);
  end
  $display("teardown_random: order %p, enabled again %p", order, again);
endtask

// stream 0 with rings on two memory ports loses one of them to its port's containment and goes
// on writing the other, then gets the disabled entry. Its stop covers the hand-over and completes
// with the error of the lost ring, and both ports then take two new ring sets
task automatic test_teardown_lost();
  int a = $urandom_range(M - 1);
  int b = (a + 1 + $urandom_range(M - 2)) % M;
  int mask = 1 << a | 1 << b;
  mc_entry_t both = mc_entry(mask, 64'h1000_0000, 16 * 1024, 27);
  mc_entry_t next;
  longint unsigned arm;
  longint unsigned lost_at;
  longint unsigned h;
  int log_from;
  int dones;
  int with_tag;
  bit accepted[3];
  set_max_cycles(150000);
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < 3; s++) crn_model_allow_gaps(s, 0);
  mc_commit(0, both);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 64 * $urandom_range(2, 4)) @(posedge clk);
  mc_reset_memory(b);
  lost_at = crn_model_query(0, QAccepted);
  lost_expect_lost(0, 1 << b, "after the containment of its port");
  while (crn_model_query(0, QAccepted) < lost_at + 64) @(posedge clk);

  log_from = acq_h[0].rx_log.size();
  tm_commit_disable(0, 32'd27 << 8 | 32'h20 | 32'd1, 12, 44, "teardown_lost", h);
  repeat (800) @(posedge clk);
  tm_wait_stop_dones(0, log_from, 1, 20000, dones, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "teardown_lost: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
           dones,
           with_tag
           ));
  tb_check(crn_model_query(0, QErrorFrom) >= 0 && crn_model_query(0, QErrorFrom) < longint'(h),
           $sformatf(
           "teardown_lost: the model marks stream 0 at %0d, so the disable stop covering %0d does not fail as the case needs",
           crn_model_query(
               0, QErrorFrom
           ),
           h
           ));
  mc_wait_done(0, 0);
  stop_bulk(0);
  wait_quiet();
  tb_check(crn_model_query(0, QAccepted) == h, $sformatf(
           "teardown_lost: the model accepted %0d beats, its hand-over is at %0d",
           crn_model_query(
               0, QAccepted
           ),
           h
           ));
  mc_check_record(0, 0);
  mc_check_rings(0);
  check_discards(0);
  mc_readback(0, mc[0]);

  next = mc_entry(mask, 64'h2000_0000, 16 * 1024, 27);
  td_commit_set(1, next, accepted[1]);
  next = mc_entry(mask, 64'h3000_0000, 16 * 1024, 27);
  if (accepted[1]) td_commit_set(2, next, accepted[2]);
  if (accepted[1] && accepted[2]) td_run_new(1, 2, 1, next);
  $display(
      "teardown_lost: rings on memory ports %0d and %0d, port %0d cleared by beat %0d, hand-over at beat %0d",
      a, b, b, lost_at - arm, h - arm);
endtask

// stream 0 has an accepted disabled entry waiting for its segment boundary when its only memory
// port fails. The stream is torn down and stopped by its containment stop, which completes with
// an error and sends no message, and no disable stop is placed
task automatic test_teardown_contain_wait();
  int port = $urandom_range(M - 1);
  int other = (port + 1 + $urandom_range(M - 2)) % M;
  logic [31:0] cfg_on = 32'd27 << 8 | 32'(port) << 1 | 32'd1;
  logic [31:0] status;
  longint unsigned arm;
  longint unsigned h;
  longint unsigned at;
  longint unsigned at_fence;
  int log_from;
  int dones;
  int with_tag;
  set_max_cycles(120000);
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  stream_config(0, port, 64'h1000_0000, 16 * 1024, 0);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 64 * $urandom_range(2, 4)) @(posedge clk);
  log_from = acq_h[0].rx_log.size();
  tm_commit_disable(0, cfg_on, 10, 16, "teardown_contain_wait", h);
  repeat (12) @(posedge clk);
  reg_read(stream_reg(RegStrCommitStatus, 0), status);
  tb_check(status[0] && !status[1], $sformatf(
           "teardown_contain_wait: COMMIT_STATUS %h before the fence, the case needs the disabled entry accepted and waiting",
           status
           ));

  contain_break_mem(port, 0, at);
  while (cycle < at + 2) @(posedge clk);
  at_fence = crn_model_query(0, QAccepted);
  mc_lose_port(port, at + 2);
  tb_check(at_fence + 8 <= h, $sformatf(
           "teardown_contain_wait: the fence came %0d beats before the hand-over, the case needs 8 or more",
           longint'(h) - longint'(at_fence)
           ));
  contain_wait_sequence(PortMemNum + port);
  contain_wait_done(0, 0);
  stop_bulk(0);
  while (!acq_h[0].idle()) @(posedge clk);
  repeat (300) @(posedge clk);
  dones = td_stop_dones(0, log_from, with_tag);
  tb_check(dones == 0, $sformatf(
           "teardown_contain_wait: module 0 got %0d OpStopDone (%0d with a tag other than 0) after the fence, expected none",
           dones,
           with_tag
           ));
  contain_check_torn_stream(0, port);
  reg_read(stream_reg(RegStrCommitStatus, 0), status);
  tb_check(!status[0], $sformatf(
           "teardown_contain_wait: COMMIT_STATUS %h after the containment stop, expected nothing pending",
           status
           ));

  // an arm is ignored until an enabled entry is committed again
  reg_write(stream_reg(RegStrControl, 0), 32'd1);
  repeat (10) @(posedge clk);
  reg_read(stream_reg(RegStrStatus, 0), status);
  tb_check(status[2:0] == StStopped, $sformatf(
           "teardown_contain_wait: STATUS %h after an arm of the torn-down stream, expected Stopped",
           status
           ));
  stream_config(0, other, 64'h1800_0000, 16 * 1024, 0);
  mc_torn[0] = 1;
  $display(
      "teardown_contain_wait: memory port %0d fenced %0d beats before the hand-over at beat %0d",
      port, h - at_fence, h - arm);
endtask

// the disabled entry committed with the link quiet `sent` beats after the arm, which ends the
// acquisition at once on a segment start and otherwise when the link resumes
task automatic tm_quiet_case(int port, int sent, string label);
  logic [31:0] cfg_on = 32'd27 << 8 | 32'(port) << 1 | 32'd1;
  logic [31:0] done;
  longint unsigned arm;
  longint unsigned h;
  int log_from;
  int dones;
  int with_tag;
  int state;
  stream_config(0, port, 64'h1000_0000, 16 * 1024, 0);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  if (sent > 0) begin
    start_bulk(0, sent);
    while (!acq_h[0].idle()) @(posedge clk);
    repeat (30) @(posedge clk);
  end
  log_from = acq_h[0].rx_log.size();
  reg_write(stream_reg(RegStrCfg, 0), cfg_on & ~32'h1);
  reg_write(stream_reg(RegStrCommit, 0), 32'd1);
  h = longint'(crn_model_disable(0));
  tb_check(h == arm + 64 * ((sent + 63) / 64), $sformatf(
           "%s: the model hands over at beat %0d, expected the next segment start %0d",
           label,
           h - arm,
           64 * ((sent + 63) / 64)
           ));
  repeat (400) @(posedge clk);
  stream_state(0, state);
  reg_read(ra(RegStreamDone), done);
  if (sent % 64 != 0) begin
    tb_check(state == StArmed && !done[0], $sformatf(
             "%s: state %0d and STREAM_DONE %h with the link quiet %0d beats into a segment, expected Armed and no stop",
             label,
             state,
             done,
             sent % 64
             ));
    start_bulk(0, -1);
    while (crn_model_query(0, QAccepted) < h) @(posedge clk);
  end
  tm_wait_stop_dones(0, log_from, 1, 20000, dones, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "%s: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
           label,
           dones,
           with_tag
           ));
  mc_wait_done(0, 0);
  start_bulk(0, 100);
  while (!acq_h[0].idle()) @(posedge clk);
  stop_bulk(0);
  wait_quiet();
  tm_check_end(0, h, 0, label);
  readback_ring(0);
endtask

// a register stop with the link quiet mid-segment and the port stalled, so the stream stays in
// Stopping off a segment start, then the disabled entry. It must wait for the stop, so an enabled
// entry committed meanwhile is refused with RejBusy, and once stopped the stream takes it and a
// new enabled entry is accepted and armed
task automatic tm_stopping_case(int port, string label);
  logic [31:0] cfg_on = 32'd27 << 8 | 32'(port) << 1 | 32'd1;
  logic [31:0] status;
  logic [31:0] done;
  longint unsigned arm;
  longint unsigned stall_end;
  int log_from;
  int dones;
  int with_tag;
  int state;
  stream_config(0, port, 64'h1000_0000, 16 * 1024, 0);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  mem_h[port].add_stall(cycle + 1, 900);
  stall_end = cycle + 901;
  start_bulk(0, 64 + $urandom_range(10, 50));
  while (!acq_h[0].idle()) @(posedge clk);
  repeat (30) @(posedge clk);
  log_from = acq_h[0].rx_log.size();
  reg_write(stream_reg(RegStrControl, 0), 32'h2);
  crn_model_barrier(0, 0, BarSrcRegister, 0);
  stream_state(0, state);
  tb_check(state == StStopping, $sformatf(
           "%s: state %0d after the register stop, expected Stopping", label, state));

  reg_write(stream_reg(RegStrCfg, 0), cfg_on & ~32'h1);
  reg_write(stream_reg(RegStrCommit, 0), 32'd1);
  void'(crn_model_disable(0));
  reg_write(stream_reg(RegStrCfg, 0), cfg_on);
  reg_write(stream_reg(RegStrCommit, 0), 32'd1);
  repeat (100) @(posedge clk);
  reg_read(stream_reg(RegStrCommitStatus, 0), status);
  reg_read(ra(RegStreamDone), done);
  tb_check(cycle + 50 < stall_end && !done[0], $sformatf(
           "%s: STREAM_DONE %h %0d cycles before the stall ends, the case needs the stop open",
           label,
           done,
           longint'(stall_end) - longint'(cycle)
           ));
  tb_check(status[0] && status[1] && status[5:2] == 4'(TmReasonBusy), $sformatf(
           "%s: COMMIT_STATUS %h while the stop is open off a segment start, expected the disabled entry pending and the second commit refused with RejBusy",
           label,
           status
           ));
  mc_commit_wait(0, TmReasonBusy, status);
  tm_wait_stop_dones(0, log_from, 1, 20000, dones, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "%s: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
           label,
           dones,
           with_tag
           ));
  mc_wait_done(0, 0);
  wait_quiet();
  check_stream_record(0, 0);

  // an arm is ignored under the disabled entry, and a new enabled entry is taken and armed
  reg_write(stream_reg(RegStrControl, 0), 32'd1);
  repeat (10) @(posedge clk);
  stream_state(0, state);
  tb_check(state == StStopped, $sformatf(
           "%s: state %0d after an arm under the disabled entry, expected Stopped", label, state));
  stream_config(0, port, 64'h1000_0000, 16 * 1024, 0);
  stream_arm(0);
  start_bulk(0, 200);
  while (!acq_h[0].idle()) @(posedge clk);
  mc_stop(0);
  wait_quiet();
  check_stream_record(0, 0);
  readback_ring(0);
endtask

// the disabled entry committed at once after the arm, with the link quiet on a segment start and
// mid-segment, and an enabled entry committed while the disabled one waits for its hand-over
task automatic test_teardown_edges();
  int port = $urandom_range(M - 1);
  logic [31:0] cfg_on = 32'd27 << 8 | 32'(port) << 1 | 32'd1;
  logic [31:0] status;
  longint unsigned arm;
  longint unsigned h;
  int log_from;
  int dones;
  int with_tag;
  set_max_cycles(80000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  tm_quiet_case(port, 0, "teardown_edges, no beat after the arm");
  tm_quiet_case(port, 128, "teardown_edges, quiet on a segment start");
  tm_quiet_case(port, 64 + $urandom_range(1, 63), "teardown_edges, quiet mid-segment");

  // a second commit while the disabled entry waits is refused and leaves it in place
  stream_config(0, port, 64'h1000_0000, 16 * 1024, 0);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 128) @(posedge clk);
  log_from = acq_h[0].rx_log.size();
  tm_commit_disable(0, cfg_on, 10, 16, "teardown_edges, commit while waiting", h);
  reg_write(stream_reg(RegStrCfg, 0), cfg_on);
  reg_write(stream_reg(RegStrCommit, 0), 32'd1);
  tb_check(crn_model_query(0, QAccepted) + 8 <= h, $sformatf(
           "teardown_edges: the second commit came %0d beats before the hand-over, the case needs 8 or more",
           longint'(h) - longint'(crn_model_query(
               0, QAccepted
           ))
           ));
  mc_commit_wait(0, TmReasonBusy, status);
  tm_wait_stop_dones(0, log_from, 1, 20000, dones, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "teardown_edges, commit while waiting: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
           dones,
           with_tag
           ));
  mc_wait_done(0, 0);
  stop_bulk(0);
  wait_quiet();
  tm_check_end(0, h, 0, "teardown_edges, commit while waiting");
  readback_ring(0);
  tm_stopping_case(port, "teardown_edges, disabled while stopping");
endtask

// the model's side of an accepted commit of ring set e, written ahead
function automatic void tm_set_accepted(int s, mc_entry_t e);
  for (int m = 0; m < M; m++) if (e.mask[m]) crn_model_stage_ring(s, m, e.base[m], e.size[m]);
  if (crn_model_configure_rings(s, e.mask, e.post) != 0) tb_fail(crn_model_error());
  crn_model_pe_copy(s, -1, crn_model_query(s, QAccepted));
  mc[s] = e;
  rings[s].used = 1;
  rings[s].port = mc_lowest(e.mask);
  rings[s].base = e.base[mc_lowest(e.mask)];
  rings[s].size = e.size[mc_lowest(e.mask)];
  rings[s].post = 0;
  rings[s].slots = e.slots;
endfunction

// stream 0 with rings on ports a and b drops ring b while port b stalls, so that its context there
// retires with writes owed, and gets the disabled entry a segment later, so that its context on a
// retires too. The stop waits for both, and each port keeps a second new ring set off until then
task automatic test_teardown_retiring();
  int a = $urandom_range(M - 1);
  int b = (a + 1 + $urandom_range(M - 2)) % M;
  int mask = 1 << a | 1 << b;
  mc_entry_t both = mc_entry(mask, 64'h1000_0000, 16 * 1024, 27);
  mc_entry_t only_a = mc_entry(1 << a, 64'h1000_0000, 16 * 1024, 27);
  mc_entry_t first = mc_entry(mask, 64'h2000_0000, 16 * 1024, 27);
  mc_entry_t second = mc_entry(mask, 64'h3000_0000, 16 * 1024, 27);
  longint unsigned arm;
  longint unsigned h;
  longint unsigned stall_end;
  logic [31:0] status;
  logic [31:0] done;
  int log_from;
  int dones;
  int with_tag;
  bit accepted;
  set_max_cycles(90000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < 3; s++) crn_model_allow_gaps(s, 0);
  mc_write_entry(1, first);
  mc_write_entry(2, second);
  mc_commit(0, both);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  mc_write_entry(0, only_a);
  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 64 + 12) @(posedge clk);
  mem_h[b].add_stall(cycle + 1, 560);
  stall_end = cycle + 561;

  // ring b removed at the next segment start, then the rest at the one after
  mc_wait_phase(0, 12, 20);
  reg_write(stream_reg(RegStrCommit, 0), 32'd1);
  tm_set_accepted(0, only_a);
  mc_commit_wait(0, ReasonNone, status);
  log_from = acq_h[0].rx_log.size();
  tm_commit_disable(0, 32'd27 << 8 | 32'h20 | 32'd1, 12, 40, "teardown_retiring", h);
  while (crn_model_query(0, QAccepted) < h && cycle < stall_end) @(posedge clk);
  repeat (30) @(posedge clk);
  $display(
      "teardown_retiring: hand-over at beat %0d, %0d cycles before the stall of port %0d ends, %0d beats acknowledged",
      h - arm, longint'(stall_end) - longint'(cycle), b, crn_model_query(0, QAcked) - arm);
  tb_check(crn_model_query(0, QAcked) + 32 < h - 64 && cycle + 60 < stall_end, $sformatf(
           "teardown_retiring: %0d beats acknowledged at the hand-over at %0d, %0d cycles before the stall ends, so ring b owed too little for the case",
           crn_model_query(
               0, QAcked
           ) - arm,
           h - arm,
           longint'(stall_end) - longint'(cycle)
           ));

  // both retiring contexts still count on their ports
  td_commit_decided(1, "teardown_retiring, first new ring set", accepted);
  if (accepted) tm_set_accepted(1, first);
  reg_write(stream_reg(RegStrCommit, 2), 32'd1);
  mc_commit_wait(2, ReasonPortCircuits, status);
  reg_read(ra(RegStreamDone), done);
  tb_check(!done[0] && crn_model_query(0, QAcked) < h - 64, $sformatf(
           "teardown_retiring: STREAM_DONE %h with %0d beats acknowledged, the case needs the stop open and ring b owing",
           done,
           crn_model_query(
               0, QAcked
           ) - arm
           ));

  tm_wait_stop_dones(0, log_from, 1, 20000, dones, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "teardown_retiring: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
           dones,
           with_tag
           ));
  mc_wait_done(0, 0);
  repeat (8) @(posedge clk);
  reg_write(stream_reg(RegStrCommit, 2), 32'd1);
  mc_commit_wait(2, ReasonNone, status);
  if (!status[1]) tm_set_accepted(2, second);

  stop_bulk(0);
  wait_quiet();
  tb_check(crn_model_query(0, QAccepted) == h, $sformatf(
           "teardown_retiring: the model accepted %0d beats, its hand-over is at %0d",
           crn_model_query(
               0, QAccepted
           ),
           h
           ));
  mc_check_record(0, 0);
  mc_check_rings(0);
  check_discards(0);
  mc_readback(0, both);
  if (accepted && !status[1]) td_run_new(1, 2, 1, second);
  $display(
      "teardown_retiring: rings on ports %0d and %0d, ring %0d removed a segment before the hand-over at beat %0d",
      a, b, b, h - arm);
endtask

// stream 0's module holds back its control-link credits while it sends flushes, until the
// ordering unit and the port hold every barrier they can, and the disabled entry is then handed
// over. The disable stop waits in its own place in the port, and once the credits come back every
// flush completes in order ahead of it
task automatic test_teardown_barriers();
  int port = $urandom_range(M - 1);
  logic [31:0] cfg_on = 32'd27 << 8 | 32'(port) << 1 | 32'd1;
  logic [31:0] done;
  longint unsigned arm;
  longint unsigned h;
  longint unsigned start;
  int asked = 24;
  int flushes;
  int log_from;
  int left;
  int state;
  int stops;
  int flush_dones;
  int last_kind;
  crn_ctl_msg_t m;
  set_max_cycles(80000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  stream_config(0, port, 64'h1000_0000, 16 * 1024, 0);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 64) @(posedge clk);
  log_from = acq_h[0].rx_log.size();

  // flushes until no barrier credit has come back for 600 cycles
  acq_h[0].ctl_credit_hold = 1;
  acq_h[0].flush_left = asked;
  start = cycle;
  left = asked;
  while (cycle - start < 600) begin
    @(posedge clk);
    if (acq_h[0].flush_left != left) begin
      left  = acq_h[0].flush_left;
      start = cycle;
    end
  end
  acq_h[0].flush_left = 0;
  flushes = asked - left;
  $display("teardown_barriers: %0d flushes sent before the barrier credits ran out", flushes);
  tb_check(left > 0 && acq_h[0].barrier_cr == 0, $sformatf(
           "teardown_barriers: %0d flushes sent and %0d barrier credits held, the case needs the barriers to fill up",
           flushes,
           acq_h[0].barrier_cr
           ));

  tm_commit_disable(0, cfg_on, 12, 44, "teardown_barriers", h);
  while (crn_model_query(0, QAccepted) < h) @(posedge clk);
  repeat (600) @(posedge clk);
  stream_state(0, state);
  reg_read(ra(RegStreamDone), done);
  tb_check(state == StStopping && !done[0], $sformatf(
           "teardown_barriers: state %0d and STREAM_DONE %h with the ordering unit full, expected Stopping and the stop open",
           state,
           done
           ));

  // every completion in the order of the places, the disable stop last
  acq_h[0].ctl_credit_hold = 0;
  start = cycle;
  do begin
    @(posedge clk);
    stops = td_stop_dones(0, log_from, left);
  end while (stops == 0 && cycle - start < 20000);
  repeat (300) @(posedge clk);
  flush_dones = 0;
  stops = 0;
  last_kind = -1;
  for (int i = log_from; i < acq_h[0].rx_log.size(); i++) begin
    m = acq_h[0].rx_log[i].msg;
    if (m.opcode == OpFlushDone) begin
      flush_dones++;
      tb_check(stops == 0, "teardown_barriers: a flush completed after the disable stop");
    end
    if (m.opcode == OpStopDone) begin
      stops++;
      tb_check(m.tag == 0, $sformatf("teardown_barriers: OpStopDone with tag %0d, expected 0", m.tag
               ));
    end
  end
  tb_check(flush_dones == flushes && stops == 1, $sformatf(
           "teardown_barriers: %0d OpFlushDone and %0d OpStopDone, expected %0d and 1",
           flush_dones,
           stops,
           flushes
           ));
  mc_wait_done(0, 1);
  mc_wait_done(0, 0);
  stop_bulk(0);
  wait_quiet();
  tm_check_end(0, h, 0, "teardown_barriers");
  readback_ring(0);
endtask

// stream 0 copied to an engine that withholds its credits across the hand-over, so that the copy's
// context retires while the engine holds it. A commit of the copy to that engine is refused with
// RejBusy then, and accepted once the engine has taken the copy
task automatic test_teardown_pe_hold();
  int port = $urandom_range(M - 1);
  int engine = $urandom_range(P - 1);
  logic [31:0] cfg_on = 32'd27 << 8 | 32'h8 | 32'(engine) << 4 | 32'(port) << 1 | 32'd1;
  longint unsigned h;
  longint unsigned arm;
  int log_from;
  int dones;
  int with_tag;
  set_max_cycles(80000);
  mc_begin();
  pe_live();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  pe_stream_config(0, port, engine, 64'h1000_0000, 16 * 1024);
  pe_stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 64 * 2) @(posedge clk);
  pe_h[engine].withhold = 1;
  log_from = acq_h[0].rx_log.size();
  tm_commit_disable(0, cfg_on, 12, 44, "teardown_pe_hold", h);
  while (crn_model_query(0, QAccepted) < h) @(posedge clk);
  repeat (30) @(posedge clk);
  stream_config(0, port, 64'h1100_0000, 16 * 1024, 0, 27, TmReasonBusy, engine);
  pe_h[engine].withhold = 0;

  tm_wait_stop_dones(0, log_from, 1, 20000, dones, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "teardown_pe_hold: module 0 got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
           dones,
           with_tag
           ));
  mc_wait_done(0, 0);
  stop_bulk(0);
  wait_quiet();
  pe_check_all();
  tb_check(pe_h[engine].last_tx[0] == longint'(h) - 1, $sformatf(
           "teardown_pe_hold: the copy to pe%0d ends at beat %0d, the last beat before the hand-over is %0d",
           engine,
           pe_h[engine].last_tx[0],
           h - 1
           ));
  tm_check_end(0, h, 0, "teardown_pe_hold");
  readback_ring(0);

  pe_stream_config(0, port, engine, 64'h1100_0000, 16 * 1024);
  pe_stream_arm(0);
  start_bulk(0, 300);
  while (!acq_h[0].idle()) @(posedge clk);
  mc_stop(0);
  wait_quiet();
  check_stream_record(0, 0);
  readback_ring(0);
endtask

// four streams with ring sets on two neighbouring memory ports each, so that every port holds two
// contexts, under requester traffic and refresh-like stalls; each gets the disabled entry after a
// random wait, and some are committed and armed again at once and stopped later
task automatic test_teardown_random_sets();
  int order[TmSetStreams];
  bit again[TmSetStreams];
  longint unsigned h[TmSetStreams];
  int log_from[TmSetStreams];
  int dones;
  int with_tag;
  mc_entry_t e;
  set_max_cycles(200000);
  mc_begin();
  memory_mood(30, 150, 90, 1, 1);
  for (int m = 0; m < M; m++) target_stalls(m, cycle + 2000 + 700 * longint'(m), 30000);
  for (int s = 0; s < TmSetStreams; s++) begin
    crn_model_allow_gaps(s, 0);
    order[s] = s;
    again[s] = $urandom_range(1);
  end
  order.shuffle();
  for (int s = 0; s < TmSetStreams; s++) begin
    e = mc_entry(1 << s | 1 << ((s + 1) % M), 64'h0100_0000 + 64'h10_0000 * longint'(s), 16 * 1024,
                 27);
    mc_commit(s, e);
  end
  for (int s = 0; s < TmSetStreams; s++) stream_arm(s);
  for (int r = 0; r < 3; r++) requester_traffic(r, 600, 0);
  for (int s = 0; s < TmSetStreams; s++) start_bulk(s, -1);

  for (int k = 0; k < TmSetStreams; k++) begin
    int s = order[k];
    repeat ($urandom_range(0, 1200)) @(posedge clk);
    log_from[s] = acq_h[s].rx_log.size();
    tm_commit_disable(s, 32'd27 << 8 | 32'h20 | 32'd1, 10, 46, "teardown_random_sets", h[s]);
  end

  for (int k = 0; k < TmSetStreams; k++) begin
    int s = order[k];
    tm_wait_stop_dones(s, log_from[s], 1, 30000, dones, with_tag);
    tb_check(dones == 1 && with_tag == 0, $sformatf(
             "teardown_random_sets: module %0d got %0d OpStopDone (%0d with a tag other than 0), expected one with tag 0",
             s,
             dones,
             with_tag
             ));
    mc_wait_done(s, 0);
    stop_bulk(s);
    while (!acq_h[s].idle()) @(posedge clk);
    repeat (30) @(posedge clk);
    tb_check(crn_model_query(s, QAccepted) == h[s], $sformatf(
             "teardown_random_sets: stream %0d: the model accepted %0d beats, its hand-over is at %0d",
             s,
             crn_model_query(
                 s, QAccepted
             ),
             h[s]
             ));
    check_discards(s);
    mc_check_record(s, 0);
    mc_check_rings(s);
    mc_readback(s, mc[s]);

    // committed and armed again at once, which takes over the contexts that still retire
    if (again[s]) begin
      e = mc_entry(mc[s].mask, 64'h0100_0000 + 64'h10_0000 * longint'(s) + 64'h8000, 16 * 1024, 27);
      mc_commit(s, e);
      stream_arm(s);
      start_bulk(s, 200 + $urandom_range(400));
    end
  end

  for (int s = 0; s < TmSetStreams; s++) begin
    if (!again[s]) continue;
    while (!acq_h[s].idle()) @(posedge clk);
    mc_stop(s);
  end
  wait_requesters(100000);
  no_stalls();
  wait_quiet();
  for (int s = 0; s < TmSetStreams; s++) begin
    if (!again[s]) continue;
    mc_check_record(s, 0);
    mc_check_rings(s);
    mc_readback(s, mc[s]);
  end
  $display("teardown_random_sets: order %p, enabled again %p", order, again);
endtask

task automatic run_teardown_more_test(string name, output bit found);
  found = 1;
  case (name)
    "teardown_stall":
    fork
      test_teardown_stall();
    join
    "teardown_post":
    fork
      test_teardown_post();
    join
    "teardown_pe":
    fork
      test_teardown_pe();
    join
    "teardown_random":
    fork
      test_teardown_random();
    join
    "teardown_pe_hold":
    fork
      test_teardown_pe_hold();
    join
    "teardown_edges":
    fork
      test_teardown_edges();
    join
    "teardown_retiring":
    fork
      test_teardown_retiring();
    join
    "teardown_barriers":
    fork
      test_teardown_barriers();
    join
    "teardown_random_sets":
    fork
      test_teardown_random_sets();
    join
    "teardown_lost":
    fork
      test_teardown_lost();
    join
    "teardown_contain_wait":
    fork
      test_teardown_contain_wait();
    join
    default: found = 0;
  endcase
endtask
