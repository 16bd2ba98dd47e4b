// completions to module s seen since `from` in its receive log
function automatic int td_stop_dones(int s, int from, output int tags_nonzero);
  crn_ctl_msg_t m;
  int count = 0;
  tags_nonzero = 0;
  for (int i = from; i < acq_h[s].rx_log.size(); i++) begin
    m = acq_h[s].rx_log[i].msg;
    if (m.opcode != OpStopDone) continue;
    count++;
    if (m.tag != 0) tags_nonzero++;
  end
  return count;
endfunction

// a commit of an idle stream polled to its decision; the model learns of it only when accepted
task automatic td_commit_decided(int s, string what, output bit accepted);
  logic [31:0] status;
  int polls = 0;
  reg_write(stream_reg(RegStrCommit, s), 32'd1);
  repeat (16) @(posedge clk);
  do begin
    reg_read(stream_reg(RegStrCommitStatus, s), status);
    polls++;
  end while (status[0] && polls < 200);
  accepted = !status[0] && !status[1];
  tb_check(accepted, $sformatf(
           "%s: stream %0d commit not accepted, COMMIT_STATUS %h (reason %0d)",
           what,
           s,
           status,
           status[5:2]
           ));
endtask

task automatic td_commit_single(int s, int port, longint unsigned base, longint unsigned size,
                                output bit accepted);
  reg_write(stream_reg(RegStrCfg, s), 32'd27 << 8 | 32'(port) << 1 | 32'd1);
  reg_write(stream_reg(RegStrRingBaseLo, s), base[31:0]);
  reg_write(stream_reg(RegStrRingBaseHi, s), 32'(base[37:32]));
  reg_write(stream_reg(RegStrRingSizeLo, s), size[31:0]);
  reg_write(stream_reg(RegStrRingSizeHi, s), 32'(size[37:32]));
  reg_write(stream_reg(RegStrPostCount, s), 32'd0);
  td_commit_decided(s, $sformatf("a new circuit on memory port %0d", port), accepted);
  if (!accepted) return;
  crn_model_configure(s, port, base, size, 0);
  rings[s].used  = 1;
  rings[s].port  = port;
  rings[s].base  = base;
  rings[s].size  = size;
  rings[s].post  = 0;
  rings[s].slots = 27;
endtask

task automatic td_commit_set(int s, mc_entry_t e, output bit accepted);
  mc_write_entry(s, e);
  td_commit_decided(s, $sformatf("a new ring set %b", e.mask[3:0]), accepted);
  if (!accepted) return;
  for (int m = 0; m < M; m++) if (e.mask[m]) crn_model_stage_ring(s, m, e.base[m], e.size[m]);
  if (crn_model_configure_rings(s, e.mask, e.post) != 0) tb_fail(crn_model_error());
  mc[s] = e;
  rings[s].used = 1;
  rings[s].port = mc_lowest(e.mask);
  rings[s].base = e.base[mc_lowest(e.mask)];
  rings[s].size = e.size[mc_lowest(e.mask)];
  rings[s].post = 0;
  rings[s].slots = e.slots;
endtask

// stream 0 runs at 5 beats every 12 cycles and gets an entry with enable clear, written with its
// other fields unchanged, a random number of beats into a segment. The module keeps sending.
// The stream must write every beat before the next segment start h exactly once, no beat from h
// on, end in Stopping with a stop of tag 0 covering h, complete it once those writes are
// acknowledged and discard the rest. Its contexts are freed, so two new circuits fit on each of
// its ports afterwards.
task automatic td_disable_running(logic [31:0] cfg_on, string label, output longint unsigned h);
  longint unsigned arm = crn_model_query(0, QArmSeq);
  longint unsigned at_commit;
  longint unsigned offset;
  int segments = $urandom_range(2, 6);
  int phase = $urandom_range(12, 44);
  int log_from;
  int dones;
  int with_tag;
  int state;
  logic [31:0] status;

  // the disabled entry is written ahead, so that only the commit falls at the phase
  reg_write(stream_reg(RegStrCfg, 0), cfg_on & ~32'h1);
  start_bulk(0, -1);
  while (crn_model_query(0, QAccepted) < arm + 64 * longint'(segments)) @(posedge clk);
  mc_wait_phase(0, phase, phase + 4);
  log_from = acq_h[0].rx_log.size();
  reg_write(stream_reg(RegStrCommit, 0), 32'd1);
  at_commit = crn_model_query(0, QAccepted);
  h = longint'(crn_model_disable(0));
  offset = (at_commit - arm) % 64;
  $display("%s: commit of the disabled entry %0d beats into segment %0d, hand-over at beat %0d",
           label, offset, (at_commit - arm) / 64, h - arm);
  // the switch takes the commit a few beats after the model, and up to 8 beats before it sits in
  // the bulk FIFO, so both place it in the same segment only away from its ends
  tb_check(offset >= 10 && offset <= 54, $sformatf(
           "%s: the commit fell %0d beats into a segment, outside the 10 to 54 the case needs",
           label,
           offset
           ));

  // the module keeps sending across the hand-over
  repeat (800) @(posedge clk);
  mc_wait_done(0, 0, 20000);
  stop_bulk(0);
  wait_quiet();
  tb_check(crn_model_query(0, QAccepted) == h, $sformatf(
           "%s: the model accepted %0d beats, its hand-over is at %0d",
           label,
           crn_model_query(
               0, QAccepted
           ),
           h
           ));
  dones = td_stop_dones(0, log_from, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "%s: module 0 got %0d OpStopDone (%0d with a tag other than 0) since the commit, expected one with tag 0",
           label,
           dones,
           with_tag
           ));
  mc_check_record(0, 0);
  check_discards(0);
  tb_check(crn_model_query(0, QDiscard) > 0, $sformatf(
           "%s: no beat was sent after the hand-over, so discarding went unchecked", label));

  // an arm is ignored while the disabled entry is in force
  reg_write(stream_reg(RegStrControl, 0), 32'd1);
  repeat (10) @(posedge clk);
  stream_state(0, state);
  tb_check(
      state == StStopped, $sformatf(
      "%s: stream 0 state %0d after an arm under the disabled entry, expected Stopped", label, state
      ));
  reg_read(mc_reg(0, StrRingStatus), status);
  tb_check(status[3:0] == 0, $sformatf(
           "%s: RING_STATUS %h with the disabled entry in force, expected no ring", label, status));
endtask

// two circuits run on memory port m or ring set e, arm to stop, and are read back
task automatic td_run_new(int first, int count, bit set_mode, mc_entry_t e);
  for (int s = first; s < first + count; s++) stream_arm(s);
  for (int s = first; s < first + count; s++) start_bulk(s, 200 + $urandom_range(200));
  for (int s = first; s < first + count; s++) begin
    while (!acq_h[s].idle()) @(posedge clk);
    mc_stop(s);
  end
  wait_quiet();
  for (int s = first; s < first + count; s++) begin
    if (set_mode) begin
      mc_check_record(s, 0);
      mc_check_rings(s);
      mc_readback(s, mc[s]);
    end else begin
      check_stream_record(s, 0);
      readback_ring(s);
    end
  end
endtask

task automatic test_teardown_single();
  int port = $urandom_range(M - 1);
  longint unsigned h;
  bit accepted[3];
  mc_entry_t none;
  set_max_cycles(80000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < 3; s++) crn_model_allow_gaps(s, 0);
  stream_config(0, port, 64'h1000_0000, 16 * 1024, 0);
  stream_arm(0);
  td_disable_running(32'd27 << 8 | 32'(port) << 1 | 32'd1, "teardown_single", h);
  readback_ring(0);

  // the context of stream 0 on the port is free again
  td_commit_single(1, port, 64'h2000_0000, 16 * 1024, accepted[1]);
  if (accepted[1]) td_commit_single(2, port, 64'h3000_0000, 16 * 1024, accepted[2]);
  if (accepted[1] && accepted[2]) td_run_new(1, 2, 0, none);
  $display("teardown_single: memory port %0d, %0d beats written before the hand-over", port,
           h - crn_model_query(0, QArmSeq));
endtask

task automatic test_teardown_ring_set();
  int a = $urandom_range(M - 1);
  int b = (a + 1 + $urandom_range(M - 2)) % M;
  int mask = 1 << a | 1 << b;
  mc_entry_t both = mc_entry(mask, 64'h1000_0000, 16 * 1024, 27);
  mc_entry_t next;
  longint unsigned h;
  bit accepted[3];
  set_max_cycles(90000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < 3; s++) crn_model_allow_gaps(s, 0);
  mc_commit(0, both);
  stream_arm(0);
  td_disable_running(32'd27 << 8 | 32'h20 | 32'd1, "teardown_ring_set", h);
  mc_check_rings(0);
  mc_readback(0, both);

  // both ports take two new circuits of a ring set each
  next = mc_entry(mask, 64'h2000_0000, 16 * 1024, 27);
  td_commit_set(1, next, accepted[1]);
  next = mc_entry(mask, 64'h3000_0000, 16 * 1024, 27);
  if (accepted[1]) td_commit_set(2, next, accepted[2]);
  if (accepted[1] && accepted[2]) td_run_new(1, 2, 1, next);
  $display(
      "teardown_ring_set: rings on memory ports %0d and %0d, %0d beats written before the hand-over",
      a, b, h - crn_model_query(0, QArmSeq));
endtask

// module requests on control link 0 and event credits to pe0 returned to module 6, by cycle
localparam int BucketModule = 6;
longint unsigned bk_requests[$];
longint unsigned bk_credits [$];
always @(posedge clk) begin
  crn_ctl_msg_t m;
  m = acq_ctl[0].data;
  if (rst_n && acq_ctl_valid[0] && !acq_ctl[0].trig && m.opcode == OpRegRead)
    bk_requests.push_back(cycle);
  if (rst_n && acq_credit[BucketModule].event_pe0) bk_credits.push_back(cycle);
end

// module 0 reads kept queued at the register port while bk_feed is set
bit bk_feed = 0;
bit bk_feeding = 0;
task automatic bk_feeder();
  int posted[$];
  bk_feeding = 1;
  while (bk_feed || posted.size() > 0) begin
    for (int i = posted.size() - 1; i >= 0; i--) begin
      if (!u_lite.pipe[posted[i]].done) continue;
      tb_check(u_lite.pipe[posted[i]].resp == RespOkay, $sformatf(
               "module 0 read of the bucket test answered with %0d", u_lite.pipe[posted[i]].resp));
      posted.delete(i);
    end
    while (bk_feed && posted.size() < 6) posted.push_back(u_lite.pipe_post(0, module_reg(0, 3)));
    @(posedge clk);
  end
  bk_feeding = 0;
endtask

task automatic bk_feed_stop();
  bk_feed = 0;
  while (bk_feeding) @(posedge clk);
endtask

// a bucket register written through the pipelined register port; it is in force from the cycle
// after its start, which is the cycle after its address handshake with nothing ahead of it
task automatic bk_write(logic [31:0] addr, logic [31:0] value, output longint unsigned in_force);
  int id = u_lite.pipe_post(1, addr, value);
  u_lite.pipe_wait(id);
  tb_check(u_lite.pipe[id].resp == RespOkay, $sformatf(
           "bucket write %h = %h answered with %0d", addr, value, u_lite.pipe[id].resp));
  in_force = u_lite.pipe[id].taken + 2;
endtask

// pacing events of a source: 0 module requests, 1 event credits
function automatic int bk_size(int source);
  return source == 0 ? bk_requests.size() : bk_credits.size();
endfunction

function automatic longint unsigned bk_time(int source, int i);
  return source == 0 ? bk_requests[i] : bk_credits[i];
endfunction

// the times after `after` of a source, up to `count` of them
function automatic void bk_after(int source, longint unsigned after, int count,
                                 output longint unsigned seen[$]);
  seen.delete();
  for (int i = 0; i < bk_size(source); i++)
  if (bk_time(source, i) > after && seen.size() < count) seen.push_back(bk_time(source, i));
endfunction

// the pacing events (requests or credits) of a source whose bucket is empty and always asked,
// once a bucket write was placed `lead` cycles after the token behind event `last`: each event
// comes one interval in force after the one before, because the timer keeps its count, and the
// first of them one new interval after `last` when the count then is below the new interval
task automatic bk_expect_paced(int source, longint unsigned last, int interval, int count,
                               string label);
  longint unsigned seen[$];
  longint unsigned limit = last + longint'(interval) * longint'(count) + 200;
  while (cycle < limit) @(posedge clk);
  bk_after(source, last, count, seen);
  for (int k = 1; k <= count; k++) begin
    longint unsigned want = last + longint'(interval) * longint'(k);
    if (k > seen.size()) begin
      tb_fail($sformatf(
              "%s: event %0d after the write missing by cycle %0d, expected in cycle %0d",
              label,
              k,
              cycle,
              want
              ));
      break;
    end
    tb_check(seen[k-1] == want, $sformatf(
             "%s: event %0d after the write in cycle %0d, %0d cycles after the last before it, expected %0d",
             label,
             k,
             seen[k-1],
             seen[k-1] - last,
             want - last
             ));
  end
  $display("%s: %0d events, the first %0d cycles after the last before the write", label,
           seen.size(), seen.size() > 0 ? seen[0] - last : 0);
endtask

// wait for the next pacing event, then write the bucket; the token behind that event was added
// `latency` cycles before it, and the write must fall inside the old interval with margin
task automatic bk_place(int source, logic [31:0] addr, logic [31:0] value, int latency,
                        int old_interval, string label, output longint unsigned last,
                        output longint unsigned in_force);
  int events_before = bk_size(source);
  longint unsigned token;
  longint unsigned start = cycle;
  while (bk_size(source) == events_before && cycle - start < 2000) @(posedge clk);
  tb_check(bk_size(source) > events_before, $sformatf(
           "%s: no pacing event within 2000 cycles", label));
  last  = bk_time(source, bk_size(source) - 1);
  token = last - longint'(latency);
  bk_write(addr, value, in_force);
  tb_check(in_force >= token + 3 && in_force <= token + longint'(old_interval) - 4, $sformatf(
           "%s: the write was in force %0d cycles after the token, outside 3 to %0d, so the case was not placed",
           label,
           in_force - token,
           old_interval - 4
           ));
  $display("%s: %h written, in force %0d cycles after the token of the event in cycle %0d", label,
           value, in_force - token, last);
endtask

// a steady run: the last gaps between pacing events equal the interval
function automatic void bk_expect_steady(int source, int interval, string label);
  int n = bk_size(source);
  tb_check(n >= 5, $sformatf("%s: only %0d pacing events before the write", label, n));
  if (n < 5) return;
  for (int i = n - 4; i < n; i++)
  tb_check(bk_time(source, i) - bk_time(source, i - 1) == longint'(interval), $sformatf(
           "%s: events %0d cycles apart before the write, the case needs an empty bucket paced every %0d",
           label,
           bk_time(
               source, i
           ) - bk_time(
               source, i - 1
           ),
           interval
           ));
endfunction

// requests of a burst of module reads posted in cycle `posted`, counted count_to `count_to`
task automatic bk_burst(longint unsigned posted, longint unsigned count_to, int want, string label);
  longint unsigned seen[$];
  bk_feed = 1;
  fork
    bk_feeder();
  join_none
  while (cycle <= count_to) @(posedge clk);
  bk_after(0, posted, 64, seen);
  begin
    int count = 0;
    foreach (seen[i]) if (seen[i] <= count_to) count++;
    tb_check(count == want, $sformatf(
             "%s: %0d requests left from cycle %0d to %0d, expected %0d from the tokens held",
             label,
             count,
             posted,
             count_to,
             want
             ));
    $display("%s: %0d requests from the held tokens, posted in cycle %0d, requests in %p", label,
             count, posted, seen);
  end
endtask

// a bucket write of the host placed 2 cycles after a tick of a 20-cycle interval, then a burst of
// module reads; `ticks` more ticks pass before the burst, which gets `want` requests from the
// tokens held
task automatic bk_full_case(longint unsigned tick0, logic [31:0] value, int ticks, int want,
                            string label);
  longint unsigned in_force;
  longint unsigned next_tick;
  longint unsigned posted;
  bk_feed_stop();
  repeat (120) @(posedge clk);
  while ((cycle - tick0) % 20 != 2) @(posedge clk);
  bk_write(ra(RegBucket), value, in_force);
  tb_check((in_force - tick0) % 20 >= 3 && (in_force - tick0) % 20 <= 10, $sformatf(
           "%s: in force %0d cycles after a tick, outside 3 to 10, so the case was not placed",
           label,
           (in_force - tick0) % 20
           ));
  next_tick = in_force + (20 - (in_force - tick0) % 20) % 20;
  if (ticks > 0) while (cycle < next_tick + 20 * longint'(ticks - 1) + 5) @(posedge clk);
  posted = cycle;
  $display("%s: in force in cycle %0d, next tick at the end of cycle %0d", label, in_force,
           next_tick);
  bk_burst(posted, next_tick + 20 * longint'(ticks), want, label);
  bk_feed_stop();
endtask

// every case starts from the global reset, so that a fault of one case does not carry over; the
// timer then counts from cycle 0 and adds a token at the end of every cycle 19 + 20 * j
task automatic bk_restart(output longint unsigned tick0);
  bk_feed_stop();
  acq_h[BucketModule].event_left[1] = 0;
  repeat (300) @(posedge clk);
  if (u_lite.pipe_on) u_lite.pipe_stop();
  reset_dut();
  wait_link_credits();
  u_lite.pipe_start();
  tick0 = reset_edge_cycle + 19;
endtask

// a source paced by a bucket register, run until the last gaps show it empty and always asked
task automatic bk_flow(int source, logic [31:0] addr, logic [31:0] value, int interval, int events,
                       string label);
  longint unsigned in_force;
  longint unsigned start = cycle;
  bk_write(addr, value, in_force);
  if (source == 0) begin
    bk_feed = 1;
    fork
      bk_feeder();
    join_none
  end else begin
    acq_h[BucketModule].event_left[1] = 1 << 30;
  end
  while (cycle - start < longint'(interval) * longint'(events + 6)) @(posedge clk);
  bk_expect_steady(source, interval, label);
endtask

// the host bucket, full at the reset interval: lowered, raised at once and raised two ticks
// before a burst; then, empty with module reads always queued: lowered (0xe14 to 0x1f6),
// raised, and its interval lowered
task automatic test_bucket_host();
  longint unsigned last;
  longint unsigned in_force;
  longint unsigned tick0;
  set_max_cycles(40000);
  acq_h[0].mod_time = 1;
  bk_restart(tick0);
  bk_full_case(tick0, 32'h214, 0, 2, "host, full 0x414 to 0x214");
  bk_restart(tick0);
  bk_full_case(tick0, 32'h114, 0, 1, "host, full 0x414 to 0x114");
  bk_full_case(tick0, 32'h414, 0, 1, "host, full 0x114 to 0x414 just before a burst");
  bk_restart(tick0);
  bk_full_case(tick0, 32'h114, 0, 1, "host, full 0x414 to 0x114");
  bk_full_case(tick0, 32'h414, 2, 3, "host, full 0x114 to 0x414 two ticks before a burst");

  bk_restart(tick0);
  bk_flow(0, ra(RegBucket), 32'he14, 20, 60, "host, 0xe14");
  bk_place(0, ra(RegBucket), 32'h1f6, 3, 20, "host, empty 0xe14 to 0x1f6", last, in_force);
  bk_expect_paced(0, last, 246, 3, "host, empty 0xe14 to 0x1f6");

  bk_restart(tick0);
  bk_flow(0, ra(RegBucket), 32'h114, 20, 10, "host, 0x114");
  bk_place(0, ra(RegBucket), 32'he14, 3, 20, "host, empty 0x114 to 0xe14", last, in_force);
  bk_expect_paced(0, last, 20, 4, "host, empty 0x114 to 0xe14");

  bk_restart(tick0);
  bk_flow(0, ra(RegBucket), 32'h4f6, 246, 5, "host, 0x4f6");
  bk_place(0, ra(RegBucket), 32'h414, 3, 246, "host, empty 0x4f6 to 0x414", last, in_force);
  tb_check(in_force - (last - 3) < 16, $sformatf(
           "host, empty 0x4f6 to 0x414: in force %0d cycles after the token, the case needs fewer than 16",
           in_force - (last - 3)
           ));
  bk_expect_paced(0, last, 20, 4, "host, empty 0x4f6 to 0x414");
  bk_feed_stop();
  u_lite.pipe_stop();
endtask

// the bucket of module 6, which always owes event credits to pe0: lowered (0xe14 to 0x1f6) and
// raised while empty, and its interval lowered
task automatic test_bucket_module();
  longint unsigned last;
  longint unsigned in_force;
  longint unsigned tick0;
  logic [31:0] addr = 32'h80 + 32'(4 * BucketModule);
  set_max_cycles(40000);
  pe_live();
  bk_restart(tick0);
  bk_flow(1, addr, 32'he14, 20, 60, "module 6, 0xe14");
  bk_place(1, addr, 32'h1f6, 2, 20, "module 6, empty 0xe14 to 0x1f6", last, in_force);
  bk_expect_paced(1, last, 246, 3, "module 6, empty 0xe14 to 0x1f6");

  bk_restart(tick0);
  bk_flow(1, addr, 32'h114, 20, 10, "module 6, 0x114");
  bk_place(1, addr, 32'he14, 2, 20, "module 6, empty 0x114 to 0xe14", last, in_force);
  bk_expect_paced(1, last, 20, 4, "module 6, empty 0x114 to 0xe14");

  bk_restart(tick0);
  bk_flow(1, addr, 32'h4f6, 246, 5, "module 6, 0x4f6");
  bk_place(1, addr, 32'h414, 2, 246, "module 6, empty 0x4f6 to 0x414", last, in_force);
  tb_check(in_force - (last - 2) < 16, $sformatf(
           "module 6, empty 0x4f6 to 0x414: in force %0d cycles after the token, the case needs fewer than 16",
           in_force - (last - 2)
           ));
  bk_expect_paced(1, last, 20, 4, "module 6, empty 0x4f6 to 0x414");
  acq_h[BucketModule].event_left[1] = 0;
  u_lite.pipe_stop();
  repeat (400) @(posedge clk);
endtask

task automatic run_teardown_test(string name, output bit found);
  found = 1;
  case (name)
    "teardown_single":
    fork
      test_teardown_single();
    join
    "teardown_ring_set":
    fork
      test_teardown_ring_set();
    join
    "bucket_host":
    fork
      test_bucket_host();
    join
    "bucket_module":
    fork
      test_bucket_module();
    join
    default: found = 0;
  endcase
endtask
