// flits of the packet of stream s open on engine e before cycle `before`, -1 when none is open
function automatic int open_packet_flits(int e, int s, longint unsigned end_cycle);
  int n = -1;
  foreach (pe_h[e].beat_log[i]) begin
    if (pe_h[e].beat_log[i].at >= end_cycle) break;
    if (pe_h[e].beat_log[i].stream != s) continue;
    if (pe_h[e].beat_log[i].first) n = 0;
    if (n >= 0 && !pe_h[e].beat_log[i].abort) n++;
    if (pe_h[e].beat_log[i].last) n = -1;
  end
  return n;
endfunction

// end of the n-th sequence of a port, with one OpPortUp per reset of a module or engine
task automatic contain_wait_sequences(int p, int n, longint unsigned timeout = 30000);
  longint unsigned start = cycle;
  while (clears_seen[p] < n && cycle - start < timeout) @(posedge clk);
  tb_check(clears_seen[p] >= n, $sformatf(
           "%s cleared %0d times, expected %0d within %0d cycles", port_name(p), clears_seen[p], n,
           timeout));
  if (p < A) begin
    while (acq_h[p].port_ups < n && cycle - start < timeout) @(posedge clk);
    tb_check(acq_h[p].port_resets == n && acq_h[p].port_ups == n, $sformatf(
             "acquisition module %0d got %0d OpPortUp notices after %0d resets, expected %0d of each",
             p, acq_h[p].port_ups, acq_h[p].port_resets, n));
  end else if (p < PortHostNum) begin
    int e = p - 8;
    while (pe_h[e].port_ups < n && cycle - start < timeout) @(posedge clk);
    tb_check(port_resets[p] == n && pe_h[e].port_ups == n, $sformatf(
             "pe%0d got %0d OpPortUp notices after %0d resets, expected %0d of each", e,
             pe_h[e].port_ups, port_resets[p], n));
    tb_check(pe_h[e].port_ups == 0 || pe_h[e].port_up_at > clear_done[p], $sformatf(
             "pe%0d got OpPortUp in cycle %0d, its clear ended in cycle %0d", e, pe_h[e].port_up_at,
             clear_done[p]));
  end
endtask

// the requester feed again after its subordinate was contained
task automatic contain_feed_again(int r);
  feed_on[r] = 1;
  fork
    automatic int rr = r;
    contain_feed(rr);
  join_none
endtask

