// cycles in which acquisition port 0 returned a bulk credit, and in which memory port 1's fence rose
longint unsigned ho_credit_cycle[$];
longint unsigned ho_fence_rise = 0;
bit ho_fence_last = 0;

always @(posedge clk) begin
  if (rst_n && acq_credit[0].bulk) ho_credit_cycle.push_back(cycle);
  if (rst_n && dut.fence[PortMemNum+1] && !ho_fence_last) ho_fence_rise = cycle;
  ho_fence_last = rst_n && dut.fence[PortMemNum+1];
end

task automatic ho_expect_commit(int s, logic [31:0] want, string when);
  logic [31:0] status;
  reg_read(stream_reg(RegStrCommitStatus, s), status);
  tb_check(status[5:0] == want[5:0], $sformatf(
           "stream %0d %s: COMMIT_STATUS %h, expected %h", s, when, status, want[5:0]));
endtask

task automatic ho_expect_state(int s, int state, string when);
  logic [31:0] status;
  reg_read(stream_reg(RegStrStatus, s), status);
  tb_check(status[2:0] == 3'(state), $sformatf("stream %0d %s: STATUS %h, expected state %0d", s,
                                               when, status, state));
endtask

// the last beat of a segment, then 20 beats of the next at link rate; returns the cycle in which
// the last beat of the segment left the bulk FIFO, one before its credit
task automatic ho_send_over_boundary(int s, output longint unsigned left);
  int credits0 = ho_credit_cycle.size();
  longint unsigned start = cycle;
  start_bulk(s, 21, 12, 12);
  while (ho_credit_cycle.size() == credits0 && cycle - start < 200) @(posedge clk);
  tb_check(ho_credit_cycle.size() > credits0, "no bulk credit within 200 cycles of the send");
  left = ho_credit_cycle.size() > credits0 ? ho_credit_cycle[credits0] - 1 : 0;
endtask

// a write response of an unknown ID offered on memory port 1 from cycle `inject_at`, told to the
// containment model, with the losses of its streams given to the reference model at the fence
task automatic ho_break_port1(longint unsigned inject_at, output longint unsigned at,
                              output longint unsigned fence);
  longint unsigned seen0 = mem_h[1].unknown_b_seen;
  longint unsigned rise0 = ho_fence_rise;
  while (cycle < inject_at) @(posedge clk);
  mem_h[1].spurious_b_id = 8'h7e;
  mem_h[1].unknown_id_count = 1;
  while (mem_h[1].unknown_b_seen == seen0 && cycle - inject_at < 100) @(posedge clk);
  tb_check(mem_h[1].unknown_b_seen != seen0, "memory port 1 never gave the response of an unknown ID");
  at = mem_h[1].unknown_b_at;
  crn_contain_break(PortMemNum + 1, 5, 16'h17e, longint'(at));
  while (ho_fence_rise == rise0 && cycle - at < 20) @(posedge clk);
  tb_check(ho_fence_rise != rise0, $sformatf("memory port 1 not fenced within 20 cycles of its break in cycle %0d", at));
  fence = ho_fence_rise;
  tb_check(fence == at + 2, $sformatf("memory port 1 fenced in cycle %0d, its break was in cycle %0d", fence, at));
  mc_lose_port(1, fence);
endtask

