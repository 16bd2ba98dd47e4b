// host module register accesses with several outstanding, against the model of their outcomes
import "DPI-C" function void crn_host_init();
import "DPI-C" function int crn_host_access(
  input int port,
  input int write,
  input int index,
  input int data,
  input int current
);
import "DPI-C" function void crn_host_lost(input int n);
import "DPI-C" function void crn_host_fence(input int port);
import "DPI-C" function void crn_host_fence_end(input int port);
import "DPI-C" function void crn_host_either(input int port);
import "DPI-C" function int crn_host_check(
  input int n,
  input int resp,
  input int data
);
import "DPI-C" function int crn_host_arrival(
  input int port,
  input int write,
  input int index,
  input int data
);
import "DPI-C" function int crn_host_final();
import "DPI-C" function string crn_host_error();
import "DPI-C" function int crn_model_barrier_void(
  input int s,
  input int flush
);

typedef struct {
  int pipe_id;
  int model_id;
  int port;
  bit write;
  int index;
  bit checked;
} host_op_t;

host_op_t host_ops[$];
int host_log_from[A];
int host_unchecked_from = 0;
int host_checked = 0;

task automatic host_begin();
  crn_host_init();
  host_ops.delete();
  host_unchecked_from = 0;
  host_checked = 0;
  for (int p = 0; p < A; p++) host_log_from[p] = acq_h[p].mod_log.size();
  u_lite.pipe_start();
endtask

