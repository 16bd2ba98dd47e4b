// a circuit write request shown on memory port 0 while watched
bit rings_b_watch = 0;
bit rings_b_shown = 0;
always @(posedge clk)
  if (rings_b_watch && (mem_req[0].aw_valid && mem_req[0].aw.id[7] || mem_req[0].w_valid))
    rings_b_shown = 1;

// stream s sent on to `target` accepted beats, then its link left quiet
task automatic rings_b_send_to(int s, longint unsigned target, longint unsigned timeout = 20000);
  longint unsigned accepted = crn_model_query(s, QAccepted);
  longint unsigned start = cycle;
  tb_check(target >= accepted, $sformatf("stream %0d asked to send on to beat %0d, already at %0d", s,
                                         target, accepted));
  if (target > accepted) begin
    start_bulk(s, longint'(target - accepted), 5, 12);
    while (!acq_h[s].idle() && cycle - start < timeout) @(posedge clk);
  end
  repeat (20) @(posedge clk);
  tb_check(crn_model_query(s, QAccepted) == target, $sformatf(
           "stream %0d accepted %0d beats, wanted %0d", s, crn_model_query(s, QAccepted), target));
endtask

// register flush of a stream whose link is quiet
task automatic rings_b_flush(int s);
  reg_write(stream_reg(RegStrControl, s), 32'h4);
  crn_model_barrier(s, 1, BarSrcRegister, 0);
endtask

// no completion of the kind for `length` cycles; one seen is also shown to the model
task automatic rings_b_expect_open(int s, bit flush, longint unsigned length, string why);
  logic [31:0] done;
  longint unsigned start = cycle;
  int bit_index = flush ? 8 + s : s;
  do begin
    reg_read(ra(RegStreamDone), done);
    if (done[bit_index]) begin
      tb_fail($sformatf("stream %0d %s completed in cycle %0d %s", s, flush ? "flush" : "stop",
                        cycle, why));
      if (crn_model_completion(s, flush, 0, done[16+s], 1) != 0) tb_fail(crn_model_error());
      reg_write(ra(RegStreamDone), 32'(1) << bit_index | (done[16+s] ? 32'(1) << (16 + s) : 0));
      return;
    end
    repeat (20) @(posedge clk);
  end while (cycle - start < length);
endtask

// wait until ring m of stream s has written or covered `count` beats
task automatic rings_b_wait_written(int s, int m, longint count, longint unsigned timeout = 20000);
  longint unsigned start = cycle;
  while (crn_model_ring_query(s, m, RqWritten) < count && cycle - start < timeout) @(posedge clk);
  tb_check(crn_model_ring_query(s, m, RqWritten) >= count, $sformatf(
           "stream %0d ring %0d wrote %0d beats within %0d cycles, wanted %0d", s, m,
           crn_model_ring_query(s, m, RqWritten), timeout, count));
endtask

// every accepted beat written and acknowledged on every ring that holds it
task automatic rings_b_wait_acked(int s, longint unsigned timeout = 20000);
  longint unsigned start = cycle;
  while (crn_model_query(s, QAcked) != crn_model_query(s, QAccepted) && cycle - start < timeout)
    @(posedge clk);
  tb_check(crn_model_query(s, QAcked) == crn_model_query(s, QAccepted), $sformatf(
           "stream %0d: %0d of %0d beats acknowledged after %0d cycles", s,
           crn_model_query(s, QAcked), crn_model_query(s, QAccepted), timeout));
endtask

task automatic rings_b_expect_dropped(int s, longint seq, bit dropped, string what);
  tb_check(crn_model_beat_dropped(s, seq) == int'(dropped), $sformatf(
           "stream %0d beat %0d (%s): dropped %0d, the case needs %0d", s, seq, what,
           crn_model_beat_dropped(s, seq), dropped));
endtask

task automatic rings_b_expect_status(int s, int in_force, int lost, string when);
  logic [31:0] ring_status;
  reg_read(mc_reg(s, StrRingStatus), ring_status);
  tb_check(ring_status[3:0] == 4'(in_force) && ring_status[7:4] == 4'(lost), $sformatf(
           "stream %0d %s: RING_STATUS %h, expected rings %b in force and %b lost", s, when,
           ring_status, 4'(in_force), 4'(lost)));
endtask