// Stream 0 at 18 slots with rings on ports 0 and 1, paused on the last beat of a segment. Ring 2 is
// added there, and the link sends that beat and 20 more at link rate. Memory port 1 is broken at a
// cycle that steps over the hand-over from one trial to the next. When the fence comes before the
// hand-over the change is dropped with RejPortDown and ring 0 alone is in force from the boundary.
// When the stream takes the change at or before the fence, the change stands, ring 1 is lost and
// containment hands the stream rings 0 and 2 for the next boundary: until then RING_STATUS[3:0] must
// show rings 0, 1 and 2, and after it rings 0 and 2. The trial whose fence is one cycle later than
// the last dropped change has its fence in the cycle of the hand-over.
task automatic test_handover_ring_status();
  mc_entry_t two;
  mc_entry_t three;
  longint unsigned left;
  longint unsigned at;
  longint unsigned fence;
  logic [31:0] status;
  int clears0;
  int offset[$];
  bit taken[$];
  int left_delay = -1;
  int trials = 14;
  set_max_cycles(400000);
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  two = mc_entry(4'b0011, 64'h1d00_0000, 32 * 1024, 18);
  three = two;
  three.mask = 4'b0111;

  // an ordinary hand-over of the added ring, which also gives the delay from send to FIFO exit
  mc_commit(0, two);
  stream_arm(0);
  gaps_send_to_phase(0, 63);
  rings_b_wait_acked(0);
  mc_commit(0, three, ReasonNone, -1, 0);
  repeat (100) @(posedge clk);
  rings_b_expect_pending(0, 1, "paused on the last beat of a segment");
  begin
    longint unsigned start = cycle;
    ho_send_over_boundary(0, left);
    left_delay = int'(left - start);
  end
  while (!acq_h[0].idle()) @(posedge clk);
  repeat (20) @(posedge clk);
  rings_b_expect_pending(0, 0, "20 beats after the boundary");
  gaps_expect_status(0, 4'b0111, 4'b0000, "20 beats after the hand-over of ring 2");
  mc_stop(0);
  mc_check_record(0, 0);
  mc_check_rings(0);
  $display("last beat of the segment left the bulk FIFO %0d cycles after the send began", left_delay);

  for (int trial = 0; trial < trials; trial++) begin
    logic [31:0] polled[$];
    longint unsigned polled_at[$];
    longint unsigned start;
    bit dropped;
    string label = $sformatf("trial %0d", trial);
    mc_commit(0, two);
    stream_arm(0);
    gaps_send_to_phase(0, 63);
    rings_b_wait_acked(0);
    mc_commit(0, three, ReasonNone, -1, 0);
    repeat (100) @(posedge clk);
    rings_b_expect_pending(0, 1, {label, ", paused on the last beat of a segment"});
    clears0 = clears_seen[PortMemNum+1];

    // the break steps from before the last beat leaves the FIFO to several cycles after it
    start = cycle;
    fork
      begin
        repeat (8) @(posedge clk);
        ho_send_over_boundary(0, left);
      end
      ho_break_port1(start + 8 + longint'(left_delay) + longint'(trial) - 6, at, fence);
    join
    offset.push_back(int'(longint'(fence) - longint'(left)));

    // RING_STATUS polled while the segment after the boundary runs and once the link is paused
    while (cycle < fence + 4) @(posedge clk);
    while (!acq_h[0].idle()) begin
      polled_at.push_back(cycle);
      reg_read(mc_reg(0, StrRingStatus), status);
      polled.push_back(status);
    end
    repeat (20) @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      polled_at.push_back(cycle);
      reg_read(mc_reg(0, StrRingStatus), status);
      polled.push_back(status);
    end

    reg_read(stream_reg(RegStrCommitStatus, 0), status);
    dropped = status[1];
    taken.push_back(!dropped);
    $display("%s: break in cycle %0d, fence %0d cycles after the last beat of the segment left the FIFO, change %s, COMMIT_STATUS %h",
             label, at, offset[$], dropped ? "dropped" : "taken", status);
    if (dropped) begin
      tb_check(status[5:2] == 4'(ReasonPortDown) && !status[0], $sformatf(
               "%s: COMMIT_STATUS %h, a change dropped by the fence must give RejPortDown with nothing pending",
               label, status));
      crn_model_change_dropped(0);
      mc[0].mask = 4'b0001;
      rings[0].port = 0;
      tb_check(polled[$][3:0] == 4'b0001 && polled[$][7:4] == 4'b0010, $sformatf(
               "%s: RING_STATUS %h after the boundary, expected ring 0 in force and ring 1 lost", label,
               polled[$]));
    end else begin
      tb_check(status[5:0] == 6'h01, $sformatf(
               "%s: COMMIT_STATUS %h, expected the change accepted and the entry of containment waiting",
               label, status));
      foreach (polled[k])
        tb_check(polled[k][3:0] == 4'b0111 && polled[k][7:4] == 4'b0010, $sformatf(
                 "%s: RING_STATUS %h read from cycle %0d (fence in cycle %0d), expected rings 0, 1 and 2 in force and ring 1 lost until the next boundary",
                 label, polled[k], polled_at[k], fence));
    end

    // the next boundary hands over what containment left
    gaps_send_to_phase(0, 148);
    ho_expect_commit(0, dropped ? 32'(ReasonPortDown) << 2 | 32'h2 : 32'h0,
                     {label, ", one segment after the boundary"});
    gaps_expect_status(0, dropped ? 4'b0001 : 4'b0101, 4'b0010,
                       {label, ", one segment after the boundary"});
    gaps_fence_done(1, clears0, at);
    mc_stop(0);
    mc_check_record(0, 0);
    mc_check_rings(0);
  end

  // the fence after the last dropped change fell in the cycle of the hand-over
  begin
    bit straddled = 0;
    bit ordered = 1;
    foreach (offset[i])
      foreach (offset[j]) begin
        if (offset[j] == offset[i] + 1 && !taken[i] && taken[j]) straddled = 1;
        if (offset[j] > offset[i] && taken[i] && !taken[j]) ordered = 0;
      end
    tb_check(ordered, "a change was taken ahead of a fence, and one with a later fence was dropped");
    tb_check(straddled, "no trial had its fence one cycle after that of a dropped change, so none fell in the cycle of the hand-over");
  end
  mc_finish(1);
  mc_readback(0, mc[0]);
  if (contain_strict) contain_verify();
