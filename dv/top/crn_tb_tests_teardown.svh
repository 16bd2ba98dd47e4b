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
           "%s: stream %0d commit not accepted, COMMIT_STATUS %h (reason %0d)", what, s, status,
           status[5:2]));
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
  rings[s].used = 1;
  rings[s].port = port;
  rings[s].base = base;
  rings[s].size = size;
  rings[s].post = 0;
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
           "%s: the commit fell %0d beats into a segment, outside the 10 to 54 the case needs", label,
           offset));

  // the module keeps sending across the hand-over
  repeat (800) @(posedge clk);
  mc_wait_done(0, 0, 20000);
  stop_bulk(0);
  wait_quiet();
  tb_check(crn_model_query(0, QAccepted) == h, $sformatf(
           "%s: the model accepted %0d beats, its hand-over is at %0d", label,
           crn_model_query(0, QAccepted), h));
  dones = td_stop_dones(0, log_from, with_tag);
  tb_check(dones == 1 && with_tag == 0, $sformatf(
           "%s: module 0 got %0d OpStopDone (%0d with a tag other than 0) since the commit, expected one with tag 0",
           label, dones, with_tag));
  mc_check_record(0, 0);
  check_discards(0);
  tb_check(crn_model_query(0, QDiscard) > 0, $sformatf(
           "%s: no beat was sent after the hand-over, so discarding went unchecked", label));

  // an arm is ignored while the disabled entry is in force
  reg_write(stream_reg(RegStrControl, 0), 32'd1);
  repeat (10) @(posedge clk);
  stream_state(0, state);
  tb_check(state == StStopped, $sformatf(
           "%s: stream 0 state %0d after an arm under the disabled entry, expected Stopped", label,
           state));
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
  $display("teardown_ring_set: rings on memory ports %0d and %0d, %0d beats written before the hand-over",
           a, b, h - crn_model_query(0, QArmSeq));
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
    default: found = 0;
  endcase
endtask