task automatic rings_b_expect_pending(int s, bit pending, string when);
  logic [31:0] status;
  reg_read(stream_reg(RegStrCommitStatus, s), status);
  tb_check(status[0] == pending && !status[1], $sformatf(
           "stream %0d %s: COMMIT_STATUS %h, expected the change %s", s, when, status,
           pending ? "waiting for its hand-over" : "taken"));
endtask

// B7: the ring on memory port 0 is removed while every beat before the flush is still unread
// there. Host reads fill the port's read queue during its stall, so its bridge takes no grant
// and no write of the removed ring is issued before the hand-over.
task automatic test_mc_b7_move_floor();
  mc_entry_t old_ring;
  mc_entry_t new_ring;
  set_max_cycles(60000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  old_ring = mc_entry(4'b0001, 64'h1200_0000, 32 * 1024, 27);
  new_ring = old_ring;
  new_ring.mask = 4'b0010;
  mc_commit(0, old_ring);
  stream_arm(0);

  // port 0 held with its read queue full
  rings_b_watch = 1;
  mem_h[0].add_stall(cycle + 1, 1_000_000);
  for (int k = 0; k < 12; k++)
    axi_h[0].push_cmd(0, 5, region_of(0) + 64'hd0_0000 + 64'h4000 * longint'(k), 15, 6, BurstIncr);
  repeat (200) @(posedge clk);

  // move committed inside segment 0, flush after its last beat
  rings_b_send_to(0, 8);
  mc_commit(0, new_ring, ReasonNone, -1, 0);
  rings_b_send_to(0, 64);
  rings_b_flush(0);
  rings_b_send_to(0, 96);
  begin
    logic [31:0] status;
    mc_commit_wait(0, ReasonNone, status);
  end
  mc_wait_placed(0);
  rings_b_wait_written(0, 1, 32);
  tb_check(crn_model_ring_query(0, 0, RqWritten) == 0, $sformatf(
           "memory port 0 wrote %0d beats while it stalled", crn_model_ring_query(0, 0, RqWritten)));
  rings_b_expect_open(0, 1, 1500, "while memory port 0 owes every beat it covers");
  rings_b_watch = 0;
  tb_check(!rings_b_shown,
           "memory port 0 showed a circuit write request during its stall, so the removed ring issued a burst");

  // port 0 released: its writes, then the flush with success
  no_stalls();
  mc_wait_done(0, 1);
  tb_check(crn_model_ring_query(0, 0, RqWritten) == 64, $sformatf(
           "the removed ring wrote %0d beats, expected the 64 of segment 0",
           crn_model_ring_query(0, 0, RqWritten)));
  wait_requesters(20000);
  mc_finish(1);
  mc_readback(0, old_ring);
  mc_readback(0, new_ring);
endtask

// B8: the ring on port 0 is removed while its writes are unread, added again while they are still
// unanswered, and the first answer is SLVERR. The mark is at beat 0, so the flush placed just
// before the new ring's first beat completes with an error.
task automatic test_mc_b8_take_over();
  mc_entry_t first;
  mc_entry_t moved;
  mc_entry_t back;
  logic [31:0] status;
  set_max_cycles(80000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 1);
  first = mc_entry(4'b0001, 64'h1300_0000, 32 * 1024, 27);
  moved = first;
  moved.mask = 4'b0010;
  back = first;
  back.base[0] = 64'h1340_0000;
  mc_commit(0, first);
  stream_arm(0);
  mem_h[0].add_stall(cycle + 1, 1_000_000);
  repeat (5) @(posedge clk);

  // moved to port 1 inside segment 0; port 0 holds the buffer until segment 5 is dropped
  rings_b_send_to(0, 8);
  mc_commit(0, moved, ReasonNone, -1, 0);
  rings_b_send_to(0, 328);
  mc_commit_wait(0, ReasonNone, status);

  // port 0 writes segment 0 and withholds its answers
  mem_h[0].drop_b_id = 'h80;
  no_stalls();
  rings_b_wait_written(0, 0, 64);

  // moved back at the end of segment 5 while those writes are owed; the change is taken at once
  // with the link paused on the boundary, and port 1 writes the gap record of segments 4 and 5,
  // which the change ended, before the flush is placed there
  rings_b_send_to(0, 384);
  mc_commit(0, back, ReasonNone, -1, 0);
  begin
    longint unsigned start = cycle;
    while (crn_model_ring_query(0, 1, RqGapEnd) != 384 && cycle - start < 2000) @(posedge clk);
    tb_check(crn_model_ring_query(0, 1, RqGapFirst) == 256 &&
                 crn_model_ring_query(0, 1, RqGapEnd) == 384, $sformatf(
             "port 1 shows a gap record from %0d up to %0d after the move back, expected 256 up to 384",
             crn_model_ring_query(0, 1, RqGapFirst), crn_model_ring_query(0, 1, RqGapEnd)));
  end
  rings_b_flush(0);
  rings_b_send_to(0, 400);
  mc_commit_wait(0, ReasonNone, status);
  rings_b_wait_written(0, 0, 80);
  tb_check(crn_model_ring_query(0, 0, RqWritten) == 80, $sformatf(
           "port 0 wrote %0d beats, expected segment 0 and beats 384 to 399",
           crn_model_ring_query(0, 0, RqWritten)));
  rings_b_expect_open(0, 1, 400, "while port 0 owes the writes of segment 0");

  // the oldest write answered with SLVERR
  mem_h[0].circuit_error_count = 1;
  mem_h[0].drop_b_id = -1;
  mc_wait_done(0, 1);
  tb_check(crn_model_query(0, QErrorFrom) == 0, $sformatf(
           "the model marked stream 0 at beat %0d, the case needs the error at beat 0",
           crn_model_query(0, QErrorFrom)));
  rings_b_expect_dropped(0, 256, 1, "segment 4, with the buffer full");
  rings_b_expect_dropped(0, 320, 1, "segment 5, with the buffer full");
  rings_b_expect_dropped(0, 255, 0, "the last beat of segment 3");
  tb_check(mem_h[0].circuit_errors == 1, $sformatf("%0d error responses given on port 0",
                                                   mem_h[0].circuit_errors));
  mc_finish(1);
  mc_readback(0, back);
endtask

// B9: the ring on port 0 stalls with 11 or so beats read, and the stream moves to port 1 at
// segment 4. Segment 4 finds a few free entries, is admitted and then cut short, so port 1 must
// not have written any of its beats.
task automatic test_mc_b9_fast_ring();
  mc_entry_t first;
  mc_entry_t moved;
  logic [31:0] status;
  set_max_cycles(60000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 1);
  first = mc_entry(4'b0001, 64'h1400_0000, 32 * 1024, 27);
  moved = first;
  moved.mask = 4'b0010;
  mc_commit(0, first);
  stream_arm(0);

  // port 0 stalls after its first eight beats
  rings_b_send_to(0, 8);
  rings_b_wait_acked(0);
  mem_h[0].add_stall(cycle + 1, 1_000_000);
  repeat (5) @(posedge clk);

  // the move is handed over at segment 4, which the buffer cannot hold
  rings_b_send_to(0, 200);
  mc_commit(0, moved, ReasonNone, -1, 0);
  rings_b_send_to(0, 328);
  mc_commit_wait(0, ReasonNone, status);
  tb_check(crn_model_ring_query(0, 1, RqWritten) == 0, $sformatf(
           "port 1 wrote %0d beats of the hand-over segment, which the full buffer cuts short",
           crn_model_ring_query(0, 1, RqWritten)));

  // port 0 released, segment 5 goes on and the cut segment gets its gap record
  no_stalls();
  rings_b_send_to(0, 408);
  rings_b_wait_written(0, 1, 408 - 256);
  rings_b_expect_dropped(0, 256, 1, "the hand-over segment");
  rings_b_expect_dropped(0, 255, 0, "the last beat of segment 3");
  rings_b_expect_dropped(0, 320, 0, "segment 5, admitted into the entries the cut gave up");
  rings_b_expect_dropped(0, 384, 0, "the first beat of segment 6");
  tb_check(crn_model_ring_query(0, 0, RqWritten) == 256, $sformatf(
           "the removed ring on port 0 wrote %0d beats, expected segments 0 to 3",
           crn_model_ring_query(0, 0, RqWritten)));
  mc_finish(1);
  mc_readback(0, moved);
endtask

// B10: both ports stall until segments 5 to 7 are dropped, and the ring on port 0 is removed at
// segment 7. Its gap record ends at the hand-over, and port 1 alone records segment 7.
task automatic test_mc_b10_gap_hand_over();
  mc_entry_t both;
  mc_entry_t one;
  set_max_cycles(60000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 1);
  both = mc_entry(4'b0011, 64'h1500_0000, 32 * 1024, 27);
  one  = both;
  one.mask = 4'b0010;
  mc_commit(0, both);
  stream_arm(0);
  rings_b_send_to(0, 64);
  rings_b_wait_acked(0);

  // both ports stall until the buffer is full and a run is open
  mem_h[0].add_stall(cycle + 1, 1_000_000);
  mem_h[1].add_stall(cycle + 1, 1_000_000);
  repeat (5) @(posedge clk);
  rings_b_send_to(0, 392);

  // ring 0 removed at segment 7 while the run goes on
  mc_commit(0, one, ReasonNone, -1, 0);
  rings_b_expect_pending(0, 1, "with its link paused inside segment 6");
  rings_b_send_to(0, 480);
  rings_b_expect_pending(0, 0, "after segment 7 began");
  rings_b_expect_status(0, 4'b0010, 4'b0000, "after segment 7 began");

  // released, segment 8 admitted
  no_stalls();
  rings_b_send_to(0, 560);
  rings_b_wait_acked(0);
  rings_b_expect_dropped(0, 319, 0, "the last beat of segment 4");
  rings_b_expect_dropped(0, 320, 1, "the first beat of segment 5, with the buffer full");
  rings_b_expect_dropped(0, 447, 1, "the last beat before the hand-over");
  rings_b_expect_dropped(0, 448, 1, "the hand-over segment");
  rings_b_expect_dropped(0, 512, 0, "the first beat of segment 8");
  tb_check(crn_model_ring_query(0, 0, RqWritten) == 448, $sformatf(
           "the removed ring on port 0 wrote or covered %0d beats, expected the 448 before the hand-over",
           crn_model_ring_query(0, 0, RqWritten)));
  mc_finish(1);
  mc_readback(0, both);
endtask

// B11: rings on ports 0 and 1, a move to port 1 alone waits for its hand-over, and port 1 is
// fenced. The change is dropped and the stream goes on writing to port 0.
task automatic test_mc_b11_fence_cancel();
  mc_entry_t both;
  mc_entry_t moved;
  longint unsigned paused;
  logic [31:0] status;
  set_max_cycles(80000);
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  both = mc_entry(4'b0011, 64'h1600_0000, 32 * 1024, 27);
  moved = both;
  moved.mask = 4'b0010;
  mc_commit(0, both);
  stream_arm(0);
  start_bulk(0, -1, 5, 12);
  repeat (1000) @(posedge clk);

  // paused inside a segment with writes owed on port 1
  mc_pause_at(0, 10, 5);
  mem_h[1].drop_b_id = 'h80;
  rings_b_send_to(0, crn_model_query(0, QAccepted) + 8);
  repeat (200) @(posedge clk);
  mc_commit(0, moved, ReasonNone, -1, 0);
  repeat (100) @(posedge clk);
  rings_b_expect_pending(0, 1, "paused inside a segment");

  // port 1 fenced before the hand-over
  mc[0].mask = 4'b0011;
  mc_reset_memory(1);
  crn_model_change_dropped(0);
  // the entry without ring 1 waits for the next segment boundary in its place
  reg_read(stream_reg(RegStrCommitStatus, 0), status);
  tb_check(status[1] && status[5:2] == 4'(ReasonPortDown), $sformatf(
           "stream 0 move onto fenced port 1: COMMIT_STATUS %h, expected dropped with RejPortDown",
           status));
  tb_check(crn_model_query(0, QErrorFrom) >= 0,
           "port 1 owed no write at its fence, the case needs one");
  rings_b_expect_status(0, 4'b0011, 4'b0010, "paused in the segment in which port 1 was fenced");

  // two more segments, past where the hand-over would have been, all to port 0
  paused = crn_model_query(0, QAccepted);
  rings_b_send_to(0, paused + 128);
  rings_b_wait_acked(0);
  reg_read(stream_reg(RegStrCommitStatus, 0), status);
  tb_check(!status[0] && status[1] && status[5:2] == 4'(ReasonPortDown), $sformatf(
           "stream 0 two segments after the fence: COMMIT_STATUS %h, expected nothing pending and RejPortDown",
           status));
  rings_b_expect_status(0, 4'b0001, 4'b0010, "two segments after port 1 was fenced");
  tb_check(crn_model_ring_query(0, 0, RqNext) == longint'(paused + 128), $sformatf(
           "port 0 owes beat %0d after the segments behind the fence, expected none",
           crn_model_ring_query(0, 0, RqNext)));
  rings_b_flush(0);
  mc_wait_done(0, 1);
  mc_finish(1);
  mc_readback(0, mc[0]);
