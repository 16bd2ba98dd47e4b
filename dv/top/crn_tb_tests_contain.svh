localparam int NumPorts = 15;
localparam int PortHostNum = 10;
localparam int PortMemNum = 11;

// mid-traffic faults
typedef enum int {
  FaultAcqOverflow,
  FaultAcqMalformed,
  FaultHostAxi,
  FaultPe0Axi,
  FaultMemTimeout,
  FaultModTimeout,
  FaultMemUnknownR,
  FaultMemUnknownB
} contain_fault_e;

int contain_length = 64;
bit contain_strict = 0;
longint unsigned clear_from[NumPorts];
longint unsigned clear_done[NumPorts];
longint unsigned cleared_at[NumPorts] = '{default: 0};
int clears_seen[NumPorts];
logic [NumPorts-1:0] clear_was = '0;
longint unsigned quiet_checks = 0;
bit quiet_reported[NumPorts];
crn_mem_req_t mem_was[M];
logic [2:0] mem_ready_was[M];

// a port awaiting a timeout records when it was busy, for its fence once the log places it
bit timeout_pending[NumPorts];
longint unsigned busy_cycles[NumPorts][$];
string busy_what[NumPorts][$];
longint unsigned contain_resp_checked[3];

// tests that contain ports without the model
function automatic bit contain_unmodelled();
  return test_name inside {"errors", "mem_errors", "mod_timeout", "no_bresp", "regs", "contain_stream",
                           "flush_backup", "stats_contain", "mem_wait_unready"};
endfunction

function automatic int rst_bit_of(int p);
  if (p < 10) return p;
  if (p == PortHostNum) return -1;
  return p - 1;
endfunction

function automatic string port_name(int p);
  if (p < 8) return $sformatf("acquisition port %0d", p);
  if (p < 10) return $sformatf("pe%0d", p - 8);
  if (p == PortHostNum) return "host";
  return $sformatf("memory port %0d", p - PortMemNum);
endfunction

// a fenced subordinate still drains open writes and ends open bursts with SLVERR
function automatic string sub_busy(crn_sub_rsp_t rsp, bit clear);
  if (rsp.aw_ready) return "AWREADY";
  if (clear && rsp.w_ready) return "WREADY";
  if (rsp.ar_ready) return "ARREADY";
  if (clear && rsp.b_valid) return "BVALID";
  if (clear && rsp.r_valid) return "RVALID";
  return "";
endfunction

