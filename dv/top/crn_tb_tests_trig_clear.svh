localparam int TrigClearPort = 6;
localparam int TrigClearLength = 600;

int trig_clear_random_run = 0;
bit trig_clear_random_on = 0;

// reset output edges of the port
longint unsigned trig_clear_rst_fall = 0;
longint unsigned trig_clear_rst_rise = 0;
logic trig_clear_rst_was = 1'b1;
always @(posedge clk) begin
  if (!rst_n) begin
    trig_clear_rst_was <= 1'b1;
  end else begin
    if (trig_clear_rst_was && !port_rst_n[TrigClearPort]) trig_clear_rst_fall = cycle;
    if (!trig_clear_rst_was && port_rst_n[TrigClearPort]) trig_clear_rst_rise = cycle;
    trig_clear_rst_was <= port_rst_n[TrigClearPort];
  end
end

function automatic logic [63:0] trig_clear_random_ts(longint unsigned at);
  return 64'h0000_1234_0000_0000 + 64'(at) * 4 + 64'($urandom_range(3));
endfunction

// triggers at random intervals of 1 to 40 cycles
task automatic trig_clear_random_loop(int run);
  while (trig_clear_random_on && trig_clear_random_run == run) begin
    repeat ($urandom_range(40, 1)) @(posedge clk);
    if (trig_clear_random_on && trig_clear_random_run == run)
      u_trig.fire_at(cycle + 2, trig_clear_random_ts(cycle + 2));
  end
endtask

function automatic void trig_clear_random_start();
  trig_clear_random_on = 1;
  trig_clear_random_run++;
  fork
    automatic int run = trig_clear_random_run;
    trig_clear_random_loop(run);
  join_none
endfunction

// random triggers off, the placed ones sent
task automatic trig_clear_random_stop();
  trig_clear_random_on = 0;
  repeat (3) @(posedge clk);
endtask

// trigger word at the ports in cycle `at`
function automatic void trig_clear_word_at(longint unsigned at);
  u_trig.fire_at(at - 8, trig_clear_random_ts(at - 8));
endfunction

function automatic bit trig_clear_word_seen(longint unsigned at);
  foreach (acq_h[TrigClearPort].trig_cycle[i])
    if (acq_h[TrigClearPort].trig_cycle[i] == at) return 1;
  return 0;
endfunction

// word sent while the fence is low
task automatic trig_clear_expect_word(longint unsigned at, string what);
  tb_check(trig_clear_word_seen(at), $sformatf(
           "trigger_clear: no trigger word reached %s in cycle %0d (%s), its fence was low",
           port_name(TrigClearPort), at, what));
endtask