endtask

// B12: rings on ports 0 and 1, a flush after beat 0, port 0 answers and port 1 is fenced while it
// owes beat 0: the flush ends with an error. A later flush waits for port 0 and ends with an error.
// Armed again, port 1 is fenced while it owes nothing, so a flush at the accepted count succeeds
// and one after new beats fails.
task automatic test_mc_b12_fence_mark();
  mc_entry_t both;
  set_max_cycles(60000);
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  both = mc_entry(4'b0011, 64'h1700_0000, 32 * 1024, 27);
  mc_commit(0, both);
  stream_arm(0);

  // beat 0 and the flush, port 1 withholds its answer
  mem_h[1].drop_b_id = 'h80;
  rings_b_send_to(0, 1);
  rings_b_flush(0);
  rings_b_wait_written(0, 1, 1);
  begin
    longint unsigned start = cycle;
    while (crn_model_ring_query(0, 0, RqAckedAddr) < 0 && cycle - start < 2000) @(posedge clk);
  end
  tb_check(crn_model_ring_query(0, 0, RqAckedAddr) == longint'(both.base[0]), $sformatf(
           "port 0 acknowledged %h, expected beat 0 at %h", crn_model_ring_query(0, 0, RqAckedAddr),
           both.base[0]));
  rings_b_expect_open(0, 1, 300, "while port 1 owes beat 0");

  // port 1 fenced
  mc_reset_memory(1);
  tb_check(crn_model_query(0, QErrorFrom) == 0, $sformatf(
           "the model marked stream 0 at %0d, the case needs beat 0", crn_model_query(0, QErrorFrom)));
  mc_wait_done(0, 1);

  // a later flush, past the next segment boundary, waits for port 0; the lost ring stays in force
  // until that boundary
  mem_h[0].add_stall(cycle + 1, 1_000_000);
  rings_b_send_to(0, 20);
  rings_b_expect_status(0, 4'b0011, 4'b0010, "in the segment in which port 1 was fenced");
  rings_b_send_to(0, 80);
  rings_b_expect_status(0, 4'b0001, 4'b0010, "in the segment after port 1 was fenced");
  rings_b_flush(0);
  rings_b_expect_open(0, 1, 600, "while port 0 stalls with beats it covers");
  no_stalls();
  mc_wait_done(0, 1);
  mc_finish(1);
  mc_readback(0, mc[0]);

  // armed again with both rings, port 1 fenced while it owes nothing: marked at the accepted count
  mc_commit(0, both);
  stream_arm(0);
  rings_b_send_to(0, crn_model_query(0, QAccepted) + 20);
  rings_b_wait_acked(0);
  rings_b_flush(0);
  mc_wait_done(0, 1);
  mc_reset_memory(1);
  tb_check(crn_model_query(0, QErrorFrom) == crn_model_query(0, QAccepted), $sformatf(
           "the model marked stream 0 at %0d, the case needs the accepted count %0d",
           crn_model_query(0, QErrorFrom), crn_model_query(0, QAccepted)));
  rings_b_flush(0);
  mc_wait_done(0, 1);
  rings_b_send_to(0, crn_model_query(0, QAccepted) + 80);
  rings_b_flush(0);
  mc_wait_done(0, 1);
  mc_finish(1);
  mc_readback(0, mc[0]);
endtask

task automatic run_rings_b_test(string name, output bit found);
  found = 1;
  case (name)
    "mc_b7_move_floor":
    fork
      test_mc_b7_move_floor();
    join
    "mc_b8_take_over":
    fork
      test_mc_b8_take_over();
    join
    "mc_b9_fast_ring":
    fork
      test_mc_b9_fast_ring();
    join
    "mc_b10_gap_hand_over":
    fork
      test_mc_b10_gap_hand_over();
    join
    "mc_b11_fence_cancel":
    fork
      test_mc_b11_fence_cancel();
    join
    "mc_b12_fence_mark":
    fork
      test_mc_b12_fence_mark();
    join
    default: found = 0;
  endcase
endtask
