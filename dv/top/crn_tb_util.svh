// host loop at its cap
bit host_cap_stop = 0;
bit host_cap_running = 0;

typedef struct {
  bit used;
  int port;
  longint unsigned base;
  longint unsigned size;
  int post;
  int slots;
} ring_t;

ring_t rings[A];

// per-stream counts at the memory ports and the engines, for rate windows
typedef struct {
  longint unsigned at;
  longint unsigned written[A];
  longint unsigned received[A];
  longint unsigned events[P];
} pe_sample_t;

bit check_credits_at_end[A];
bit settle_check[A] = '{default: 1};
bit mem_quiet_check[M] = '{default: 1};
bit host_events_drained = 1;
longint unsigned quiet_timeout = 40000;
longint unsigned events_read = 0;
bit commit_trace = 0;

// seed of a test's process, from the run's seed and the test's name alone (FNV-1a)
function automatic int unsigned test_seed(int run_seed, string name);
  int unsigned hash = 32'h811c_9dc5 ^ $unsigned(run_seed);
  foreach (name[i]) hash = (hash ^ {24'h0, name[i]}) * 32'h0100_0193;
  return hash;
endfunction

function automatic void set_max_cycles(longint unsigned limit);
  if (!max_cycles_forced) max_cycles = limit;
endfunction

function automatic logic [31:0] ra(reg_code_e code, int index = 0);
  return crn_reg_addr(code, index);
endfunction

function automatic logic [31:0] stream_reg(reg_code_e code, int s);
  return crn_reg_addr(code, s);
endfunction

function automatic logic [31:0] module_reg(int p, int index);
  return crn_reg_addr(RegModWindow, p * 1024 + index);
endfunction

task automatic reset_dut(int cycles = 8);
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic reg_write(logic [31:0] addr, logic [31:0] data, logic [1:0] expected = RespOkay);
  logic [1:0] resp;
  u_lite.write(addr, data, resp);
  tb_check(resp == expected, $sformatf(
           "register write %h = %h resp %0d, expected %0d", addr, data, resp, expected));
endtask

task automatic reg_read(logic [31:0] addr, output logic [31:0] data,
                        input logic [1:0] expected = RespOkay);
  logic [1:0] resp;
  u_lite.read(addr, data, resp);
  tb_check(resp == expected, $sformatf(
           "register read %h resp %0d, expected %0d", addr, resp, expected));
endtask

task automatic reg_expect(logic [31:0] addr, logic [31:0] expected, string name,
                          logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  tb_check((data & mask) == (expected & mask), $sformatf(
           "register %s (%h) reads %h, expected %h under mask %h", name, addr, data, expected, mask
           ));
endtask

task automatic reg_read64(reg_code_e lo, int s, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(stream_reg(lo, s), low);
  reg_read(stream_reg(reg_code_e'(int'(lo) + 1), s), high);
  value = {high, low};
endtask

// stream configuration through the registers and a commit
task automatic stream_config(int s, int port, longint unsigned base, longint unsigned size,
                             int post, int slots = 27, int expect_reject = 0, int pe = -1);
  logic [31:0] cfg;
  logic [31:0] status;
  longint unsigned commit_at;
  int polls = 0;
  cfg = 32'(slots) << 8 | 32'(port) << 1 | 32'd1;
  if (pe >= 0) cfg |= 32'h8 | 32'(pe) << 4;
  reg_write(stream_reg(RegStrCfg, s), cfg);
  reg_write(stream_reg(RegStrRingBaseLo, s), base[31:0]);
  reg_write(stream_reg(RegStrRingBaseHi, s), 32'(base[37:32]));
  reg_write(stream_reg(RegStrRingSizeLo, s), size[31:0]);
  reg_write(stream_reg(RegStrRingSizeHi, s), 32'(size[37:32]));
  reg_write(stream_reg(RegStrPostCount, s), 32'(post));
  reg_write(stream_reg(RegStrCommit, s), 32'd1);
  commit_at = cycle;
  // the model learns of the change before the stream can take it at a segment boundary
  if (expect_reject == 0) begin
    crn_model_configure(s, port, base, size, post);
    crn_model_pe_copy(s, pe, crn_model_query(s, QAccepted));
  end
  // a commit cannot be decided before this read returns, so the change must show as pending
  reg_read(stream_reg(RegStrCommitStatus, s), status);
  tb_check(status[0], $sformatf(
           "stream %0d COMMIT_STATUS read right after the commit shows %h, with the change not pending",
           s,
           status
           ));
  if (commit_trace)
    for (int k = 0; k < 12; k++) begin
      reg_read(stream_reg(RegStrCommitStatus, s), status);
      $display("commit of stream %0d: COMMIT_STATUS %h at %0d cycles after the write response", s,
               status, cycle - commit_at);
    end
  repeat (16) @(posedge clk);
  do begin
    reg_read(stream_reg(RegStrCommitStatus, s), status);
    polls++;
  end while (status[0] && polls < 1000);
  tb_check(!status[0], $sformatf("stream %0d commit still pending after %0d polls", s, polls));
  if (expect_reject != 0) begin
    tb_check(status[1] && status[4:2] == 3'(expect_reject), $sformatf(
             "stream %0d commit status %h, expected rejection reason %0d", s, status, expect_reject
             ));
    return;
  end
  tb_check(!status[1], $sformatf("stream %0d commit rejected, status %h", s, status));
  rings[s].used  = 1;
  rings[s].port  = port;
  rings[s].base  = base;
  rings[s].size  = size;
  rings[s].post  = post;
  rings[s].slots = slots;
endtask

task automatic stream_state(int s, output int state);
  logic [31:0] status;
  reg_read(stream_reg(RegStrStatus, s), status);
  state = status[2:0];
endtask

// arm with the link quiet, so the model and the switch agree on the first accepted beat
task automatic stream_arm(int s);
  int state;
  int polls = 0;
  reg_write(stream_reg(RegStrControl, s), 32'd1);
  do begin
    stream_state(s, state);
    polls++;
  end while (state != StArmed && polls < 100);
  tb_check(state == StArmed, $sformatf("stream %0d state %0d after arming", s, state));
  crn_model_arm(s);
endtask

// wait for a completion bit of a stream, check it against the model and clear it
task automatic wait_stream_done(int s, bit flush, longint unsigned timeout = 100000,
                                bit expect_error = 0);
  logic [31:0] done;
  longint unsigned start = cycle;
  int bit_index = flush ? 8 + s : s;
  do begin
    reg_read(ra(RegStreamDone), done);
    if (!done[bit_index]) repeat (20) @(posedge clk);
  end while (!done[bit_index] && cycle - start < timeout);
  if (!done[bit_index]) begin
    tb_fail($sformatf(
            "stream %0d %s did not complete within %0d cycles", s, flush ? "flush" : "stop", timeout
            ));
    return;
  end
  tb_check(done[16+s] == expect_error, $sformatf(
           "stream %0d completion error bit %0d, expected %0d", s, done[16+s], expect_error));
  if (!expect_error && crn_model_completion(s, flush, 0, 0, 1) != 0) tb_fail(crn_model_error());
  reg_write(ra(RegStreamDone), 32'(1) << bit_index | (done[16+s] ? 32'(1) << (16 + s) : 0));
endtask

// trigger record and counters after the stop completed
task automatic check_stream_record(int s, bit expect_trigger = 1);
  logic [31:0] status;
  longint unsigned value;
  reg_read(stream_reg(RegStrStatus, s), status);
  tb_check(status[2:0] == StStopped, $sformatf(
           "stream %0d state %0d, expected stopped", s, status[2:0]));
  tb_check(status[3], $sformatf("stream %0d trigger record not final", s));
  tb_check(status[4] == expect_trigger, $sformatf("stream %0d trigger seen %0d", s, status[4]));
  if (expect_trigger) begin
    reg_read64(RegStrTrigAddrLo, s, value);
    tb_check(value == longint'(crn_model_query(s, QTrigAddr)), $sformatf(
             "stream %0d trigger address %h, expected %h", s, value, crn_model_query(s, QTrigAddr)
             ));
    reg_read64(RegStrTrigTsLo, s, value);
    tb_check(value == longint'(crn_model_query(s, QTrigTs)), $sformatf(
             "stream %0d trigger timestamp %h, expected %h", s, value, crn_model_query(s, QTrigTs)
             ));
  end
  reg_read64(RegStrLastAddrLo, s, value);
  tb_check(value == longint'(crn_model_query(s, QLastAddr)), $sformatf(
           "stream %0d last address %h, expected %h", s, value, crn_model_query(s, QLastAddr)));
  reg_expect(stream_reg(RegStrGapCount, s), 32'(crn_model_query(s, QGapCount)), $sformatf(
             "GAP_COUNT %0d", s));
  reg_expect(stream_reg(RegStrDropCount, s), 32'(crn_model_query(s, QDropCount)), $sformatf(
             "DROP_COUNT %0d", s));
  reg_read64(RegStrAcceptedLo, s, value);
  tb_check(value == longint'(crn_model_query(s, QAccepted)), $sformatf(
           "stream %0d accepted %0d, expected %0d", s, value, crn_model_query(s, QAccepted)));
