// ring address of beat `seq` in ring m of an entry armed at `arm`
function automatic longint unsigned lost_ring_addr(mc_entry_t e, int m, longint unsigned arm,
                                                   longint unsigned seq);
  return e.base[m] + 64 * ((seq - arm) % (e.size[m] / 64));
endfunction

// ring m has had every beat before `count` acknowledged
function automatic bit lost_ring_acked(int s, int m, mc_entry_t e, longint unsigned arm,
                                       longint unsigned count);
  return crn_model_ring_query(s, m, RqAckedAddr) == longint'(lost_ring_addr(e, m, arm, count - 1));
endfunction

task automatic lost_wait_ring_acked(int s, int m, mc_entry_t e, longint unsigned arm,
                                    longint unsigned count, longint unsigned timeout = 20000);
  longint unsigned start = cycle;
  while (!lost_ring_acked(s, m, e, arm, count) && cycle - start < timeout) @(posedge clk);
  tb_check(lost_ring_acked(s, m, e, arm, count), $sformatf(
           "stream %0d ring %0d: last acknowledged address %h after %0d cycles, wanted beat %0d at %h",
           s, m, crn_model_ring_query(s, m, RqAckedAddr), timeout, count - 1,
           lost_ring_addr(e, m, arm, count - 1)));
endtask