// what a fenced or cleared port must not show
function automatic string port_busy(int p, bit clear);
  if (p < A) begin
    if (acq_credit[p] != '0) return "a credit pulse";
    if (acq_ctl_valid[p]) return "a control link word";
  end else if (p < 10) begin
    if (pe_valid[p-8]) return "a processing flit";
    return sub_busy(pe_rsp[p-8], clear);
  end else if (p == PortHostNum) begin
    return sub_busy(host_rsp, clear);
  end else begin
    int m = p - PortMemNum;
    // in the fence a request shown before stays until taken, and begun or owed W bursts are finished
    if (clear && mem_req[m].aw_valid) return "AWVALID";
    if (clear && mem_req[m].w_valid) return "WVALID";
    if (clear && mem_req[m].ar_valid) return "ARVALID";
    if (mem_req[m].aw_valid && !(mem_was[m].aw_valid && !mem_ready_was[m][0])) return "a new AW request";
    if (mem_req[m].ar_valid && !(mem_was[m].ar_valid && !mem_ready_was[m][2])) return "a new AR request";
    if (mem_req[m].w_valid && !(mem_was[m].w_valid && !mem_ready_was[m][1]) &&
        mem_h[m].aw_q.size() == 0 && mem_h[m].w_hold.size() == 0)
      return "a W beat of a burst neither begun nor owed";
    if (clear && mem_req[m].b_ready && mem_req[m].r_ready) return "RREADY and BREADY";
    if (clear && mem_req[m].b_ready) return "BREADY";
    if (clear && mem_req[m].r_ready) return "RREADY";
    if (!clear && !(mem_req[m].b_ready && mem_req[m].r_ready)) return "RREADY or BREADY low";
  end
  return "";
endfunction

task automatic contain_cleared(int p, longint unsigned start, longint unsigned stop);
  clears_seen[p]++;
  quiet_reported[p] = 0;
  clear_done[p] = stop;
  cleared_at[p] = stop;
  $display("containment: %s cleared in cycles %0d to %0d", port_name(p), start, stop - 1);
  if (crn_contain_clear(p, longint'(start), longint'(stop)) == 0) return;
  if (contain_strict) tb_fail(crn_contain_error());
  else if (!contain_unmodelled())
    tb_fail($sformatf("%s cleared in a test that expects no containment", port_name(p)));
endtask

// fence and clear monitor, fence placed by the model
always @(posedge clk) begin
  if (!rst_n) begin
    clear_was = '0;
  end else if (rst_seen) begin
    logic [NumPorts-1:0] clear_now;
    logic [NumPorts-1:0] fence_now;
    clear_now = dut.port_clear;
    for (int p = 0; p < NumPorts; p++) begin
      longint from;
      int b;
      string busy;
      b = rst_bit_of(p);
      if (clear_now[p] && !clear_was[p]) clear_from[p] = cycle;
      if (!clear_now[p] && clear_was[p]) contain_cleared(p, clear_from[p], cycle);
      from = contain_strict ? crn_contain_fence_from(p) : -1;
      fence_now[p] = from >= 0 && cycle >= from && from > longint'(cleared_at[p]);
      if (b >= 0 && port_rst_n[b] !== !clear_now[p])
        tb_fail($sformatf(
                "port_rst_no[%0d] is %b while the clear of %s is %b", b, port_rst_n[b], port_name(p),
                clear_now[p]));
      if (timeout_pending[p] && !fence_now[p] && !clear_now[p]) begin
        busy = port_busy(p, 0);
        if (busy != "") begin
          busy_cycles[p].push_back(cycle);
          busy_what[p].push_back(busy);
        end
      end
      if (fence_now[p] || clear_now[p]) begin
        busy = port_busy(p, clear_now[p]);
        quiet_checks++;
        if (busy != "" && !quiet_reported[p]) begin
          quiet_reported[p] = 1;
          tb_fail($sformatf(
                  "%s shows %s while %s (reported once per sequence)", port_name(p), busy,
                  clear_now[p] ? "cleared" : "fenced"));
        end
      end
      // no ready in the first cycle after the clear
      if (!clear_now[p] && clear_was[p] && p >= 8 && p <= PortHostNum) begin
        crn_sub_rsp_t rsp;
        rsp = p == PortHostNum ? host_rsp : pe_rsp[p-8];
        if (rsp.aw_ready || rsp.ar_ready || rsp.w_ready)
          tb_fail($sformatf("%s ready in the first cycle after its clear", port_name(p)));
      end
    end
    clear_was = clear_now;
    for (int m = 0; m < M; m++) begin
      mem_was[m] = mem_req[m];
      mem_ready_was[m] = {mem_rsp[m].ar_ready, mem_rsp[m].w_ready, mem_rsp[m].aw_ready};
    end
  end
end

// containment mode
task automatic contain_begin(int length = 64);
  contain_length = length;
  crn_contain_init(length);
  if (length != 64) reg_write(32'(crn_setting_addr(1)), 32'(length));
  contain_strict = 1;
  contain_track = 1;
  for (int r = 0; r < 3; r++) axi_h[r].contain_check = 1;
endtask

function automatic longint unsigned switch_cycle(longint unsigned tb_cycle);
  return tb_cycle - reset_edge_cycle;
endfunction

// head log entry of a break
task automatic contain_expect_log(int port, int cause, int detail, longint tb_cycle, string what);
  expect_errlog(cause, port, what, detail, tb_cycle < 0 ? -1 : longint'(switch_cycle(tb_cycle)));
endtask

// log entry of a timeout, which places its break
task automatic contain_expect_timeout(int port, int cause, int detail, longint unsigned earliest,
                                      longint unsigned latest, string what);
  logic [31:0] count;
  logic [31:0] entry;
  logic [31:0] time_value;
  longint unsigned start = cycle;
  do begin
    reg_read(ra(RegErrlogCount), count);
    if (count == 0) repeat (20) @(posedge clk);
  end while (count == 0 && cycle - start < 40000);
  if (count == 0) begin
    tb_fail($sformatf("%s: nothing logged", what));
    return;
  end
  reg_read(ra(RegErrlogEntry), entry);
  reg_read(ra(RegErrlogTime), time_value);
  tb_check(entry[31:28] == 4'(cause) && entry[27:24] == 4'(port) &&
               (detail < 0 || entry[15:0] == 16'(detail)), $sformatf(
           "%s: logged cause %0d port %0d detail %h, expected cause %0d port %0d detail %0d",
           what,
           entry[31:28],
           entry[27:24],
           entry[15:0],
           cause,
           port,
           detail
           ));
  if (crn_contain_break_logged(
          port, cause, entry[15:0], longint'(time_value) + longint'(reset_edge_cycle), earliest, latest
      ) != 0)
    tb_fail($sformatf("%s: %s", what, crn_contain_error()));
  // more timeouts of the port only before its fence
  repeat (20) @(posedge clk);
  do begin
    logic [31:0] next_entry;
    logic [31:0] next_time;
    reg_read(ra(RegErrlogCount), count);
    if (count == 0) break;
    reg_read(ra(RegErrlogEntry), next_entry);
    if (next_entry[31:28] != 4'(cause) || next_entry[27:24] != 4'(port)) break;
    reg_read(ra(RegErrlogTime), next_time);
    tb_check(next_time <= time_value + 1, $sformatf(
             "%s: a second timeout of %s logged in cycle %0d, its fence rose in cycle %0d", what,
             port_name(port), next_time, time_value + 2));
  end while (1);
  // the fence, now that it is known
  begin
    longint from = crn_contain_fence_from(port);
    timeout_pending[port] = 0;
    for (int i = 0; i < busy_cycles[port].size(); i++) begin
      quiet_checks++;
      if (from >= 0 && busy_cycles[port][i] >= from &&
          (clears_seen[port] == 0 || busy_cycles[port][i] < clear_from[port])) begin
        tb_fail($sformatf(
                "%s shows %s in cycle %0d while fenced", port_name(port), busy_what[port][i],
                busy_cycles[port][i]));
        break;
      end
    end
    busy_cycles[port].delete();
    busy_what[port].delete();
  end
endtask

// end of a sequence, with one OpPortUp per module reset
task automatic contain_wait_sequence(int p, longint unsigned timeout = 30000);
  longint unsigned start = cycle;
  while (clears_seen[p] == 0 && cycle - start < timeout) @(posedge clk);
  tb_check(clears_seen[p] > 0, $sformatf(
           "%s not cleared within %0d cycles of its break", port_name(p), timeout));
  if (p < A) begin
    while (!(acq_h[p].port_resets > 0 && acq_h[p].port_ups == acq_h[p].port_resets) &&
           cycle - start < timeout)
      @(posedge clk);
    tb_check(acq_h[p].port_resets > 0 && acq_h[p].port_ups == acq_h[p].port_resets, $sformatf(
             "acquisition module %0d got %0d OpPortUp notices after %0d resets", p,
             acq_h[p].port_ups, acq_h[p].port_resets));
  end
endtask

// credits advertised again after the clear
task automatic contain_check_credits(int p);
  longint unsigned start = cycle;
  while (!(acq_h[p].bulk_cr == 8 && acq_h[p].barrier_cr == 2 && acq_h[p].event_cr[0] == 4 &&
           acq_h[p].event_cr[1] == 4 && acq_h[p].event_cr[2] == 4) && cycle - start < 200)
    @(posedge clk);
  tb_check(acq_h[p].bulk_cr == 8 && acq_h[p].barrier_cr == 2 && acq_h[p].event_cr[0] == 4,
           $sformatf(
           "acquisition port %0d holds %0d bulk, %0d barrier and %0d host event credits after its clear",
           p,
           acq_h[p].bulk_cr,
           acq_h[p].barrier_cr,
           acq_h[p].event_cr[0]
           ));
  tb_check(clear_done[p] + 10 >= cycle || acq_h[p].bulk_cr == 8, $sformatf(
           "acquisition port %0d credits advertised %0d cycles after its clear",
           p,
           cycle - clear_done[p]
           ));
endtask

// responses against the model
task automatic contain_verify();
  int counts[3][4];
  for (int r = 0; r < 3; r++) begin
    for (int k = 0; k < 4; k++) counts[r][k] = 0;
    foreach (axi_h[r].contain_seen[i]) begin
      automatic int want = crn_contain_expect(
          r,
          axi_h[r].contain_seen[i].write,
          longint'(axi_h[r].contain_seen[i].burst_lo),
          longint'(axi_h[r].contain_seen[i].burst_hi),
          longint'(axi_h[r].contain_seen[i].lo),
          longint'(axi_h[r].contain_seen[i].hi),
          longint'(axi_h[r].contain_seen[i].accepted),
          longint'(axi_h[r].contain_seen[i].at)
      );
      automatic logic [1:0] resp = axi_h[r].contain_seen[i].resp;
      contain_resp_checked[r]++;
      if (want == -2) begin
        counts[r][3]++;
        tb_fail($sformatf(
                "requester %0d %s at %h accepted in cycle %0d while its subordinate was fenced",
                r,
                axi_h[r].contain_seen[i].write ? "write" : "read",
                axi_h[r].contain_seen[i].lo,
                axi_h[r].contain_seen[i].accepted
                ));
      end else if (want < 0) begin
        counts[r][2]++;
        tb_check(resp == RespOkay || resp == RespSlverr, $sformatf(
                 "requester %0d response %0d at %h", r, resp, axi_h[r].contain_seen[i].lo));
      end else begin
        counts[r][want == RespSlverr]++;
        tb_check(resp == 2'(want), $sformatf(
                 "requester %0d %s at %h (burst %h to %h, accepted in cycle %0d, ended in cycle %0d): response %0d, the containment model expects %0d",
                 r,
                 axi_h[r].contain_seen[i].write ? "write" : "read beat",
                 axi_h[r].contain_seen[i].lo,
                 axi_h[r].contain_seen[i].burst_lo,
                 axi_h[r].contain_seen[i].burst_hi,
                 axi_h[r].contain_seen[i].accepted,
                 axi_h[r].contain_seen[i].at,
                 resp,
                 want
                 ));
      end
    end
    axi_h[r].contain_seen.delete();
    if (counts[r][0] + counts[r][1] + counts[r][2] > 0)
      $display(
          "containment: requester %0d responses checked, %0d OKAY and %0d SLVERR expected, %0d either way",
          r, counts[r][0], counts[r][1], counts[r][2]);
  end
  if (crn_contain_final() != 0) tb_fail(crn_contain_error());
endtask

// throughput window
task automatic contain_window(longint unsigned length, output longint unsigned req[3],
                              output longint unsigned str[8]);
  longint unsigned req0[3];
  longint unsigned str0[8];
  for (int r = 0; r < 3; r++) req0[r] = beats_by_owner[r+1];
  for (int s = 0; s < A; s++) str0[s] = longint'(crn_model_query(s, QWritten));
  repeat (length) @(posedge clk);
  for (int r = 0; r < 3; r++) req[r] = beats_by_owner[r+1] - req0[r];
  for (int s = 0; s < A; s++) str[s] = longint'(crn_model_query(s, QWritten)) - str0[s];
endtask

// isolation of the other ports; a rise from freed bandwidth is no change
function automatic void contain_isolation(string label, longint unsigned req_before[3],
                                          longint unsigned req_after[3], int req_skip,
                                          longint unsigned str_before[8],
                                          longint unsigned str_after[8], int str_skip);
  for (int r = 0; r < 3; r++) begin
    real change;
    if (req_skip[r] || req_before[r] == 0) continue;
    change = 100.0 * (real'(req_after[r]) - real'(req_before[r])) / real'(req_before[r]);
    $display(
        "%s: requester %0d moved %0d beats before the containment and %0d after it, change %.2f%% (make test)",
        label, r, req_before[r], req_after[r], change);
    tb_check(change > -2.0, $sformatf(
             "%s: requester %0d lost %.2f%% of its throughput outside the containment", label, r,
             -change));
  end
  for (int s = 0; s < A; s++) begin
    real change;
    if (str_skip[s] || str_before[s] == 0) continue;
    change = 100.0 * (real'(str_after[s]) - real'(str_before[s])) / real'(str_before[s]);
    $display("%s: stream %0d wrote %0d beats before and %0d after, change %.2f%% (make test)",
             label, s, str_before[s], str_after[s], change);
    tb_check(change > -2.0 && change < 2.0, $sformatf(
             "%s: stream %0d throughput changed by %.2f%% outside the containment", label, s,
             change));
  end
endfunction

// completion with error; the error bit is shared, so it stays set while another is expected
task automatic contain_wait_done(int s, bit flush, bit clear_error = 1, longint unsigned timeout = 40000);
  logic [31:0] done;
  longint unsigned start = cycle;
  int bit_index = flush ? 8 + s : s;
  do begin
    reg_read(ra(RegStreamDone), done);
    if (!done[bit_index]) repeat (20) @(posedge clk);
  end while (!done[bit_index] && cycle - start < timeout);
  tb_check(done[bit_index] && done[16+s], $sformatf(
           "stream %0d %s after containment: STREAM_DONE %h, expected the %s and error bits",
           s,
           flush ? "flush" : "stop",
           done,
           flush ? "flush" : "stop"
           ));
  if (!done[bit_index]) return;
  if (crn_model_completion(s, flush, 0, done[16+s], 1) != 0) tb_fail(crn_model_error());
  reg_write(ra(RegStreamDone), 32'(1) << bit_index | (clear_error ? 32'(1) << (16 + s) : 0));
