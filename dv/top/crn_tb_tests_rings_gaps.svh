// RING_STATUS[7:0] against the model and against the rings the case needs
task automatic gaps_expect_status(int s, int in_force, int lost, string when);
  logic [31:0] ring_status;
  tb_check(crn_model_query(s, QRingsInForce) == in_force && crn_model_query(s, QRingsLost) == lost,
           $sformatf("stream %0d %s: the model has rings %b in force and %b lost, the case needs %b and %b",
                     s, when, 4'(crn_model_query(s, QRingsInForce)),
                     4'(crn_model_query(s, QRingsLost)), 4'(in_force), 4'(lost)));
  reg_read(mc_reg(s, StrRingStatus), ring_status);
  tb_check(ring_status[3:0] == 4'(in_force) && ring_status[7:4] == 4'(lost), $sformatf(
           "stream %0d %s: RING_STATUS %h, expected rings %b in force and %b lost", s, when,
           ring_status, 4'(in_force), 4'(lost)));
endtask

// the trigger and last-beat rings of the record, which the model must hold for the case
task automatic gaps_expect_record_rings(int s, int trig, int last, string when);
  tb_check(crn_model_query(s, QRingsTrig) == trig && crn_model_query(s, QRingsLast) == last,
           $sformatf("stream %0d %s: the model has trigger rings %b and last rings %b, the case needs %b and %b",
                     s, when, 4'(crn_model_query(s, QRingsTrig)), 4'(crn_model_query(s, QRingsLast)),
                     4'(trig), 4'(last)));
endtask

task automatic gaps_expect_commit_pending(int s, bit pending, string when);
  logic [31:0] status;
  reg_read(stream_reg(RegStrCommitStatus, s), status);
  tb_check(status[0] == pending, $sformatf("stream %0d %s: COMMIT_STATUS %h, expected bit 0 %0d", s,
                                           when, status, pending));
endtask

// a trigger marks the next beat the module sends
task automatic gaps_trigger(int s);
  int count = acq_h[s].trig_count;
  longint unsigned start = cycle;
  u_trig.fire(1);
  while (acq_h[s].trig_count == count && cycle - start < 100) @(posedge clk);
  tb_check(acq_h[s].trig_count > count, $sformatf("acq %0d got no trigger word", s));
endtask

// stream s sent on to `target` beats after its arm
task automatic gaps_send_to_phase(int s, longint unsigned target);
  rings_b_send_to(s, longint'(crn_model_query(s, QArmSeq)) + target);
endtask

// memory port m fenced, with the losses of its streams given to the model
task automatic gaps_fence(int m, output longint unsigned at);
  contain_break_mem(m, 0, at);
  while (cycle < at + 2) @(posedge clk);
  mc_lose_port(m, at + 2);
endtask

// its containment run out and logged
task automatic gaps_fence_done(int m, int clears0, longint unsigned at);
  contain_wait_sequences(PortMemNum + m, clears0 + 1);
  contain_expect_log(PortMemNum + m, 5, 16'h17e, longint'(at), "write response of an unknown ID");
endtask

// the newest gap record of ring m is the run from `first` up to `last_end`
task automatic gaps_expect_record(int s, int m, longint unsigned first, longint unsigned last_end,
                                  string what, longint unsigned timeout = 20000);
  longint unsigned start = cycle;
  while (crn_model_ring_query(s, m, RqGapEnd) != longint'(last_end) && cycle - start < timeout)
    @(posedge clk);
  tb_check(crn_model_ring_query(s, m, RqGapFirst) == longint'(first) &&
               crn_model_ring_query(s, m, RqGapEnd) == longint'(last_end), $sformatf(
           "stream %0d ring %0d %s: newest gap record covers %0d up to %0d, expected %0d up to %0d", s,
           m, what, crn_model_ring_query(s, m, RqGapFirst), crn_model_ring_query(s, m, RqGapEnd),
           first, last_end));
endtask

// Rings on ports 0 and 1. Ring 1 is lost 20 beats into a segment, then the trigger beat and 9 more
// beats come before the stop, so the lost ring is in force for the trigger beat and the last beat.
// Armed again, ring 1 is lost 30 beats into a segment and the link is paused on the next boundary,
// where the lost ring leaves the rings in force, before the trigger beat. Armed a third time, ring 0
// is lost and the stream is stopped right after, so LAST_ADDR is the lost ring's last acknowledged
// address.
task automatic test_mc_lost_mid_segment();
  mc_entry_t both;
  longint unsigned at;
  int clears0;
  set_max_cycles(200000);
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  both = mc_entry(4'b0011, 64'h1800_0000, 32 * 1024, 27, 4000);
  acq_h[0].mark_on_trigger = 1;

  // lost in mid-segment, trigger and stop in the same segment
  mc_commit(0, both);
  stream_arm(0);
  gaps_send_to_phase(0, 84);
  rings_b_wait_acked(0);
  mc_reset_memory(1);
  gaps_expect_status(0, 4'b0011, 4'b0010, "20 beats into a segment after losing ring 1");
  gaps_expect_commit_pending(0, 1, "20 beats into a segment after losing ring 1");
  gaps_trigger(0);
  gaps_send_to_phase(0, 94);
  gaps_expect_status(0, 4'b0011, 4'b0010, "after the trigger beat in the same segment");
  gaps_expect_commit_pending(0, 1, "after the trigger beat in the same segment");
  mc_stop(0);
  wait_quiet();
  gaps_expect_status(0, 4'b0001, 4'b0010, "stopped inside the segment of the loss");
  gaps_expect_record_rings(0, 4'b0011, 4'b0011, "stopped inside the segment of the loss");
  mc_check_record(0, 1);
  mc_check_rings(0);

  // lost in mid-segment, handed over on the boundary with the link paused there
  mc_commit(0, both);
  stream_arm(0);
  gaps_send_to_phase(0, 94);
  rings_b_wait_acked(0);
  mc_reset_memory(1);
  gaps_expect_status(0, 4'b0011, 4'b0010, "30 beats into a segment after losing ring 1");
  gaps_expect_commit_pending(0, 1, "30 beats into a segment after losing ring 1");
  gaps_send_to_phase(0, 128);
  gaps_expect_status(0, 4'b0001, 4'b0010, "paused on the boundary after the loss");
  gaps_expect_commit_pending(0, 0, "paused on the boundary after the loss");
  gaps_trigger(0);
  gaps_send_to_phase(0, 148);
  mc_stop(0);
  wait_quiet();
  gaps_expect_record_rings(0, 4'b0001, 4'b0001, "stopped in the segment after the loss");
  mc_check_record(0, 1);
  mc_check_rings(0);

  // the lowest ring lost, with writes still owed, and the stop placed right after the loss
  mc_commit(0, both);
  stream_arm(0);
  gaps_send_to_phase(0, 104);
  clears0 = clears_seen[PortMemNum];
  gaps_fence(0, at);
  reg_write(stream_reg(RegStrControl, 0), 32'h2);
  crn_model_barrier(0, 0, BarSrcRegister, 0);
  mc_wait_done(0, 0);
  gaps_fence_done(0, clears0, at);
  wait_quiet();
  gaps_expect_status(0, 4'b0010, 4'b0001, "stopped right after losing ring 0");
  gaps_expect_record_rings(0, 4'b0000, 4'b0011, "stopped right after losing ring 0");
  mc_check_record(0, 0);
  mc_check_rings(0);
  mc_finish(1);
  mc_readback(0, both);
  if (contain_strict) contain_verify();
endtask

// Rings on ports 0 and 1 at 27 slots. One ring's port stalls until a segment is dropped, and the
// link is paused on the next boundary with the run open. A change committed there is handed over
// at once and ends the run, so every ring of the old set writes the run's gap record while the
// link is still paused. The changes are a re-base of ring 0 with ring 1 removed and ring 2 added,
// a new post-trigger count with the same rings, and the removal of ring 2.
task automatic test_mc_gap_run_change();
  mc_entry_t both;
  mc_entry_t moved;
  mc_entry_t recount;
  mc_entry_t single;
  logic [31:0] status;
  set_max_cycles(120000);
  mc_begin();
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 1);
  both = mc_entry(4'b0011, 64'h1900_0000, 32 * 1024, 27);
  moved = both;
  moved.mask = 4'b0101;
  moved.base[0] = 64'h1980_0000;
  recount = moved;
  recount.post = 100;
  single = recount;
  single.mask = 4'b0001;
  mc_commit(0, both);
  stream_arm(0);
  rings_b_send_to(0, 64);
  rings_b_wait_acked(0);

  // port 1 stalls from beat 64, the buffer is full at beat 320 and segment 5 is dropped
  mem_h[1].add_stall(cycle + 1, 1_000_000);
  repeat (5) @(posedge clk);
  rings_b_send_to(0, 384);
  repeat (300) @(posedge clk);
  rings_b_expect_dropped(0, 320, 0, "segment 5, whose run is still open");
  tb_check(crn_model_ring_query(0, 0, RqWritten) == 320, $sformatf(
           "ring 0 wrote or covered %0d beats with the run open, expected segments 0 to 4",
           crn_model_ring_query(0, 0, RqWritten)));
  mc_commit(0, moved, ReasonNone, -1, 0);
  gaps_expect_record(0, 0, 320, 384, "at its old base, with the link paused on the hand-over");
  tb_check(crn_model_query(0, QAccepted) == 384, $sformatf(
           "stream 0 accepted %0d beats before ring 0 wrote the record, the case needs the link paused at 384",
           crn_model_query(0, QAccepted)));
  mc_commit_wait(0, ReasonNone, status);
  no_stalls();
  gaps_expect_record(0, 1, 320, 384, "removed, after its stall");
  tb_check(crn_model_ring_query(0, 2, RqWritten) == 0, $sformatf(
           "the added ring 2 wrote or covered %0d beats before the hand-over segment arrived",
           crn_model_ring_query(0, 2, RqWritten)));
  rings_b_send_to(0, 512);
  mc_wait_placed(0);
  tb_check(crn_model_query(0, QHandOverSeq) == 384, $sformatf(
           "the change was handed over at beat %0d, the link was paused at 384",
           crn_model_query(0, QHandOverSeq)));
  rings_b_wait_acked(0);

  // the same rings with a new post-trigger count, port 2 stalled from beat 512
  mem_h[2].add_stall(cycle + 1, 1_000_000);
  repeat (5) @(posedge clk);
  rings_b_send_to(0, 832);
  repeat (300) @(posedge clk);
  rings_b_expect_dropped(0, 768, 0, "segment 12, whose run is still open");
  mc_commit(0, recount, ReasonNone, -1, 0);
  gaps_expect_record(0, 0, 768, 832, "after a change of the post-trigger count");
  tb_check(crn_model_query(0, QAccepted) == 832, $sformatf(
           "stream 0 accepted %0d beats before ring 0 wrote the record, the case needs the link paused at 832",
           crn_model_query(0, QAccepted)));
  mc_commit_wait(0, ReasonNone, status);
  no_stalls();
  gaps_expect_record(0, 2, 768, 832, "after its stall");
  rings_b_send_to(0, 960);
  rings_b_wait_acked(0);

  // ring 2 removed, port 2 stalled from beat 960
  mem_h[2].add_stall(cycle + 1, 1_000_000);
  repeat (5) @(posedge clk);
  rings_b_send_to(0, 1280);
  repeat (300) @(posedge clk);
  rings_b_expect_dropped(0, 1216, 0, "segment 19, whose run is still open");
  mc_commit(0, single, ReasonNone, -1, 0);
  gaps_expect_record(0, 0, 1216, 1280, "with ring 2 removed");
  tb_check(crn_model_query(0, QAccepted) == 1280, $sformatf(
           "stream 0 accepted %0d beats before ring 0 wrote the record, the case needs the link paused at 1280",
           crn_model_query(0, QAccepted)));
  mc_commit_wait(0, ReasonNone, status);
  no_stalls();
  gaps_expect_record(0, 2, 1216, 1280, "removed, after its stall");
  rings_b_send_to(0, 1408);
  rings_b_wait_acked(0);
  tb_check(crn_model_ring_query(0, 2, RqWritten) == 1280 - 384, $sformatf(
           "the removed ring 2 wrote or covered %0d beats, expected the %0d from 384 to 1280",
           crn_model_ring_query(0, 2, RqWritten), 1280 - 384));
  tb_check(crn_model_query(0, QGapCount) == 3, $sformatf(
           "stream 0 has %0d gap records, expected the three runs", crn_model_query(0, QGapCount)));
  mc_finish(1);
  mc_readback(0, both);
  mc_readback(0, moved);
endtask

task automatic run_rings_gaps_test(string name, output bit found);
  found = 1;
  case (name)
    "mc_lost_mid_segment":
    fork
      test_mc_lost_mid_segment();
    join
    "mc_gap_run_change":
    fork
      test_mc_gap_run_change();
    join
    default: found = 0;
  endcase
endtask