endtask

// Stream 0 at 18 slots with rings on ports 0, 1 and 2, paused 20 beats into a segment. Memory port 1
// is contained, and containment hands the stream rings 0 and 2, which wait for the boundary. Memory
// port 3, which holds no ring of the stream, is contained next and leaves that entry alone. Then
// memory port 2 is contained while it waits: the entry places a ring on a fenced port, so it is
// cancelled with RejPortDown, and containment hands the stream ring 0 alone. The stream keeps
// running, and after the boundary ring 0 is the one ring in force. A commit after both ports are up
// is accepted again, and the stream runs with the three rings.
task automatic test_handover_second_fence();
  mc_entry_t three;
  set_max_cycles(200000);
  mc_begin(64, 1);
  memory_mood(40, 120, 100, 1, 1);
  crn_model_allow_gaps(0, 0);
  three = mc_entry(4'b0111, 64'h1e00_0000, 32 * 1024, 18);
  mc_commit(0, three);
  stream_arm(0);
  gaps_send_to_phase(0, 84);
  rings_b_wait_acked(0);
  ho_expect_commit(0, 32'h0, "running with rings 0, 1 and 2");

  // first fence
  mc_reset_memory(1);
  ho_expect_commit(0, 32'h1, "after memory port 1 was contained");
  gaps_expect_status(0, 4'b0111, 4'b0010, "after memory port 1 was contained");

  // a fence under no ring of the stream
  mc_reset_memory(3);
  ho_expect_commit(0, 32'h1, "after memory port 3 was contained");
  gaps_expect_status(0, 4'b0111, 4'b0010, "after memory port 3 was contained");

  // second fence, under a ring of the waiting entry
  mc_reset_memory(2);
  ho_expect_commit(0, 32'(ReasonPortDown) << 2 | 32'h3, "after memory port 2 was contained");
  gaps_expect_status(0, 4'b0111, 4'b0110, "after memory port 2 was contained");
  ho_expect_state(0, StArmed, "after memory port 2 was contained");
  tb_check(mc[0].mask == 4'b0001 && !mc_torn[0], "stream 0 must keep ring 0 alone after both losses");

  // over the boundary
  gaps_send_to_phase(0, 148);
  ho_expect_commit(0, 32'(ReasonPortDown) << 2 | 32'h2, "one segment after the second fence");
  gaps_expect_status(0, 4'b0001, 4'b0110, "one segment after the second fence");
  ho_expect_state(0, StArmed, "one segment after the second fence");
  rings_b_wait_acked(0);
  rings_b_flush(0);
  mc_wait_done(0, 1);

  mc_stop(0);
  mc_check_record(0, 0);
  mc_check_rings(0);

  // software commits the three rings again once both ports are up, and arms
  mc_commit(0, three);
  ho_expect_commit(0, 32'h0, "after the commit of rings 0, 1 and 2 in Stopped");
  gaps_expect_status(0, 4'b0111, 4'b0110, "after the commit of rings 0, 1 and 2 in Stopped");
  stream_arm(0);
  gaps_send_to_phase(0, 84);
  gaps_expect_status(0, 4'b0111, 4'b0000, "armed again with rings 0, 1 and 2");
  mc_finish(1);
  mc_readback(0, mc[0]);
  if (contain_strict) contain_verify();
endtask

task automatic run_handover_test(string name, output bit found);
  found = 1;
  case (name)
    "handover_ring_status":
    fork
      test_handover_ring_status();
    join
    "handover_second_fence":
    fork
      test_handover_second_fence();
    join
    default: found = 0;
  endcase
endtask