endtask

// stream of a contained acquisition port
task automatic contain_check_acq_stream(int s);
  logic [31:0] status;
  reg_read(stream_reg(RegStrStatus, s), status);
  tb_check(status[2:0] == StStopped && status[3], $sformatf(
           "stream %0d after the containment of its port: STATUS %h, expected Stopped and final",
           s,
           status
           ));
  check_stream_record(s, 0);
endtask

// stream torn down with its memory port; a write response in the two cycles before the fence may
// count or not
task automatic contain_check_torn_stream(int s, int m);
  logic [31:0] status;
  longint unsigned value;
  longint f = crn_contain_fence_from(PortMemNum + m);
  longint late = crn_contain_last_acked(m, s, f);
  longint early = crn_contain_last_acked(m, s, f - 2);
  longint middle = crn_contain_last_acked(m, s, f - 1);
  reg_read(stream_reg(RegStrStatus, s), status);
  tb_check(status[2:0] == StStopped && status[3], $sformatf(
           "stream %0d torn down with memory port %0d: STATUS %h, expected Stopped and final",
           s,
           m,
           status
           ));
  reg_read64(RegStrLastAddrLo, s, value);
  tb_check(value == longint'(late) || value == longint'(middle) || value == longint'(early),
           $sformatf(
           "stream %0d torn down with memory port %0d: LAST_ADDR %h, the port acknowledged %h last before its fence (%h two cycles earlier), last accepted %h",
           s,
           m,
           value,
           late,
           early,
           crn_model_query(s, QLastAddr)
           ));
  settle_check[s] = 0;
endtask

// steady offered load below the leftover bandwidth, so a slowdown shows as lost beats
bit feed_on[3] = '{0, 0, 0};
int feed_period = 96;
longint unsigned feed_page[3] = '{0, 0, 0};

