// circuit write bursts seen at the memory ports: the ring address of each burst's last beat, in
// AW order per stream, and the cycle of each write response with the burst it answered
longint unsigned rl_aw_last[M][A][$];
longint unsigned rl_b_cycle[M][A][$];
longint unsigned rl_b_last[M][A][$];
longint unsigned rl_aw_seen[M][A];
longint unsigned rl_aw_cycle[M][A];

always @(posedge clk) begin
  for (int m = 0; m < M; m++) begin
    if (!rst_n || !port_rst_n[10+m]) begin
      for (int s = 0; s < A; s++) rl_aw_last[m][s].delete();
    end else begin
      if (mem_req[m].aw_valid && mem_rsp[m].aw_ready && mem_req[m].aw.id[7]) begin
        int s;
        s = int'(mem_req[m].aw.id[2:0]);
        rl_aw_last[m][s].push_back(longint'(mem_req[m].aw.addr) + 64 * longint'(mem_req[m].aw.len));
        rl_aw_seen[m][s]++;
        rl_aw_cycle[m][s] = cycle;
      end
      if (mem_rsp[m].b_valid && mem_req[m].b_ready && mem_rsp[m].b.id[7]) begin
        int s;
        s = int'(mem_rsp[m].b.id[2:0]);
        if (rl_aw_last[m][s].size() > 0) begin
          rl_b_cycle[m][s].push_back(cycle);
          rl_b_last[m][s].push_back(rl_aw_last[m][s].pop_front());
        end
      end
    end
  end
end

// the responses of an earlier acquisition do not count after an arm
function automatic void rl_forget(int s);
  for (int m = 0; m < M; m++) begin
    rl_b_cycle[m][s].delete();
    rl_b_last[m][s].delete();
  end
endfunction

// ring address of the last beat of stream s that port m acknowledged before cycle `limit`, 0 when
// none was since the arm
function automatic longint unsigned rl_last_acked(int m, int s, longint unsigned limit);
  for (int i = rl_b_cycle[m][s].size() - 1; i >= 0; i--)
    if (rl_b_cycle[m][s][i] < limit) return rl_b_last[m][s][i];
  return 0;
endfunction

typedef struct {
  longint unsigned at;
  logic [31:0] status;
  logic [31:0] ring_status;
  longint unsigned last[M];
  longint unsigned trig[M];
  longint unsigned last_addr;
  longint unsigned trig_addr;
  logic [31:0] gaps;
  logic [31:0] drops;
} rl_record_t;

mc_entry_t rl_two;
longint unsigned rl_single_base = 64'h1b00_0000;
bit rl_retiring[A][M];
int rl_failures = 0;

