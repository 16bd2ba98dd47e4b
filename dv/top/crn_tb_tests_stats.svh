localparam int StatsRegs = 205;
localparam int StatsAllGroups = 6'h3f;

bit stats_stop = 0;
int stats_threads = 0;

function automatic logic [31:0] stats_reg(int index);
  return 32'(u_stats.address_of(index));
endfunction

function automatic int stats_index(int group, int unit_index, int word);
  int base[6] = '{0, 96, 140, 158, 168, 190};
  int words[6] = '{12, 11, 6, 5, 2, 1};
  return base[group] + words[group] * unit_index + word;
endfunction

// a write to STATS_SNAPSHOT, then every statistics register read back and handed to the monitor
task automatic stats_snapshot(int groups, bit clear, string label, logic [3:0] strb = 4'hf,
                             int overlap = -1, bit selected_only = 0);
  logic [ 1:0] resp;
  logic [ 1:0] read_resp;
  logic [31:0] value;
  int count = u_stats.snaps;
  int acting = strb[0] ? groups & StatsAllGroups : 0;
  // a read offered with the write or a few cycles after it is checked by the monitor
  if (overlap >= 0)
    u_lite.write_read(32'(crn_setting_addr(3)), 32'(groups) | (clear ? 32'h100 : 32'h0), strb,
                      stats_reg($urandom_range(StatsRegs - 1)), overlap, resp, value, read_resp);
  else u_lite.write(32'(crn_setting_addr(3)), 32'(groups) | (clear ? 32'h100 : 32'h0), resp, strb);
  tb_check(resp == RespOkay, $sformatf("%s: STATS_SNAPSHOT write resp %0d", label, resp));
  @(negedge clk);
  tb_check(u_stats.snaps == count + (acting != 0 ? 1 : 0), $sformatf(
           "%s: the monitor saw %0d captures for a write acting on groups %h",
           label,
           u_stats.snaps - count,
           acting
           ));
  for (int r = 0; r < StatsRegs; r++) begin
    if (selected_only && !acting[u_stats.group_of(r)]) continue;
    reg_read(stats_reg(r), value);
    u_stats.note_read(r, value, label);
  end
endtask