endtask

task automatic check_discards(int s);
  reg_expect(stream_reg(RegStrDiscardCount, s), 32'(crn_model_query(s, QDiscard)), $sformatf(
             "DISCARD_COUNT %0d", s));
endtask

function automatic bit links_quiet();
  for (int p = 0; p < A; p++) if (!acq_h[p].idle()) return 0;
  for (int r = 0; r < 3; r++) if (!axi_h[r].idle()) return 0;
  return 1;
endfunction

function automatic bit memories_quiet();
  for (int m = 0; m < M; m++)
  if (mem_quiet_check[m] && (mem_h[m].writes_outstanding != 0 || mem_h[m].reads_outstanding != 0))
    return 0;
  return 1;
endfunction

function automatic bit streams_settled();
  for (int s = 0; s < A; s++) begin
    if (!rings[s].used || !settle_check[s]) continue;
    if (crn_model_query(s, QWritten) != crn_model_query(s, QAccepted)) return 0;
    if (crn_model_query(s, QAcked) != crn_model_query(s, QAccepted)) return 0;
  end
  return 1;
endfunction

task automatic wait_quiet(longint unsigned timeout = 40000);
  longint unsigned start = cycle;
  while (!(links_quiet() && memories_quiet() && streams_settled()) && cycle - start < timeout)
    @(posedge clk);
  repeat (50) @(posedge clk);