task automatic contain_feed(int r);
  while (feed_on[r]) begin
    longint unsigned addr = region_of(r) + (feed_page[r] % 4096) * 4096 +
        64'h40 * longint'(feed_page[r] % 48);
    axi_h[r].push_cmd(feed_page[r] % 2, int'(feed_page[r] % 8), addr, 15, 6, BurstIncr);
    feed_page[r]++;
    repeat (feed_period) @(posedge clk);
  end
endtask

function automatic void contain_requesters(int mask);
  memory_mood(40, 120, 100, 1, 1);
  for (int r = 0; r < 3; r++) begin
    if (!mask[r]) continue;
    axi_h[r].max_rd = 32;
    axi_h[r].max_wr = 32;
    axi_h[r].aw_valid_pct = 100;
    axi_h[r].ar_valid_pct = 100;
    axi_h[r].b_ready_pct = 100;
    axi_h[r].r_ready_pct = 100;
    axi_h[r].w_valid_pct = 100;
    feed_on[r] = 1;
    fork
      automatic int rr = r;
      contain_feed(rr);
    join_none
  end
endfunction

function automatic void contain_feed_stop();
  for (int r = 0; r < 3; r++) feed_on[r] = 0;
endfunction

// read across 4 KiB
task automatic contain_break_axi(int r, output longint unsigned at);
  longint unsigned start = cycle;
  axi_h[r].push_bad(0, 5, 1);
  while (axi_h[r].bad_cycle == 0 && cycle - start < 20000) @(posedge clk);
  tb_check(axi_h[r].bad_cycle != 0, $sformatf("requester %0d never issued its bad burst", r));
  at = axi_h[r].bad_cycle;
  feed_on[r] = 0;
  crn_contain_break(r == 0 ? PortHostNum : 7 + r, 8, 2 << 8 | 1, longint'(at));
endtask

// control flit of class 6, or a response with no request
task automatic contain_break_acq(int p, bit overflow, output longint unsigned at);
  crn_acq_side_t side = '0;
  logic [511:0] data = '0;
  side.ctl = 1'b1;
  side.cls = overflow ? ClsResp : crn_ctl_class_e'(6);
  side.first = 1'b1;
  side.last = 1'b1;
  data[63:0] = overflow ? make_msg(OpRegReadResp, p, NodeHost, 9, '0) :
      make_msg(OpEvent, p, NodeHost, 0, '0);
  acq_h[p].send_raw(side, data, 0, 1);
  while (acq_h[p].raw_q.size() > 0) @(posedge clk);
  @(posedge clk);
  at = acq_h[p].break_cycle;
  crn_contain_break(p, overflow ? 1 : 2, overflow ? 5 : 2, longint'(at));
endtask

// containment stop after the last beat before the fence
task automatic contain_place_stop(int s, longint unsigned at);
  while (cycle < at + 3) @(posedge clk);
  acq_h[s].bulk_on = 0;
  crn_model_expect_error(s, 1);
  crn_model_barrier(s, 0, BarSrcRegister, 0);
endtask

// response with an unknown ID
task automatic contain_break_mem(int m, bit read, output longint unsigned at);
  longint unsigned start = cycle;
  longint unsigned seen0 = read ? mem_h[m].unknown_r_seen : mem_h[m].unknown_b_seen;
  if (read) mem_h[m].unknown_r_count = 1;
  else begin
    mem_h[m].spurious_b_id = 8'h7e;
    mem_h[m].unknown_id_count = 1;
  end
  while ((read ? mem_h[m].unknown_r_seen : mem_h[m].unknown_b_seen) == seen0 &&
         cycle - start < 20000)
    @(posedge clk);
  at = read ? mem_h[m].unknown_r_at : mem_h[m].unknown_b_at;
  crn_contain_break(PortMemNum + m, 5, read ? mem_h[m].spurious_r_id : 16'h100 | 16'h7e,
                    longint'(at));
endtask

// teardown of a memory port's streams
function automatic void contain_tear_down(int m);
  for (int s = 0; s < A; s++)
  if (rings[s].used && rings[s].port == m) begin
    crn_model_teardown(s);
    crn_model_allow_gaps(s, 1);
  end
endfunction

// requesters done, with what each still holds printed when one is not
task automatic contain_wait_requesters(longint unsigned timeout);
  wait_requesters(timeout);
  for (int r = 0; r < 3; r++)
  if (!axi_h[r].idle()) begin
    $display("requester %0d: %0d reads and %0d writes open, %0d W bursts to send", r,
             axi_h[r].rd_out.size(), axi_h[r].wr_out.size(), axi_h[r].w_q.size());
    foreach (axi_h[r].rd_out[i])
      $display("  read id %0d at %h accepted in cycle %0d, %0d beats of %0d", axi_h[r].rd_out[i].id,
               axi_h[r].rd_out[i].addr, axi_h[r].rd_out[i].accepted, axi_h[r].rd_out[i].beat,
               axi_h[r].rd_out[i].len + 1);
    foreach (axi_h[r].wr_out[i])
      $display("  write id %0d at %h accepted in cycle %0d, data sent %0d", axi_h[r].wr_out[i].id,
               axi_h[r].wr_out[i].addr, axi_h[r].wr_out[i].accepted, axi_h[r].wr_out[i].w_done);
  end
endtask

// stop and check the other streams
task automatic contain_stop_streams(int mask);
  for (int s = 0; s < A; s++) if (mask[s]) stop_bulk(s);
  repeat (400) @(posedge clk);
  for (int s = 0; s < A; s++) if (mask[s]) acq_h[s].send_barrier(0);
  wait_all_done(mask, 0, 40000);
endtask

// one port contained mid-traffic
task automatic test_contain_mid(contain_fault_e fault);
  longint unsigned window = 20000;
  longint unsigned req_before[3];
  longint unsigned req_after[3];
  longint unsigned str_before[8];
  longint unsigned str_after[8];
  longint unsigned at = 0;
  int p;
  int req_skip = 0;
  int str_skip = 0;
  int s_fault = -1;
  int m_fault = -1;
  string label;
  void'($value$plusargs("window=%d", window));
  set_max_cycles(3 * window + 120000);
  reset_dut();
  wait_link_credits();
  contain_begin();
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  contain_requesters(3'b111);
  repeat (3000) @(posedge clk);
  contain_window(window, req_before, str_before);

  case (fault)
    FaultAcqOverflow, FaultAcqMalformed: begin
      bit open_access = fault == FaultAcqMalformed;
      logic [31:0] data;
      logic [1:0] resp;
      longint unsigned ended = 0;
      int trig_before[A];
      p = $urandom_range(A - 1);
      s_fault = p;
      str_skip[p] = 1;
      label = fault == FaultAcqOverflow ? "contain_acq_overflow" : "contain_acq_malformed";
      // register read open at the break
      if (open_access) begin
        acq_h[p].mod_time = 3000;
        fork
          begin
            u_lite.read(module_reg(p, 11), data, resp);
            ended = cycle;
          end
        join_none
        repeat (200) @(posedge clk);
      end
      contain_break_acq(p, fault == FaultAcqOverflow, at);
      // trigger during the fence
      for (int k = 0; k < A; k++) trig_before[k] = acq_h[k].trig_cycle.size();
      u_trig.fire(1);
      contain_place_stop(p, at);
      repeat (20) @(posedge clk);
      for (int k = 0; k < A; k++)
        if (k == p)
          tb_check(acq_h[k].trig_cycle.size() == trig_before[k], $sformatf(
                   "fenced %s received a trigger word", port_name(k)));
        else
          tb_check(acq_h[k].trig_cycle.size() == trig_before[k] + 1 &&
                       acq_h[k].trig_cycle[$] - u_trig.fired_at[$] == 8, $sformatf(
                   "%s: trigger during another port's fence not delivered in 8 cycles", port_name(k)));
      if (open_access) begin
        while (ended == 0 && cycle < at + 2000) @(posedge clk);
        tb_check(ended != 0 && resp == RespSlverr && data == 0, $sformatf(
                 "register read open at the fence of %s: resp %0d data %h, expected SLVERR and 0",
                 port_name(p), resp, data));
        tb_check(ended != 0 && ended <= at + 2 + 8, $sformatf(
                 "register read open at the fence of %s (cycle %0d) answered in cycle %0d",
                 port_name(p), at + 2, ended));
        $display("%s: the register read open at the fence (cycle %0d) ended in cycle %0d",
                 label, at + 2, ended);
        acq_h[p].mod_time = 8;
        // access started in the fence
        if (clears_seen[p] == 0) begin
          longint unsigned asked = cycle;
          u_lite.read(module_reg(p, 12), data, resp);
          tb_check(resp == RespSlverr && data == 0 && (clears_seen[p] > 0 || cycle - asked < 20),
                   $sformatf(
                   "register read started while %s is fenced: resp %0d data %h after %0d cycles",
                   port_name(p), resp, data, cycle - asked));
        end
      end
    end
    FaultHostAxi, FaultPe0Axi: begin
      int r = fault == FaultHostAxi ? 0 : 1;
      p = r == 0 ? PortHostNum : 8;
      req_skip[r] = 1;
      label = r == 0 ? "contain_host_axi" : "contain_pe0_axi";
      contain_break_axi(r, at);
    end
    FaultMemTimeout: begin
      m_fault = $urandom_range(M - 1);
      p = PortMemNum + m_fault;
      label = "contain_mem_timeout";
      for (int s = 0; s < A; s++) if (rings[s].port == m_fault) str_skip[s] = 1;
      reg_write(ra(RegMemTimeout), 32'd2000);
      crn_contain_break(p, 4, -1, -1);
      timeout_pending[p] = 1;
      at = cycle;
      mem_h[m_fault].mute = 1;
      contain_tear_down(m_fault);
    end
    FaultModTimeout: begin
      longint unsigned latency;
      longint unsigned module_time;
      p = $urandom_range(A - 1);
      s_fault = p;
      str_skip[p] = 1;
      label = "contain_mod_timeout";
      reg_write(ra(RegModTimeout), 32'd300);
      // quiet link, so the model knows the last beat
      stop_bulk(p);
      while (acq_h[p].in_pkt) @(posedge clk);
      repeat (40) @(posedge clk);
      crn_model_expect_error(p, 1);
      crn_model_barrier(p, 0, BarSrcRegister, 0);
      crn_contain_break(p, 3, 21, -1);
      timeout_pending[p] = 1;
      acq_h[p].mod_resp_drop = 1;
      at = cycle;
      module_access(p, 0, 21, 0, latency, module_time, RespSlverr);
    end
    default: $fatal(1, "fault %0d has no mid-traffic test", fault);
  endcase
  $display("%s: %s broken in cycle %0d", label, port_name(p), at);

  // log entry
  case (fault)
    FaultAcqOverflow: contain_expect_log(p, 1, 5, longint'(at), "response without a request");
    FaultAcqMalformed: contain_expect_log(p, 2, 2, longint'(at), "control flit of class 6");
    FaultHostAxi, FaultPe0Axi: contain_expect_log(p, 8, 2 << 8 | 1, longint'(at), "read across 4 KiB");
    FaultMemTimeout:
    contain_expect_timeout(p, 4, -1, at, at + 2000 + 200, "memory that stopped answering");
    FaultModTimeout:
    contain_expect_timeout(p, 3, 21, at + 300, at + 300 + 80, "module that never answers");
    default: ;
  endcase
  contain_wait_sequence(p);
  expect_errlog_empty("after the containment");
  repeat (300) @(posedge clk);
  contain_window(window, req_after, str_after);
  contain_isolation(label, req_before, req_after, req_skip, str_before, str_after, str_skip);

  // contained port and stream
  if (s_fault >= 0) begin
    longint unsigned latency;
    longint unsigned module_time;
    contain_check_credits(s_fault);
    contain_wait_done(s_fault, 0);
    contain_check_acq_stream(s_fault);
    acq_h[s_fault].mod_resp_drop = 0;
    module_access(s_fault, 0, 5, 0, latency, module_time);
  end
  if (m_fault >= 0)
    for (int s = 0; s < A; s++)
    if (rings[s].port == m_fault) begin
      contain_wait_done(s, 0);
      contain_check_torn_stream(s, m_fault);
      stop_bulk(s);
    end
  if (p == 8) tb_check(axi_h[1].lost_at_reset == 0, $sformatf(
             "pe0 reset with %0d bursts still open, every open burst must complete before",
             axi_h[1].lost_at_reset));
  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_stop_streams(8'hff & ~str_skip);
  contain_verify();
  $display("%s: %s contained, %0d port cycles checked quiet while fenced or cleared", label,
           port_name(p), quiet_checks);
endtask

// reads held at every memory port, and one write of each requester at every port
task automatic contain_hold_reads(int per_port[3]);
  longint unsigned start = cycle;
  int want = 0;
  for (int m = 0; m < M; m++) begin
    mem_h[m].read_extra = 2500;
    mem_h[m].write_extra = 2500;
  end
  for (int r = 0; r < 3; r++) begin
    axi_h[r].max_rd = 40;
    axi_h[r].r_ready_pct = 100;
    axi_h[r].b_ready_pct = 100;
    axi_h[r].w_valid_pct = 100;
    for (int k = 0; k < 4 * per_port[r]; k++)
    axi_h[r].push_cmd(0, k % 8, region_of(r) + 64'h80_0000 + 64'h1000 * longint'(k), 15, 6,
                      BurstIncr);
    for (int k = 0; k < 4; k++)
    axi_h[r].push_cmd(1, 8 + k, region_of(r) + 64'h88_0000 + 64'h1000 * longint'(k), 7, 6,
                      BurstIncr);
    want += 4 * per_port[r];
  end
  while (cycle - start < 2000) begin
    int held = 0;
    for (int m = 0; m < M; m++) held += mem_h[m].reads_outstanding;
    if (held == want) break;
    @(posedge clk);
  end
  repeat (200) @(posedge clk);
  for (int m = 0; m < M; m++) begin
    int reads[4] = '{0, 0, 0, 0};
    int writes[4] = '{0, 0, 0, 0};
    for (int id = 0; id < 128; id++) begin
      for (int k = 0; k < mem_h[m].r_q[id].size(); k++) reads[mem_h[m].owner_of(mem_h[m].r_q[id][k].addr)]++;
      for (int k = 0; k < mem_h[m].b_q[id].size(); k++) writes[mem_h[m].owner_of(mem_h[m].b_q[id][k].addr)]++;
    end
    $display(
        "containment: memory port %0d holds reads of the host %0d, pe0 %0d, pe1 %0d, writes %0d, %0d, %0d",
        m, reads[1], reads[2], reads[3], writes[1], writes[2], writes[3]);
    for (int r = 0; r < 3; r++)
      tb_check(reads[r+1] == per_port[r] && writes[r+1] == 1, $sformatf(
               "memory port %0d holds %0d reads and %0d writes of requester %0d, expected %0d and 1",
               m,
               reads[r+1],
               writes[r+1],
               r,
               per_port[r]
               ));
  end
endtask

// subordinate contained with reads on all four memory ports
task automatic test_contain_req_reads(int r);
  int per_port[3] = '{4, 4, 4};
  int p = r == 0 ? PortHostNum : 7 + r;
  longint unsigned at;
  set_max_cycles(80000);
  reset_dut();
  wait_link_credits();
  // length 0 acts as 1
  contain_begin(r == 0 ? 64 : 0);
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  memory_mood(40, 120, 100, 1, 1);
  contain_hold_reads(per_port);
  contain_break_axi(r, at);
  $display("contain_req_reads: %s broken in cycle %0d with its reads held at every memory port",
           port_name(p), at);
  contain_expect_log(p, 8, 2 << 8 | 1, longint'(at), "read across 4 KiB");
  contain_wait_sequence(p);
  expect_errlog_empty("after the containment");
  // orphaned reads answered later reach no one
  repeat (3000) @(posedge clk);
  for (int m = 0; m < M; m++) begin
    mem_h[m].read_extra = 0;
    mem_h[m].write_extra = 0;
  end
  if (r > 0) tb_check(axi_h[r].lost_at_reset == 0, $sformatf(
             "%s reset with %0d bursts still open, every open burst must complete before",
             port_name(p),
             axi_h[r].lost_at_reset
             ));
  wait_requesters(20000);
  // working again
  for (int k = 0; k < 8; k++)
    axi_h[r].push_cmd(0, k, region_of(r) + 64'h90_0000 + 64'h1000 * longint'(k), 15, 6, BurstIncr);
  wait_requesters(20000);
  contain_stop_streams(8'hff);
  contain_verify();
  $display("contain_req_reads: %s, %0d reads ended with SLVERR", port_name(p),
           axi_h[r].slverr_bursts);
endtask

// memory port contained with reads of all requesters on every port
task automatic test_contain_mem_reads();
  int per_port[3] = '{4, 4, 4};
  int m = $urandom_range(M - 1);
  int p = PortMemNum + m;
  longint unsigned at;
  set_max_cycles(80000);
  reset_dut();
  wait_link_credits();
  contain_begin();
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  memory_mood(40, 120, 100, 1, 1);
  contain_hold_reads(per_port);
  contain_tear_down(m);
  contain_break_mem(m, 1, at);
  $display("contain_mem_reads: %s broken in cycle %0d with reads of all three requesters held",
           port_name(p), at);
  contain_expect_log(p, 5, mem_h[m].spurious_r_id, longint'(at), "read beat of an unknown ID");
  contain_wait_sequence(p);
  expect_errlog_empty("after the containment");
  for (int s = 0; s < A; s++)
  if (rings[s].port == m) begin
    contain_wait_done(s, 0);
    contain_check_torn_stream(s, m);
    stop_bulk(s);
  end
  repeat (3000) @(posedge clk);
  for (int k = 0; k < M; k++) begin
    mem_h[k].read_extra = 0;
    mem_h[k].write_extra = 0;
  end
  wait_requesters(20000);
  // working again
  for (int r = 0; r < 3; r++)
    for (int k = 0; k < 4; k++)
      axi_h[r].push_cmd(0, k, region_of(r) + 64'ha0_0000 + 64'h4000 * longint'(k) +
                        64'h1000 * longint'(m), 15, 6, BurstIncr);
  wait_requesters(20000);
  contain_stop_streams(8'hff & ~(8'h3 << (2 * m)));
  contain_verify();
  $display("contain_mem_reads: %s, reads ended with SLVERR: host %0d, pe0 %0d, pe1 %0d",
           port_name(p), axi_h[0].slverr_bursts, axi_h[1].slverr_bursts, axi_h[2].slverr_bursts);
endtask

// every port reset alone, with an access in the first cycle after
task automatic test_contain_reset_each();
  int order[$];
  int torn = 0;
  set_max_cycles(400000);
  reset_dut();
  wait_link_credits();
  contain_begin(37);
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  contain_requesters(3'b111);
  for (int p = 0; p < NumPorts; p++) order.push_back(p);
  order.shuffle();
  repeat (2000) @(posedge clk);
  foreach (order[i]) begin
    int p = order[i];
    int r = p == PortHostNum ? 0 : p - 7;
    longint unsigned at;
    longint unsigned first;
    longint unsigned latency;
    longint unsigned module_time;
    int clears0 = clears_seen[p];
    if (p < A) begin
      contain_break_acq(p, 0, at);
      contain_place_stop(p, at);
    end else if (p <= PortHostNum) begin
      // pe1 breaks on a write address
      if (p == 9) begin
        longint unsigned start = cycle;
        axi_h[r].push_bad(1, 5, 1);
        while (axi_h[r].bad_cycle == 0 && cycle - start < 20000) @(posedge clk);
        at = axi_h[r].bad_cycle;
        feed_on[r] = 0;
        crn_contain_break(p, 8, 1, longint'(at));
      end else begin
        contain_break_axi(r, at);
      end
    end else begin
      int m = p - PortMemNum;
      contain_tear_down(m);
      for (int s = 0; s < A; s++) if (rings[s].port == m) torn[s] = 1;
      contain_break_mem(m, m % 2, at);
    end
    // first cycle after the clear
    while (!dut.port_clear[p] && clears_seen[p] == clears0 && cycle - at < 30000) @(posedge clk);
    // the monitor notes the clear at this edge
    @(posedge clk);
    first = clear_from[p] + longint'(contain_length);
    tb_check(cycle < first, $sformatf("%s: clear from cycle %0d began too early for the test", port_name(p), clear_from[p]));
    if (p < A) begin
      acq_h[p].event_left[0] = 1;
      while (cycle + 1 < first) @(posedge clk);
      module_access(p, 0, 7, 0, latency, module_time);
      tb_check(acq_h[p].first_credit_at == first, $sformatf(
               "%s: first bulk credit after the clear in cycle %0d, expected %0d, the first cycle after it",
               port_name(p),
               acq_h[p].first_credit_at,
               first
               ));
      contain_check_credits(p);
    end else begin
      int q = p <= PortHostNum ? r : 0;
      longint unsigned addr = p <= PortHostNum ? region_of(r) + 64'hb0_0000 + 64'h1000 * longint'(i) :
          region_of(0) + 64'hc0_0000 + 64'h4000 * longint'(i) + 64'h1000 * longint'(p - PortMemNum);
      axi_h[q].issue_at = first - 1;
      axi_h[q].push_cmd(0, 7, addr, 15, 6, BurstIncr);
      while (cycle < first + 100 && !(axi_h[q].rd_out.size() > 0 && axi_h[q].rd_out[$].addr == addr &&
                                       axi_h[q].rd_out[$].accepted != 0))
        @(posedge clk);
      if (p <= PortHostNum)
        tb_check(axi_h[q].rd_out.size() > 0 && axi_h[q].rd_out[$].accepted == first + 1, $sformatf(
                 "%s: a read offered in the first cycle after the clear (%0d) not taken at the second edge, in cycle %0d",
                 port_name(p),
                 first,
                 first + 1
                 ));
      axi_h[q].issue_at = 0;
    end
    contain_wait_sequence(p);
    tb_check(clear_done[p] == first, $sformatf(
             "%s: clear ended in cycle %0d, expected %0d", port_name(p), clear_done[p], first));
    if (p < A) contain_expect_log(p, 2, 2, longint'(at), "control flit of class 6");
    else if (p == 9) contain_expect_log(p, 8, 1, longint'(at), "write across 4 KiB");
    else if (p <= PortHostNum) contain_expect_log(p, 8, 2 << 8 | 1, longint'(at), "read across 4 KiB");
    else if ((p - PortMemNum) % 2)
      contain_expect_log(p, 5, mem_h[p-PortMemNum].spurious_r_id, longint'(at), "read beat of an unknown ID");
    else contain_expect_log(p, 5, 16'h17e, longint'(at), "write response of an unknown ID");
    if (p >= A && p <= PortHostNum) begin
      feed_on[r] = 1;
      fork
        automatic int rr = r;
        contain_feed(rr);
      join_none
    end
    repeat (500) @(posedge clk);
  end
  start_event_drain();
  stop_event_drain();
  expect_errlog_empty("after every port was contained");
  for (int s = 0; s < A; s++)
  if (torn[s]) begin
    contain_wait_done(s, 0);
    settle_check[s] = 0;
  end else begin
    contain_wait_done(s, 0);
    contain_check_acq_stream(s);
  end
  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_verify();
  $display("contain_reset_each: fifteen ports contained in the order %p", order);
endtask

// breaks during a sequence
task automatic test_contain_second_break();
  int a = $urandom_range(A - 1);
  int m = (a / 2 + 1 + $urandom_range(M - 2)) % M;
  longint unsigned at_acq;
  longint unsigned at_host;
  longint unsigned at_mem;
  longint unsigned extra;
  set_max_cycles(120000);
  reset_dut();
  wait_link_credits();
  contain_begin(200);
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  contain_requesters(3'b111);
  repeat (3000) @(posedge clk);
  contain_break_acq(a, 0, at_acq);
  contain_place_stop(a, at_acq);
  // same port again while fenced: logged, starts nothing
  begin
    crn_acq_side_t side = '0;
    side.ctl = 1'b1;
    side.cls = crn_ctl_class_e'(7);
    side.first = 1'b1;
    side.last = 1'b1;
    acq_h[a].send_raw(side, '0, 0);
    while (acq_h[a].raw_q.size() > 0) @(posedge clk);
    extra = acq_h[a].last_raw_cycle + 1;
  end
  contain_break_axi(0, at_host);
  contain_tear_down(m);
  contain_break_mem(m, 0, at_mem);
  $display("contain_second_break: %s in cycle %0d, host in cycle %0d, %s in cycle %0d", port_name(
           a), at_acq, at_host, port_name(PortMemNum + m), at_mem);
  contain_expect_log(a, 2, 2, longint'(at_acq), "control flit of class 6");
  contain_expect_log(a, 2, 2, longint'(extra), "control flit of class 7 on the fenced port");
  contain_expect_log(PortHostNum, 8, 2 << 8 | 1, longint'(at_host), "host read across 4 KiB");
  contain_expect_log(PortMemNum + m, 5, 16'h17e, longint'(at_mem), "unknown write response ID");
  contain_wait_sequence(a);
  contain_wait_sequence(PortHostNum);
  contain_wait_sequence(PortMemNum + m);
  expect_errlog_empty("after three breaks and a break on a fenced port");
  tb_check(clears_seen[a] == 1, $sformatf(
           "%s cleared %0d times for a break and a second break while fenced", port_name(a),
           clears_seen[a]));
  contain_check_credits(a);
  for (int s = 0; s < A; s++)
  if (rings[s].port == m) begin
    contain_wait_done(s, 0);
    contain_check_torn_stream(s, m);
    stop_bulk(s);
  end
  contain_wait_done(a, 0);
  if (rings[a].port != m) contain_check_acq_stream(a);
  else settle_check[a] = 0;
  feed_on[0] = 1;
  fork
    contain_feed(0);
  join_none
  repeat (3000) @(posedge clk);
  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_stop_streams(8'hff & ~(8'h3 << (2 * m)) & ~(8'h1 << a));
  contain_verify();
endtask

// break while a barrier waits
task automatic test_contain_barrier_wait();
  int s = $urandom_range(A - 1);
  int m = $urandom_range(M - 1);
  int t;
  longint unsigned at;
  logic [31:0] done;
  set_max_cycles(120000);
  reset_dut();
  wait_link_credits();
  contain_begin();
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int k = 0; k < A; k++) stream_start(k);
  contain_requesters(3'b111);
  repeat (3000) @(posedge clk);

  // flush and stop behind a dropping stall, so the containment stop closes a gap run
  for (int k = 0; k < A; k++) if (rings[k].port == rings[s].port) crn_model_allow_gaps(k, 1);
  mem_h[rings[s].port].add_stall(cycle + 10, 1500);
  repeat (1000) @(posedge clk);
  acq_h[s].send_barrier(1);
  acq_h[s].send_barrier(0);
  while (acq_h[s].ctl_q.size() > 0) @(posedge clk);
  repeat (200) @(posedge clk);
  reg_read(ra(RegStreamDone), done);
  tb_check(!done[8+s], $sformatf("stream %0d flush complete during the memory stall", s));
  contain_break_acq(s, 0, at);
  contain_place_stop(s, at);
  contain_expect_log(s, 2, 2, longint'(at), "control flit of class 6");
  contain_wait_sequence(s);
  contain_wait_done(s, 1, 0);
  contain_wait_done(s, 0);
  contain_check_acq_stream(s);
  $display("contain_barrier_wait: stream %0d, %0d gap records, %0d beats dropped", s,
           crn_model_query(s, QGapCount), crn_model_query(s, QDropCount));

  // flush behind a stall of the failing memory port
  t = -1;
  for (int k = 0; k < A; k++) if (rings[k].port == m && k != s && t < 0) t = k;
  if (t >= 0) begin
    contain_tear_down(m);
    mem_h[m].add_stall(cycle + 10, 400);
    repeat (40) @(posedge clk);
    acq_h[t].send_barrier(1);
    while (acq_h[t].ctl_q.size() > 0) @(posedge clk);
    repeat (30) @(posedge clk);
    contain_break_mem(m, 0, at);
    $display("contain_barrier_wait: %s stalled from cycle %0d, broken in cycle %0d", port_name(
             PortMemNum + m), mem_h[m].stalls[$].start, at);
    contain_expect_log(PortMemNum + m, 5, 16'h17e, longint'(at), "unknown write response ID");
    contain_wait_sequence(PortMemNum + m);
    for (int k = 0; k < A; k++)
    if (rings[k].port == m && k != s) begin
      if (k == t) contain_wait_done(k, 1, 0);
      contain_wait_done(k, 0);
      contain_check_torn_stream(k, m);
      stop_bulk(k);
    end
  end
  contain_feed_stop();
  contain_wait_requesters(40000);
  begin
    int healthy = 8'hff & ~(8'h1 << s);
    for (int k = 0; k < A; k++) if (rings[k].port == m && t >= 0) healthy[k] = 0;
    contain_stop_streams(healthy);
  end
  contain_verify();
endtask

// acquisition break after a memory teardown, or a few cycles before its memory port fails
task automatic test_contain_acq_after_mem(bit together);
  int m = $urandom_range(M - 1);
  int a = 2 * m + $urandom_range(1);
  longint unsigned at;
  longint unsigned at_mem;
  string label = together ? "contain_acq_with_mem" : "contain_acq_after_mem";
  set_max_cycles(60000);
  reset_dut();
  wait_link_credits();
  contain_begin();
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  contain_requesters(3'b111);
  repeat (2000) @(posedge clk);
  if (together) begin
    contain_break_acq(a, 0, at);
    contain_place_stop(a, at);
    contain_tear_down(m);
    contain_break_mem(m, 0, at_mem);
  end else begin
    contain_tear_down(m);
    contain_break_mem(m, 0, at_mem);
    contain_wait_sequence(PortMemNum + m, 5000);
    repeat (500) @(posedge clk);
    contain_break_acq(a, 0, at);
    while (cycle < at + 3) @(posedge clk);
    acq_h[a].bulk_on = 0;
  end
  $display("%s: %s broken in cycle %0d, %s in cycle %0d", label, port_name(PortMemNum + m), at_mem,
           port_name(a), at);
  contain_wait_sequence(a, 5000);
  contain_wait_sequence(PortMemNum + m, 5000);
  if (together) begin
    contain_expect_log(a, 2, 2, longint'(at), "control flit of class 6");
    contain_expect_log(PortMemNum + m, 5, 16'h17e, longint'(at_mem), "unknown write response ID");
  end else begin
    contain_expect_log(PortMemNum + m, 5, 16'h17e, longint'(at_mem), "unknown write response ID");
    contain_expect_log(a, 2, 2, longint'(at), "control flit of class 6");
  end
  for (int s = 0; s < A; s++)
  if (rings[s].port == m) begin
    contain_wait_done(s, 0);
    contain_check_torn_stream(s, m);
  end
  contain_check_credits(a);
  for (int s = 0; s < A; s++) if (rings[s].port == m) stop_bulk(s);
  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_stop_streams(8'hff & ~(8'h3 << (2 * m)));
  contain_verify();
endtask

// ports disabled and enabled again
task automatic test_contain_port_enable();
  int a = $urandom_range(A - 1);
  longint unsigned at;
  longint unsigned enabled_at;
  logic [31:0] enables = 32'h7fff & ~(32'(1) << a) & ~(32'(1) << 9);
  set_max_cycles(80000);
  reset_dut();
  wait_link_credits();
  contain_begin(48);
  reg_write(ra(RegIrqEnable), 32'h1);
  setup_eight(64 * 1024, 0);
  for (int s = 0; s < A; s++) stream_start(s);
  contain_requesters(3'b011);
  repeat (3000) @(posedge clk);
  // quiet link, so the model knows the last beat
  stop_bulk(a);
  while (acq_h[a].in_pkt) @(posedge clk);
  repeat (40) @(posedge clk);
  crn_model_expect_error(a, 1);
  crn_model_barrier(a, 0, BarSrcRegister, 0);
  crn_contain_hold(a);
  crn_contain_hold(9);
  reg_write(32'(crn_setting_addr(2)), enables);
  repeat (1500) @(posedge clk);
  tb_check(dut.port_clear[a] && !port_rst_n[a] && dut.port_clear[9] && !port_rst_n[8+1], $sformatf(
           "%s and pe1 not held in their clear while disabled: clear %b %b, reset %b %b",
           port_name(a), dut.port_clear[a], dut.port_clear[9], port_rst_n[a], port_rst_n[9]));
  contain_wait_done(a, 0);
  // another sequence while both are held
  contain_break_axi(0, at);
  contain_wait_sequence(PortHostNum, 5000);
  contain_expect_log(PortHostNum, 8, 2 << 8 | 1, longint'(at), "host read across 4 KiB");
  expect_errlog_empty("with two ports disabled");
  tb_check(clears_seen[a] == 0 && clears_seen[9] == 0 && !port_rst_n[a] && !port_rst_n[9],
           "a disabled port left its clear while still disabled");
  enabled_at = cycle;
  crn_contain_release(a, longint'(enabled_at));
  crn_contain_release(9, longint'(enabled_at));
  reg_write(32'(crn_setting_addr(2)), 32'h7fff);
  contain_wait_sequence(a, 5000);
  while (clears_seen[9] == 0 && cycle - enabled_at < 5000) @(posedge clk);
  tb_check(clears_seen[9] > 0, "pe1 not brought up after its enable rose");
  contain_check_credits(a);
  contain_check_acq_stream(a);
  expect_errlog_empty("after the ports were enabled again");
  // working again
  begin
    longint unsigned latency;
    longint unsigned module_time;
    module_access(a, 0, 13, 0, latency, module_time);
  end
  for (int k = 0; k < 4; k++)
    axi_h[2].push_cmd(0, k, region_of(2) + 64'hd0_0000 + 64'h1000 * longint'(k), 15, 6, BurstIncr);
  contain_feed_stop();
  contain_wait_requesters(40000);
  contain_stop_streams(8'hff & ~(8'h1 << a));
  contain_verify();
  $display("contain_port_enable: %s and pe1 held from enable write to cycle %0d", port_name(a),
           clear_done[a]);
endtask

// dispatch
task automatic run_contain(string name, output bit found);
  found = 1;
  // a process per test, as in run_test
  case (name)
    "contain_acq_overflow":
    fork
      test_contain_mid(FaultAcqOverflow);
    join
    "contain_acq_malformed":
    fork
      test_contain_mid(FaultAcqMalformed);
    join
    "contain_host_axi":
    fork
      test_contain_mid(FaultHostAxi);
    join
    "contain_pe0_axi":
    fork
      test_contain_mid(FaultPe0Axi);
    join
    "contain_mem_timeout":
    fork
      test_contain_mid(FaultMemTimeout);
    join
    "contain_mod_timeout":
    fork
      test_contain_mid(FaultModTimeout);
    join
    "contain_host_reads":
    fork
      test_contain_req_reads(0);
    join
    "contain_pe0_reads":
    fork
      test_contain_req_reads(1);
    join
    "contain_mem_reads":
    fork
      test_contain_mem_reads();
    join
    "contain_reset_each":
    fork
      test_contain_reset_each();
    join
    "contain_second_break":
    fork
      test_contain_second_break();
    join
    "contain_barrier_wait":
    fork
      test_contain_barrier_wait();
    join
    "contain_acq_after_mem":
    fork
      test_contain_acq_after_mem(0);
    join
    "contain_acq_with_mem":
    fork
      test_contain_acq_after_mem(1);
    join
    "contain_port_enable":
    fork
      test_contain_port_enable();
    join
    default: found = 0;
  endcase
endtask