// a module register access now and then, and a stretch with a slow host bucket
task automatic stats_module_accesses();
  longint unsigned latency;
  longint unsigned module_time;
  int n = 0;
  stats_threads++;
  while (!stats_stop) begin
    int p = $urandom_range(A - 1);
    acq_h[p].mod_time = $urandom_range(20, 1);
    module_access(p, $urandom_range(1), $urandom_range(1023), $urandom, latency, module_time);
    n++;
    if (n == 10) begin
      // 80 cycles per token and a depth of 1, so back-to-back requests wait for their tokens
      reg_write(ra(RegBucket), 32'h0000_0150);
      for (int k = 0; k < 8; k++) begin
        p = $urandom_range(A - 1);
        module_access(p, k % 2, $urandom_range(1023), $urandom, latency, module_time);
      end
      reg_write(ra(RegBucket), 32'h0000_0414);
    end
    repeat ($urandom_range(300, 60)) @(posedge clk);
  end
  stats_threads--;
endtask

// changes applied at segment boundaries end gap runs, so a long stall fills the stream's queue of
// segments and runs and the port holds the bulk link back
task automatic stats_commits(int s, longint unsigned stop_at);
  logic [31:0] status;
  int commits = 0;
  stats_threads++;
  while (cycle < stop_at) begin
    int polls = 0;
    // the stream may wait at a segment boundary and take the change at once, so a read right
    // after the commit can show it applied
    reg_write(stream_reg(RegStrCommit, s), 32'd1);
    crn_model_configure(s, rings[s].port, rings[s].base, rings[s].size, rings[s].post);
    do begin
      reg_read(stream_reg(RegStrCommitStatus, s), status);
      polls++;
    end while (status[0] && polls < 1000);
    tb_check(status[1:0] == 2'b00, $sformatf("stream %0d commit status %h after %0d polls", s, status, polls));
    commits++;
  end
  $display("stats: %0d commits of stream %0d during the stall", commits, s);
  stats_threads--;
endtask

// flushes from the modules of the running streams
task automatic stats_flushes(int streams);
  stats_threads++;
  while (!stats_stop) begin
    repeat ($urandom_range(1500, 600)) @(posedge clk);
    if (!stats_stop) acq_h[$urandom_range(streams - 1)].send_barrier(1);
  end
  stats_threads--;
endtask

task automatic test_stats();
  longint unsigned run = 30000;
  longint unsigned start;
  longint unsigned top_pages = 64'h0080_0000;
  int streams = 6;
  int round = 0;
  int bounded;
  bit stalled = 0;
  int slow_engine = 0;
  longint unsigned sum;
  longint unsigned expected;
  longint unsigned activity;
  logic [1:0] resp;
  void'($value$plusargs("run=%d", run));
  set_max_cycles(run + 120000);
  u_stats.enabled = 1;
  pe_live();
  reset_dut();
  wait_link_credits();
  stats_snapshot(StatsAllGroups, 0, "after reset");

  // streams 2s and 2s+1 on memory port s, the two on port 1 allowed to drop segments, stream 0
  // copied to pe0 and stream 2 to pe1
  reg_write(ra(RegMemTop), 32'(top_pages));
  u_stats.mem_top_pages = top_pages;
  for (int s = 0; s < streams; s++) begin
    crn_model_allow_gaps(s, s == 2 || s == 3);
    pe_stream_config(s, s / 2, s == 0 ? 0 : (s == 2 ? 1 : -1),
                     64'h0100_0000 * longint'(s % 2 + 1) + 64'h10_0000 * longint'(s), 32 * 1024);
  end
  for (int s = 0; s < streams; s++) begin
    pe_stream_arm(s);
    u_stats.arm_seq[s] = longint'(crn_model_query(s, QArmSeq));
  end

  // slow buckets keep the host event store from filling, module 7 the slowest of all
  for (int a = 0; a < A; a++)
    reg_write(32'(crn_setting_addr(4 + a)), a == 7 ? 32'h0000_0132 : 32'h0000_02c8);

  // requesters in their own regions, with error pages and bursts above MEM_TOP
  mem_error_pages.delete();
  for (int r = 0; r < 3; r++) begin
    longint unsigned page = region_of(r) >> 12;
    mem_error_pages[page+4] = RespSlverr;
    mem_error_pages[page+17] = RespSlverr;
    mem_error_pages[page+10] = RespDecerr;
    mem_error_pages[page+35] = RespDecerr;
    axi_h[r].mem_top_pages = top_pages;
    axi_h[r].id_min = 0;
    axi_h[r].id_max = 7;
    requester_traffic(r, -1, 1);
  end

  // bulk on the streams and on the idle port, events and flushes from the modules
  for (int s = 0; s < streams; s++) begin
    acq_h[s].event_left[0] = 1 << 30;
    stream_start(s);
  end
  start_bulk(6, -1, 1, 1);
  acq_h[6].event_left[1] = 1 << 30;
  acq_h[6].event_left[2] = 2;
  acq_h[7].event_left[0] = 1 << 30;
  start_event_drain();
  stats_stop = 0;
  fork
    stats_module_accesses();
    stats_flushes(streams);
  join_none

  // snapshots of every kind while the traffic runs
  start = cycle;
  while (cycle - start < run) begin
    int r = $urandom_range(2);
    repeat ($urandom_range(2000, 800)) @(posedge clk);
    axi_h[r].push_cmd(1, 1, top_pages * 4096 + 64'h40 * longint'(round), 3, 6, BurstIncr);
    axi_h[r].push_cmd(0, 2, top_pages * 4096 + 64'h1000 * longint'(round), 7, 6, BurstIncr);
    if (!stalled && cycle - start > run / 4) begin
      longint unsigned length = 3000 + $urandom_range(600);
      mem_h[1].add_stall(cycle + 1, length);
      stalled = 1;
      acq_h[3].flush_left = 6;
      fork
        stats_commits(2, cycle + length);
      join_none
    end
    // pe0 frees one entry in five cycles for a while, slower than its stream, so its reader
    // abandons segments, with packets cut short by abort flits
    if (slow_engine == 0 && cycle - start > run / 2) begin
      pe_h[0].drain_den = 5;
      slow_engine = 1;
    end else if (slow_engine == 1 && cycle - start > run / 2 + 5000) begin
      pe_h[0].drain_den = 1;
      slow_engine = 2;
    end
    case (round % 8)
      3: stats_snapshot($urandom_range(StatsAllGroups, 1), 1, $sformatf("round %0d, some groups", round));
      4: stats_snapshot(StatsAllGroups, 0, $sformatf("round %0d, no clear", round));
      5: begin
        // the clear bit in an unstrobed byte does not act, and a write acting on no group does nothing
        stats_snapshot(StatsAllGroups, 1, $sformatf("round %0d, clear not strobed", round), 4'b0001);
        stats_snapshot(StatsAllGroups, 1, $sformatf("round %0d, groups not strobed", round), 4'b0010);
      end
      6: begin
        // a capture overwritten at once by a capture with clear, and a clear of no group
        u_lite.write(32'(crn_setting_addr(3)), 32'(StatsAllGroups), resp);
        @(negedge clk);
        stats_snapshot(StatsAllGroups, 1, $sformatf("round %0d, two captures", round));
        stats_snapshot(0, 1, $sformatf("round %0d, clear of no group", round));
      end
      1: begin
        // captures with a read offered alongside, at every offset from the write
        for (int d = 0; d < 7; d++) begin
          logic [31:0] value;
          logic [1:0] read_resp;
          u_lite.write_read(32'(crn_setting_addr(3)), 32'(StatsAllGroups), 4'hf,
                            stats_reg($urandom_range(StatsRegs - 1)), d, resp, value, read_resp);
          tb_check(resp == RespOkay && read_resp == RespOkay, $sformatf(
                   "snapshot write and statistics read together: resp %0d and %0d", resp, read_resp));
        end
        stats_snapshot(StatsAllGroups, 1, $sformatf("round %0d, read alongside", round), 4'hf, 2);
      end
      default: stats_snapshot(StatsAllGroups, 1, $sformatf("round %0d", round));
    endcase
    round++;
  end

  // traffic ends, then every stream is stopped from its register
  stats_stop = 1;
  stop_requesters();
  for (int p = 0; p < A; p++) begin
    for (int c = 0; c < 3; c++) acq_h[p].event_left[c] = 0;
    acq_h[p].flush_left = 0;
    stop_bulk(p);
  end
  while (stats_threads > 0) @(posedge clk);
  stop_event_drain();
  wait_requesters(40000);
  while (!links_quiet()) @(posedge clk);
  repeat (50) @(posedge clk);
  for (int s = 0; s < streams; s++) begin
    reg_write(stream_reg(RegStrControl, s), 32'h2);
    crn_model_barrier(s, 0, BarSrcRegister, 0);
  end
  wait_all_done((1 << streams) - 1, 0, 30000);
  wait_quiet();
  stats_snapshot(StatsAllGroups, 1, "streams stopped");

  // host and pe0 hold every tag at a slow memory while pe1 waits for one
  memory_mood(1600, 1700, 100, 0, 0);
  for (int r = 0; r < 2; r++) begin
    axi_h[r].max_rd = 64;
    axi_h[r].r_ready_pct = 100;
    for (int k = 0; k < 48; k++)
    axi_h[r].push_cmd(0, k % 4, region_of(r) + 64'h4000 * longint'(k), 15, 6, BurstIncr);
  end
  repeat (1400) @(posedge clk);
  u_stats.tag_probe = 2;
  axi_h[2].push_cmd(0, 0, region_of(2) + 64'h1000, 15, 6, BurstIncr);
  repeat (120) @(posedge clk);
  stats_snapshot(1 << 2, 1, "tag wait");
  wait_requesters(80000);
  u_stats.tag_probe = -1;
  memory_mood(40, 120, 90, 1, 1);
  for (int r = 0; r < 2; r++) axi_h[r].max_rd = 32;
  wait_quiet();

  // every accepted burst became the memory bursts that the specification gives
  for (int r = 0; r < 3; r++)
    tb_check(u_stats.bursts_expected[r] == u_stats.bursts_seen[r+1], $sformatf(
             "requester %0d: %0d memory bursts expected from its bursts, %0d seen",
             r,
             u_stats.bursts_expected[r],
             u_stats.bursts_seen[r+1]
             ));

  // every module event reaches its engine before the last period is taken
  pe_drain(20000);

  // the last period, then every count against its total
  stats_snapshot(StatsAllGroups, 1, "final");
  u_stats.check_period_sums();
  u_stats.finalize(bounded);
  for (int s = 0; s < streams; s++) check_stream_record(s, 0);
  for (int p = 0; p < A; p++) begin
    sum = u_stats.period_sum(stats_index(4, p, 0));
    expected = 0;
    for (int k = 2; k <= 6; k++) expected += u_stats.total[stats_index(0, p, k)];
    tb_check(sum == expected, $sformatf(
             "module %0d MESSAGES add up to %0d, %0d control flits taken on its link", p, sum, expected));
    for (int q = 0; q < P; q++)
      tb_check(u_stats.pe_events_delivered[p][q] == u_stats.pe_events_counted[p][q], $sformatf(
               "module %0d: %0d events for pe%0d taken on its link, %0d on the processing link",
               p,
               u_stats.pe_events_counted[p][q],
               q,
               u_stats.pe_events_delivered[p][q]
               ));
  end
  for (int q = 0; q < P; q++) begin
    longint unsigned events = 0;
    for (int p = 0; p < A; p++) events += u_stats.pe_events_counted[p][q];
    tb_check(u_stats.period_sum(stats_index(3, q, 2)) == events, $sformatf(
             "processing %0d EVENTS add up to %0d, %0d module events for it", q,
             u_stats.period_sum(stats_index(3, q, 2)), events));
    tb_check(u_stats.period_sum(stats_index(3, q, 0)) == pe_h[q].bulk_beats, $sformatf(
             "processing %0d BEATS add up to %0d, the engine took %0d bulk flits", q,
             u_stats.period_sum(stats_index(3, q, 0)), pe_h[q].bulk_beats));
    tb_check(u_stats.period_sum(stats_index(3, q, 3)) == pe_h[q].aborts, $sformatf(
             "processing %0d ABORTS add up to %0d, the engine took %0d abort flits", q,
             u_stats.period_sum(stats_index(3, q, 3)), pe_h[q].aborts));
    tb_check(u_stats.period_sum(stats_index(3, q, 4)) == pe_h[q].gap_events, $sformatf(
             "processing %0d GAP_EVENTS add up to %0d, the engine took %0d gap events", q,
             u_stats.period_sum(stats_index(3, q, 4)), pe_h[q].gap_events));
    for (int k = 0; k < 3; k++)
      tb_check(u_stats.period_sum(stats_index(3, q, k)) > 0, $sformatf(
               "processing %0d: %s never counted", q, u_stats.name_of(stats_index(3, q, k))));
  end
  tb_check(u_stats.period_sum(stats_index(3, 0, 3)) > 0 && u_stats.period_sum(stats_index(3, 0, 4)) > 0,
           "the slow engine saw no abort flit or no gap event");
  tb_check(u_stats.period_sum(stats_index(3, 1, 4)) > 0, "the memory stall sent no gap event to pe1");
  tb_check(u_stats.period_sum(stats_index(4, 8, 0)) == u_stats.host_words, $sformatf(
           "host MESSAGES add up to %0d, %0d module requests seen on the control links",
           u_stats.period_sum(stats_index(4, 8, 0)),
           u_stats.host_words
           ));
  tb_check(u_stats.period_sum(stats_index(4, 9, 0)) == u_stats.completion_words, $sformatf(
           "ordering unit MESSAGES add up to %0d, %0d completions seen on the control links",
           u_stats.period_sum(stats_index(4, 9, 0)),
           u_stats.completion_words
           ));
  tb_check(u_stats.period_sum(stats_index(4, 10, 0)) == u_stats.notice_words, $sformatf(
           "containment unit MESSAGES add up to %0d, %0d notices seen",
           u_stats.period_sum(stats_index(4, 10, 0)),
           u_stats.notice_words
           ));
  for (int s = 0; s < A; s++) begin
    tb_check(u_stats.period_sum(stats_index(0, s, 10)) == longint'(crn_model_query(s, QGapCount)),
             $sformatf("stream %0d GAP_RECORDS add up to %0d, GAP_COUNT %0d", s, u_stats.period_sum(
             stats_index(0, s, 10)), crn_model_query(s, QGapCount)));
    tb_check(u_stats.period_sum(stats_index(0, s, 11)) == longint'(crn_model_query(s, QDropCount)),
             $sformatf("stream %0d GAP_BEATS add up to %0d, DROP_COUNT %0d", s, u_stats.period_sum(
             stats_index(0, s, 11)), crn_model_query(s, QDropCount)));
    tb_check(u_stats.period_sum(stats_index(0, s, 9)) == u_stats.gap_written_segments[s], $sformatf(
             "stream %0d SEG_DROPS add up to %0d, gap records cover %0d segments",
             s,
             u_stats.period_sum(stats_index(0, s, 9)),
             u_stats.gap_written_segments[s]
             ));
  end

  // the stimulus reached every kind of event
  activity = 0;
  for (int p = 0; p < A; p++) activity += u_stats.total[stats_index(0, p, 7)];
  tb_check(activity > 0, "no control flit preempted a packet");
  tb_check(u_stats.total[stats_index(0, 2, 8)] > 1, "the bulk link of stream 2 was never held back");
  tb_check(crn_model_query(2, QGapCount) + crn_model_query(3, QGapCount) > 0,
           "the stall on memory port 1 dropped no segment");
  activity = 0;
  for (int m = 0; m < M; m++)
    activity += u_stats.total[stats_index(1, m, 9)] * u_stats.total[stats_index(1, m, 10)];
  tb_check(activity > 0, "no memory port saw both read and write errors");
  for (int r = 0; r < 3; r++)
    tb_check(u_stats.total[stats_index(2, r, 5)] > 0, $sformatf("requester %0d saw no error", r));
  tb_check(u_stats.tag_certain[2] > 0, "pe1 never certainly waited for a tag");
  for (int p = 0; p < A; p++)
    if (p != 6)
      tb_check(u_stats.hold_certain[p] > 0, $sformatf("module %0d never certainly waited for a token", p));
  tb_check(u_stats.overlapped_reads > 0, "no statistics read was offered alongside a snapshot write");
  tb_check(u_stats.snap_lo[u_stats.snaps-1][stats_index(4, 8, 1)] > 0,
           "the host never certainly waited for a token");
  $display(
      "stats: %0d snapshots, %0d bounded reads, %0d answer times (%0d reads taken before the capture they follow), %0d gap records, pe1 waited %0d to %0d cycles for a tag, module 7 held %0d to %0d cycles (make test)",
      u_stats.snaps, bounded, u_stats.latency_checks, u_stats.overlapped_reads, crn_model_query(2, QGapCount) + crn_model_query(
      3, QGapCount), u_stats.tag_certain[2], u_stats.tag_possible[2], u_stats.hold_certain[7],
      u_stats.hold_possible[7]);
  for (int q = 0; q < P; q++)
    $display("stats: pe%0d BEATS %0d, PACKETS %0d, EVENTS %0d, ABORTS %0d, GAP_EVENTS %0d (make test)", q,
             u_stats.period_sum(stats_index(3, q, 0)), u_stats.period_sum(stats_index(3, q, 1)),
             u_stats.period_sum(stats_index(3, q, 2)), u_stats.period_sum(stats_index(3, q, 3)),
             u_stats.period_sum(stats_index(3, q, 4)));
endtask

// the engines have taken every module event and every copy, and the links stay idle
task automatic pe_drain(longint unsigned timeout);
  longint unsigned start = cycle;
  longint unsigned last_flit = cycle;
  longint unsigned flits = pe_h[0].flits + pe_h[1].flits;
  while ((cycle - last_flit < 300 || pe_h[0].events_owed() != 0 || pe_h[1].events_owed() != 0) &&
         cycle - start < timeout) begin
    @(posedge clk);
    if (pe_h[0].flits + pe_h[1].flits != flits || !pe_h[0].idle() || !pe_h[1].idle()) begin
      flits = pe_h[0].flits + pe_h[1].flits;
      last_flit = cycle;
    end
  end
  for (int e = 0; e < P; e++)
    tb_check(pe_h[e].events_owed() == 0 && pe_h[e].idle(), $sformatf(
             "pe%0d: %0d module events owed after %0d cycles", e, pe_h[e].events_owed(), cycle - start));
endtask

function automatic bit is_stats_test(string name);
  return name == "stats" || name == "stats_reset" || name == "stats_saturate" ||
      name == "stats_contain";
endfunction

task automatic run_stats_test(string name);
  // a process per test, as in run_test
  case (name)
    "stats":
    fork
      test_stats();
    join
    "stats_reset":
    fork
      test_stats_reset();
    join
    "stats_saturate":
    fork
      test_stats_saturate();
    join
    "stats_contain":
    fork
      test_stats_contain();
    join
    default: $fatal(1, "unknown test '%s'", name);
  endcase
endtask

// statistics block and per-module bucket settings, for the register test
task automatic check_stats_registers();
  bit mapped[int];
  logic [31:0] value;
  logic [31:0] before_write;
  logic [1:0] resp;
  int interval[8];
  longint unsigned pulses[8];
  longint unsigned window = 3000;
  int holes = 0;

  // the snapshot register is write-only and reads 0
  reg_write(32'(crn_setting_addr(3)), 32'h0000_013f);
  reg_expect(32'(crn_setting_addr(3)), 32'h0, "STATS_SNAPSHOT after a write");

  // every counter register answers OKAY and ignores a write, every other word of the block SLVERR
  for (int r = 0; r < StatsRegs; r++) mapped[int'(stats_reg(r))] = 1;
  for (int g = 0; g < 6; g++) begin
    int index = stats_index(g, 0, 0);
    reg_read(stats_reg(index), before_write);
    reg_write(stats_reg(index), ~before_write);
    reg_expect(stats_reg(index), before_write, $sformatf("statistics register %h after a write",
                                                         stats_reg(index)));
  end
  for (int addr = 32'h2000; addr < 32'h3000; addr += 4) begin
    u_lite.read(32'(addr), value, resp);
    if (mapped.exists(addr)) begin
      tb_check(resp == RespOkay, $sformatf("statistics register %h resp %0d", addr, resp));
    end else begin
      holes++;
      tb_check(resp == RespSlverr, $sformatf("unmapped statistics address %h resp %0d", addr, resp));
    end
  end
  tb_check(holes == 1024 - StatsRegs, $sformatf("%0d unmapped words in the statistics block", holes));

  // each module's bucket paces its own barrier credits: one token per interval, depth 1
  for (int a = 0; a < A; a++) begin
    interval[a] = 16 + 6 * a;
    reg_write(32'(crn_setting_addr(4 + a)), 32'h0000_0100 | 32'(interval[a]));
    acq_h[a].flush_left = 1 << 30;
  end
  repeat (300) @(posedge clk);
  for (int a = 0; a < A; a++) pulses[a] = 0;
  repeat (window) begin
    @(negedge clk);
    for (int a = 0; a < A; a++) pulses[a] += longint'(acq_credit[a].barrier);
  end
  for (int a = 0; a < A; a++) begin
    longint unsigned expected = window / longint'(interval[a]);
    acq_h[a].flush_left = 0;
    tb_check(pulses[a] + 2 >= expected && pulses[a] <= expected + 2, $sformatf(
             "module %0d with BUCKET_ACQ%0d at %0d cycles per token got %0d barrier credits in %0d cycles, expected %0d",
             a,
             a,
             interval[a],
             pulses[a],
             window,
             expected
             ));
    $display("regs: module %0d, %0d cycles per token, %0d barrier credits in %0d cycles", a, interval[a],
             pulses[a], window);
  end
  for (int a = 0; a < A; a++) reg_write(32'(crn_setting_addr(4 + a)), 32'h0000_0414);
  wait_quiet();
endtask

// a global reset in mid-traffic clears every counter and register, and counting restarts at cycle 0
task automatic test_stats_reset();
  logic [31:0] value;
  logic [1:0] resp;
  set_max_cycles(80000);
  u_stats.enabled = 1;
  reset_dut();
  wait_link_credits();
  for (int p = 0; p < A; p++) begin
    start_bulk(p, -1);
    acq_h[p].event_left[0] = 1 << 30;
  end
  for (int r = 0; r < 3; r++) requester_traffic(r, -1, 1);
  start_event_drain();
  repeat (3000) @(posedge clk);
  stats_snapshot(StatsAllGroups, 1, "before the reset");
  repeat ($urandom_range(600, 100)) @(posedge clk);
  stats_snapshot($urandom_range(StatsAllGroups, 1), 0, "before the reset, some groups");
  for (int p = 0; p < A; p++) acq_h[p].event_left[0] = 0;
  stop_event_drain();
  for (int p = 0; p < A; p++) acq_h[p].bulk_on = 0;
  for (int r = 0; r < 3; r++) begin
    axi_h[r].rand_budget = 0;
    foreach (axi_h[r].wr_out[i])
    for (longint unsigned a = axi_h[r].wr_out[i].lo / 64 * 64; a < axi_h[r].wr_out[i].hi; a += 64)
    crn_ref_stale(crn_ref_port(a), crn_ref_local(a));
    axi_h[r].aw_pend.delete();
    axi_h[r].ar_pend.delete();
  end

  // reset with traffic in flight, then a statistics read and a bulk beat in the first cycle after
  rst_n = 1'b0;
  for (int o = 0; o < 4; o++) reads_by_owner[o] = 0;
  crn_model_reset();
  repeat (5) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  fork
    begin
      @(posedge clk);
      u_lite.read(stats_reg(stats_index(0, 0, 0)), value, resp);
      tb_check(resp == RespOkay && value == 0, $sformatf(
               "first statistics read after reset: %h resp %0d", value, resp));
    end
    begin
      @(posedge clk);
      acq_h[0].bulk_budget = 1;
      acq_h[0].bulk_on = 1;
    end
  join
  wait_link_credits();
  for (int r = 0; r < StatsRegs; r++) begin
    reg_read(stats_reg(r), value);
    u_stats.note_read(r, value, "after the reset");
  end

  // traffic again, counted from the reset
  for (int p = 0; p < A; p++) start_bulk(p, -1);
  for (int r = 0; r < 3; r++) requester_traffic(r, -1, 1);
  repeat (2000) @(posedge clk);
  stats_snapshot(StatsAllGroups, 1, "after the reset, under traffic");
  stop_requesters();
  for (int p = 0; p < A; p++) stop_bulk(p);
  wait_requesters(40000);
  wait_quiet();
  stats_snapshot(StatsAllGroups, 1, "after the reset, final");
  u_stats.check_period_sums();
  begin
    int bounded;
    u_stats.finalize(bounded);
    $display("stats_reset: %0d snapshots since the reset, %0d bounded reads (make test)", u_stats.snaps,
             bounded);
  end
endtask

// error counts stop at 0xffff while the other counts go on
task automatic test_stats_saturate();
  longint unsigned needed = 64'h1_0000 + 256;
  int host_reg = stats_index(2, 0, 5);
  int port_reg = stats_index(1, 0, 10);
  int page[3] = '{0, 0, 0};
  set_max_cycles(400000);
  u_stats.enabled = 1;
  reset_dut();
  wait_link_credits();
  memory_mood(20, 60, 100, 1, 1);
  mem_error_pages.delete();
  for (int r = 0; r < 3; r++) begin
    for (int k = 0; k < 16; k++) mem_error_pages[(region_of(r)>>12)+k] = RespSlverr;
    axi_h[r].r_ready_pct = 100;
  end

  // the host reads error pages on ports 1 to 3, both engines on port 0
  while (u_stats.total[host_reg] < needed || u_stats.total[port_reg] < needed) begin
    for (int r = 0; r < 3; r++) begin
      if (axi_h[r].ar_pend.size() < 4) begin
        int k = page[r] % 16;
        if (r == 0 && k % 4 == 0) k++;
        if (r != 0) k = k / 4 * 4;
        axi_h[r].push_cmd(0, page[r] % 8, region_of(r) + 64'h1000 * longint'(k), 63, 6, BurstIncr);
        page[r]++;
      end
    end
    @(posedge clk);
    if (cycle > 350000) break;
  end
  stats_snapshot(StatsAllGroups, 0, "errors past 0xffff");
  tb_check(u_stats.last_read[host_reg] == 32'hffff, $sformatf(
           "host ERRORS after %0d error beats reads %h, expected ffff", u_stats.total[host_reg],
           u_stats.last_read[host_reg]));
  tb_check(u_stats.last_read[port_reg] == 32'hffff, $sformatf(
           "memory 0 READ_ERRORS after %0d error beats reads %h, expected ffff", u_stats.total[port_reg],
           u_stats.last_read[port_reg]));
  wait_requesters(40000);
  wait_quiet();
  stats_snapshot(StatsAllGroups, 1, "final");
  u_stats.check_period_sums();
  begin
    int bounded;
    u_stats.finalize(bounded);
  end
  $display(
      "stats_saturate: %0d error beats at the host, %0d at memory port 0, %0d beats of pe0 there (make test)",
      u_stats.total[host_reg], u_stats.total[port_reg], u_stats.total[stats_index(1, 0, 6)]);
endtask

// containment of acquisition ports in mid-traffic: CONTAINED, and the other counters around it
task automatic test_stats_contain();
  int ports[3] = '{6, 7, 6};
  int lengths[$];
  set_max_cycles(80000);
  u_stats.enabled = 1;
  reset_dut();
  wait_link_credits();
  crn_model_allow_gaps(0, 0);
  stream_config(0, 0, 64'h0100_0000, 32 * 1024, 0);
  stream_arm(0);
  u_stats.arm_seq[0] = longint'(crn_model_query(0, QArmSeq));
  stream_start(0);
  start_bulk(6, -1);
  start_bulk(7, -1, 1, 2);
  for (int r = 0; r < 3; r++) requester_traffic(r, -1, 0, 50, 64'h1_0000);
  repeat (1500) @(posedge clk);
  stats_snapshot(StatsAllGroups, 1, "before any containment");

  // a flit inside a packet breaks the link rules and contains the port
  foreach (ports[n]) begin
    int p = ports[n];
    int resets = port_resets[p];
    int length = n == 1 ? 37 : 64;
    longint unsigned start = cycle;
    // the port is held in reset for CONTAIN_RESET cycles
    reg_write(32'(crn_setting_addr(1)), 32'(length));
    // a control flit of class 5, a bulk beat of class 1 and an event with a stop opcode, the last
    // two on a credit
    while (!acq_h[p].in_pkt || acq_h[p].bulk_cr == 0) @(posedge clk);
    case (n % 3)
      0:
      acq_h[p].send_raw('{ctl: 1'b1, cls: crn_ctl_class_e'(5), first: 1'b1, last: 1'b1, mark: 1'b0,
                         trig_id: '0}, {448'(0), make_msg(OpEvent, p, NodeHost, 0, '0)}, 0);
      1:
      acq_h[p].send_raw('{ctl: 1'b0, cls: ClsBarrier, first: 1'b0, last: 1'b0, mark: 1'b0,
                         trig_id: '0}, '0, 1);
      default:
      acq_h[p].send_raw('{ctl: 1'b1, cls: ClsEventHost, first: 1'b1, last: 1'b1, mark: 1'b0,
                         trig_id: '0}, {448'(0), make_msg(OpStop, p, NodeHost, 0, '0)}, 1);
    endcase
    // captures of the containment and acquisition groups while the sequence runs
    repeat ($urandom_range(12, 2)) @(posedge clk);
    stats_snapshot(6'h21, 1, $sformatf("containment %0d, fence", n), 4'hf, -1, 1);
    while (port_resets[p] == resets && cycle - start < 5000) @(posedge clk);
    tb_check(port_resets[p] == resets + 1, $sformatf("port %0d was not reset after its break", p));
    stats_snapshot(6'h21, 1, $sformatf("containment %0d, clear", n), 4'hf, -1, 1);
    lengths.push_back(length);
    repeat (300) @(posedge clk);
    stats_snapshot(StatsAllGroups, 1, $sformatf("containment %0d, brought up", n));
  end

  // the traffic ends, and every count adds up
  stop_requesters();
  for (int p = 0; p < A; p++) stop_bulk(p);
  wait_requesters(40000);
  while (!links_quiet()) @(posedge clk);
  repeat (50) @(posedge clk);
  reg_write(stream_reg(RegStrControl, 0), 32'h2);
  crn_model_barrier(0, 0, BarSrcRegister, 0);
  wait_all_done(8'h01, 0, 20000);
  wait_quiet();
  stats_snapshot(StatsAllGroups, 1, "final");
  u_stats.check_period_sums();
  begin
    int bounded;
    u_stats.finalize(bounded);
    $display("stats_contain: %0d snapshots, %0d bounded reads, ports 6 and 7 contained %0d and %0d times (make test)",
             u_stats.snaps, bounded, port_resets[6], port_resets[7]);
  end
  for (int p = 0; p < 15; p++) begin
    int resets = p == 10 ? 0 : port_resets[p < 10 ? p : p - 1];
    tb_check(u_stats.period_sum(stats_index(5, p, 0)) == resets, $sformatf(
             "port %0d CONTAINED adds up to %0d, %0d containments seen", p,
             u_stats.period_sum(stats_index(5, p, 0)), resets));
  end
  for (int p = 0; p < A; p++) begin
    longint unsigned sum = u_stats.period_sum(stats_index(4, p, 0));
    longint unsigned flits = 0;
    for (int k = 2; k <= 6; k++) flits += u_stats.total[stats_index(0, p, k)];
    // the clear drops the responses and events that a contained port still held
    tb_check(sum <= flits && sum + (port_resets[p] > 0 ? 18 : 0) >= flits, $sformatf(
             "module %0d MESSAGES add up to %0d against %0d control flits", p, sum, flits));
  end
  for (int n = 0; n < 3; n++) begin
    int p = ports[n];
    int k = 0;
    longint unsigned held;
    for (int m = 0; m < n; m++) if (ports[m] == p) k++;
    held = u_stats.clear_end_cycles[p][k] - u_stats.clear_cycles[p][k];
    tb_check(held == longint'(lengths[n]), $sformatf(
             "containment %0d held port %0d in reset for %0d cycles, CONTAIN_RESET %0d", n, p, held,
             lengths[n]));
  end
  check_stream_record(0, 0);
endtask