// streams copied to both engines at full rate, with requester traffic and no memory stalls
task automatic contain_copy_setup(int copies[A], int length);
  pe_live();
  reset_dut();
  wait_link_credits();
  contain_begin(length);
  reg_write(ra(RegIrqEnable), 32'h1);
  memory_mood(40, 120, 100, 1, 1);
  pe_setup(copies);
  for (int s = 0; s < A; s++) begin
    acq_h[s].backlog_limit = 64;
    stream_start(s);
  end
  contain_requesters(3'b111);
endtask

// an engine contained while streams are copied to it
task automatic test_contain_pe_copy();
  int copies[A] = '{0, -1, -1, 0, 1, -1, -1, 1};
  int e = $urandom_range(P - 1);
  int p = 8 + e;
  int torn[$];
  int cut = -1;
  int open_flits;
  int refused;
  longint unsigned at;
  longint unsigned fence;
  longint unsigned commit_at;
  longint unsigned beats_before;
  longint unsigned resume_from;
  set_max_cycles(150000);
  // a long clear keeps the fence up while a commit is refused
  contain_copy_setup(copies, 400);
  for (int s = 0; s < A; s++) if (copies[s] == e) torn.push_back(s);
  repeat (3000) @(posedge clk);

  // break the engine's subordinate while one of its copies is inside a packet
  begin
    longint unsigned limit = cycle + 5000;
    while (!(pe_h[e].in_pkt && pe_h[e].pkt_beats inside {[1 : 6]}) && cycle < limit) @(posedge clk);
  end
  contain_break_axi(e + 1, at);
  fence = at + 2;
  while (cycle < fence + 2) @(posedge clk);
  foreach (torn[i]) begin
    int flits = open_packet_flits(e, torn[i], fence);
    if (flits > 0) begin
      cut = torn[i];
      open_flits = flits;
    end
    crn_model_pe_teardown(torn[i], e);
  end
  $display("contain_pe_copy: pe%0d broken in cycle %0d, copies of streams %p torn down, %s", e, at,
           torn, cut < 0 ? "no packet open at the fence" : $sformatf(
           "packet of stream %0d open at the fence after %0d flits", cut, open_flits));

  // a commit of a copy to the fenced engine is refused
  begin
    int s = torn[0];
    logic [31:0] status;
    logic [31:0] cfg = 32'(27) << 8 | 32'(s / 2) << 1 | 32'd1 | 32'h8 | 32'(e) << 4;
    reg_write(stream_reg(RegStrCfg, s), cfg);
    reg_write(stream_reg(RegStrCommit, s), 32'd1);
    commit_at = cycle;
    repeat (16) @(posedge clk);
    refused = 0;
    for (int k = 0; k < 100; k++) begin
      reg_read(stream_reg(RegStrCommitStatus, s), status);
      if (!status[0]) break;
    end
    tb_check(clears_seen[p] == 0, $sformatf(
             "contain_pe_copy: the commit in cycle %0d came after the clear of pe%0d ended", commit_at,
             e));
    tb_check(!status[0] && status[1] && status[4:2] == 3'(RejBusy), $sformatf(
             "contain_pe_copy: commit of stream %0d with its copy to the fenced pe%0d: COMMIT_STATUS %h, expected rejected with RejBusy",
             s, e, status));
  end

  contain_expect_log(p, 8, 2 << 8 | 1, longint'(at), "read across 4 KiB");
  contain_wait_sequences(p, 1);
  tb_check(pe_h[e].aborts == 0, $sformatf(
           "contain_pe_copy: pe%0d received %0d abort flits, its own fence ends a packet without one", e,
           pe_h[e].aborts));

  // the copies stay off after the bring-up
  beats_before = pe_h[e].bulk_beats;
  repeat (2000) @(posedge clk);
  tb_check(pe_h[e].bulk_beats == beats_before, $sformatf(
           "contain_pe_copy: pe%0d received %0d bulk flits after its bring-up with every copy to it torn down",
           e, pe_h[e].bulk_beats - beats_before));

  // a copy committed again reaches the engine
  resume_from = pe_h[e].stream_beats[torn[0]];
  pe_stream_config(torn[0], torn[0] / 2, e, rings[torn[0]].base, rings[torn[0]].size);
  repeat (3000) @(posedge clk);
  tb_check(pe_h[e].stream_beats[torn[0]] > resume_from + 256, $sformatf(
           "contain_pe_copy: stream %0d committed again with its copy to pe%0d, %0d beats delivered since",
           torn[0], e, pe_h[e].stream_beats[torn[0]] - resume_from));
  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_stop_streams(8'hff);
  pe_finish();
  for (int s = 0; s < A; s++) if (copies[s] >= 0 && copies[s] != e) pe_expect_whole(s, "contain_pe_copy");
  tb_check(crn_model_pe_query(torn[0], PqTorn) == 1, "contain_pe_copy: the model saw no teardown");
  contain_verify();
endtask

// the acquisition port of a copied stream contained inside a packet on its engine
task automatic test_contain_acq_copy();
  int copies[A] = '{0, -1, -1, 0, 1, -1, -1, 1};
  int copied[4] = '{0, 3, 4, 7};
  int a = copied[$urandom_range(3)];
  int e = copies[a];
  int flits;
  longint unsigned at;
  longint aborts0;
  longint gaps0;
  set_max_cycles(150000);
  contain_copy_setup(copies, 64);
  repeat (3000) @(posedge clk);
  begin
    longint unsigned limit = cycle + 5000;
    while (!(pe_h[e].in_pkt && pe_h[e].pkt_stream == a && pe_h[e].pkt_beats inside {[1 : 4]}) &&
           cycle < limit)
      @(posedge clk);
  end
  aborts0 = crn_model_pe_query(a, PqAborts);
  gaps0 = crn_model_pe_query(a, PqGapEvents);
  contain_break_acq(a, 0, at);
  contain_place_stop(a, at);
  flits = open_packet_flits(e, a, at + 1);
  $display("contain_acq_copy: %s broken in cycle %0d, %0d flits of its packet on pe%0d sent by cycle %0d",
           port_name(a), at, flits, e, at + 1);
  contain_expect_log(a, 2, 2, longint'(at), "control flit of class 6");
  contain_wait_sequences(a, 1);
  contain_check_credits(a);
  contain_wait_done(a, 0);
  contain_check_acq_stream(a);
  repeat (500) @(posedge clk);
  // a packet with at most 12 flits sent before the fence cannot reach its last flit
  if (flits inside {[1 : 12]})
    tb_check(crn_model_pe_query(a, PqAborts) > aborts0, $sformatf(
             "contain_acq_copy: the packet of stream %0d open on pe%0d at the fence with %0d flits ended without an abort flit",
             a, e, flits));
  tb_check(flits >= 0, $sformatf(
           "contain_acq_copy: no packet of stream %0d was open on pe%0d at the break, so no abort was tested",
           a, e));
  tb_check(crn_model_pe_query(a, PqGapEvents) > gaps0, $sformatf(
           "contain_acq_copy: no gap event of stream %0d reached pe%0d after the fence", a, e));
  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_stop_streams(8'hff & ~(8'h1 << a));
  pe_finish();
  for (int s = 0; s < A; s++) if (copies[s] >= 0 && s != a) pe_expect_whole(s, "contain_acq_copy");
  $display("contain_acq_copy: stream %0d on pe%0d: %0d aborts, %0d gap events, %0d beats undelivered", a,
           e, crn_model_pe_query(a, PqAborts), crn_model_pe_query(a, PqGapEvents), crn_model_pe_query(
           a, PqUndelivered));
  contain_verify();
endtask

// the host and one acquisition port contained twice, and a second acquisition port broken while the
// first is in its sequence
task automatic test_contain_repeat();
  int a = $urandom_range(A - 1);
  int b = (a + 1 + $urandom_range(A - 2)) % A;
  longint unsigned at_host[2];
  longint unsigned at_a[2];
  longint unsigned at_b;
  longint unsigned latency;
  longint unsigned module_time;
  set_max_cycles(200000);
  reset_dut();
  wait_link_credits();
  contain_begin();
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  contain_requesters(3'b111);
  repeat (2000) @(posedge clk);

  // host twice, with traffic in between
  for (int k = 0; k < 2; k++) begin
    contain_break_axi(0, at_host[k]);
    contain_expect_log(PortHostNum, 8, 2 << 8 | 1, longint'(at_host[k]), $sformatf(
                       "host read across 4 KiB, break %0d", k + 1));
    contain_wait_sequences(PortHostNum, k + 1);
    contain_feed_again(0);
    repeat (1500) @(posedge clk);
  end

  // acquisition port a, brought back with its stream committed and armed again
  contain_break_acq(a, 0, at_a[0]);
  contain_place_stop(a, at_a[0]);
  contain_expect_log(a, 2, 2, longint'(at_a[0]), "control flit of class 6, break 1");
  contain_wait_sequences(a, 1);
  contain_check_credits(a);
  contain_wait_done(a, 0);
  contain_check_acq_stream(a);
  stream_config(a, rings[a].port, rings[a].base, rings[a].size, rings[a].post);
  stream_arm(a);
  stream_start(a);
  repeat (1500) @(posedge clk);

  // a again, and b while a is still in its sequence
  contain_break_acq(a, 0, at_a[1]);
  contain_place_stop(a, at_a[1]);
  contain_break_acq(b, 0, at_b);
  contain_place_stop(b, at_b);
  tb_check(clears_seen[a] == 1, $sformatf(
           "contain_repeat: %s broken in cycle %0d after the second sequence of %s (break in cycle %0d) had ended",
           port_name(b), at_b, port_name(a), at_a[1]));
  $display("contain_repeat: host broken in cycles %0d and %0d, %s in cycles %0d and %0d, %s in cycle %0d",
           at_host[0], at_host[1], port_name(a), at_a[0], at_a[1], port_name(b), at_b);
  contain_expect_log(a, 2, 2, longint'(at_a[1]), "control flit of class 6, break 2");
  contain_expect_log(b, 2, 2, longint'(at_b), "control flit of class 6 during another sequence");
  contain_wait_sequences(a, 2);
  contain_wait_sequences(b, 1);
  expect_errlog_empty("after five breaks");
  tb_check(clear_from[b] > clear_done[a], $sformatf(
           "contain_repeat: %s cleared from cycle %0d, before the second clear of %s ended in cycle %0d",
           port_name(b), clear_from[b], port_name(a), clear_done[a]));
  contain_check_credits(a);
  contain_check_credits(b);
  contain_wait_done(a, 0);
  contain_check_acq_stream(a);
  contain_wait_done(b, 0);
  contain_check_acq_stream(b);
  module_access(a, 0, 9, 0, latency, module_time);
  module_access(b, 1, 10, 32'h5eed_0000 | b, latency, module_time);
  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_stop_streams(8'hff & ~(8'h1 << a) & ~(8'h1 << b));
  contain_verify();
  tb_check(clears_seen[PortHostNum] == 2 && clears_seen[a] == 2 && clears_seen[b] == 1, $sformatf(
           "contain_repeat: host, %s and %s cleared %0d, %0d and %0d times, expected 2, 2 and 1",
           port_name(a), port_name(b), clears_seen[PortHostNum], clears_seen[a], clears_seen[b]));
endtask

// dispatch
task automatic run_contain_more(string name, output bit found);
  found = 1;
  // a process per test, as in run_test
  case (name)
    "contain_pe_copy":
    fork
      test_contain_pe_copy();
    join
    "contain_acq_copy":
    fork
      test_contain_acq_copy();
    join
    "contain_repeat":
    fork
      test_contain_repeat();
    join
    default: found = 0;
  endcase
endtask