// the record, the ring `first` read before the rest
task automatic rl_read_record(int s, int first, output rl_record_t r);
  r.at = cycle;
  reg_read(stream_reg(RegStrStatus, s), r.status);
  if (first >= 0) mc_read64(32'(mc_ring_reg64_addr(s, first, 1)), r.last[first]);
  for (int m = 0; m < M; m++)
    if (m != first) mc_read64(32'(mc_ring_reg64_addr(s, m, 1)), r.last[m]);
  reg_read64(RegStrLastAddrLo, s, r.last_addr);
  for (int m = 0; m < M; m++) mc_read64(32'(mc_ring_reg64_addr(s, m, 0)), r.trig[m]);
  reg_read64(RegStrTrigAddrLo, s, r.trig_addr);
  reg_read(mc_reg(s, StrRingStatus), r.ring_status);
  reg_read(stream_reg(RegStrGapCount, s), r.gaps);
  reg_read(stream_reg(RegStrDropCount, s), r.drops);
endtask

// the record read as soon as STATUS shows it final
task automatic rl_wait_final(int s, int first, output rl_record_t r, output bit final_seen,
                             input longint unsigned timeout = 6000);
  logic [31:0] status;
  longint unsigned start = cycle;
  do reg_read(stream_reg(RegStrStatus, s), status);
  while (!status[3] && cycle - start < timeout);
  final_seen = status[3];
  tb_check(final_seen, $sformatf("stream %0d record not final within %0d cycles, STATUS %h", s,
                                 timeout, status));
  if (final_seen) rl_read_record(s, first, r);
endtask

// a final record never changes; RING_STATUS[7:0] follows the rings in force and lost, so it is left
// out
function automatic void rl_same_record(int s, rl_record_t a, rl_record_t b, string label);
  string what = "";
  if (a.status[4:0] != b.status[4:0]) what = {what, $sformatf(" STATUS %h to %h", a.status, b.status)};
  if (a.ring_status[15:8] != b.ring_status[15:8])
    what = {what, $sformatf(" RING_STATUS %h to %h", a.ring_status, b.ring_status)};
  for (int m = 0; m < M; m++) begin
    if (a.last[m] != b.last[m]) what = {what, $sformatf(" RING%0d_LAST %h to %h", m, a.last[m], b.last[m])};
    if (a.trig[m] != b.trig[m]) what = {what, $sformatf(" RING%0d_TRIG %h to %h", m, a.trig[m], b.trig[m])};
  end
  if (a.last_addr != b.last_addr) what = {what, $sformatf(" LAST_ADDR %h to %h", a.last_addr, b.last_addr)};
  if (a.trig_addr != b.trig_addr) what = {what, $sformatf(" TRIG_ADDR %h to %h", a.trig_addr, b.trig_addr)};
  if (a.gaps != b.gaps || a.drops != b.drops) what = {what, " GAP_COUNT or DROP_COUNT"};
  tb_check(what == "", $sformatf(
           "%s: stream %0d record read final in cycle %0d changed by cycle %0d:%s", label, s, a.at,
           b.at, what));
endfunction

// a lost ring's last address against the write responses the memory gave before the fence, which
// rises two cycles after the break (at); a response from the cycle before the fence on is dropped
function automatic void rl_expect_lost_last(int s, int m, longint unsigned at, longint unsigned seen,
                                            string what, string label);
  longint unsigned want = rl_last_acked(m, s, at + 1);
  tb_check(seen == want, $sformatf(
           "%s: stream %0d %s %h, the memory acknowledged %h last before the fence of port %0d (break in cycle %0d, %0d responses since the arm, last AW of the stream there in cycle %0d)",
           label, s, what, seen, want, m, at, rl_b_cycle[m][s].size(), rl_aw_cycle[m][s]));
  if (seen != want) rl_failures++;
endfunction

// memory port m loses every ring of the streams, the way the model and the monitors need it, with
// the memory silent from the break on so that the model's acknowledged position is the one at the
// fence
function automatic void rl_lose(int m, longint unsigned at);
  for (int s = 0; s < A; s++) begin
    if (!rings[s].used || mc_torn[s]) continue;
    if (mc[s].used && (mc[s].mask[m] || rl_retiring[s][m])) begin
      crn_model_ring_lost(s, m);
      mc_fence[s][m] = at + 2;
      mc[s].mask &= ~(1 << m);
      rl_retiring[s][m] = 0;
      rings[s].port = mc_lowest(mc[s].mask);
    end else if (!mc[s].used && rings[s].port == m) begin
      crn_model_ring_lost(s, m);
      crn_model_teardown(s);
      crn_model_allow_gaps(s, 1);
      mc_torn[s] = 1;
      mc_fence[s][m] = at + 2;
    end
  end
endfunction

// break of memory port m by a write response of an unknown ID offered from cycle `inject_at`, then
// its whole sequence with a host read in the first cycle after its reset
task automatic rl_contain(int m, longint unsigned inject_at, output longint unsigned at);
  int p = PortMemNum + m;
  int clears0 = clears_seen[p];
  longint unsigned seen0 = mem_h[m].unknown_b_seen;
  longint unsigned first;
  longint unsigned addr = region_of(0) + 64'hc0_0000 + 64'h1000 * longint'(m) +
      64'h4000 * longint'(clears0 % 128);
  while (cycle < inject_at) @(posedge clk);
  mem_h[m].mute = 1;
  mem_h[m].spurious_b_id = 8'h7e;
  mem_h[m].unknown_id_count = 1;
  while (mem_h[m].unknown_b_seen == seen0 && cycle - inject_at < 100) @(posedge clk);
  tb_check(mem_h[m].unknown_b_seen != seen0, $sformatf(
           "memory port %0d never gave the response of an unknown ID", m));
  at = mem_h[m].unknown_b_at;
  crn_contain_break(p, 5, 16'h17e, longint'(at));
  rl_lose(m, at);
  while (!dut.port_clear[p] && clears_seen[p] == clears0 && cycle - at < 30000) @(posedge clk);
  @(posedge clk);
  first = clear_from[p] + longint'(contain_length);
  tb_check(cycle < first, $sformatf("%s: clear from cycle %0d began too early for the test",
                                    port_name(p), clear_from[p]));
  axi_h[0].issue_at = first - 1;
  axi_h[0].push_cmd(0, 7, addr, 15, 6, BurstIncr);
  while (cycle < first + 200 && !(axi_h[0].rd_out.size() > 0 && axi_h[0].rd_out[$].addr == addr &&
                                   axi_h[0].rd_out[$].accepted != 0))
    @(posedge clk);
  axi_h[0].issue_at = 0;
  contain_wait_sequence(p);
  tb_check(clear_done[p] == first, $sformatf("%s: clear ended in cycle %0d, expected %0d",
                                             port_name(p), clear_done[p], first));
  contain_expect_log(p, 5, 16'h17e, longint'(at), "write response of an unknown ID");
endtask

// a stop completion of stream s checked against the model, error as it predicts
task automatic rl_take_done(int s, longint unsigned timeout = 20000);
  logic [31:0] done;
  longint unsigned start = cycle;
  do begin
    reg_read(ra(RegStreamDone), done);
    if (!done[s]) repeat (10) @(posedge clk);
  end while (!done[s] && cycle - start < timeout);
  tb_check(done[s], $sformatf("stream %0d stop did not complete within %0d cycles", s, timeout));
  if (!done[s]) return;
  if (crn_model_completion(s, 0, 0, done[16+s], 1) != 0) tb_fail(crn_model_error());
  reg_write(ra(RegStreamDone), 32'(1) << s | (done[16+s] ? 32'(1) << (16 + s) : 0));
endtask

// a later completion of the same stop bit, such as the containment stop behind a register stop
task automatic rl_take_late_done(int s);
  logic [31:0] done;
  reg_read(ra(RegStreamDone), done);
  if (!done[s]) return;
  if (crn_model_completion(s, 0, 0, done[16+s], 1) != 0) tb_fail(crn_model_error());
  reg_write(ra(RegStreamDone), 32'(1) << s | (done[16+s] ? 32'(1) << (16 + s) : 0));
endtask

// both streams configured again after the port came back, armed and running
task automatic rl_restart();
  mc_commit(0, rl_two);
  for (int m = 0; m < M; m++) rl_retiring[0][m] = 0;
  stream_config(2, 1, rl_single_base, 32 * 1024, 0);
  mc_torn[2] = 0;
  stream_arm(0);
  stream_arm(2);
  crn_model_expect_error(2, 0);
  crn_model_allow_gaps(2, 0);
  rl_forget(0);
  rl_forget(2);
  stream_start(0);
  stream_start(2);
endtask

// next circuit write request of stream s accepted on port m
task automatic rl_wait_aw(int m, int s, output longint unsigned aw);
  longint unsigned seen0 = rl_aw_seen[m][s];
  longint unsigned start = cycle;
  while (rl_aw_seen[m][s] == seen0 && cycle - start < 4000) @(posedge clk);
  tb_check(rl_aw_seen[m][s] != seen0, $sformatf(
           "stream %0d wrote no burst on port %0d within 4000 cycles", s, m));
  aw = rl_aw_cycle[m][s];
endtask

// the single-ring stream torn down with port 1: stopped, final, with the last acknowledged address,
// and the same record some time later
task automatic rl_check_torn_single(longint unsigned at, string label);
  rl_record_t first;
  rl_record_t later;
  bit final_seen;
  rl_take_done(2);
  rl_wait_final(2, 1, first, final_seen);
  if (!final_seen) return;
  tb_check(first.status[2:0] == StStopped, $sformatf("%s: stream 2 STATUS %h, expected Stopped", label,
                                                     first.status));
  rl_expect_lost_last(2, 1, at, first.last_addr, "LAST_ADDR", label);
  rl_expect_lost_last(2, 1, at, first.last[1], "RING1_LAST", label);
  repeat (300) @(posedge clk);
  rl_read_record(2, 1, later);
  rl_same_record(2, first, later, label);
endtask

// the two-ring stream stopped after the loss and past the next segment boundary, then its record
task automatic rl_check_two(longint unsigned at, longint unsigned accepted_at_fence, string label);
  longint unsigned boundary;
  longint unsigned arm = crn_model_query(0, QArmSeq);
  rl_record_t first;
  rl_record_t later;
  bit final_seen;
  boundary = arm + ((accepted_at_fence - arm + 64) / 64) * 64;
  while (crn_model_query(0, QAccepted) < boundary + 8 && cycle - at < 20000) @(posedge clk);
  mc_stop(0);
  rl_wait_final(0, 1, first, final_seen);
  if (!final_seen) return;
  rl_expect_lost_last(0, 1, at, first.last[1], "RING1_LAST", label);
  tb_check(first.ring_status[7:4] == 4'b0010, $sformatf(
           "%s: stream 0 RING_STATUS %h, expected ring 1 lost", label, first.ring_status));
  wait_quiet();
  rl_read_record(0, 1, later);
  rl_same_record(0, first, later, label);
  mc_check_record(0, 0);
