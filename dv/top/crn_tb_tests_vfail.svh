// beats of stream s since its arm, in its open segment
function automatic int segment_offset(int s);
  return int'((crn_model_query(s, QAccepted) - crn_model_query(s, QArmSeq)) % 64);
endfunction

// an engine contained just after a copied stream began a segment, with the default clear, so that
// the segment is still being stored when the engine is brought up again
task automatic test_contain_pe_open_segment();
  int copies[A] = '{default: -1};
  int s = $urandom_range(A - 1);
  int e = $urandom_range(P - 1);
  int p = 8 + e;
  int fence_offset;
  longint unsigned segment_last;
  longint unsigned at;
  longint unsigned fence;
  longint unsigned watch_end;
  longint unsigned stored;
  longint unsigned gaps_before;
  longint unsigned flits_before;
  longint unsigned first_late = 0;
  string late_what = "";
  set_max_cycles(100000);
  copies[s] = e;
  contain_copy_setup(copies, 64);
  repeat (2000) @(posedge clk);
  // no burst of the engine's own subordinate holds its quiet, so the fence is short
  feed_on[e+1] = 0;
  repeat (1000) @(posedge clk);

  // the engine takes every packet, so the reader waits on the segment being stored
  begin
    longint unsigned limit = cycle + 5000;
    while (!(segment_offset(s) inside {[1 : 4]}) && cycle < limit) @(posedge clk);
  end
  contain_break_axi(e + 1, at);
  fence = at + 2;
  while (cycle < fence) @(posedge clk);
  fence_offset = segment_offset(s);
  segment_last = crn_model_query(s, QAccepted) + longint'(63 - fence_offset);
  while (cycle < fence + 2) @(posedge clk);
  crn_model_pe_teardown(s, e);
  gaps_before  = pe_h[e].gap_events;
  flits_before = pe_h[e].bulk_beats;

  while (clears_seen[p] == 0 && cycle < fence + 5000) @(posedge clk);
  stored = crn_model_query(s, QAccepted);
  contain_expect_log(p, 8, 2 << 8 | 1, longint'(at), "read across 4 KiB");
  contain_wait_sequences(p, 1);

  // the segment open at the fence must still be open at the end of the clear, or nothing is tested
  tb_check(stored <= segment_last, $sformatf(
           "contain_pe_open_segment: stream %0d accepted %0d beats by the end of the clear of pe%0d, so its segment open at the fence, up to %0d, closed inside the fence",
           s,
           stored,
           e,
           segment_last
           ));
  $display(
      "contain_pe_open_segment: pe%0d broken in cycle %0d, stream %0d at beat %0d of its segment at the fence, %0d beats of it stored when the clear ended in cycle %0d",
      e, at, s, fence_offset, 64 - (segment_last + 1 - stored), clear_done[p]);

  // nothing of the torn-down copy reaches the engine after its bring-up
  watch_end = cycle + 2000;
  while (cycle < watch_end) begin
    @(posedge clk);
    if (first_late == 0 && pe_h[e].gap_events != gaps_before) begin
      first_late = cycle;
      late_what  = "a gap event";
    end
    if (first_late == 0 && pe_h[e].bulk_beats != flits_before) begin
      first_late = cycle;
      late_what  = "a bulk flit";
    end
  end
  tb_check(first_late == 0, $sformatf(
           "contain_pe_open_segment: pe%0d received %s of stream %0d in cycle %0d, after its clear ended in cycle %0d and its copy was torn down",
           e,
           late_what,
           s,
           first_late,
           clear_done[p]
           ));

  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_stop_streams(8'hff);
  pe_finish();
  tb_check(crn_model_pe_query(s, PqTorn) == 1, "contain_pe_open_segment: the model saw no teardown");
  contain_verify();
endtask

// dispatch
task automatic run_vfail_test(string name, output bit found);
  found = 1;
  // a process per test, as in run_test
  case (name)
    "contain_pe_open_segment":
    fork
      test_contain_pe_open_segment();
    join
    default: found = 0;
  endcase
endtask
