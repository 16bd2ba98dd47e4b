// A memory that answers every burst it takes within its latency is never timed out, however long
// the bursts wait in the switch first. A memory that takes no request is still found.

// error log, read while the load runs
bit mem_wait_poll_stop = 0;
bit mem_wait_poll_running = 0;
int mem_wait_logged = 0;

task automatic mem_wait_poll(string label);
  logic [31:0] count;
  logic [31:0] entry;
  logic [31:0] time_value;
  mem_wait_poll_running = 1;
  reg_write(ra(RegIrqEnable), 32'h1);
  while (!mem_wait_poll_stop) begin
    for (int k = 0; k < 50 && !irq[0]; k++) @(posedge clk);
    reg_read(ra(RegErrlogCount), count);
    while (count != 0) begin
      reg_read(ra(RegErrlogEntry), entry);
      reg_read(ra(RegErrlogTime), time_value);
      mem_wait_logged++;
      tb_fail($sformatf("%s: error logged in cycle %0d, cause %0d, port %0d, detail %h", label,
                        time_value, entry[31:28], entry[27:24], entry[15:0]));
      reg_write(ra(RegIrqStatus), 32'h1);
      reg_read(ra(RegErrlogCount), count);
    end
  end
  mem_wait_poll_running = 0;
endtask

task automatic mem_wait_poll_end();
  mem_wait_poll_stop = 1;
  while (mem_wait_poll_running) @(posedge clk);
endtask

// no port contained: an empty log and no port reset output pulsed
task automatic mem_wait_none_contained(string label, int resets0[14]);
  expect_errlog_empty(label);
  tb_check(mem_wait_logged == 0, $sformatf("%s: %0d error log entries read during the load", label,
                                           mem_wait_logged));
  for (int b = 0; b < 14; b++)
    tb_check(port_resets[b] == resets0[b], $sformatf(
             "%s: port_rst_no[%0d] pulsed %0d times", label, b, port_resets[b] - resets0[b]));
endtask

// weights of 0 to 8 set at random times
bit mem_wait_weights_stop = 0;
bit mem_wait_weights_running = 0;
int mem_wait_weight_changes = 0;

task automatic mem_wait_shuffle_weights();
  mem_wait_weights_running = 1;
  while (!mem_wait_weights_stop) begin
    logic [31:0] value = {8'h00, 8'($urandom_range(8)), 8'($urandom_range(8)),
                          8'($urandom_range(8))};
    reg_write(ra(RegWeights), value);
    mem_wait_weight_changes++;
    $display("mem_wait: WEIGHTS %h from cycle %0d", value, cycle);
    repeat ($urandom_range(3000, 1000)) @(posedge clk);
  end
  mem_wait_weights_running = 0;
endtask

// Input A: eight 96 Gb/s circuits, every memory ready and 40 to 120 cycles late, the three
// requesters each keeping 40 reads of 16 beats queued, at the reset MEM_TIMEOUT and QUANTUM and
// skewed weights (+weights=HOST:PE0:PE1, 1:4:16 unless given)
task automatic test_mem_wait_skewed();
  longint unsigned run = 45000;
  int weight[3] = '{1, 4, 16};
  int resets0[14];
  string text;
  logic [31:0] value;
  longint unsigned read_bursts0[3];
  if ($value$plusargs("weights=%s", text))
    if ($sscanf(text, "%d:%d:%d", weight[0], weight[1], weight[2]) != 3)
      tb_fail($sformatf("mem_wait_skewed: +weights=%s is not HOST:PE0:PE1", text));
  void'($value$plusargs("run=%d", run));
  set_max_cycles(run + 100000);
  reset_dut();
  wait_link_credits();
  reg_expect(ra(RegMemTimeout), 32'h0000_4000, "MEM_TIMEOUT");
  reg_expect(32'(crn_setting_addr(0)), 32'h0000_0010, "QUANTUM");
  value = {8'h00, 8'(weight[2]), 8'(weight[1]), 8'(weight[0])};
  reg_write(ra(RegWeights), value);
  reg_expect(ra(RegWeights), value, "WEIGHTS");
  for (int b = 0; b < 14; b++) resets0[b] = port_resets[b];
  for (int r = 0; r < 3; r++) read_bursts0[r] = axi_h[r].rd_bursts_done;

  design_share_start();
  mem_wait_poll_stop = 0;
  fork
    mem_wait_poll("mem_wait_skewed");
  join_none
  repeat (run) @(posedge clk);
  mem_wait_poll_end();

  design_share_stop();
  for (int r = 0; r < 3; r++) begin
    longint unsigned done = axi_h[r].rd_bursts_done - read_bursts0[r];
    $display("mem_wait_skewed: requester %0d, weight %0d, %0d reads of 16 beats completed", r,
             weight[r], done);
    tb_check(done > 0, $sformatf("mem_wait_skewed: requester %0d completed no read", r));
  end
  mem_wait_none_contained("mem_wait_skewed", resets0);
  $display("mem_wait_skewed: weights %0d:%0d:%0d, MEM_TIMEOUT 16384, %0d cycles of load", weight[0],
           weight[1], weight[2], run);
endtask

// Input B: memory port 2 takes AW in 60% and W in 70% of cycles, stalls for 100 cycles every
// 3,600 and for 450 cycles every 9,000, and answers 17 to 176 cycles late. Stream 0 has one ring
// there, stream 1 a ring there and one on port 3, both at 27 slots, more than the port moves. The
// requesters mix reads and writes under changing weights, and stream 0 is flushed near the end.
task automatic test_mem_wait_slow();
  localparam int Slow = 2;
  longint unsigned run = 26000;
  longint unsigned start;
  int resets0[14];
  int flushes0;
  longint unsigned read_bursts0[3];
  longint unsigned write_bursts0[3];
  longint unsigned port_bursts0;
  mc_entry_t pair;
  void'($value$plusargs("run=%d", run));
  set_max_cycles(run + 120000);
  reset_dut();
  wait_link_credits();
  reg_expect(ra(RegMemTimeout), 32'h0000_4000, "MEM_TIMEOUT");
  for (int b = 0; b < 14; b++) resets0[b] = port_resets[b];

  // streams, gap records allowed where the port falls behind
  crn_model_allow_gaps(0, 1);
  crn_model_allow_gaps(1, 1);
  stream_config(0, Slow, 64'h0100_0000, 64 * 1024, 0);
  pair = mc_entry(4'b1100, 64'h0200_0000, 64 * 1024, 27);
  mc_commit(1, pair);
  stream_arm(0);
  stream_arm(1);

  // memories
  memory_mood(40, 120, 100, 1, 1);
  mem_h[Slow].lat_min = 17;
  mem_h[Slow].lat_max = 176;
  mem_h[Slow].aw_ready_pct = 60;
  mem_h[Slow].w_ready_pct = 70;
  start = cycle;
  mem_h[Slow].refresh_period = 3600;
  mem_h[Slow].refresh_len = 100;
  mem_h[Slow].refresh_offset = int'((3600 - start % 3600) % 3600);
  for (longint unsigned t = 4000; t < run + 20000; t += 9000) mem_h[Slow].add_stall(start + t, 450);

  // requesters
  for (int r = 0; r < 3; r++) begin
    read_bursts0[r] = axi_h[r].rd_bursts_done;
    write_bursts0[r] = axi_h[r].wr_bursts_done;
    axi_h[r].b_ready_pct = 100;
    axi_h[r].r_ready_pct = 100;
    requester_traffic(r, -1, 0, 50, 64'h100_0000);
  end
  port_bursts0 = mem_h[Slow].r_bursts_done;
  stream_start(0);
  stream_start(1);
  mem_wait_poll_stop = 0;
  mem_wait_weights_stop = 0;
  fork
    mem_wait_poll("mem_wait_slow");
    mem_wait_shuffle_weights();
  join_none

  repeat (run - 4000) @(posedge clk);
  flushes0 = flushes_done(0);
  acq_h[0].send_barrier(1);
  begin
    longint unsigned asked = cycle;
    while (flushes_done(0) == flushes0 && cycle - asked < 20000) @(posedge clk);
    tb_check(flushes_done(0) > flushes0, $sformatf(
             "mem_wait_slow: flush of stream 0 from cycle %0d not completed within 20000 cycles",
             asked));
    $display("mem_wait_slow: flush of stream 0 sent in cycle %0d, completed in cycle %0d", asked,
             cycle);
  end
  wait_stream_done(0, 1, 2000);
  repeat (4000) @(posedge clk);

  // wind down, the streams first, so that the port serves the queued requester bursts
  mem_wait_weights_stop = 1;
  while (mem_wait_weights_running) @(posedge clk);
  stop_requesters();
  for (int s = 0; s < 2; s++) begin
    stop_bulk(s);
    while (!acq_h[s].idle()) @(posedge clk);
    acq_h[s].send_barrier(0);
  end
  wait_all_done(2'b11, 0, 60000);
  wait_requesters(60000);
  mem_wait_poll_end();
  no_stalls();

  for (int r = 0; r < 3; r++) begin
    $display("mem_wait_slow: requester %0d completed %0d reads and %0d writes", r,
             axi_h[r].rd_bursts_done - read_bursts0[r], axi_h[r].wr_bursts_done - write_bursts0[r]);
    tb_check(axi_h[r].rd_bursts_done > read_bursts0[r] && axi_h[r].wr_bursts_done > write_bursts0[r],
             $sformatf("mem_wait_slow: requester %0d completed no read or no write", r));
  end
  $display("mem_wait_slow: memory port %0d answered %0d read bursts, %0d weight settings, %0d stall cycles",
           Slow, mem_h[Slow].r_bursts_done - port_bursts0, mem_wait_weight_changes,
           mem_h[Slow].stall_cycles);
  tb_check(mem_wait_weight_changes >= 4, $sformatf(
           "mem_wait_slow: weights set only %0d times", mem_wait_weight_changes));
  mem_wait_none_contained("mem_wait_slow", resets0);
endtask

// first request of a requester offered on memory port m, and the host's handshake of its burst
bit mem_wait_watch[M];
longint mem_wait_offer_at[M];
int mem_wait_offer_id[M];
longint mem_wait_host_at;

always @(posedge clk) begin
  if (rst_n) begin
    automatic longint now = longint'(cycle - reset_edge_cycle);
    for (int m = 0; m < M; m++) begin
      if (!mem_wait_watch[m] || mem_wait_offer_at[m] >= 0) continue;
      if (mem_req[m].ar_valid && !mem_req[m].ar.id[7]) begin
        mem_wait_offer_at[m] = now;
        mem_wait_offer_id[m] = int'(mem_req[m].ar.id);
      end else if (mem_req[m].aw_valid && !mem_req[m].aw.id[7]) begin
        mem_wait_offer_at[m] = now;
        mem_wait_offer_id[m] = int'(mem_req[m].aw.id);
      end
    end
    if (mem_wait_host_at < 0 &&
        ((host_req.ar_valid && host_rsp.ar_ready) || (host_req.aw_valid && host_rsp.aw_ready)))
      mem_wait_host_at = now;
  end
end

// The containment of memory port m after the timeout logged in cycle at, as expect_mem_contained
// checks it, except that the request the memory never took stays offered into the fence
task automatic mem_wait_contained(int m, string what, longint at);
  wait_contained(11 + m, what);
  repeat (2) @(posedge clk);
  tb_check(mem_fence_rose[m] == at + 2, $sformatf(
           "%s: fence of port %0d rose in cycle %0d, the timeout was in cycle %0d", what, 11 + m,
           mem_fence_rose[m], at));
  tb_check(mem_rst_pulse[m] == 64 && mem_clear_pulse[m] == 64, $sformatf(
           "%s: port_rst_no[%0d] low for %0d cycles, port clear for %0d, expected 64", what,
           10 + m, mem_rst_pulse[m], mem_clear_pulse[m]));
  tb_check(mem_rst_apart[m] == 0, $sformatf(
           "%s: reset output and clear of port %0d apart, or clear unfenced, in %0d cycles", what,
           11 + m, mem_rst_apart[m]));
  tb_check(mem_fence_late[m] == 0 && !dut.fence[11+m], $sformatf(
           "%s: fence of port %0d still high after its clear", what, 11 + m));
  mem_rst_apart[m] = 0;
  mem_fence_late[m] = 0;
  mem_fenced_valid[m] = 0;
endtask

// On every memory port in turn, AR, AW and W ready stay low, so the memory never takes a host
// read, nor then a host write. Each time the tag timer must report the burst offered on the port,
// with cause 4 and port 11+m, between L+1 cycles after the host's handshake (the tag is granted
// after it) and L+64 cycles after the first cycle the burst was offered on the port (the timer
// starts at the latest there). The port is then contained, the burst ends with SLVERR and the
// port serves again.
task automatic test_mem_wait_unready();
  int limit = 1000;
  logic [31:0] count;
  logic [31:0] entry;
  logic [31:0] time_value;
  set_max_cycles(80000);
  reset_dut();
  wait_link_credits();
  reg_write(ra(RegMemTimeout), 32'(limit));
  for (int k = 0; k < 2 * M; k++) begin
    int m = k / 2;
    bit write = k % 2 == 1;
    string what = $sformatf("read from memory port %0d, which takes no AR", m);
    longint unsigned addr = region_of(0) + 64'h1000 * longint'(m) + 64'h4000 * longint'(k);
    longint unsigned start;
    if (write) what = $sformatf("write to memory port %0d, which takes no AW", m);
    contain_mark(11 + m);
    mem_h[m].add_stall(cycle + 1, 64'd1 << 40);
    mem_wait_offer_at[m] = -1;
    mem_wait_host_at = -1;
    mem_wait_watch[m] = 1;
    repeat (4) @(posedge clk);
    axi_h[0].push_cmd(write, 5 + k, addr, 3, 6, BurstIncr, 1, RespSlverr);
    start = cycle;
    while (mem_wait_offer_at[m] < 0 && cycle - start < 2000) @(posedge clk);
    mem_wait_watch[m] = 0;
    tb_check(mem_wait_offer_at[m] >= 0, $sformatf("%s: nothing offered on the port", what));

    do begin
      reg_read(ra(RegErrlogCount), count);
      if (count == 0) repeat (20) @(posedge clk);
    end while (count == 0 && cycle - start < longint'(limit) + 4000);
    tb_check(count != 0, $sformatf("%s: nothing logged within %0d cycles", what, cycle - start));
    if (count == 0) break;
    reg_read(ra(RegErrlogEntry), entry);
    reg_read(ra(RegErrlogTime), time_value);
    tb_check(entry[31:28] == 4 && entry[27:24] == 4'(11 + m) && entry[23:16] == 0 &&
                 entry[15:0] == 16'(mem_wait_offer_id[m]), $sformatf(
             "%s: logged %h, expected cause 4, port %0d, detail %h (the ID offered)", what, entry,
             11 + m, mem_wait_offer_id[m]));
    tb_check(longint'(time_value) >= mem_wait_host_at + longint'(limit) + 1 &&
                 longint'(time_value) <= mem_wait_offer_at[m] + longint'(limit) + 64, $sformatf(
             "%s: timeout logged in cycle %0d, the host handshake was in cycle %0d and the burst offered from cycle %0d, MEM_TIMEOUT %0d",
             what, time_value, mem_wait_host_at, mem_wait_offer_at[m], limit));
    $display("mem_wait_unready: %s, host handshake %0d, offered from %0d, timeout logged in cycle %0d",
             what, mem_wait_host_at, mem_wait_offer_at[m], time_value);
    mem_wait_contained(m, what, longint'(time_value));
    wait_requesters(5000);
    expect_errlog_empty($sformatf("after the %s", what));
    mem_h[m].stalls.delete();
    expect_port_back(m, what, addr + 64'h2_0000);
  end
endtask

task automatic run_mem_wait_test(string name, output bit found);
  found = 1;
  case (name)
    "mem_wait_skewed": test_mem_wait_skewed();
    "mem_wait_slow": test_mem_wait_slow();
    "mem_wait_unready": test_mem_wait_unready();
    default: found = 0;
  endcase
endtask