endtask

// one containment of port 1 at `offset` cycles after a burst of stream `sync` there, both streams
// running
task automatic rl_sweep_one(int sync, int offset, bit early, string label);
  longint unsigned aw;
  longint unsigned at;
  longint unsigned accepted;
  rl_wait_aw(1, sync, aw);
  rl_contain(1, aw + longint'(offset), at);
  accepted = crn_model_query(0, QAccepted);
  stop_bulk(2);
  $display("%s: break in cycle %0d, fence %0d cycles after the AW of stream %0d in cycle %0d%s",
           label, at, at + 2 - aw, sync, aw, early ? ", the first burst after the arm" : "");
  rl_check_torn_single(at, label);
  rl_check_two(at, accepted, label);
  rl_restart();
endtask

// a register stop of a stream whose link is quiet, seen by the model
task automatic rl_stop(int s);
  reg_write(stream_reg(RegStrControl, s), 32'h2);
  crn_model_barrier(s, 0, BarSrcRegister, 0);
endtask

// a stop of both streams whose completion falls near the loss of port 1. With `hold` 1, port 1 owes
// writes of both streams, so the loss completes the stops. With `hold` 0, port 0 holds the last
// write responses of stream 0 until all are due and then gives them one a cycle, and the fence of
// port 1 rises `delta` cycles after the last of them.
task automatic rl_stop_near_loss(bit hold, int delta, string label);
  longint unsigned release_at;
  longint unsigned last_b;
  longint unsigned at = 0;
  longint inject;
  rl_record_t first[2];
  rl_record_t later[2];
  bit final_seen[2];
  int lane[2] = '{0, 2};
  if (hold) mem_h[1].mute = 1;
  else mem_h[0].mute = 1;
  mc_quiet(0);
  mc_quiet(2);
  rl_stop(0);
  rl_stop(2);
  release_at = cycle + 10;
  last_b = release_at;
  if (!hold) begin
    longint unsigned start = cycle;
    while (mem_h[1].writes_outstanding != 0 && cycle - start < 4000) @(posedge clk);
    tb_check(mem_h[1].writes_outstanding == 0, "port 1 kept writes outstanding with the links quiet");
    tb_check(mem_h[0].b_q['h80].size() != 0, "port 0 owed stream 0 no write response at the stop, the case needs one");
    repeat (150) @(posedge clk);
    release_at = cycle + 10;
    last_b = release_at + longint'(mem_h[0].b_q['h80].size());
  end
  inject = longint'(last_b) + longint'(delta) - 2;
  if (inject < 0) inject = 0;
  fork
    begin
      if (!hold) begin
        while (cycle < release_at) @(posedge clk);
        mem_h[0].mute = 0;
      end
    end
    rl_contain(1, inject, at);
    begin
      fork
        rl_wait_final(0, 1, first[0], final_seen[0]);
        rl_wait_final(2, 1, first[1], final_seen[1]);
      join
    end
  join
  if (!hold && rl_b_cycle[0][0].size() > 0) last_b = rl_b_cycle[0][0][$];
  stop_bulk(2);
  $display("%s: break in cycle %0d, fence %0d cycles after %s in cycle %0d, stream 0 read final in cycle %0d, stream 2 in cycle %0d",
           label, at, longint'(at + 2) - longint'(last_b), hold ? "the stop" : "the last response of port 0",
           last_b, first[0].at, first[1].at);
  repeat (300) @(posedge clk);
  for (int i = 0; i < 2; i++) begin
    if (!final_seen[i]) continue;
    rl_read_record(lane[i], 1, later[i]);
    rl_same_record(lane[i], first[i], later[i], label);
  end
  // the stop falls before the next segment boundary, where the lost ring still counts as in force
  // for the last beat, so LAST_ADDR is that of ring 0
  if (final_seen[0]) begin
    rl_expect_lost_last(0, 1, at, first[0].last[1], "RING1_LAST", label);
    tb_check(first[0].last[0] == longint'(crn_model_ring_query(0, 0, RqLastAddr)) &&
                 first[0].last_addr == first[0].last[0] && first[0].ring_status[15:12] == 4'b0011 &&
                 later[0].ring_status[7:4] == 4'b0010, $sformatf(
             "%s: stream 0 RING0_LAST %h and LAST_ADDR %h, expected %h, RING_STATUS %h then %h, expected rings 0011 for the last beat and ring 1 lost",
             label, first[0].last[0], first[0].last_addr, crn_model_ring_query(0, 0, RqLastAddr),
             first[0].ring_status, later[0].ring_status));
  end
  if (final_seen[1]) begin
    rl_expect_lost_last(2, 1, at, first[1].last_addr, "LAST_ADDR", label);
    rl_expect_lost_last(2, 1, at, first[1].last[1], "RING1_LAST", label);
  end
  rl_take_done(0);
  rl_take_done(2);
  repeat (100) @(posedge clk);
  rl_take_late_done(2);
  mem_h[0].mute = 0;
  wait_quiet();
  rl_restart();
endtask

// the ring on port 1 removed while port 1 withholds its responses, and lost while it retires
task automatic rl_retire_one(int step, string label);
  mc_entry_t one = rl_two;
  longint unsigned at;
  longint unsigned held_at;
  longint unsigned accepted;
  one.mask = 4'b0001;
  repeat (800) @(posedge clk);
  mem_h[1].drop_b_id = 'h80;
  held_at = cycle;
  repeat (30 * step) @(posedge clk);
  mc_commit(0, one, ReasonNone, -1, 1, 16);
  rl_retiring[0][1] = 1;
  tb_check(mem_h[1].b_held['h80] > 0, $sformatf(
           "%s: port 1 holds no write response of stream 0 at the hand-over", label));
  repeat (25 * step + 5) @(posedge clk);
  rl_contain(1, cycle, at);
  accepted = crn_model_query(0, QAccepted);
  stop_bulk(2);
  $display("%s: responses held from cycle %0d, break in cycle %0d", label, held_at, at);
  tb_check(rl_last_acked(1, 0, at + 1) != 0, $sformatf(
           "%s: the removed ring had no write acknowledged, the case needs one", label));
  rl_check_torn_single(at, label);
  rl_check_two(at, accepted, label);
  rl_restart();
endtask

// containment of the memory port under a ring of a two-ring stream and of a single-ring stream,
// swept over the bursts there, at the first bursts after an arm, while a removed ring retires, and
// around the completion of a stop
task automatic test_mc_lost_last();
  int offsets = 40;
  int part = 'h7f;
  logic [31:0] status;
  void'($value$plusargs("offsets=%d", offsets));
  void'($value$plusargs("part=%h", part));
  set_max_cycles(2_000_000);
  // every containment is a case of its own, so one that fails does not end the sweep
  max_errors = 400;
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < A; s++) crn_model_allow_gaps(s, 0);
  rl_two = mc_entry(4'b0011, 64'h1a00_0000, 32 * 1024, 27);
  mc_commit(0, rl_two);
  stream_config(2, 1, rl_single_base, 32 * 1024, 0);
  stream_arm(0);
  stream_arm(2);
  rl_forget(0);
  rl_forget(2);
  stream_start(0);
  stream_start(2);

  // the fence swept over a burst period of each stream, with the writes of port 1 answered after 40
  // to 120 cycles, so that older bursts are always owed, then after 2 to 4 cycles, so that a burst
  // granted just before the fence is often the only one owed
  for (int quick = 0; quick < 2; quick++) begin
    mem_h[1].lat_min = quick ? 2 : 40;
    mem_h[1].lat_max = quick ? 4 : 120;
    for (int sync = 0; sync < 2; sync++) begin
      if (!part[2*quick+sync]) continue;
      for (int i = 0; i < offsets; i++) begin
        repeat (700) @(posedge clk);
        rl_sweep_one(2 * sync, i, 0, $sformatf("sweep of stream %0d%s, offset %0d", 2 * sync,
                                                quick ? " with quick responses" : "", i));
      end
    end
  end
  mem_h[1].lat_min = 40;
  mem_h[1].lat_max = 120;

  // the first bursts after the arm, before any response
  if (part[4]) begin
    int early[6] = '{0, 20, 40, 60, 90, 130};
    foreach (early[i]) rl_sweep_one(0, early[i], 1, $sformatf("first bursts, offset %0d", early[i]));
  end

  // a removed ring that still retires
  if (part[5])
    for (int step = 0; step < 6; step++) rl_retire_one(step, $sformatf("retiring ring, step %0d", step));

  // stops completed by the loss, then stops completed around it
  if (part[6]) begin
    int holds[12] = '{0, 1, 2, 3, 4, 6, 8, 10, 14, 20, 30, 50};
    foreach (holds[i]) begin
      repeat (700) @(posedge clk);
      rl_stop_near_loss(1, holds[i], $sformatf("stop held by port 1, break %0d cycles on", holds[i]));
    end
    for (int delta = -8; delta <= 16; delta++) begin
      repeat (700) @(posedge clk);
      rl_stop_near_loss(0, delta, $sformatf("stop released by port 0, fence %0d cycles on", delta));
    end
  end

  $display("mc_lost_last: %0d lost-ring addresses off the acknowledged ones", rl_failures);
  repeat (700) @(posedge clk);
  mc_stop(2);
  mc_finish(1);
  reg_expect(stream_reg(RegStrLastAddrLo, 2), 32'(crn_model_query(2, QLastAddr)), "LAST_ADDR 2");
  if (contain_strict) contain_verify();
endtask

task automatic run_rings_last_test(string name, output bit found);
  found = 1;
  case (name)
    "mc_lost_last":
    fork
      test_mc_lost_last();
    join
    default: found = 0;
  endcase
endtask