endtask

task automatic stop_bulk(int p);
  acq_h[p].stop();
endtask

task automatic start_bulk(int p, longint budget, int rate_num = 5, int rate_den = 12);
  acq_h[p].rate_num = rate_num;
  acq_h[p].rate_den = rate_den;
  acq_h[p].bulk_budget = budget;
  acq_h[p].bulk_on = 1;
endtask

task automatic wait_bulk_sent(int p, longint unsigned count, longint unsigned timeout = 200000);
  longint unsigned start = cycle;
  while (acq_h[p].bulk_sent < count && cycle - start < timeout) @(posedge clk);
  tb_check(acq_h[p].bulk_sent >= count, $sformatf(
           "acq %0d sent %0d beats, wanted %0d", p, acq_h[p].bulk_sent, count));
endtask

// read a whole ring back through a requester and check it against the model
task automatic readback_ring(int s, int requester = 0, int id = 3);
  longint unsigned before_checked;
  longint unsigned before_unknown;
  longint unsigned local_addr;
  longint unsigned start = cycle;
  before_checked = axi_h[requester].lines_checked;
  before_unknown = axi_h[requester].lines_unknown;
  for (longint unsigned off = 0; off < rings[s].size; off += 1024) begin
    local_addr = rings[s].base + off;
    axi_h[requester].push_cmd(0, id, crn_ref_global(rings[s].port, local_addr), 15, 6, BurstIncr);
  end
  while (!axi_h[requester].idle() && cycle - start < 400000) @(posedge clk);
  $display(
      "readback of ring %0d: %0d beats checked, %0d beats with bytes left over from dropped segments",
      s, axi_h[requester].lines_checked - before_checked,
      axi_h[requester].lines_unknown - before_unknown);
endtask

// a module register access through the window, checked against the module's register file
task automatic module_access(int p, bit write, int index, logic [31:0] data,
                             output longint unsigned latency, output longint unsigned module_time,
                             input logic [1:0] expected = RespOkay);
  logic [31:0] got;
  logic [1:0] resp;
  int log_before = acq_h[p].mod_log.size();
  logic [31:0] want = acq_h[p].reg_value(index);
  if (write) u_lite.write(module_reg(p, index), data, resp);
  else u_lite.read(module_reg(p, index), got, resp);
  latency = u_lite.last_latency;
  module_time = 0;
  tb_check(resp == expected, $sformatf(
           "module %0d register %0d %s resp %0d, expected %0d",
           p,
           index,
           write ? "write" : "read",
           resp,
           expected
           ));
  if (expected != RespOkay) return;
  if (acq_h[p].mod_log.size() != log_before + 1) begin
    tb_fail($sformatf(
            "module %0d saw %0d requests for one register access",
            p,
            acq_h[p].mod_log.size() - log_before
            ));
    return;
  end
  begin
    automatic int last = acq_h[p].mod_log.size() - 1;
    tb_check(acq_h[p].mod_log[last].index == index && acq_h[p].mod_log[last].write == write,
             $sformatf(
             "module %0d got request for register %0d write %0d, expected %0d write %0d",
             p,
             acq_h[p].mod_log[last].index,
             acq_h[p].mod_log[last].write,
             index,
             write
             ));
    if (write)
      tb_check(acq_h[p].mod_log[last].data == data, $sformatf(
               "module %0d register %0d written %h, expected %h",
               p,
               index,
               acq_h[p].mod_log[last].data,
               data
               ));
    else
      tb_check(got == want, $sformatf(
               "module %0d register %0d read %h, expected %h", p, index, got, want));
    module_time = acq_h[p].mod_log[last].sent - acq_h[p].mod_log[last].arrived;
  end
