// multicast registers of a stream, offsets from the stream's CFG
localparam int StrRingMask = 'h58;
localparam int StrRingStatus = 'h5c;
localparam int StrRingPairs = 'h60;
localparam int StrRingRecords = 'ha0;

// reject reasons of multicast, as COMMIT_STATUS[5:2] gives them
localparam int ReasonNone = 0;
localparam int ReasonSlotRange = 1;
localparam int ReasonPortCircuits = 2;
localparam int ReasonRing = 4;
localparam int ReasonReadBudget = 6;
localparam int ReasonNoRing = 7;
localparam int ReasonPortDown = 8;

// model queries of the last hand-over: its first beat, and which beats beside it were dropped
localparam int QHandOverSeq = 23;
localparam int QHandOverDrops = 24;

typedef struct {
  bit used;
  int mask;
  longint unsigned base[4];
  longint unsigned size[4];
  int post;
  int slots;
} mc_entry_t;

mc_entry_t mc[A];
longint unsigned mc_fence[A][M];
bit mc_torn[A];
bit mc_port_reset = 0;
int mc_contain_length = 64;

function automatic logic [31:0] mc_reg(int s, int offset);
  return stream_reg(RegStrCfg, s) + 32'(offset);
endfunction

function automatic int mc_lowest(int mask);
  for (int m = 0; m < M; m++) if (mask[m]) return m;
  return -1;
endfunction

function automatic mc_entry_t mc_entry(int mask, longint unsigned base, longint unsigned size,
                                       int slots, int post = 0);
  mc_entry_t e;
  e.used = 1;
  e.mask = mask;
  e.slots = slots;
  e.post = post;
  for (int m = 0; m < M; m++) begin
    e.base[m] = base + 64'h40_0000 * longint'(m);
    e.size[m] = size;
  end
  return e;
endfunction