// memory port 0 stalled, with pe0 reads filling its read queue so that its bridge takes no grant
// and forms no burst of the stream
task automatic lost_hold_port0();
  mem_h[0].add_stall(cycle + 1, 1_000_000);
  for (int k = 0; k < 12; k++)
    axi_h[1].push_cmd(0, 5, region_of(1) + 64'hd0_0000 + 64'h4000 * longint'(k), 15, 6, BurstIncr);
  repeat (200) @(posedge clk);
endtask

task automatic lost_expect_lost(int s, int lost, string when);
  logic [31:0] ring_status;
  reg_read(mc_reg(s, StrRingStatus), ring_status);
  tb_check(ring_status[7:4] == 4'(lost), $sformatf(
           "stream %0d %s: RING_STATUS %h, expected rings %b lost", s, when, ring_status, 4'(lost)));
endtask

// a flush completion with the outcome that the model's mark gives, and the case's own outcome
task automatic lost_wait_flush(int s, longint unsigned covered, bit want_error, string what);
  logic [31:0] done;
  longint unsigned start = cycle;
  longint mark = crn_model_query(s, QErrorFrom);
  bit predicted = mark >= 0 && mark < longint'(covered);
  tb_check(predicted == want_error, $sformatf(
           "%s: the model marks stream %0d at %0d, so a flush covering %0d %s, the case needs %s",
           what, s, mark, covered, predicted ? "fails" : "succeeds",
           want_error ? "an error" : "success"));
  do begin
    reg_read(ra(RegStreamDone), done);
    if (!done[8+s]) repeat (20) @(posedge clk);
  end while (!done[8+s] && cycle - start < 60000);
  if (!done[8+s]) begin
    tb_fail($sformatf("%s: stream %0d flush did not complete within 60000 cycles", what, s));
    return;
  end
  tb_check(done[16+s] == predicted, $sformatf(
           "%s: stream %0d flush covering %0d completed %s in cycle %0d, the model marks beat %0d",
           what, s, covered, done[16+s] ? "with an error" : "with success", cycle, mark));
  if (crn_model_completion(s, 1, 0, done[16+s], 1) != 0) tb_fail(crn_model_error());
  reg_write(ra(RegStreamDone), 32'(1) << (8 + s) | (done[16+s] ? 32'(1) << (16 + s) : 0));
  $display("mc_lost_position: %s, flush covering %0d completed with %s in cycle %0d", what,
           covered, done[16+s] ? "an error" : "success", cycle);
endtask

// a stream with rings on memory ports 0 and 1, its link paused, port 0 held and port 1 writing
// every beat. Port 1 is then contained and port 0 released. A lost ring with nothing outstanding
// is marked at its own next issue, not at the lagging ring's, so the flush over every beat
// succeeds and only a flush over later beats fails. With writes of port 1 outstanding the mark is
// the oldest of them.
task automatic test_mc_lost_position();
  mc_entry_t both;
  longint unsigned arm;
  longint unsigned covered;
  longint unsigned written1;
  longint unsigned value;
  set_max_cycles(150000);
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  both = mc_entry(4'b0011, 64'h1800_0000, 32 * 1024, 27);

  // ring 0 stops at beat 40, ring 1 writes and acknowledges 100 more
  mc_commit(0, both);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  rings_b_send_to(0, arm + 40);
  rings_b_wait_acked(0);
  lost_hold_port0();
  rings_b_shown = 0;
  rings_b_watch = 1;
  rings_b_send_to(0, arm + 140);
  covered = arm + 140;
  lost_wait_ring_acked(0, 1, both, arm, covered);
  repeat (100) @(posedge clk);
  rings_b_flush(0);
  rings_b_expect_open(0, 1, 300, "while port 0 stalls with 100 beats that it covers");
  tb_check(crn_model_ring_query(0, 0, RqNext) == longint'(arm + 40), $sformatf(
           "ring 0 owes beat %0d, the case needs it held at beat %0d",
           crn_model_ring_query(0, 0, RqNext), arm + 40));

  // port 1 contained with nothing outstanding
  mc_reset_memory(1);
  tb_check(crn_model_query(0, QErrorFrom) == longint'(covered), $sformatf(
           "the model marks stream 0 at %0d, the case needs ring 1's next issue %0d",
           crn_model_query(0, QErrorFrom), covered));
  lost_expect_lost(0, 4'b0010, "after port 1 was contained");
  rings_b_expect_open(0, 1, 300, "while port 0 still stalls");
  rings_b_watch = 0;
  tb_check(!rings_b_shown,
           "memory port 0 showed a circuit write request during its stall, so ring 0 did not lag");

  // port 0 released: the flush over beats below the mark succeeds
  no_stalls();
  lost_wait_flush(0, covered, 0, "ring 1 lost owing nothing");
  tb_check(lost_ring_acked(0, 0, both, arm, covered),
           "the flush completed before ring 0 had every covered write acknowledged");

  // ring 0 goes on alone, and a flush over beats after the loss fails
  written1 = crn_model_ring_query(0, 1, RqWritten);
  rings_b_send_to(0, arm + 240);
  rings_b_wait_acked(0);
  rings_b_expect_status(0, 4'b0001, 4'b0010, "a segment after port 1 was contained");
  tb_check(crn_model_ring_query(0, 0, RqNext) == longint'(arm + 240) &&
               crn_model_ring_query(0, 1, RqWritten) == longint'(written1), $sformatf(
           "after the loss ring 0 owes beat %0d and ring 1 wrote %0d beats, expected beat %0d and none",
           crn_model_ring_query(0, 0, RqNext),
           crn_model_ring_query(0, 1, RqWritten) - longint'(written1), arm + 240));
  rings_b_flush(0);
  lost_wait_flush(0, arm + 240, 1, "a flush over beats after the loss");
  wait_requesters(20000);
  mc_finish(1);
  mc_read64(32'(mc_ring_reg64_addr(0, 1, 1)), value);
  tb_check(value == lost_ring_addr(both, 1, arm, covered - 1), $sformatf(
           "RING1_LAST %h, expected %h, the address of beat %0d that port 1 acknowledged last", value,
           lost_ring_addr(both, 1, arm, covered - 1), covered - 1));
  mc_readback(0, both);

  // armed again, port 1 answers up to beat 99, keeps the writes of beats 100 to 139 unanswered
  // and is contained. Fewer writes are held than the memory takes, so port 1 writes them all.
  mc_commit(0, both);
  stream_arm(0);
  arm = crn_model_query(0, QArmSeq);
  rings_b_send_to(0, arm + 40);
  rings_b_wait_acked(0);
  lost_hold_port0();
  rings_b_send_to(0, arm + 100);
  lost_wait_ring_acked(0, 1, both, arm, arm + 100);
  mem_h[1].drop_b_id = 'h80;
  written1 = crn_model_ring_query(0, 1, RqWritten);
  rings_b_send_to(0, arm + 140);
  covered = arm + 140;
  rings_b_wait_written(0, 1, longint'(written1) + 40);
  repeat (100) @(posedge clk);
  rings_b_flush(0);
  rings_b_expect_open(0, 1, 300, "while both ports owe writes that it covers");
  mc_reset_memory(1);
  tb_check(crn_model_query(0, QErrorFrom) == longint'(arm + 100), $sformatf(
           "the model marks stream 0 at %0d, the case needs ring 1's oldest outstanding write %0d",
           crn_model_query(0, QErrorFrom), arm + 100));
  lost_expect_lost(0, 4'b0010, "after port 1 was contained with writes outstanding");
  rings_b_expect_open(0, 1, 300, "while port 0 stalls with beats that it covers");

  // port 0 released: the flush fails once ring 0 has its covered writes acknowledged
  no_stalls();
  lost_wait_flush(0, covered, 1, "ring 1 lost with writes outstanding");
  tb_check(lost_ring_acked(0, 0, both, arm, covered),
           "the flush completed before ring 0 had every covered write acknowledged");
  wait_requesters(20000);
  mc_finish(1);
  mc_read64(32'(mc_ring_reg64_addr(0, 1, 1)), value);
  tb_check(value == lost_ring_addr(both, 1, arm, arm + 99), $sformatf(
           "RING1_LAST %h, expected %h, the address of beat %0d that port 1 acknowledged last", value,
           lost_ring_addr(both, 1, arm, arm + 99), arm + 99));
  mc_readback(0, mc[0]);
  if (contain_strict) contain_verify();
endtask

task automatic run_rings_lost_test(string name, output bit found);
  found = 1;
  case (name)
    "mc_lost_position":
    fork
      test_mc_lost_position();
    join
    default: found = 0;
  endcase
endtask