endtask

// what every model still waits for, printed when the watchdog fires
function automatic void dump_state();
  for (int p = 0; p < A; p++)
  $display(
      "acq %0d: bulk %0d barrier %0d events %0d %0d %0d, queued ctl %0d raw %0d resp %0d access %0d, rx %0d, bulk budget %0d",
      p,
      acq_h[p].bulk_cr,
      acq_h[p].barrier_cr,
      acq_h[p].event_cr[0],
      acq_h[p].event_cr[1],
      acq_h[p].event_cr[2],
      acq_h[p].ctl_q.size(),
      acq_h[p].raw_q.size(),
      acq_h[p].resp_q.size(),
      acq_h[p].pending_access.size(),
      acq_h[p].rx_q.size(),
      acq_h[p].bulk_budget
  );
  for (int s = 0; s < A; s++)
  if (rings[s].used)
    $display(
        "stream %0d: accepted %0d written %0d acked %0d state %0d open barriers %0d",
        s,
        crn_model_query(
            s, QAccepted
        ),
        crn_model_query(
            s, QWritten
        ),
        crn_model_query(
            s, QAcked
        ),
        crn_model_query(
            s, QState
        ),
        crn_model_query(
            s, QBarriers
        )
    );
  for (int m = 0; m < M; m++)
  $display(
      "mem %0d: writes %0d reads %0d outstanding",
      m,
      mem_h[m].writes_outstanding,
      mem_h[m].reads_outstanding
  );
  for (int r = 0; r < 3; r++)
  $display(
      "requester %0d: pending %0d %0d, out %0d %0d, w %0d",
      r,
      axi_h[r].aw_pend.size(),
      axi_h[r].ar_pend.size(),
      axi_h[r].wr_out.size(),
      axi_h[r].rd_out.size(),
      axi_h[r].w_q.size()
  );
  $display("register port busy %0d, %0d accesses, host events read %0d", u_lite.busy,
           u_lite.accesses, events_read);
endfunction

task automatic finish_test();
  wait_quiet(quiet_timeout);
  pe_check_all();
  for (int s = 0; s < A; s++) begin
    if (!rings[s].used || !settle_check[s]) continue;
    tb_check(crn_model_query(s, QWritten) == crn_model_query(s, QAccepted), $sformatf(
             "stream %0d: %0d beats accepted, %0d written or covered by gap records",
             s,
             crn_model_query(
                 s, QAccepted
             ),
             crn_model_query(
                 s, QWritten
             )
             ));
    tb_check(crn_model_query(s, QAcked) == crn_model_query(s, QAccepted), $sformatf(
             "stream %0d: %0d beats accepted, %0d acknowledged by memory",
             s,
             crn_model_query(
                 s, QAccepted
             ),
             crn_model_query(
                 s, QAcked
             )
             ));
    tb_check(crn_model_query(s, QBarriers) == 0, $sformatf(
             "stream %0d: %0d barriers never completed", s, crn_model_query(s, QBarriers)));
  end
  tb_check(links_quiet(), "stimulus still pending at the end of the test");
  // paced credits come back one per token
  for (int k = 0; k < 2000; k++) begin
    bit full = 1;
    for (int p = 0; p < A; p++)
    if (check_credits_at_end[p] && (acq_h[p].barrier_cr != 2 || (host_events_drained && acq_h[p].event_cr[0] != 4)))
      full = 0;
    if (full) break;
    @(posedge clk);
  end
  tb_check(memories_quiet(), "memory bursts still outstanding at the end of the test");
  for (int p = 0; p < A; p++) begin
    if (!check_credits_at_end[p]) continue;
    tb_check(acq_h[p].bulk_cr == 8 && acq_h[p].barrier_cr == 2, $sformatf(
             "acq %0d holds %0d bulk and %0d barrier credits at the end, expected 8 and 2",
             p,
             acq_h[p].bulk_cr,
             acq_h[p].barrier_cr
             ));
    if (host_events_drained)
      tb_check(acq_h[p].event_cr[0] == 4, $sformatf(
               "acq %0d holds %0d host event credits at the end", p, acq_h[p].event_cr[0]));
  end
  $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
  if (errors == 0 && checks > 0) $display("TEST PASSED %s seed=%0d", test_name, seed);
  else $fatal(1, "TEST FAILED %s seed=%0d", test_name, seed);
  $finish;
endtask