// the entry through the registers, without the commit
task automatic mc_write_entry(int s, mc_entry_t e, int pe = -1);
  logic [31:0] cfg = 32'(e.slots) << 8 | 32'h20 | 32'd1;
  if (pe >= 0) cfg |= 32'h8 | 32'(pe) << 4;
  reg_write(mc_reg(s, 0), cfg);
  reg_write(mc_reg(s, StrRingMask), 32'(e.mask));
  for (int m = 0; m < M; m++) begin
    if (!e.mask[m]) continue;
    reg_write(mc_reg(s, StrRingPairs + 16 * m), e.base[m][31:0]);
    reg_write(mc_reg(s, StrRingPairs + 16 * m + 4), 32'(e.base[m][37:32]));
    reg_write(mc_reg(s, StrRingPairs + 16 * m + 8), e.size[m][31:0]);
    reg_write(mc_reg(s, StrRingPairs + 16 * m + 12), 32'(e.size[m][37:32]));
  end
  reg_write(stream_reg(RegStrPostCount, s), 32'(e.post));
endtask

// the next beat the stream takes is `phase` beats into its segment, as the model counts them
task automatic mc_wait_phase(int s, int low, int high, longint unsigned timeout = 4000);
  longint unsigned start = cycle;
  longint offset;
  do begin
    @(posedge clk);
    offset = (crn_model_query(s, QAccepted) - crn_model_query(s, QArmSeq)) % 64;
  end while (!(offset >= low && offset <= high) && cycle - start < timeout);
  tb_check(offset >= low && offset <= high, $sformatf(
           "stream %0d did not reach beats %0d to %0d of a segment within %0d cycles", s, low, high,
           timeout));
endtask

// poll COMMIT_STATUS until the commit is decided and any accepted change is handed over
task automatic mc_commit_wait(int s, int expect_reject, output logic [31:0] status);
  int polls = 0;
  do begin
    reg_read(stream_reg(RegStrCommitStatus, s), status);
    polls++;
    if (status[0]) repeat (8) @(posedge clk);
  end while (status[0] && polls < 2000);
  tb_check(!status[0], $sformatf("stream %0d commit still pending after %0d polls", s, polls));
  if (expect_reject != ReasonNone)
    tb_check(status[1] && status[5:2] == 4'(expect_reject), $sformatf(
             "stream %0d COMMIT_STATUS %h, expected a rejection with reason %0d", s, status,
             expect_reject));
  else
    tb_check(!status[1], $sformatf("stream %0d commit rejected, COMMIT_STATUS %h", s, status));
endtask

// a multicast entry committed, at `phase` to `phase` + 8 beats into a segment when phase is given;
// the model learns of an accepted change before the stream can take it
task automatic mc_commit(int s, mc_entry_t e, int expect_reject = ReasonNone, int pe = -1,
                         bit wait_done = 1, int phase = -1);
  logic [31:0] status;
  mc_write_entry(s, e, pe);
  if (phase >= 0) mc_wait_phase(s, phase, phase + 8);
  reg_write(stream_reg(RegStrCommit, s), 32'd1);
  if (expect_reject == ReasonNone) begin
    for (int m = 0; m < M; m++) if (e.mask[m]) crn_model_stage_ring(s, m, e.base[m], e.size[m]);
    if (crn_model_configure_rings(s, e.mask, e.post) != 0) tb_fail(crn_model_error());
    crn_model_pe_copy(s, pe, crn_model_query(s, QAccepted));
  end
  reg_read(stream_reg(RegStrCommitStatus, s), status);
  tb_check(status[0], $sformatf(
           "stream %0d COMMIT_STATUS read right after the commit shows %h, with the change not pending",
           s, status));
  if (expect_reject == ReasonNone) begin
    mc[s] = e;
    rings[s].used = 1;
    rings[s].port = mc_lowest(e.mask);
    rings[s].base = e.base[mc_lowest(e.mask)];
    rings[s].size = e.size[mc_lowest(e.mask)];
    rings[s].post = e.post;
    rings[s].slots = e.slots;
  end
  if (wait_done) mc_commit_wait(s, expect_reject, status);
endtask

// the link of stream s quiet, so that the model and the switch agree on the beats a register
// control covers
task automatic mc_quiet(int s);
  stop_bulk(s);
  while (!acq_h[s].idle()) @(posedge clk);
  repeat (20) @(posedge clk);
endtask

// the link quiet with the stream `phase` beats into a segment, so that a change waits for its
// hand-over until the link runs again
task automatic mc_pause_at(int s, int phase, int rate_num);
  longint offset;
  mc_quiet(s);
  offset = (crn_model_query(s, QAccepted) - crn_model_query(s, QArmSeq)) % 64;
  if (offset != phase) begin
    start_bulk(s, (longint'(phase) - offset + 64) % 64, rate_num, 12);
    while (!acq_h[s].idle()) @(posedge clk);
    repeat (20) @(posedge clk);
  end
  offset = (crn_model_query(s, QAccepted) - crn_model_query(s, QArmSeq)) % 64;
  tb_check(offset == phase, $sformatf("stream %0d paused %0d beats into a segment, wanted %0d", s,
                                      offset, phase));
endtask

// the model placed the waiting change of stream s
task automatic mc_wait_placed(int s, longint unsigned timeout = 20000);
  longint unsigned start = cycle;
  while (crn_model_query(s, QPending) != 0 && cycle - start < timeout) @(posedge clk);
  tb_check(crn_model_query(s, QPending) == 0, $sformatf(
           "stream %0d: no ring wrote the first beat of its new ring set within %0d cycles", s,
           timeout));
endtask

// a stop or flush completion, checked against the model with the error it predicts
task automatic mc_wait_done(int s, bit flush, longint unsigned timeout = 60000);
  logic [31:0] done;
  longint unsigned start = cycle;
  int bit_index = flush ? 8 + s : s;
  do begin
    reg_read(ra(RegStreamDone), done);
    if (!done[bit_index]) repeat (20) @(posedge clk);
  end while (!done[bit_index] && cycle - start < timeout);
  if (!done[bit_index]) begin
    tb_fail($sformatf("stream %0d %s did not complete within %0d cycles", s,
                      flush ? "flush" : "stop", timeout));
    return;
  end
  if (crn_model_completion(s, flush, 0, done[16+s], 1) != 0) tb_fail(crn_model_error());
  reg_write(ra(RegStreamDone), 32'(1) << bit_index | (done[16+s] ? 32'(1) << (16 + s) : 0));
endtask

// register stop of a stream whose link is quiet
task automatic mc_stop(int s);
  mc_quiet(s);
  reg_write(stream_reg(RegStrControl, s), 32'h2);
  crn_model_barrier(s, 0, BarSrcRegister, 0);
  mc_wait_done(s, 0);
endtask

function automatic longint unsigned mc_ring_reg64_addr(int s, int m, int word);
  return longint'(mc_reg(s, StrRingRecords + 16 * m + 8 * word));
endfunction

task automatic mc_read64(logic [31:0] addr, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(addr, low);
  reg_read(addr + 4, high);
  value = {high, low};
endtask

// trigger record of every ring, the ring status and the legacy addresses
task automatic mc_check_record(int s, bit expect_trigger, bit check_in_force = 1);
  logic [31:0] status;
  logic [31:0] ring_status;
  longint unsigned trig[M];
  longint unsigned last[M];
  longint unsigned value;
  int lowest;
  reg_read(stream_reg(RegStrStatus, s), status);
  tb_check(status[2:0] == StStopped && status[3], $sformatf(
           "stream %0d STATUS %h, expected Stopped with the record final", s, status));
  tb_check(status[4] == expect_trigger, $sformatf("stream %0d trigger seen %0d", s, status[4]));
  reg_read(mc_reg(s, StrRingStatus), ring_status);
  tb_check((!check_in_force || ring_status[3:0] == 4'(crn_model_query(s, QRingsInForce))) &&
               ring_status[7:4] == 4'(crn_model_query(s, QRingsLost)) &&
               ring_status[11:8] == 4'(crn_model_query(s, QRingsTrig)) &&
               ring_status[15:12] == 4'(crn_model_query(s, QRingsLast)), $sformatf(
           "stream %0d RING_STATUS %h, expected in force %h, lost %h, trigger %h, last %h", s,
           ring_status, crn_model_query(s, QRingsInForce), crn_model_query(s, QRingsLost),
           crn_model_query(s, QRingsTrig), crn_model_query(s, QRingsLast)));
  for (int m = 0; m < M; m++) begin
    mc_read64(32'(mc_ring_reg64_addr(s, m, 0)), trig[m]);
    mc_read64(32'(mc_ring_reg64_addr(s, m, 1)), last[m]);
    tb_check(trig[m] == longint'(crn_model_ring_query(s, m, RqTrigAddr)), $sformatf(
             "stream %0d RING%0d_TRIG %h, expected %h", s, m, trig[m],
             crn_model_ring_query(s, m, RqTrigAddr)));
    if (crn_model_query(s, QRingsLost) & (1 << m)) begin
      // a response in the two cycles before the fence may count or not
      longint f = longint'(mc_fence[s][m]);
      longint late = crn_contain_last_acked(m, s, f);
      longint middle = crn_contain_last_acked(m, s, f - 1);
      longint early = crn_contain_last_acked(m, s, f - 2);
      tb_check(last[m] == longint'(late) || last[m] == longint'(middle) ||
                   last[m] == longint'(early), $sformatf(
               "stream %0d lost ring %0d: RING%0d_LAST %h, the port acknowledged %h last before its fence (%h two cycles earlier)",
               s, m, m, last[m], late, early));
    end else begin
      tb_check(last[m] == longint'(crn_model_ring_query(s, m, RqLastAddr)), $sformatf(
               "stream %0d RING%0d_LAST %h, expected %h", s, m, last[m],
               crn_model_ring_query(s, m, RqLastAddr)));
    end
  end
  lowest = mc_lowest(int'(ring_status[11:8]));
  reg_read64(RegStrTrigAddrLo, s, value);
  tb_check(value == (lowest < 0 ? 0 : trig[lowest]), $sformatf(
           "stream %0d TRIG_ADDR %h, RING_STATUS %h", s, value, ring_status));
  lowest = mc_lowest(int'(ring_status[15:12]));
  reg_read64(RegStrLastAddrLo, s, value);
  tb_check(value == (lowest < 0 ? 0 : last[lowest]), $sformatf(
           "stream %0d LAST_ADDR %h, RING_STATUS %h", s, value, ring_status));
  reg_expect(stream_reg(RegStrGapCount, s), 32'(crn_model_query(s, QGapCount)), $sformatf(
             "GAP_COUNT %0d", s));
  reg_expect(stream_reg(RegStrDropCount, s), 32'(crn_model_query(s, QDropCount)), $sformatf(
             "DROP_COUNT %0d", s));
  reg_read64(RegStrAcceptedLo, s, value);
  tb_check(value == longint'(crn_model_query(s, QAccepted)), $sformatf(
           "stream %0d accepted %0d, expected %0d", s, value, crn_model_query(s, QAccepted)));
endtask

// read every ring of the entry back through the host
task automatic mc_readback(int s, mc_entry_t e);
  longint unsigned start = cycle;
  longint unsigned checked0 = axi_h[0].lines_checked;
  for (int m = 0; m < M; m++) begin
    if (!e.mask[m]) continue;
    for (longint unsigned off = 0; off < e.size[m]; off += 1024)
      axi_h[0].push_cmd(0, 3, crn_ref_global(m, e.base[m] + off), 15, 6, BurstIncr);
  end
  while (!axi_h[0].idle() && cycle - start < 400000) @(posedge clk);
  $display("readback of the rings %b of stream %0d: %0d beats checked", e.mask[3:0], s,
           axi_h[0].lines_checked - checked0);
endtask

// every ring of every multicast stream wrote what the model holds, beat for beat
task automatic mc_check_rings(int s);
  for (int m = 0; m < M; m++)
    $display("stream %0d ring %0d: %0d beats written or covered by gap records", s, m,
             crn_model_ring_query(s, m, RqWritten));
  tb_check(crn_model_query(s, QWritten) == crn_model_query(s, QAccepted), $sformatf(
           "stream %0d: %0d beats accepted, %0d written in every ring of their set", s,
           crn_model_query(s, QAccepted), crn_model_query(s, QWritten)));
endtask

// common start, in containment mode where the test resets or holds a port, so that its clear is
// modelled
task automatic mc_begin(int length = 64, bit contain = 0);
  mc_port_reset = $test$plusargs("port_reset");
  reset_dut();
  wait_link_credits();
  if (contain || mc_port_reset) contain_begin(length);
  mc_contain_length = length;
  reg_write(ra(RegIrqEnable), 32'h1);
  for (int s = 0; s < A; s++) begin
    mc[s].used = 0;
    mc_torn[s] = 0;
    for (int m = 0; m < M; m++) mc_fence[s][m] = 0;
  end
endtask

// memory port m fenced in cycle `fence`: a multicast stream loses its ring there, a stream with no
// other ring is torn down
task automatic mc_lose_port(int m, longint unsigned fence);
  for (int s = 0; s < A; s++) begin
    if (!rings[s].used || mc_torn[s]) continue;
    if (mc[s].used && mc[s].mask[m] && (mc[s].mask & ~(1 << m)) != 0) begin
      crn_model_ring_lost(s, m);
      mc_fence[s][m] = fence;
      mc[s].mask &= ~(1 << m);
      rings[s].port = mc_lowest(mc[s].mask);
    end else if ((mc[s].used && mc[s].mask == (1 << m)) || (!mc[s].used && rings[s].port == m)) begin
      crn_model_teardown(s);
      crn_model_allow_gaps(s, 1);
      mc_torn[s] = 1;
      mc_fence[s][m] = fence;
    end
  end
endtask

// a reset of memory port m alone in mid-traffic, by its containment, with a host read of the port
// offered in the first cycle after the reset ends
task automatic mc_reset_memory(int m, bit read_fault = 0);
  int p = PortMemNum + m;
  int clears0 = clears_seen[p];
  longint unsigned at;
  longint unsigned first;
  longint unsigned addr = region_of(0) + 64'hc0_0000 + 64'h1000 * longint'(m) +
      64'h4000 * longint'(clears0);
  contain_break_mem(m, read_fault, at);
  while (cycle < at + 2) @(posedge clk);
  mc_lose_port(m, at + 2);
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
  if (read_fault)
    contain_expect_log(p, 5, mem_h[m].spurious_r_id, longint'(at), "read beat of an unknown ID");
  else contain_expect_log(p, 5, 16'h17e, longint'(at), "write response of an unknown ID");
  $display("%s reset alone in cycles %0d to %0d, host read offered in cycle %0d", port_name(p),
           clear_from[p], clear_done[p] - 1, first);
endtask

// the end of a test: stop the streams, check every record and ring
task automatic mc_finish(int mask, bit expect_trigger = 0);
  for (int s = 0; s < A; s++) if (mask[s]) stop_bulk(s);
  for (int s = 0; s < A; s++) begin
    if (!mask[s] || !rings[s].used) continue;
    if (mc_torn[s]) begin
      stop_bulk(s);
      contain_wait_done(s, 0);
      settle_check[s] = 0;
      continue;
    end
    if (crn_model_query(s, QState) inside {StArmed, StTriggered}) mc_stop(s);
  end
  no_stalls();
  wait_quiet();
  for (int s = 0; s < A; s++) begin
    if (!mask[s] || !rings[s].used || mc_torn[s]) continue;
    if (mc[s].used) mc_check_record(s, expect_trigger);
    else check_stream_record(s, expect_trigger);
    mc_check_rings(s);
  end
endtask

// one stream at 27 slots to two rings and one at 13 slots to four rings, beside single-ring
// streams, under the load of the stream target
task automatic test_mc_load();
  longint unsigned run = 30000;
  longint unsigned start;
  longint unsigned stall_offset[M] = '{0, 3150, 2250, 6750};
  longint unsigned busy0[M];
  longint unsigned stall0[M];
  longint unsigned measured;
  mc_entry_t wide;
  mc_entry_t four;
  void'($value$plusargs("run=%d", run));
  set_max_cycles(run + 120000);
  mc_begin();
  wide = mc_entry(4'b0011, 64'h0100_0000, 32 * 1024, 27, 600);
  four = mc_entry(4'b1111, 64'h0200_0000, 16 * 1024, 13, 300);
  for (int s = 0; s < 4; s++) crn_model_allow_gaps(s, 0);
  mc_commit(0, wide);
  mc_commit(1, four);
  stream_config(2, 2, 64'h0300_0000, 32 * 1024, 600);
  stream_config(3, 3, 64'h0300_0000, 32 * 1024, 600);
  for (int s = 0; s < 4; s++) begin
    stream_arm(s);
    acq_h[s].mark_on_trigger = 1;
    acq_h[s].backlog_limit = 64;
    acq_h[s].event_left[0] = 1 << 30;
    acq_h[s].flush_left = 1 << 30;
    stream_start(s);
  end
  // 13 slots carry 0.203 beats a cycle, so that stream runs at 0.167
  acq_h[1].rate_num = 2;
  start = cycle;
  // each port stalls on its own. The 1 us stalls of ports 0 and 1, which hold the two rings of
  // stream 0, begin at least 3,150 cycles apart. That leaves 2,700 cycles after each, more than the
  // 2,400 that two lagging rings of 27 slots need to catch up, as when a refresh stall of the other
  // port falls in the recovery.
  for (int m = 0; m < M; m++) target_stalls(m, start + stall_offset[m], run + 20000);
  for (int r = 0; r < 3; r++) begin
    axi_h[r].max_rd = 12;
    axi_h[r].max_wr = 12;
    axi_h[r].b_ready_pct = 100;
    axi_h[r].r_ready_pct = 100;
    axi_h[r].w_valid_pct = 100;
    requester_traffic(r, -1, 0, 50, 64'h100_0000);
    axi_h[r].sequential = 1;
    // The circuits here take less of each port than eight streams do, so each requester keeps
    // three reads and three writes of full bursts in flight on every port, each new burst to the
    // port with the fewest of its kind. The three requesters then still ask for more than the 64
    // memory tags. More bursts only waited in the requesters' bridges for tags held by the queues
    // of the slowest ports, and bursts spread evenly held every port to the pace of the slowest.
    axi_h[r].saturate = 1;
    axi_h[r].fixed_len = 15;
    axi_h[r].fill_ports = 1;
    axi_h[r].port_limit = 3;
  end
  start_event_drain();
  host_cap_stop = 0;
  stall_count_stop = 0;
  fork
    host_control_at_cap();
    count_stalls();
  join_none
  repeat (3000) @(posedge clk);
  for (int m = 0; m < M; m++) begin
    busy0[m]  = mem_h[m].circuit_beats + mem_h[m].requester_write_beats + mem_h[m].read_beats;
    stall0[m] = mem_h[m].stall_cycles;
  end
  measured = cycle;
  u_load.start();
  repeat (run / 2 - 3000) @(posedge clk);
  if (mc_port_reset) mc_reset_memory(1);
  repeat (run / 2) @(posedge clk);
  // Ports 0 and 1 lose cycles to circuit bursts whose write data comes slowly, so the use of each
  // port is printed and not checked against the 0.95 of stream_eight_flush.
  for (int m = 0; m < M; m++) begin
    longint unsigned busy = mem_h[m].circuit_beats + mem_h[m].requester_write_beats +
        mem_h[m].read_beats - busy0[m];
    longint unsigned open = (cycle - measured) - (mem_h[m].stall_cycles - stall0[m]);
    $display(
        "mc_load: memory port %0d moved %0d beats in %0d unstalled cycles, %.3f per cycle (make test)",
        m, busy, open, real'(busy) / real'(open));
  end
  u_load.stop();
  u_load.report("mc_load");
  host_cap_rate(measured, cycle);
  stall_count_stop = 1;
  tb_check(stalls_applied >= 4 * M, $sformatf(
           "%0d memory stalls applied, the profile gives at least %0d", stalls_applied, 4 * M));
  $display("mc_load: %0d memory stalls applied in %0d cycles", stalls_applied, cycle - start);
  for (int s = 0; s < 4; s++) acq_h[s].flush_left = 0;
  u_trig.fire(1);
  for (int s = 0; s < 4; s++)
    if (!mc_torn[s]) mc_wait_done(s, 0);
  stop_requesters();
  host_cap_stop = 1;
  while (host_cap_running) @(posedge clk);
  for (int s = 0; s < 4; s++) begin
    acq_h[s].event_left[0] = 0;
    stop_bulk(s);
  end
  stop_event_drain();
  mc_finish(4'b1111, 1);
  for (int s = 0; s < 2; s++)
    $display("mc_load: stream %0d, rings %b, %0d beats accepted, largest module backlog %0d", s,
             mc[s].mask[3:0], crn_model_query(s, QAccepted), acq_h[s].max_backlog);
  mc_readback(0, wide);
  mc_readback(1, four);
  wait_requesters(40000);
  if (contain_strict) contain_verify();
endtask

// rings of the stream whose occupancy is measured, one for a single-ring stream
function automatic int mc_ring_mask(int s);
  return mc[s].used ? mc[s].mask : 1 << rings[s].port;
endfunction

// Occupancy of the segment buffer of stream s as its ports show it: the beats accepted on its link
// less those its slowest ring has written on W. A beat leaves the buffer when it is read for its
// write, so this exceeds the buffer's own count by the beats in the rings' staging buffers and on
// their way to W.
function automatic longint mc_occupancy(int s);
  int mask = mc_ring_mask(s);
  longint slowest = -1;
  for (int m = 0; m < M; m++) begin
    longint written;
    if (!mask[m]) continue;
    written = crn_model_ring_query(s, m, RqWritten);
    if (slowest < 0 || written < slowest) slowest = written;
  end
  return crn_model_query(s, QAccepted) - slowest;
endfunction

bit turn_monitor_stop = 0;
bit turn_monitor_running = 0;

// cycles from the end of every stall of one of the stream's rings until the occupancy is back at
// `level`, checked against `bound` for the streams of `check_mask`
task automatic mc_turn_monitor(longint unsigned stall_end[$], int stall_port[$],
                               longint unsigned start, int check_mask, longint level,
                               longint unsigned bound);
  int next = 0;
  bit open[4] = '{0, 0, 0, 0};
  bit late[4] = '{0, 0, 0, 0};
  int port[4];
  longint unsigned from[4];
  longint worst[4] = '{0, 0, 0, 0};
  turn_monitor_running = 1;
  while (!turn_monitor_stop) begin
    @(posedge clk);
    for (int s = 0; s < 4; s++) begin
      longint occupancy = mc_occupancy(s);
      if (occupancy > worst[s]) worst[s] = occupancy;
      if (!open[s]) continue;
      if (occupancy <= level) begin
        $display("mc_stall_turn: stream %0d back to %0d beats %0d cycles after the stall of port %0d ended in cycle %0d (load cycle %0d)",
                 s, level, cycle - from[s], port[s], from[s], from[s] - start);
        if (check_mask[s])
          tb_check(cycle - from[s] <= bound, $sformatf(
                   "stream %0d took %0d cycles to come back to %0d beats after the stall of port %0d ended in cycle %0d, bound %0d",
                   s, cycle - from[s], level, port[s], from[s], bound));
        open[s] = 0;
      end else if (check_mask[s] && !late[s] && cycle - from[s] > bound) begin
        $display("mc_stall_turn: stream %0d occupancy %0d beats in cycle %0d, %0d cycles after the stall of port %0d ended",
                 s, occupancy, cycle, cycle - from[s], port[s]);
        late[s] = 1;
      end
    end
    while (next < stall_end.size() && cycle >= stall_end[next]) begin
      for (int s = 0; s < 4; s++) begin
        int mask = mc_ring_mask(s);
        if (!mask[stall_port[next]]) continue;
        if (open[s]) begin
          $display("mc_stall_turn: stream %0d not back to %0d beats %0d cycles after the stall of port %0d ended in cycle %0d, when the stall of port %0d ended",
                   s, level, cycle - from[s], port[s], from[s], stall_port[next]);
          if (check_mask[s])
            tb_check(cycle - from[s] <= bound, $sformatf(
                     "stream %0d not back to %0d beats %0d cycles after the stall of port %0d ended in cycle %0d, bound %0d",
                     s, level, cycle - from[s], port[s], from[s], bound));
        end
        open[s] = 1;
        late[s] = 0;
        from[s] = stall_end[next];
        port[s] = stall_port[next];
      end
      next++;
    end
  end
  for (int s = 0; s < 4; s++) begin
    $display("mc_stall_turn: stream %0d, largest occupancy %0d beats", s, worst[s]);
    if (open[s] && check_mask[s])
      tb_fail($sformatf(
              "stream %0d not back to %0d beats %0d cycles after the stall of port %0d ended in cycle %0d, when the measurement stopped",
              s, level, cycle - from[s], port[s], from[s]));
  end
  tb_check(next == stall_end.size(), $sformatf(
           "mc_stall_turn: %0d of %0d stalls ended while the occupancy was measured", next,
           stall_end.size()));
  turn_monitor_running = 0;
endtask

// The load of mc_load with one memory port stalled for 450 cycles (1 us) every 2,800 cycles from
// cycle 1,000 of the load, the ports in turn. No beat may be lost, and after each stall of port 0
// or 1 the two-ring stream must be back at 20 beats within +bound cycles, by default 2,400, twice
// the architecture's 1,200 for one lagging ring. The requirements give no figure for the use of a
// memory port under this load, so ports 0 and 1 are held to +min_rate only when it is given.
task automatic test_mc_stall_turn();
  longint unsigned run = 16000;
  longint unsigned start;
  longint unsigned stall_end[$];
  int stall_port[$];
  int first_port = 0;
  int stalls = 0;
  longint unsigned bound = 2400;
  real min_rate = 0.0;
  bit rate_checked = 0;
  longint unsigned busy0[M];
  longint unsigned stall0[M];
  longint unsigned measured;
  mc_entry_t wide;
  mc_entry_t four;
  void'($value$plusargs("run=%d", run));
  void'($value$plusargs("stall_first=%d", first_port));
  void'($value$plusargs("bound=%d", bound));
  rate_checked = $value$plusargs("min_rate=%f", min_rate);
  set_max_cycles(run + 120000);
  mc_begin();
  wide = mc_entry(4'b0011, 64'h0100_0000, 32 * 1024, 27, 600);
  four = mc_entry(4'b1111, 64'h0200_0000, 32 * 1024, 13, 300);
  for (int s = 0; s < 4; s++) crn_model_allow_gaps(s, 0);
  mc_commit(0, wide);
  mc_commit(1, four);
  stream_config(2, 2, 64'h0300_0000, 32 * 1024, 600);
  stream_config(3, 3, 64'h0300_0000, 32 * 1024, 600);
  for (int s = 0; s < 4; s++) begin
    stream_arm(s);
    acq_h[s].mark_on_trigger = 1;
    acq_h[s].backlog_limit = 64;
    acq_h[s].event_left[0] = 1 << 30;
    acq_h[s].flush_left = 1 << 30;
    stream_start(s);
  end
  // one beat every 5 cycles, against the 0.203 a cycle of 13 slots
  acq_h[1].rate_num = 1;
  acq_h[1].rate_den = 5;
  start = cycle;

  // memory ports stalled in turn, no refresh
  for (int m = 0; m < M; m++) begin
    mem_h[m].refresh_period = 0;
    mem_h[m].lat_min = 40;
    mem_h[m].lat_max = 120;
    mem_h[m].reorder = 1;
    mem_h[m].aw_ready_pct = 100;
    mem_h[m].w_ready_pct = 100;
    mem_h[m].ar_ready_pct = 100;
  end
  for (longint unsigned t = 1000; t + 450 <= run; t += 2800) begin
    int m = (first_port + stalls) % M;
    mem_h[m].add_stall(start + t, 450);
    stall_end.push_back(start + t + 450);
    stall_port.push_back(m);
    stalls++;
  end

  for (int r = 0; r < 3; r++) begin
    axi_h[r].max_rd = 12;
    axi_h[r].max_wr = 12;
    axi_h[r].b_ready_pct = 100;
    axi_h[r].r_ready_pct = 100;
    axi_h[r].w_valid_pct = 100;
    requester_traffic(r, -1, 0, 50, 64'h100_0000);
    axi_h[r].sequential = 1;
    axi_h[r].saturate = 1;
    axi_h[r].fixed_len = 15;
    axi_h[r].fill_ports = 1;
    axi_h[r].port_limit = 3;
  end
  start_event_drain();
  host_cap_stop = 0;
  stall_count_stop = 0;
  turn_monitor_stop = 0;
  fork
    host_control_at_cap(2, 1);
    count_stalls();
    mc_turn_monitor(stall_end, stall_port, start, 4'b0001, 20, bound);
  join_none

  // use of every memory port from the first stall on
  repeat (1000) @(posedge clk);
  for (int m = 0; m < M; m++) begin
    busy0[m]  = mem_h[m].circuit_beats + mem_h[m].requester_write_beats + mem_h[m].read_beats;
    stall0[m] = mem_h[m].stall_cycles;
  end
  measured = cycle;
  while (cycle < start + run) @(posedge clk);
  for (int m = 0; m < M; m++) begin
    longint unsigned busy = mem_h[m].circuit_beats + mem_h[m].requester_write_beats +
        mem_h[m].read_beats - busy0[m];
    longint unsigned open = (cycle - measured) - (mem_h[m].stall_cycles - stall0[m]);
    $display("mc_stall_turn: memory port %0d moved %0d beats in %0d unstalled cycles, %.3f per cycle",
             m, busy, open, real'(busy) / real'(open));
    if (rate_checked && m < 2)
      tb_check(real'(busy) >= min_rate * real'(open), $sformatf(
               "memory port %0d moved %0d beats in %0d unstalled cycles, %.3f per cycle, below %.3f",
               m, busy, open, real'(busy) / real'(open), min_rate));
  end
  stall_count_stop = 1;
  tb_check(stalls_applied == stalls, $sformatf(
           "%0d memory stalls applied, the profile gives %0d", stalls_applied, stalls));

  // streams stopped by the trigger after their post-trigger beats
  for (int s = 0; s < 4; s++) acq_h[s].flush_left = 0;
  u_trig.fire(1);
  for (int s = 0; s < 4; s++) mc_wait_done(s, 0);
  turn_monitor_stop = 1;
  while (turn_monitor_running) @(posedge clk);
  stop_requesters();
  host_cap_stop = 1;
  while (host_cap_running) @(posedge clk);
  for (int s = 0; s < 4; s++) begin
    acq_h[s].event_left[0] = 0;
    stop_bulk(s);
  end
  stop_event_drain();
  mc_finish(4'b1111, 1);
  for (int s = 0; s < 4; s++)
    tb_check(crn_model_query(s, QGapCount) == 0 && crn_model_query(s, QDropCount) == 0,
             $sformatf("stream %0d: %0d gap records, %0d beats dropped", s,
                       crn_model_query(s, QGapCount), crn_model_query(s, QDropCount)));
  mc_readback(0, wide);
  mc_readback(1, four);
  wait_requesters(40000);
endtask

// rings of different sizes, the trigger beat on the last line of every ring
task automatic test_mc_wrap();
  mc_entry_t four;
  mc_entry_t two;
  set_max_cycles(200000);
  mc_begin();
  four = mc_entry(4'b1111, 64'h0400_0000, 0, 13, 200);
  for (int m = 0; m < M; m++) four.size[m] = 64'h1000 << m;
  two = mc_entry(4'b0110, 64'h0500_0000, 0, 27, 200);
  two.size[1] = 8 * 1024;
  two.size[2] = 24 * 1024;
  crn_model_allow_gaps(0, 0);
  crn_model_allow_gaps(1, 0);
  memory_mood(40, 120, 100, 1, 1);
  mc_commit(0, four);
  mc_commit(1, two);
  for (int s = 0; s < 2; s++) begin
    stream_arm(s);
    acq_h[s].mark_on_trigger = 1;
    stream_start(s);
  end
  acq_h[0].rate_num = 2;
  // 511 is the last line of rings of 64 to 512 lines, 383 of rings of 128 and 384 lines
  acq_h[0].mark_modulo = 512;
  acq_h[0].mark_phase = 511;
  acq_h[1].mark_modulo = 384;
  acq_h[1].mark_phase = 383;
  repeat (3000) @(posedge clk);
  if (mc_port_reset) begin
    mc_reset_memory(3);
    repeat (1000) @(posedge clk);
  end
  u_trig.fire(1);
  mc_wait_done(0, 0);
  mc_wait_done(1, 0);
  mc_finish(2'b11, 1);
  for (int s = 0; s < 2; s++)
    for (int m = 0; m < M; m++) begin
      mc_entry_t e = s == 0 ? four : two;
      if (!mc[s].mask[m]) continue;
      tb_check(crn_model_ring_query(s, m, RqTrigWrap) != 0 &&
                   crn_model_ring_query(s, m, RqTrigAddr) == longint'(e.base[m] + e.size[m] - 64),
               $sformatf("stream %0d ring %0d: trigger beat at %h, not on the ring's last line %h", s,
                         m, crn_model_ring_query(s, m, RqTrigAddr), e.base[m] + e.size[m] - 64));
    end
  mc_readback(0, four);
  mc_readback(1, two);
  if (contain_strict) contain_verify();
endtask

// a stall beyond 1.3 us on the port of one ring, begun at several phases of a segment: every ring
// holds either the whole segment or its gap record
task automatic test_mc_long_stall();
  int phases[5] = '{0, 1, 17, 40, 63};
  int port = 1;
  mc_entry_t two;
  set_max_cycles(200000);
  mc_begin();
  two = mc_entry(4'b0011, 64'h0600_0000, 32 * 1024, 27);
  crn_model_allow_gaps(0, 1);
  crn_model_allow_gaps(2, 0);
  memory_mood(40, 120, 100, 1, 1);
  mc_commit(0, two);
  stream_config(2, 2, 64'h0600_0000, 32 * 1024, 0);
  stream_arm(0);
  stream_arm(2);
  stream_start(0);
  stream_start(2);
  repeat (1000) @(posedge clk);
  foreach (phases[i]) begin
    int length = 700 + $urandom_range(600);
    longint unsigned gaps = crn_model_query(0, QGapCount);
    mc_wait_phase(0, phases[i], phases[i]);
    mem_h[port].add_stall(cycle + 1, length);
    $display("mc_long_stall: port %0d stalls %0d cycles at beat %0d of a segment", port, length,
             phases[i]);
    repeat (length + 3000) @(posedge clk);
    tb_check(crn_model_query(0, QGapCount) > gaps, $sformatf(
             "a %0d-cycle stall of one ring's port dropped nothing", length));
    // the ring of port 1 is lost with its reset, so the stalls go to ring 0
    if (mc_port_reset && i == 2) begin
      mc_reset_memory(1);
      port = 0;
    end
  end
  mc_finish(3'b101);
  $display("mc_long_stall: %0d gap records, %0d beats dropped of %0d", crn_model_query(0, QGapCount),
           crn_model_query(0, QDropCount), crn_model_query(0, QAccepted));
  mc_readback(0, two);
  if (contain_strict) contain_verify();
endtask

// rings added, removed and re-based while the stream runs
task automatic test_mc_reconfig();
  mc_entry_t e;
  mc_entry_t moved;
  mc_entry_t wide;
  longint unsigned stall_end;
  set_max_cycles(400000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < A; s++) crn_model_allow_gaps(s, 0);
  e = mc_entry(4'b0011, 64'h0800_0000, 16 * 1024, 13);
  wide = mc_entry(4'b0011, 64'h0900_0000, 32 * 1024, 27);
  mc_commit(0, e);
  mc_commit(1, wide);
  stream_config(5, 3, 64'h0a00_0000, 32 * 1024, 0);
  for (int s = 0; s < A; s++) begin
    if (!rings[s].used) continue;
    stream_arm(s);
    acq_h[s].backlog_limit = 64;
    stream_start(s);
  end
  acq_h[0].rate_num = 2;
  repeat (2000) @(posedge clk);

  // a ring added
  e.mask = 4'b0111;
  mc_commit(0, e, ReasonNone, -1, 1, 16);
  mc_wait_placed(0);
  repeat (1000) @(posedge clk);

  // a ring removed, placed at the next segment start
  e.mask = 4'b0110;
  mc_commit(0, e, ReasonNone, -1, 1, 16);
  repeat (1500) @(posedge clk);

  // a ring re-based
  e.base[1] = 64'h0810_0000;
  e.size[1] = 8 * 1024;
  mc_commit(0, e, ReasonNone, -1, 1, 16);
  mc_wait_placed(0);
  repeat (1000) @(posedge clk);

  // a flush while a change waits for its hand-over, with the link paused inside a segment
  e.mask = 4'b0111;
  e.base[0] = 64'h0820_0000;
  mc_pause_at(0, 10, 2);
  mc_commit(0, e, ReasonNone, -1, 0);
  reg_write(stream_reg(RegStrControl, 0), 32'h4);
  crn_model_barrier(0, 1, BarSrcRegister, 0);
  begin
    logic [31:0] status;
    repeat (200) @(posedge clk);
    reg_read(stream_reg(RegStrCommitStatus, 0), status);
    tb_check(status[0], $sformatf("stream 0 paused inside a segment: COMMIT_STATUS %h, expected the change waiting", status));
    start_bulk(0, -1, 2, 12);
    mc_commit_wait(0, ReasonNone, status);
  end
  mc_wait_done(0, 1);
  mc_wait_placed(0);
  repeat (1000) @(posedge clk);

  // M2: a ring removed and added again on a stalled port, where its context still retires, with a
  // flush covering the old ring's last beats. Both commits are made with the link quiet, so that
  // they fall in the stall without waiting for a phase.
  stall_end = cycle + 1 + 1200;
  mem_h[2].add_stall(cycle + 1, 1200);
  repeat (20) @(posedge clk);
  e.mask = 4'b0011;
  mc_quiet(0);
  mc_commit(0, e, ReasonNone, -1, 0);
  start_bulk(0, -1, 2, 12);
  begin
    logic [31:0] status;
    mc_commit_wait(0, ReasonNone, status);
    e.mask = 4'b0111;
    e.base[2] = 64'h0830_0000;
    mc_quiet(0);
    tb_check(mem_h[2].stalled() &&
                 crn_model_ring_query(0, 2, RqNext) < crn_model_query(0, QAccepted), $sformatf(
             "M2: ring 2 re-added in cycle %0d with the removed ring drained, the stall ends in cycle %0d",
             cycle, stall_end));
    $display("mc_reconfig: ring 2 added again in cycle %0d, with the stall of port 2 ending in cycle %0d",
             cycle, stall_end);
    mc_commit(0, e, ReasonNone, -1, 0);
    reg_write(stream_reg(RegStrControl, 0), 32'h4);
    crn_model_barrier(0, 1, BarSrcRegister, 0);
    start_bulk(0, -1, 2, 12);
    mc_commit_wait(0, ReasonNone, status);
  end
  mc_wait_done(0, 1);
  tb_check(cycle > stall_end, $sformatf(
           "M2: the flush over the stalled ring's beats completed in cycle %0d, the stall ends in cycle %0d",
           cycle, stall_end));
  $display("mc_reconfig: the flush over the stalled ring completed in cycle %0d", cycle);
  mc_wait_placed(0);
  repeat (1500) @(posedge clk);

  // M4: both rings of a stream moved during a 1 us stall of their ports
  moved = wide;
  moved.mask = 4'b1100;
  moved.base[2] = 64'h0940_0000;
  moved.base[3] = 64'h0980_0000;
  stall_end = cycle + 1 + 450;
  mem_h[0].add_stall(cycle + 1, 450);
  mem_h[1].add_stall(cycle + 1, 450);
  repeat (60) @(posedge clk);
  mc_commit(1, moved);
  mc_wait_placed(1);
  tb_check(cycle < stall_end, $sformatf(
           "M4: the moved rings began writing in cycle %0d, after the stall of their old ports ended in cycle %0d",
           cycle, stall_end));
  $display("mc_reconfig: the moved rings began writing in cycle %0d, with the stall ending in cycle %0d",
           cycle, stall_end);
  repeat (2000) @(posedge clk);

  // M3: a ring removed, then added again during a long stall that drops segments on both sides of
  // the hand-over
  e.mask = 4'b0110;
  mc_commit(0, e, ReasonNone, -1, 1, 16);
  repeat (1000) @(posedge clk);
  crn_model_allow_gaps(0, 1);
  mem_h[1].add_stall(cycle + 1, 3600);
  repeat (2200) @(posedge clk);
  e.mask = 4'b0111;
  e.base[0] = 64'h0850_0000;
  mc_commit(0, e);
  mc_wait_placed(0);
  repeat (3000) @(posedge clk);
  tb_check(crn_model_query(0, QGapCount) > 0, "the long stall of M3 dropped nothing");
  tb_check(crn_model_query(0, QHandOverDrops) == 3, $sformatf(
           "M3: around the hand-over at sequence %0d the stall dropped %s",
           crn_model_query(0, QHandOverSeq), crn_model_query(0, QHandOverDrops) == 1 ?
           "the beat before it only" : crn_model_query(0, QHandOverDrops) == 2 ?
           "its first beat only" : "neither the beat before it nor its first beat"));
  $display("mc_reconfig: the hand-over during the long stall came at sequence %0d, drops around it %b",
           crn_model_query(0, QHandOverSeq), 2'(crn_model_query(0, QHandOverDrops)));
  if (mc_port_reset) mc_reset_memory(2);
  repeat (1000) @(posedge clk);

  // a stop while a change waits: the stream stops with the old rings and takes the change stopped
  e.mask = mc[0].mask & 4'b1101;
  mc_pause_at(0, 10, 2);
  mc_commit(0, e, ReasonNone, -1, 0);
  reg_write(stream_reg(RegStrControl, 0), 32'h2);
  crn_model_barrier(0, 0, BarSrcRegister, 0);
  begin
    logic [31:0] status;
    mc_commit_wait(0, ReasonNone, status);
  end
  mc_wait_done(0, 0);
  wait_quiet();
  mc_check_record(0, 0);

  // armed again with the new rings, every origin at the first beat
  stream_arm(0);
  acq_h[0].arm_tx = acq_h[0].tx;
  start_bulk(0, -1, 2, 12);
  repeat (3000) @(posedge clk);
  mc_finish(8'b0010_0011);
  $display("mc_reconfig: stream 0 took %0d hand-overs, stream 1 %0d", crn_model_query(0, QHandOver),
           crn_model_query(1, QHandOver));
  mc_readback(0, e);
  mc_readback(1, moved);
  if (contain_strict) contain_verify();
endtask

// containment of a memory port under one ring of a multicast stream, with reads outstanding on all
// four ports, then of the same port while a change onto it waits and during its bring-up, then of
// the stream's acquisition port
task automatic test_mc_contain();
  int per_port[3] = '{4, 4, 4};
  mc_entry_t two;
  mc_entry_t four;
  longint unsigned at;
  longint lost_writes;
  logic [31:0] status;
  set_max_cycles(300000);
  mc_begin(1500, 1);
  memory_mood(40, 120, 100, 1, 1);
  for (int s = 0; s < A; s++) crn_model_allow_gaps(s, 0);
  two = mc_entry(4'b0011, 64'h0b00_0000, 32 * 1024, 27);
  four = mc_entry(4'b1111, 64'h0c00_0000, 16 * 1024, 13);
  mc_commit(0, two);
  mc_commit(1, four);
  stream_config(2, 2, 64'h0d00_0000, 32 * 1024, 0);
  stream_config(3, 3, 64'h0d00_0000, 32 * 1024, 0);
  for (int s = 0; s < 4; s++) begin
    stream_arm(s);
    stream_start(s);
  end
  acq_h[1].rate_num = 2;
  repeat (2000) @(posedge clk);

  // memory port 1 with its writes unanswered and reads held on every port
  contain_hold_reads(per_port);
  mem_h[1].add_stall(cycle + 1, 300);
  repeat (150) @(posedge clk);
  mc_reset_memory(1);
  lost_writes = crn_model_ring_query(0, 1, RqWritten);
  expect_errlog_empty("after the containment of memory port 1");
  repeat (3000) @(posedge clk);
  for (int m = 0; m < M; m++) begin
    mem_h[m].read_extra = 0;
    mem_h[m].write_extra = 0;
  end
  // the barriers covering the lost ring's writes end with an error, the status names the ring
  for (int s = 0; s < 2; s++) begin
    logic [31:0] ring_status;
    tb_check(crn_model_query(s, QErrorFrom) >= 0, $sformatf(
             "stream %0d lost ring 1 with no write unacknowledged there, the test needs one", s));
    mc_quiet(s);
    reg_write(stream_reg(RegStrControl, s), 32'h4);
    crn_model_barrier(s, 1, BarSrcRegister, 0);
    mc_wait_done(s, 1);
    start_bulk(s, -1, s == 0 ? 5 : 2, 12);
    reg_read(mc_reg(s, StrRingStatus), ring_status);
    tb_check(ring_status[7:4] == 4'b0010 && ring_status[3:0] == 4'(mc[s].mask), $sformatf(
             "stream %0d after losing ring 1: RING_STATUS %h, expected rings %b in force and ring 1 lost",
             s, ring_status, mc[s].mask[3:0]));
  end
  mc_stop(0);
  wait_quiet();
  mc_check_record(0, 0);
  mc_check_rings(0);
  tb_check(crn_model_ring_query(0, 1, RqWritten) == lost_writes, $sformatf(
           "stream 0 wrote %0d beats to its lost ring after the port came back",
           crn_model_ring_query(0, 1, RqWritten) - lost_writes));

  // M5: a change onto port 1 waits while port 1 fails, and is dropped
  stream_arm(0);
  acq_h[0].arm_tx = acq_h[0].tx;
  start_bulk(0, 40, 5, 12);
  while (!acq_h[0].idle()) @(posedge clk);
  mc_commit(0, two, ReasonNone, -1, 0);
  repeat (100) @(posedge clk);
  reg_read(stream_reg(RegStrCommitStatus, 0), status);
  tb_check(status[0], $sformatf(
           "stream 0 stopped part way into a segment: COMMIT_STATUS %h, expected the change waiting",
           status));
  mc[0].mask = 4'b0001;
  mc_reset_memory(1, 1);
  crn_model_change_dropped(0);
  reg_read(stream_reg(RegStrCommitStatus, 0), status);
  tb_check(!status[0] && status[1] && status[5:2] == 4'(ReasonPortDown), $sformatf(
           "stream 0 change onto failed port 1: COMMIT_STATUS %h, expected dropped with RejPortDown",
           status));
  // a commit onto port 1 during its bring-up
  begin
    int clears0 = clears_seen[PortMemNum+1];
    contain_break_mem(1, 0, at);
    mc_lose_port(1, at + 2);
    while (!dut.port_clear[PortMemNum+1] && cycle - at < 30000) @(posedge clk);
    repeat (200) @(posedge clk);
    mc_commit(0, two, ReasonPortDown);
    contain_wait_sequences(PortMemNum + 1, clears0 + 1);
    contain_expect_log(PortMemNum + 1, 5, 16'h17e, longint'(at), "write response of an unknown ID");
  end
  // brought up, the ring is an added ring
  mc_commit(0, two, ReasonNone, -1, 0);
  start_bulk(0, -1, 5, 12);
  mc_commit_wait(0, ReasonNone, status);
  mc_wait_placed(0);
  repeat (2000) @(posedge clk);

  // memory port 3 reset alone under the streams: stream 1 loses a second ring and stream 3 its only
  // one
  if (mc_port_reset) begin
    logic [31:0] ring_status;
    mc_reset_memory(3);
    repeat (1000) @(posedge clk);
    reg_read(mc_reg(1, StrRingStatus), ring_status);
    tb_check(ring_status[7:4] == 4'b1010 && ring_status[3:0] == 4'b0101 &&
                 ring_status[7:4] == 4'(crn_model_query(1, QRingsLost)), $sformatf(
             "stream 1 after losing rings 1 and 3: RING_STATUS %h, expected rings 0101 in force and 1010 lost",
             ring_status));
  end

  // the acquisition port of the four-ring stream, with a module register read offered in the first
  // cycle after its clear
  begin
    int clears0 = clears_seen[1];
    longint unsigned first;
    longint unsigned latency;
    longint unsigned module_time;
    contain_break_acq(1, 0, at);
    contain_place_stop(1, at);
    while (!dut.port_clear[1] && clears_seen[1] == clears0 && cycle - at < 30000) @(posedge clk);
    @(posedge clk);
    first = clear_from[1] + longint'(contain_length);
    tb_check(cycle < first, $sformatf("acquisition port 1: clear from cycle %0d began too early for the test",
                                      clear_from[1]));
    while (cycle + 1 < first) @(posedge clk);
    module_access(1, 0, 7, 0, latency, module_time);
    tb_check(acq_h[1].first_credit_at == first, $sformatf(
             "acquisition port 1: first bulk credit after the clear in cycle %0d, expected %0d, the first cycle after it",
             acq_h[1].first_credit_at, first));
    tb_check(clear_done[1] == first, $sformatf("acquisition port 1: clear ended in cycle %0d, expected %0d",
                                               clear_done[1], first));
  end
  contain_wait_sequence(1);
  contain_expect_log(1, 2, 2, longint'(at), "control flit of class 6");
  contain_check_credits(1);
  contain_wait_done(1, 0);
  // the teardown disables the entry, so the rings in force are not compared
  mc_check_record(1, 0, 0);
  mc_torn[1] = 1;
  expect_errlog_empty("after the containments");
  wait_requesters(20000);
  mc_finish(4'b1101);
  if (mc_port_reset) contain_check_torn_stream(3, 3);
  mc_readback(0, two);
  if (contain_strict) contain_verify();
endtask

// admission of rings: the read budget, the per-port limits and the reasons of multicast
task automatic test_mc_admission();
  mc_entry_t e;
  longint unsigned held_at;
  longint unsigned enabled_at;
  set_max_cycles(200000);
  mc_begin(48, 1);
  // 27 slots to two rings and 18 slots to three rings are exactly 54 read slots
  mc_commit(0, mc_entry(4'b0011, 64'h0e00_0000, 16 * 1024, 27));
  mc_commit(1, mc_entry(4'b1110, 64'h0e80_0000, 16 * 1024, 18));
  // 11 slots to four rings and a processing copy is 55, the others 56 and more
  mc_commit(7, mc_entry(4'b1111, 64'h0f00_0000, 16 * 1024, 11), ReasonReadBudget, 0);
  mc_commit(7, mc_entry(4'b1111, 64'h0f00_0000, 16 * 1024, 14), ReasonReadBudget);
  mc_commit(7, mc_entry(4'b0011, 64'h0f00_0000, 16 * 1024, 27), ReasonReadBudget, 1);
  mc_commit(7, mc_entry(4'b0111, 64'h0f00_0000, 16 * 1024, 19), ReasonReadBudget);
  // the checks in order: slot range, no ring, ring settings, read budget, then the ports
  mc_commit(7, mc_entry(4'b0000, 64'h0f00_0000, 16 * 1024, 10), ReasonNoRing);
  mc_commit(7, mc_entry(4'b0000, 64'h0f00_0000, 16 * 1024, 28), ReasonSlotRange);
  mc_commit(7, mc_entry(4'b0011, 64'h0f00_0000, 16 * 1024, 0), ReasonSlotRange);
  e = mc_entry(4'b0101, 64'h0f00_0000, 16 * 1024, 27);
  e.base[2] = 64'h0f00_0800;
  mc_commit(7, e, ReasonRing);
  e = mc_entry(4'b1111, 64'h0f00_0000, 16 * 1024, 27);
  e.size[3] = 64'h1800;
  mc_commit(7, e, ReasonRing);
  e = mc_entry(4'b1000, 64'h0f00_0000, 16 * 1024, 10);
  e.base[3] = (64'h1 << 38) - 64'h2000;
  mc_commit(7, e, ReasonRing);
  // port 1 holds streams 0 and 1, so a ring there is one circuit too many
  mc_commit(7, mc_entry(4'b0010, 64'h0f00_0000, 16 * 1024, 10), ReasonPortCircuits);
  mc_commit(7, mc_entry(4'b0110, 64'h0f00_0000, 16 * 1024, 10), ReasonPortCircuits);
  // a single ring keeps the reasons of release 1.0
  stream_config(7, 1, 64'h0f00_0000, 16 * 1024, 0, 27, RejPortCircuits);
  // the processing port's limit: two circuits on pe0
  mc_commit(2, mc_entry(4'b0001, 64'h0f00_0000, 16 * 1024, 10), ReasonNone, 0);
  mc_commit(3, mc_entry(4'b0100, 64'h0f80_0000, 16 * 1024, 10), ReasonNone, 0);
  mc_commit(4, mc_entry(4'b1000, 64'h1000_0000, 16 * 1024, 10), ReasonPortCircuits, 0);
  // every memory port but port 3 is full
  mc_commit(7, mc_entry(4'b0001, 64'h0f00_0000, 16 * 1024, 10), ReasonPortCircuits);
  mc_commit(7, mc_entry(4'b0100, 64'h0f00_0000, 16 * 1024, 10), ReasonPortCircuits);

  // a port held out of service rejects a ring with RejPortDown, ahead of the circuit count, and
  // stream 1 loses its ring there
  crn_contain_hold(PortMemNum + 3);
  held_at = cycle;
  reg_write(32'(crn_setting_addr(2)), 32'h7fff & ~(32'(1) << (PortMemNum + 3)));
  while (!dut.port_clear[PortMemNum+3] && cycle - held_at < 5000) @(posedge clk);
  mc_lose_port(3, held_at);
  mc_commit(4, mc_entry(4'b1000, 64'h1000_0000, 16 * 1024, 10), ReasonPortDown);
  mc_commit(4, mc_entry(4'b1010, 64'h1000_0000, 16 * 1024, 10), ReasonPortDown);
  mc_commit(4, mc_entry(4'b1010, 64'h1000_0000, 16 * 1024, 28), ReasonSlotRange);
  begin
    logic [31:0] ring_status;
    reg_read(mc_reg(1, StrRingStatus), ring_status);
    tb_check(ring_status[3:0] == 4'b0110, $sformatf(
             "stream 1 with port 3 held: RING_STATUS %h, expected rings 1 and 2 in force", ring_status));
  end
  // enabled again, the port serves a host read and takes a ring
  enabled_at = cycle;
  crn_contain_release(PortMemNum + 3, longint'(enabled_at));
  reg_write(32'(crn_setting_addr(2)), 32'h7fff);
  contain_wait_sequence(PortMemNum + 3, 5000);
  axi_h[0].push_cmd(0, 7, region_of(0) + 64'hc8_0000 + 64'h3000, 15, 6, BurstIncr);
  wait_requesters(20000);
  mc_commit(4, mc_entry(4'b1000, 64'h1000_0000, 16 * 1024, 10), ReasonNone, 1);
  mc_commit(5, mc_entry(4'b1000, 64'h1080_0000, 16 * 1024, 10));
  mc_commit(6, mc_entry(4'b1000, 64'h1100_0000, 16 * 1024, 10), ReasonPortCircuits);

  if (mc_port_reset) begin
    crn_model_allow_gaps(0, 0);
    stream_arm(0);
    stream_start(0);
    repeat (2000) @(posedge clk);
    mc_reset_memory(1);
    repeat (1000) @(posedge clk);
    mc_stop(0);
    wait_quiet();
    mc_check_record(0, 0);
    // back in service, the ring can be committed again and is an added ring
    mc_commit(0, mc_entry(4'b0011, 64'h0e00_0000, 16 * 1024, 27));
    stream_arm(0);
    stream_start(0);
    repeat (2000) @(posedge clk);
    mc_finish(8'b0000_0001);
  end
  wait_requesters(20000);
  if (contain_strict) contain_verify();
endtask

task automatic run_rings_test(string name, output bit found);
  found = 1;
  case (name)
    "mc_load":
    fork
      test_mc_load();
    join
    "mc_stall_turn":
    fork
      test_mc_stall_turn();
    join
    "mc_wrap":
    fork
      test_mc_wrap();
    join
    "mc_long_stall":
    fork
      test_mc_long_stall();
    join
    "mc_reconfig":
    fork
      test_mc_reconfig();
    join
    "mc_contain":
    fork
      test_mc_contain();
    join
    "mc_admission":
    fork
      test_mc_admission();
    join
    default: found = 0;
  endcase
endtask