// control flit of class 6 in cycle `at`, and a word `offset` cycles from the fence's rise
task automatic trig_clear_break(longint unsigned at, bit rise, int offset);
  crn_acq_side_t side = '0;
  logic [511:0] data = '0;
  side.ctl = 1'b1;
  side.cls = crn_ctl_class_e'(6);
  side.first = 1'b1;
  side.last = 1'b1;
  data[63:0] = make_msg(OpEvent, TrigClearPort, NodeHost, 0, '0);
  acq_h[TrigClearPort].raw_from = at;
  acq_h[TrigClearPort].send_raw(side, data, 0, 1);
  if (rise) trig_clear_word_at(longint'(at) + 2 + offset);
  while (acq_h[TrigClearPort].raw_q.size() > 0) @(posedge clk);
  @(posedge clk);
  tb_check(acq_h[TrigClearPort].break_cycle == at, $sformatf(
           "trigger_clear: malformed flit sent in cycle %0d, planned for %0d",
           acq_h[TrigClearPort].break_cycle, at));
  crn_contain_break(TrigClearPort, 2, 2, longint'(acq_h[TrigClearPort].break_cycle));
endtask

// one containment with the stream armed and idle, and words around the fence's edges
task automatic trig_clear_contain(bit rise, bit fall, int offset);
  longint unsigned at = cycle + 20;
  longint unsigned fence;
  longint unsigned low_from;
  longint unsigned first_after;
  longint unsigned fall_word;
  int resets = acq_h[TrigClearPort].port_resets;
  trig_clear_break(at, rise, offset);
  fence = at + 2;
  contain_place_stop(TrigClearPort, at);

  // the clear, from the reset output
  while (trig_clear_rst_fall <= at && cycle < at + 5000) @(posedge clk);
  tb_check(trig_clear_rst_fall > at, $sformatf(
           "trigger_clear: port_rst_no[%0d] did not fall after the break", TrigClearPort));
  low_from = trig_clear_rst_fall;
  first_after = low_from + TrigClearLength;
  fall_word = longint'(first_after) + offset;
  if (fall) trig_clear_word_at(fall_word);
  contain_expect_log(TrigClearPort, 2, 2, longint'(at), "control flit of class 6");
  contain_wait_sequence(TrigClearPort);
  tb_check(acq_h[TrigClearPort].port_resets == resets + 1 && trig_clear_rst_rise == first_after,
           $sformatf(
           "trigger_clear: port_rst_no[%0d] low from cycle %0d to %0d, expected %0d cycles",
           TrigClearPort, low_from, trig_clear_rst_rise - 1, TrigClearLength));
  expect_errlog_empty("after the containment");
  contain_check_credits(TrigClearPort);
  contain_wait_done(TrigClearPort, 0);
  contain_check_acq_stream(TrigClearPort);

  if (rise) begin
    longint unsigned word = longint'(fence) + offset;
    if (offset < 0) trig_clear_expect_word(word, "before the fence");
    $display("trigger_clear: fence of %s from cycle %0d, the word of cycle %0d %s",
             port_name(TrigClearPort), fence, word,
             trig_clear_word_seen(word) ? "reached the module" : "was not sent");
  end
  if (fall) begin
    if (offset > 0) trig_clear_expect_word(fall_word, "after the clear");
    $display("trigger_clear: %s cleared in cycles %0d to %0d, the word of cycle %0d %s",
             port_name(TrigClearPort), low_from, first_after - 1, fall_word,
             trig_clear_word_seen(fall_word) ? "reached the module" : "was not sent");
  end
endtask

// number of a word since the module's last reset, -1 if none
function automatic int trig_clear_word_number(logic [63:0] ts, output longint unsigned at);
  int n = 0;
  at = 0;
  foreach (acq_h[TrigClearPort].trig_cycle[i]) begin
    if (acq_h[TrigClearPort].trig_cycle[i] < acq_h[TrigClearPort].reset_end) continue;
    if (acq_h[TrigClearPort].trig_word[i] == ts) begin
      at = acq_h[TrigClearPort].trig_cycle[i];
      return n;
    end
    n++;
  end
  return -1;
endfunction

// one record, its trigger beat marked with the last word the module took
task automatic trig_clear_record(string label, logic [63:0] want_ts = '0, bit want = 0);
  longint unsigned value;
  longint unsigned word_at;
  logic [63:0] ts;
  int number;
  stream_arm(TrigClearPort);
  if (want) begin
    longint unsigned base;
    trig_clear_random_stop();
    base = cycle + 10;
    for (int k = 0; k < 3; k++) u_trig.fire_at(base + 30 * k, want_ts - 2 + k);
    while (cycle < base + 60 + 8) @(posedge clk);
  end else begin
    repeat ($urandom_range(300, 100)) @(posedge clk);
  end
  tb_check(acq_h[TrigClearPort].trig_count > 0, $sformatf(
           "trigger_clear: %s: the module took no trigger word since its reset", label));
  stream_start(TrigClearPort, 40);
  wait_stream_done(TrigClearPort, 0, 20000);
  wait_quiet();
  ts = 64'(crn_model_query(TrigClearPort, QTrigTs));
  number = trig_clear_word_number(ts, word_at);
  if (want)
    tb_check(ts == want_ts, $sformatf(
             "trigger_clear: %s: the module marked the word of event %h, meant to mark %h", label,
             ts, want_ts));
  reg_read64(RegStrTrigTsLo, TrigClearPort, value);
  $display(
      "trigger_clear: %s: trigger beat marked with word %0d since the clear (trig_id %0d, cycle %0d, event %h), TRIG_TS %h",
      label, number, number % 16, word_at, ts, value);
  check_stream_record(TrigClearPort);
endtask

// containment of port 6 under random triggers, one at the first cycle after the clear, or with
// sweep one containment per offset from -2 to +2 around both edges of the fence
task automatic test_trigger_clear(bit sweep);
  int m = $urandom_range(M - 1);
  longint unsigned base = 64'h0060_0000 + 64'($urandom_range(63)) * 64'h1_0000;
  set_max_cycles(sweep ? 60000 : 40000);
  reset_dut();
  wait_link_credits();
  contain_begin(TrigClearLength);
  crn_model_allow_gaps(TrigClearPort, 0);
  stream_config(TrigClearPort, m, base, 64 * 1024, 5);
  acq_h[TrigClearPort].mark_on_trigger = 1;
  trig_clear_random_start();
  repeat (200) @(posedge clk);
  if (!sweep) begin
    stream_arm(TrigClearPort);
    trig_clear_contain(0, 1, 0);
    stream_config(TrigClearPort, m, base, 64 * 1024, 5);
    repeat ($urandom_range(600, 400)) @(posedge clk);
    trig_clear_record("first record after the clear", 64'h1002, 1);
    trig_clear_random_start();
    for (int k = 2; k <= 4; k++) trig_clear_record($sformatf("record %0d after the clear", k));
  end else begin
    for (int offset = -2; offset <= 2; offset++) begin
      string label = $sformatf("offset %0d", offset);
      stream_arm(TrigClearPort);
      trig_clear_contain(1, 1, offset);
      stream_config(TrigClearPort, m, base, 64 * 1024, 5);
      trig_clear_record({label, ", first record"});
      trig_clear_record({label, ", second record"});
    end
  end
  trig_clear_random_stop();
  contain_verify();
  $display("trigger_clear: %0d triggers, %0d containments of %s", u_trig.count,
           clears_seen[TrigClearPort], port_name(TrigClearPort));
endtask

// dispatch
task automatic run_trig_clear_test(string name, output bit found);
  found = 1;
  // a process per test, as in run_test
  case (name)
    "trigger_clear":
    fork
      test_trigger_clear(0);
    join
    "trigger_clear_sweep":
    fork
      test_trigger_clear(1);
    join
    default: found = 0;
  endcase
endtask