// a module access through the pipelined manager, registered with the model in start order. An access to
// a register that has an access of the other kind outstanding starts only after it, so that its
// start order is known
function automatic int host_post(int p, bit write, int index, logic [31:0] data = '0, int after = -1,
                                 longint unsigned not_before = 0);
  host_op_t op;
  int dep = after;
  for (int i = host_ops.size() - 1; i >= 0 && dep < 0; i--)
    if (host_ops[i].port == p && host_ops[i].index == index && host_ops[i].write != write &&
        !u_lite.pipe[host_ops[i].pipe_id].done)
      dep = host_ops[i].pipe_id;
  op.pipe_id = u_lite.pipe_post(write, module_reg(p, index), data, 4'hf, dep, not_before);
  op.model_id = crn_host_access(p, write, index, data, acq_h[p].reg_value(index));
  op.port = p;
  op.write = write;
  op.index = index;
  op.checked = 0;
  host_ops.push_back(op);
  return host_ops.size() - 1;
endfunction

function automatic bit host_done(int k);
  return u_lite.pipe[host_ops[k].pipe_id].done;
endfunction

function automatic longint unsigned host_answered(int k);
  return u_lite.pipe[host_ops[k].pipe_id].answered;
endfunction

function automatic longint unsigned host_taken(int k);
  return u_lite.pipe[host_ops[k].pipe_id].taken;
endfunction

// the outcome of every finished access against the model
function automatic void host_check_done();
  while (host_unchecked_from < host_ops.size() && host_ops[host_unchecked_from].checked)
    host_unchecked_from++;
  for (int k = host_unchecked_from; k < host_ops.size(); k++) begin
    if (host_ops[k].checked || !host_done(k)) continue;
    host_ops[k].checked = 1;
    host_checked++;
    checks++;
    if (crn_host_check(
            host_ops[k].model_id,
            int'(u_lite.pipe[host_ops[k].pipe_id].resp),
            int'(u_lite.pipe[host_ops[k].pipe_id].rdata)
        ) != 0)
      tb_fail($sformatf("host access %0d: %s", k, crn_host_error()));
  end
endfunction

task automatic host_wait(int k, longint unsigned timeout = 20000);
  longint unsigned start = cycle;
  while (!host_done(k) && cycle - start < timeout) @(posedge clk);
  tb_check(host_done(k), $sformatf("host access %0d to module %0d register %0d never answered", k,
                                   host_ops[k].port, host_ops[k].index));
  host_check_done();
endtask

task automatic host_wait_all(longint unsigned timeout = 20000);
  foreach (host_ops[k]) host_wait(k, timeout);
endtask

// the requests each module received, in order, against the start order
task automatic host_end();
  host_wait_all();
  u_lite.pipe_stop();
  for (int p = 0; p < A; p++)
  for (int i = host_log_from[p]; i < acq_h[p].mod_log.size(); i++) begin
    checks++;
    if (crn_host_arrival(
            p,
            acq_h[p].mod_log[i].write,
            acq_h[p].mod_log[i].index,
            int'(acq_h[p].mod_log[i].data)
        ) != 0)
      tb_fail(crn_host_error());
  end
  if (crn_host_final() != 0) tb_fail(crn_host_error());
  $display("%s: %0d host module accesses checked, at most %0d reads and %0d writes outstanding",
           test_name, host_ops.size(), u_lite.pipe_most_rd, u_lite.pipe_most_wr);
endtask

// module time of the request of access k, from the module's log
function automatic longint module_time_of(int k, int log_from);
  int p = host_ops[k].port;
  for (int i = log_from; i < acq_h[p].mod_log.size(); i++)
    if (acq_h[p].mod_log[i].index == host_ops[k].index && acq_h[p].mod_log[i].write == host_ops[k].write)
      return longint'(acq_h[p].mod_log[i].sent - acq_h[p].mod_log[i].arrived);
  return -1;
endfunction

// accesses that meet, one case after the other
task automatic test_modreg_pipe();
  int p = $urandom_range(A - 1);
  int q = (p + 1 + $urandom_range(A - 2)) % A;
  int t = (q + 1 + $urandom_range(A - 3)) % A;
  int index = $urandom_range(1023);
  int k[8];
  longint unsigned at;
  if (t == p) t = (t + 1) % A;
  set_max_cycles(150000);
  reset_dut();
  wait_link_credits();
  contain_begin();
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  start_event_drain();
  repeat (500) @(posedge clk);
  host_begin();

  // one module register: writes and reads in start order, the reads starting behind the writes
  acq_h[p].mod_time = 100;
  k[0] = host_post(p, 1, index, 32'h1111_0000 | index);
  k[1] = host_post(p, 0, index);
  k[2] = host_post(p, 1, index, 32'h2222_0000 | index);
  k[3] = host_post(p, 1, index, 32'h3333_0000 | index);
  k[4] = host_post(p, 0, index);
  k[5] = host_post(p, 0, (index + 1) % 1024);
  host_wait_all();
  tb_check(host_taken(k[1]) < host_answered(k[0]) && host_taken(k[4]) < host_answered(k[3]),
           "modreg_pipe: the reads of one module register did not start while its writes were outstanding");
  tb_check(u_lite.pipe[host_ops[k[4]].pipe_id].rdata == (32'h3333_0000 | index), $sformatf(
           "modreg_pipe: two writes then a read of module %0d register %0d read %h", p, index,
           u_lite.pipe[host_ops[k[4]].pipe_id].rdata));

  // two modules: the slow one answers last, the responses keep the start order
  acq_h[p].mod_time = 300;
  acq_h[q].mod_time = 5;
  k[0] = host_post(p, 0, index);
  k[1] = host_post(q, 0, index);
  k[2] = host_post(p, 1, index, 32'h4444_0000);
  k[3] = host_post(q, 1, index, 32'h5555_0000);
  host_wait_all();
  tb_check(host_answered(k[1]) > host_answered(k[0]) && host_answered(k[3]) > host_answered(k[2]),
           "modreg_pipe: a response of the fast module came back ahead of the older access to the slow one");
  tb_check(module_time_of(k[1], host_log_from[q]) >= 0, "modreg_pipe: the fast module saw no request");

  // a switch register behind a module access: it takes effect at its own start, its response waits
  // behind the module access on its channel
  acq_h[p].mod_time = 200;
  k[0] = host_post(p, 0, index);
  k[1] = u_lite.pipe_post(0, ra(RegId));
  while (!u_lite.pipe[k[1]].done) @(posedge clk);
  host_wait_all();
  k[2] = host_post(p, 1, (index + 2) % 1024, 32'h6666_0000);
  k[3] = u_lite.pipe_post(1, ra(RegIrqEnable), 32'h3);
  k[4] = u_lite.pipe_post(0, ra(RegIrqEnable), '0, 4'hf, k[3]);
  while (!(u_lite.pipe[k[3]].done && u_lite.pipe[k[4]].done)) @(posedge clk);
  host_wait_all();
  tb_check(u_lite.pipe[k[1]].rdata == 32'h4352_4e53 && u_lite.pipe[k[1]].resp == RespOkay, $sformatf(
           "modreg_pipe: ID read behind a module read gave %h response %0d", u_lite.pipe[k[1]].rdata,
           u_lite.pipe[k[1]].resp));
  tb_check(u_lite.pipe[k[1]].answered > host_answered(k[0]),
           "modreg_pipe: the ID read was answered before the older module read");
  tb_check(u_lite.pipe[k[3]].answered > host_answered(k[2]),
           "modreg_pipe: the IRQ_ENABLE write was answered before the older module write");
  tb_check(u_lite.pipe[k[4]].rdata[2:0] == 3'h3 && u_lite.pipe[k[4]].answered < u_lite.pipe[k[3]].answered,
           $sformatf(
           "modreg_pipe: IRQ_ENABLE read %h in cycle %0d, its write (taken in cycle %0d, started by cycle %0d) behind a module write (taken in cycle %0d) answered in cycle %0d",
           u_lite.pipe[k[4]].rdata, u_lite.pipe[k[4]].answered, u_lite.pipe[k[3]].taken,
           u_lite.pipe[k[3]].started_by, host_taken(k[2]), u_lite.pipe[k[3]].answered));
  reg_write(ra(RegIrqEnable), 32'h1);

  // a module contained with accesses outstanding, and one to another module between them
  acq_h[p].mod_time = 3000;
  acq_h[q].mod_time = 20;
  k[0] = host_post(p, 0, index);
  k[1] = host_post(q, 0, index);
  k[2] = host_post(p, 1, (index + 3) % 1024, 32'h7777_0000);
  k[3] = host_post(p, 0, (index + 4) % 1024);
  while (!(host_taken(k[2]) != 0 && host_taken(k[3]) != 0)) @(posedge clk);
  repeat (20) @(posedge clk);
  crn_host_fence(p);
  contain_break_acq(p, 0, at);
  contain_place_stop(p, at);
  k[4] = host_post(p, 0, (index + 5) % 1024);
  host_wait(k[0]);
  host_wait(k[4]);
  $display("modreg_pipe: module %0d fenced in cycle %0d, its oldest read answered in cycle %0d", p, at + 2,
           host_answered(k[0]));
  tb_check(host_answered(k[0]) <= at + 2 + 2, $sformatf(
           "modreg_pipe: the read of module %0d open at its fence (cycle %0d) answered in cycle %0d", p,
           at + 2, host_answered(k[0])));
  tb_check(clears_seen[p] == 0 || host_taken(k[4]) < clear_done[p], $sformatf(
           "modreg_pipe: the access meant for the fence of module %0d was taken after its clear", p));
  contain_expect_log(p, 2, 2, longint'(at), "control flit of class 6");
  contain_wait_sequences(p, 1);
  crn_host_fence_end(p);
  acq_h[p].mod_time = 8;
  k[5] = host_post(p, 0, (index + 3) % 1024);
  host_wait_all();
  contain_check_credits(p);
  contain_wait_done(p, 0);
  contain_check_acq_stream(p);

  // a module that never answers one access, with a second access to it outstanding
  begin
    int timeout = 300;
    stop_bulk(t);
    while (acq_h[t].in_pkt) @(posedge clk);
    repeat (40) @(posedge clk);
    crn_model_expect_error(t, 1);
    crn_model_barrier(t, 0, BarSrcRegister, 0);
    reg_write(ra(RegModTimeout), 32'(timeout));
    acq_h[t].mod_time = 20;
    acq_h[t].mod_drop_count = 1;
    k[0] = host_post(t, 0, (index + 6) % 1024);
    k[1] = host_post(t, 1, (index + 7) % 1024, 32'h8888_0000);
    crn_host_lost(host_ops[k[0]].model_id);
    crn_contain_break(t, 3, (index + 6) % 1024, -1);
    timeout_pending[t] = 1;
    while (host_taken(k[0]) == 0) @(posedge clk);
    contain_expect_timeout(t, 3, (index + 6) % 1024, host_taken(k[0]) + longint'(timeout),
                           host_taken(k[0]) + longint'(timeout) + 40, "module that never answers");
    host_wait_all();
    tb_check(host_answered(k[0]) > host_taken(k[0]) + longint'(timeout), $sformatf(
             "modreg_pipe: the access that timed out was answered in cycle %0d, %0d cycles after its address",
             host_answered(k[0]), host_answered(k[0]) - host_taken(k[0])));
    contain_wait_sequences(t, 1);
    contain_check_credits(t);
    contain_wait_done(t, 0);
    contain_check_acq_stream(t);
    reg_write(ra(RegModTimeout), 32'h1000);
  end
  host_end();
  stop_event_drain();
  contain_stop_streams(8'hff & ~(8'h1 << p) & ~(8'h1 << t));
  contain_verify();
endtask

// host accesses in a loop, keeping `depth` outstanding, until host_cap_stop
task automatic host_control_at_cap(int depth = 6, bit reads_only = 0);
  host_cap_running = 1;
  host_begin();
  while (!host_cap_stop) begin
    if (host_ops.size() - host_checked < depth) begin
      int p = $urandom_range(A - 1);
      bit write;
      acq_h[p].mod_time = $urandom_range(24, 4);
      write = reads_only ? 1'b0 : 1'($urandom_range(1));
      void'(host_post(p, write, $urandom_range(1023), $urandom));
      host_accesses++;
    end
    host_check_done();
    @(posedge clk);
  end
  host_end();
  host_cap_running = 0;
endtask

// requests that reached the modules from cycle w0 to w1, against one per bucket interval
function automatic void host_cap_rate(longint unsigned w0, longint unsigned w1);
  // the host bucket at its reset value, which the test leaves alone
  logic [31:0] bucket = 32'h0000_0414;
  int interval = bucket[7:0] == 0 ? 1 : int'(bucket[7:0]);
  int depth = bucket[11:8] == 0 ? 1 : int'(bucket[11:8]);
  longint unsigned arrived = 0;
  longint unsigned tokens = (w1 - w0) / longint'(interval);
  for (int p = 0; p < A; p++)
    foreach (acq_h[p].mod_log[i])
      if (acq_h[p].mod_log[i].arrived >= w0 && acq_h[p].mod_log[i].arrived < w1) arrived++;
  $display(
      "%s: host module accesses reached the modules at %.4f per cycle over %0d cycles, cap %.4f (one token every %0d cycles) (make test)",
      test_name, real'(arrived) / real'(w1 - w0), w1 - w0, 1.0 / real'(interval), interval);
  tb_check(arrived + 1 >= tokens, $sformatf(
           "%s: %0d host module accesses in %0d cycles, below the %0d tokens of the host bucket",
           test_name, arrived, w1 - w0, tokens));
  tb_check(arrived <= tokens + longint'(depth) + 1, $sformatf(
           "%s: %0d host module accesses in %0d cycles, above the %0d tokens and %0d bucket depth",
           test_name, arrived, w1 - w0, tokens, depth));
endfunction

// switch share of a module read with accesses queued behind it, under the load of the caller
task automatic modreg_queued_round(string label, int rounds, ref longint unsigned worst);
  // the host event drain reads back to back, so it pauses and no switch register read waits ahead
  bit drain_was_on = !drain_stop;
  drain_stop = 1;
  repeat (200) @(posedge clk);
  host_begin();
  for (int r = 0; r < rounds; r++) begin
    int p = $urandom_range(A - 1);
    int index = $urandom_range(1023);
    int log_from = acq_h[p].mod_log.size();
    int measured;
    longint unsigned latency;
    longint module_time;
    // the host bucket full again, so that only the load under test is in the way
    while (!u_lite.pipe_idle()) @(posedge clk);
    repeat (100) @(posedge clk);
    acq_h[p].mod_time = $urandom_range(40, 1);
    measured = host_post(p, 0, index);
    for (int n = $urandom_range(6, 3); n > 0; n--) begin
      int other = $urandom_range(A - 1);
      if (other != p) acq_h[other].mod_time = $urandom_range(40, 1);
      void'(host_post(other, $urandom_range(1), $urandom_range(1023), $urandom,
                      host_ops[measured].pipe_id));
    end
    host_wait(measured);
    latency = host_answered(measured) - host_taken(measured);
    module_time = module_time_of(measured, log_from);
    tb_check(module_time >= 0 && latency - longint'(module_time) <= 24, $sformatf(
             "%s: module %0d register %0d read took %0d cycles with %0d of module time and accesses queued behind it, more than 24 in the switch",
             label, p, index, latency, module_time));
    if (module_time >= 0 && latency - longint'(module_time) > worst) worst = latency - longint'(module_time);
  end
  host_end();
  if (drain_was_on) start_event_drain();
endtask

// the broken side of a containment stays silent for the whole sequence, and the next port's
// containment is still served
task automatic test_contain_silent();
  int a = $urandom_range(A - 1);
  int b = (a + 1 + $urandom_range(A - 2)) % A;
  int c = (b + 1 + $urandom_range(A - 3)) % A;
  int m = $urandom_range(M - 1);
  int e = $urandom_range(P - 1);
  int copies[A] = '{default: -1};
  longint unsigned at;
  longint unsigned at_next;
  longint unsigned taken;
  if (c == a) c = (c + 1) % A;
  if (c == b) c = (c + 1) % A;
  set_max_cycles(200000);
  pe_live();
  reset_dut();
  wait_link_credits();
  contain_begin();
  reg_write(ra(RegIrqEnable), 32'h1);
  // an engine takes two copies
  for (int s = 0, n = 0; s < A && n < 2; s += 2)
    if (s / 2 != m) begin
      copies[s] = e;
      n++;
    end
  memory_mood(40, 120, 100, 1, 1);
  pe_setup(copies);
  for (int s = 0; s < A; s++) begin
    acq_h[s].backlog_limit = 64;
    stream_start(s);
  end
  contain_requesters(3'b111);
  repeat (2000) @(posedge clk);

  // a module that never answers, with module timeouts off: its fence ends the access
  begin
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned ended = 0;
    reg_write(ra(RegModTimeout), 32'h0);
    acq_h[a].mod_resp_drop = 1;
    fork
      begin
        u_lite.read(module_reg(a, 17), data, resp);
        ended = cycle;
      end
    join_none
    repeat (300) @(posedge clk);
    contain_break_acq(a, 0, at);
    contain_place_stop(a, at);
    contain_break_acq(b, 0, at_next);
    contain_place_stop(b, at_next);
    contain_expect_log(a, 2, 2, longint'(at), "control flit of class 6, module silent");
    contain_expect_log(b, 2, 2, longint'(at_next), "control flit of class 6 behind a silent module");
    contain_wait_sequences(a, 1, 5000);
    contain_wait_sequences(b, 1, 5000);
    tb_check(ended != 0 && resp == RespSlverr && data == 0 && ended <= at + 2 + 10, $sformatf(
             "contain_silent: read of the silent module %0d answered in cycle %0d with %0d and %h, its fence rose in cycle %0d",
             a, ended, resp, data, at + 2));
    $display("contain_silent: silent module %0d cleared from cycle %0d, module %0d after it from cycle %0d", a,
             clear_from[a], b, clear_from[b]);
    reg_write(ra(RegModTimeout), 32'h1000);
    contain_check_credits(a);
    contain_check_credits(b);
    contain_wait_done(a, 0);
    contain_check_acq_stream(a);
    contain_wait_done(b, 0);
    contain_check_acq_stream(b);
  end

  // an engine that never returns a credit, with a copy on its link
  begin
    int torn[$];
    pe_h[e].withhold = 1;
    pe_h[e].stall = 1;
    repeat (600) @(posedge clk);
    contain_break_axi(e + 1, at);
    while (cycle < at + 4) @(posedge clk);
    for (int s = 0; s < A; s++)
    if (copies[s] == e) begin
      crn_model_pe_teardown(s, e);
      torn.push_back(s);
    end
    contain_break_acq(c, 0, at_next);
    contain_place_stop(c, at_next);
    contain_expect_log(8 + e, 8, 2 << 8 | 1, longint'(at), "read across 4 KiB, engine silent");
    contain_expect_log(c, 2, 2, longint'(at_next), "control flit of class 6 behind a silent engine");
    // the engine stays silent until its clear is over, and the module behind it is served
    begin
      longint unsigned start = cycle;
      while (clears_seen[8+e] == 0 && cycle - start < 5000) @(posedge clk);
    end
    tb_check(clears_seen[8+e] == 1, $sformatf("contain_silent: silent pe%0d never cleared", e));
    contain_wait_sequences(c, 1, 5000);
    pe_live();
    contain_wait_sequences(8 + e, 1, 5000);
    $display("contain_silent: silent pe%0d (copies of streams %p) cleared from cycle %0d, module %0d after it from cycle %0d",
             e, torn, clear_from[8+e], c, clear_from[c]);
    contain_check_credits(c);
    contain_wait_done(c, 0);
    contain_check_acq_stream(c);
    pe_live();
  end

  // a memory port that takes no request with memory timeouts off: the host's wait expires, the
  // next port is served, and the host is taken again until the memory moves
  begin
    int h = PortHostNum;
    longint unsigned limit = 4096;
    longint unsigned stall_from;
    int d = -1;
    for (int s = 0; s < A; s++) if (s != a && s != b && s != c && rings[s].port != m && d < 0) d = s;
    reg_write(ra(RegMemTimeout), 32'h0);
    contain_feed_stop();
    repeat (400) @(posedge clk);
    stall_from = cycle + 2;
    mem_h[m].add_stall(stall_from, 30000);
    for (int s = 0; s < A; s++) if (rings[s].port == m) crn_model_allow_gaps(s, 1);
    // more reads than the port's request queue holds, so that some wait for its scheduler
    for (int k = 0; k < 20; k++)
      axi_h[0].push_cmd(0, k % 16, region_of(0) + 64'h60_0000 + 64'h4000 * longint'(k) + 64'h1000 * longint'(m),
                        15, 6, BurstIncr);
    repeat (300) @(posedge clk);
    begin
      int open_m = 0;
      foreach (axi_h[0].rd_out[i]) if (((axi_h[0].rd_out[i].addr >> 12) & 3) == m) open_m++;
      $display("contain_silent: memory port %0d stalled %0d, AR shown %0d, %0d reads outstanding there; host reads open to it %0d",
               m, mem_h[m].stalled(), mem_req[m].ar_valid, mem_h[m].reads_outstanding, open_m);
    end
    contain_break_axi(0, at);
    // the host is taken in the cycle its fence rises, the sequencer being free
    taken = at + 2;
    while (cycle < taken + 200) @(posedge clk);
    contain_break_acq(d, 0, at_next);
    contain_place_stop(d, at_next);
    contain_expect_log(h, 8, 2 << 8 | 1, longint'(at), "host read across 4 KiB, memory silent");
    contain_expect_log(d, 2, 2, longint'(at_next), "control flit of class 6 while the host waits");
    contain_wait_sequences(d, 1, 3 * limit);
    $display("contain_silent: host broken in cycle %0d with memory port %0d stalled, module %0d broken in cycle %0d and cleared from cycle %0d",
             at, m, d, at_next, clear_from[d]);
    tb_check(clears_seen[h] == 0, "contain_silent: the host was cleared while its memory port took no request");
    tb_check(clear_from[d] > taken + limit + 1, $sformatf(
             "contain_silent: module %0d cleared from cycle %0d, before the host's wait taken in cycle %0d could expire",
             d, clear_from[d], taken));
    tb_check(clear_from[d] <= taken + limit + 1 + 1500, $sformatf(
             "contain_silent: module %0d cleared from cycle %0d, long after the host's wait expired in cycle %0d",
             d, clear_from[d], taken + limit));
    mem_h[m].stalls.delete();
    contain_wait_sequences(h, 1, 3 * limit);
    reg_write(ra(RegMemTimeout), 32'h4000);
    contain_check_credits(d);
    contain_wait_done(d, 0);
    contain_check_acq_stream(d);
  end
  contain_wait_requesters(40000);
  begin
    int healthy = 8'hff & ~(8'h1 << a) & ~(8'h1 << b) & ~(8'h1 << c);
    for (int s = 0; s < A; s++) if (clears_seen[s] > 0) healthy[s] = 0;
    contain_stop_streams(healthy);
  end
  pe_finish();
  contain_verify();
endtask

// register completions (tag 0) of stop (0) or flush (1) that a module received from log entry `from`
function automatic int register_completions(int s, bit flush, int from);
  int n = 0;
  for (int i = from; i < acq_h[s].rx_log.size(); i++) begin
    crn_ctl_msg_t m = acq_h[s].rx_log[i].msg;
    if (m.opcode == (flush ? OpFlushDone : OpStopDone) && m.tag == 0) n++;
  end
  return n;
endfunction

// register stops and flushes that meet one of their kind still waiting to be placed and give its slot
// back, first against pairs of module flushes, then mixed at random with the module's flushes
task automatic test_reg_barrier_merge();
  localparam int SweepOffsets = 24;
  int s = $urandom_range(A - 1);
  int rx_from;
  int pulses[2] = '{0, 0};
  int merged[2];
  int swept[2];
  int refused = 0;
  int attempts = 0;
  longint unsigned start;
  set_max_cycles(100000);
  reset_dut();
  wait_link_credits();
  stream_config(s, s / 2, 64'h0200_0000, 64 * 1024, 0);
  stream_arm(s);
  stream_start(s, 640);
  wait_bulk_sent(s, 640);
  while (acq_h[s].in_pkt) @(posedge clk);
  repeat (200) @(posedge clk);
  // the module's bucket gives a token every cycle, so its barrier credits come back at once
  reg_write(32'(crn_setting_addr(4 + s)), 32'h0000_0f01);
  rx_from = acq_h[s].rx_log.size();
  u_lite.pipe_start();

  // Two module flushes sent back to back are placed in consecutive cycles, and a register pulse
  // that meets the first waits for both, long enough for the next pulse of its kind to find it
  // waiting. The write time is swept across the flushes, one offset a pair, so that a merge is
  // reached whatever the latencies of the two paths.
  for (int k = 0; k < 2 * SweepOffsets; k++) begin
    int w[2];
    bit flush = k % 2;
    longint unsigned write_at;
    longint unsigned limit = cycle + 2000;
    while (!(acq_h[s].barrier_cr == 2 && acq_h[s].flush_left == 0 && u_lite.pipe_idle()) && cycle < limit)
      @(posedge clk);
    repeat (20) @(posedge clk);
    write_at = cycle + longint'(k / 2);
    for (int i = 0; i < 2; i++) begin
      w[i] = u_lite.pipe_post(1, stream_reg(RegStrControl, s), flush ? 32'h4 : 32'h2, 4'hf, -1, write_at);
      crn_model_barrier(s, flush, BarSrcRegister, 0);
    end
    repeat (SweepOffsets / 2) @(posedge clk);
    acq_h[s].flush_left = 2;
    attempts++;
    for (int i = 0; i < 2; i++) begin
      u_lite.pipe_wait(w[i]);
      if (u_lite.pipe[w[i]].resp == RespOkay) begin
        pulses[flush]++;
      end else begin
        refused++;
        tb_check(u_lite.pipe[w[i]].resp == RespSlverr, $sformatf(
                 "reg_barrier_merge: CONTROL write response %0d", u_lite.pipe[w[i]].resp));
        if (crn_model_barrier_void(s, flush) != 0) tb_fail(crn_model_error());
      end
    end
  end
  repeat (500) @(posedge clk);
  for (int k = 0; k < 2; k++) swept[k] = pulses[k] - register_completions(s, k, rx_from);
  $display("reg_barrier_merge: %0d offsets of a pair of writes against two module flushes, %0d stops and %0d flushes merged",
           SweepOffsets, swept[0], swept[1]);
  tb_check(swept[0] > 0 && swept[1] > 0, $sformatf(
           "reg_barrier_merge: a register pulse held by two module flushes met one of its kind at none of %0d offsets, %0d stops and %0d flushes merged",
           SweepOffsets, swept[0], swept[1]));

  acq_h[s].flush_left = 1 << 30;
  start = cycle;
  while (cycle - start < 12000) begin
    int w[2];
    logic [31:0] kinds[3] = '{32'h2, 32'h4, 32'h6};
    logic [31:0] bits[2];
    // mostly a stop or a flush twice, the second taking the slot that the first left free
    bits[0] = kinds[$urandom_range(2)];
    bits[1] = $urandom_range(3) == 0 ? kinds[$urandom_range(1)] : (bits[0] == 32'h6 ? 32'h4 : bits[0]);
    for (int i = 0; i < 2; i++) begin
      w[i] = u_lite.pipe_post(1, stream_reg(RegStrControl, s), bits[i]);
      if (bits[i][1]) crn_model_barrier(s, 0, BarSrcRegister, 0);
      if (bits[i][2]) crn_model_barrier(s, 1, BarSrcRegister, 0);
    end
    attempts++;
    for (int i = 0; i < 2; i++) begin
      u_lite.pipe_wait(w[i]);
      if (u_lite.pipe[w[i]].resp == RespOkay) begin
        pulses[0] += bits[i][1];
        pulses[1] += bits[i][2];
      end else begin
        refused++;
        tb_check(u_lite.pipe[w[i]].resp == RespSlverr, $sformatf(
                 "reg_barrier_merge: CONTROL write response %0d", u_lite.pipe[w[i]].resp));
        if (bits[i][1] && crn_model_barrier_void(s, 0) != 0) tb_fail(crn_model_error());
        if (bits[i][2] && crn_model_barrier_void(s, 1) != 0) tb_fail(crn_model_error());
      end
    end
    repeat ($urandom_range(4)) @(posedge clk);
  end
  acq_h[s].flush_left = 0;
  u_lite.pipe_stop();
  repeat (1000) @(posedge clk);

  // pulses that left no completion of their own were merged
  for (int k = 0; k < 2; k++) begin
    int done = register_completions(s, k, rx_from);
    merged[k] = pulses[k] - done;
    tb_check(merged[k] >= 0, $sformatf(
             "reg_barrier_merge: %0d register %s completions for %0d accepted pulses", done,
             k ? "flush" : "stop", pulses[k]));
    for (int n = 0; n < merged[k]; n++) if (crn_model_barrier_void(s, k) != 0) tb_fail(crn_model_error());
  end
  $display(
      "reg_barrier_merge: stream %0d, %0d pairs of CONTROL writes, %0d refused, %0d stop and %0d flush pulses, %0d stops and %0d flushes merged, %0d module flushes",
      s, attempts, refused, pulses[0], pulses[1], merged[0], merged[1], flushes_done(s) - register_completions(s, 1, 0));
  tb_check(merged[0] + merged[1] > 0, $sformatf(
           "reg_barrier_merge: no register stop or flush met one of its kind waiting to be placed in %0d attempts",
           attempts));

  // both slots free again: a stop and a flush in one write are taken, twice
  for (int k = 0; k < 2; k++) begin
    int from = acq_h[s].rx_log.size();
    longint unsigned asked = cycle;
    crn_model_barrier(s, 0, BarSrcRegister, 0);
    crn_model_barrier(s, 1, BarSrcRegister, 0);
    reg_write(stream_reg(RegStrControl, s), 32'h6);
    while (register_completions(s, 1, from) + register_completions(s, 0, from) < 2 && cycle - asked < 2000)
      @(posedge clk);
  end
  reg_write(32'(crn_setting_addr(4 + s)), 32'h0000_0414);
endtask

// A module read left open for more than 2^20 cycles with the module timers off, then MOD_TIMEOUT
// set to 4096. The age of a tag counts from its open, so the read has long passed the new limit
// and ends at once. An age kept modulo 2^20 would read about 1,000 and end some 3,000 cycles later.
task automatic test_mod_old_tag();
  localparam longint unsigned Held = (longint'(1) << 20) + 1000;
  localparam int Limit = 4096;
  int p = $urandom_range(A - 1);
  int index = $urandom_range(1023);
  int k;
  int w;
  longint unsigned taken;
  longint unsigned b_at;
  longint unsigned r_at;
  set_max_cycles(Held + 60000);
  reset_dut();
  wait_link_credits();
  contain_begin();
  reg_write(ra(RegModTimeout), 32'h0);
  host_begin();
  acq_h[p].mod_drop_count = 1;
  k = host_post(p, 0, index);
  crn_host_lost(host_ops[k].model_id);
  crn_contain_break(p, 3, index, -1);
  timeout_pending[p] = 1;
  while (host_taken(k) == 0) @(posedge clk);
  taken = host_taken(k);
  while (cycle < taken + Held) @(posedge clk);
  tb_check(!host_done(k), $sformatf(
           "mod_old_tag: read of module %0d answered in cycle %0d with MOD_TIMEOUT 0, %0d cycles after its address",
           p, host_answered(k), host_answered(k) - taken));
  tb_check(acq_h[p].mod_log.size() == host_log_from[p] + 1, $sformatf(
           "mod_old_tag: module %0d received %0d requests, expected the one read", p,
           acq_h[p].mod_log.size() - host_log_from[p]));

  // the write starts in the cycle before its B response and is in force from the next, so the tag
  // expires then, its pulse follows a cycle later and the read is answered in the cycle after that
  w = u_lite.pipe_post(1, ra(RegModTimeout), 32'(Limit));
  u_lite.pipe_wait(w);
  b_at = u_lite.pipe[w].answered;
  tb_check(u_lite.pipe[w].resp == RespOkay, $sformatf(
           "mod_old_tag: MOD_TIMEOUT write resp %0d", u_lite.pipe[w].resp));
  host_wait(k, 5000);
  r_at = host_answered(k);
  tb_check(host_done(k) && r_at == b_at + 2, $sformatf(
           "mod_old_tag: read open for %0d cycles answered in cycle %0d, the MOD_TIMEOUT %0d write in cycle %0d, expected cycle %0d",
           b_at - taken, r_at, Limit, b_at, b_at + 2));
  // crn_regs reports the timeout in the cycle after the read ends, the cycle of its R response
  contain_expect_timeout(p, 3, index, b_at + 2, b_at + 2, "module read open past 2^20 cycles");
  contain_wait_sequences(p, 1);
  contain_check_credits(p);

  // the module answers again, and the timers run at the new limit
  k = host_post(p, 0, (index + 1) % 1024);
  host_wait(k);
  host_end();
  contain_verify();
  $display("mod_old_tag: module %0d read open for %0d cycles ended %0d cycles after the MOD_TIMEOUT write",
           p, r_at - taken, r_at - b_at);
endtask

// dispatch
task automatic run_host_test(string name, output bit found);
  found = 1;
  // a process per test, as in run_test
  case (name)
    "modreg_pipe":
    fork
      test_modreg_pipe();
    join
    "contain_silent":
    fork
      test_contain_silent();
    join
    "reg_barrier_merge":
    fork
      test_reg_barrier_merge();
    join
    "mod_old_tag":
    fork
      test_mod_old_tag();
    join
    default: found = 0;
  endcase
endtask
