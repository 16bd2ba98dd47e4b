// Probes of the schedulers, the ledger, the tracker and the requester bridges, printed per window
// to show where a share came from. Only the shares at the memory AR handshakes are checked.
longint unsigned design_share_ar_beats[3];
longint unsigned design_share_r_beats[3];
longint unsigned design_share_pick[3][4];
longint unsigned design_share_charged[3];
longint unsigned design_share_free_beats[3];
longint unsigned design_share_tag_wait[3];
longint unsigned design_share_held_sum[3];
longint unsigned design_share_head_cycles[3];
longint unsigned design_share_credit_sum[3];
longint unsigned design_share_lost[3];
longint unsigned design_share_unpaid[3];
longint unsigned design_share_slot_wait[3];
int design_share_credit_first[3];
int design_share_credit_last[3];
longint unsigned design_share_rounds;
longint unsigned design_share_cycles;
bit design_share_probe_on = 0;

function automatic void design_share_probe_clear();
  for (int r = 0; r < 3; r++) begin
    design_share_ar_beats[r] = 0;
    design_share_r_beats[r] = 0;
    for (int k = 0; k < 4; k++) design_share_pick[r][k] = 0;
    design_share_charged[r] = 0;
    design_share_free_beats[r] = 0;
    design_share_tag_wait[r] = 0;
    design_share_held_sum[r] = 0;
    design_share_head_cycles[r] = 0;
    design_share_credit_sum[r] = 0;
    design_share_lost[r] = 0;
    design_share_unpaid[r] = 0;
    design_share_slot_wait[r] = 0;
  end
  design_share_rounds = 0;
  design_share_cycles = 0;
endfunction

// the netlist keeps none of the probed signals
`ifndef CRN_GATE
// memory handshakes, and the rule each scheduler offered a burst by
for (genvar m = 0; m < M; m++) begin : g_design_share_port
  always @(negedge clk) begin
    if (rst_n && design_share_probe_on) begin
      if (mem_req[m].ar_valid && mem_rsp[m].ar_ready && !mem_req[m].ar.id[7])
        design_share_ar_beats[int'(mem_req[m].ar.addr[31:30])-1] += longint'(mem_req[m].ar.len) + 1;
      if (mem_rsp[m].r_valid && mem_req[m].r_ready && !mem_rsp[m].r.id[7])
        design_share_r_beats[int'(dut.u_tracker.tag_owner_o[mem_rsp[m].r.id[TagBits-1:0]])]++;
      if (dut.u_xbar.gen_port[m].u_sched.decide_valid &&
          !dut.u_xbar.gen_port[m].u_sched.decide_grant.circuit) begin
        automatic int r = int'(dut.u_xbar.gen_port[m].u_sched.req_pick);
        automatic int len = int'(dut.u_xbar.gen_port[m].u_sched.pick_cmd.len) + 1;
        automatic int path = dut.u_xbar.gen_port[m].u_sched.pick_aged[ReqBits] ? 0 :
            dut.u_xbar.gen_port[m].u_sched.pick_credit[ReqBits] ? 1 :
            dut.u_xbar.gen_port[m].u_sched.pick_positive[ReqBits] ? 2 : 3;
        design_share_pick[r][path] += longint'(len);
        if (dut.u_xbar.gen_port[m].u_sched.others != '0) design_share_charged[r] += longint'(len);
        else design_share_free_beats[r] += longint'(len);
      end
      for (int r = 0; r < 3; r++)
        if (dut.u_xbar.gen_port[m].u_sched.head_valid_i[r]) design_share_head_cycles[r]++;
    end
  end
end

for (genvar r = 0; r < 3; r++) begin : g_design_share_req
  always @(negedge clk)
    if (rst_n && design_share_probe_on && dut.gen_req[r].u_req_br.rd_chunk_valid &&
        !dut.gen_req[r].u_req_br.slot_ready)
      design_share_slot_wait[r]++;
end

always @(negedge clk) begin
  if (rst_n && design_share_probe_on) begin
    design_share_cycles++;
    if (dut.u_xbar.u_ledger.round_o) design_share_rounds++;
    for (int r = 0; r < 3; r++) begin
      if (dut.u_tracker.tag_wait_o[r]) design_share_tag_wait[r]++;
      design_share_held_sum[r] += longint'(dut.u_tracker.u_grant.held_o[r]);
      design_share_credit_sum[r] += longint'(signed'(dut.u_xbar.u_ledger.credit_q[r]) + 1000);
      design_share_credit_last[r] = int'(signed'(dut.u_xbar.u_ledger.credit_q[r]));
      if (design_share_cycles == 1) design_share_credit_first[r] = design_share_credit_last[r];
      begin
        automatic longint credit = longint'(signed'(dut.u_xbar.u_ledger.credit_q[r]));
        automatic longint quantum = longint'(signed'(dut.u_xbar.u_ledger.quantum_q[r]));
        automatic longint floor_value = longint'(signed'(dut.u_xbar.u_ledger.floor_q[r]));
        automatic longint base = credit;
        automatic longint paid;
        if (dut.u_xbar.u_ledger.refill) begin
          if (credit > 0) design_share_lost[r] += longint'(credit);
          base = credit > 0 ? quantum : credit + quantum;
        end
        paid = base - longint'(dut.u_xbar.u_ledger.sum_all[r]);
        if (paid < floor_value) design_share_unpaid[r] += longint'(floor_value - paid);
      end
    end
  end
end
`endif

// Cycles from a requester's AR handshake, and from the tag grant, to the memory AR handshake of
// the same burst, the longest per requester, printed only. Bursts are matched by requester, port
// and local address, and by tag.
longint unsigned design_share_ar_at[3][longint unsigned];
longint unsigned design_share_wait_max[3];
longint unsigned design_share_unmatched;
longint unsigned design_share_tag_at[64];
longint unsigned design_share_tag_max[3];

`ifndef CRN_GATE
always @(negedge clk) begin
  if (!rst_n) begin
    for (int r = 0; r < 3; r++) design_share_ar_at[r].delete();
  end else begin
    for (int r = 0; r < 3; r++)
      if (dut.u_tracker.tag_gnt_o[r]) design_share_tag_at[int'(dut.u_tracker.tag_id_o[r])] = cycle;
    for (int r = 0; r < 3; r++) begin
      crn_sub_req_t sub_req = r == 0 ? host_req : pe_req[r-1];
      crn_sub_rsp_t sub_rsp = r == 0 ? host_rsp : pe_rsp[r-1];
      if (sub_req.ar_valid && sub_rsp.ar_ready)
        design_share_ar_at[r][longint'({sub_req.ar.addr[13:12], sub_req.ar.addr[23:14],
                                         sub_req.ar.addr[11:0]})] = cycle;
    end
    for (int m = 0; m < M; m++)
      if (mem_req[m].ar_valid && mem_rsp[m].ar_ready && !mem_req[m].ar.id[7]) begin
        int r = int'(mem_req[m].ar.addr[31:30]) - 1;
        longint unsigned offset = longint'({2'(m), mem_req[m].ar.addr[21:0]});
        if (r >= 0 && r < 3) begin
          longint unsigned tag_cycles = cycle - design_share_tag_at[int'(mem_req[m].ar.id[5:0])];
          if (tag_cycles > design_share_tag_max[r]) design_share_tag_max[r] = tag_cycles;
        end
        if (r >= 0 && r < 3 && design_share_ar_at[r].exists(offset)) begin
          longint unsigned wait_cycles = cycle - design_share_ar_at[r][offset];
          if (wait_cycles > design_share_wait_max[r]) design_share_wait_max[r] = wait_cycles;
          design_share_ar_at[r].delete(offset);
        end else begin
          design_share_unmatched++;
        end
      end
  end
end
`endif

bit design_share_feed_stop = 0;
longint unsigned design_share_page[3];

task automatic design_share_feed();
  while (!design_share_feed_stop) begin
    @(posedge clk);
    for (int r = 0; r < 3; r++)
      while (axi_h[r].ar_pend.size() + axi_h[r].rd_outstanding < 40) begin
        longint unsigned addr = region_of(r) + (design_share_page[r] * 4096) % 64'h100_0000 +
            longint'($urandom_range(3)) * 1024;
        design_share_page[r]++;
        axi_h[r].push_cmd(0, $urandom_range(7), addr, 15, 6, BurstIncr);
      end
  end
endtask

// Host, pe0 and pe1 each keep 40 reads of 16 beats queued, over the pages of the four memory
// ports in turn, under eight 96 Gb/s circuits
task automatic design_share_start();
  for (int s = 0; s < A; s++) begin
    crn_model_allow_gaps(s, 0);
    stream_config(s, s % 4, 64'h0100_0000 * longint'(s / 4 + 1) + 64'h10_0000 * longint'(s),
                  64 * 1024, 0);
  end
  for (int s = 0; s < A; s++) stream_arm(s);
  for (int s = 0; s < A; s++) stream_start(s);
  memory_mood(40, 120, 100, 1, 1);
  for (int r = 0; r < 3; r++) begin
    axi_h[r].region_base = region_of(r);
    axi_h[r].region_size = 64'h100_0000;
    axi_h[r].rand_on = 0;
    axi_h[r].max_rd = 40;
    axi_h[r].r_ready_pct = 100;
    axi_h[r].b_ready_pct = 100;
    design_share_page[r] = 0;
  end
  design_share_feed_stop = 0;
  fork
    design_share_feed();
  join_none
endtask

task automatic design_share_stop();
  design_share_feed_stop = 1;
  for (int s = 0; s < A; s++) stop_bulk(s);
  wait_requesters(40000);
  for (int s = 0; s < A; s++) acq_h[s].send_barrier(0);
endtask

// The shares of each 10,000-cycle window, counted at the memory AR handshakes, are checked
// against weight / sum of weights, where a weight of 0 acts as 1. The beats of every window are
// added to total[] and the largest error of each requester is kept in worst[].
task automatic design_share_windows(string label, int weight[3], int windows, ref real worst[3],
                                   ref longint unsigned total[3]);
  int weight_sum = 0;
  for (int r = 0; r < 3; r++) weight_sum += weight[r] == 0 ? 1 : weight[r];
  for (int w = 0; w < windows; w++) begin
    longint unsigned total_ar = 0;
    longint unsigned total_r = 0;
    longint unsigned held[3];
    for (int r = 0; r < 3; r++) held[r] = axi_h[r].held_back;
    design_share_probe_clear();
    design_share_probe_on = 1;
    repeat (10000) @(posedge clk);
    design_share_probe_on = 0;
    $display("%s window %0d: ledger credits from %0d %0d %0d to %0d %0d %0d", label, w,
             design_share_credit_first[0], design_share_credit_first[1],
             design_share_credit_first[2], design_share_credit_last[0],
             design_share_credit_last[1], design_share_credit_last[2]);
    for (int r = 0; r < 3; r++) begin
      total_ar += design_share_ar_beats[r];
      total_r += design_share_r_beats[r];
      total[r] += design_share_ar_beats[r];
    end
    $display("%s window %0d: %0d AR beats, %0d R beats, %0d round ends", label, w, total_ar,
             total_r, design_share_rounds);
    if (total_ar == 0 || total_r == 0) begin
      tb_fail($sformatf("%s window %0d: no requester beat moved", label, w));
      break;
    end
    for (int r = 0; r < 3; r++) begin
      real ideal = real'(weight[r] == 0 ? 1 : weight[r]) / real'(weight_sum);
      real share = real'(design_share_ar_beats[r]) / real'(total_ar);
      real error_ar = 100.0 * (share - ideal) / ideal;
      real error_r = 100.0 * (real'(design_share_r_beats[r]) / real'(total_r) - ideal) / ideal;
      real cycles = real'(design_share_cycles);
      if (error_ar > worst[r] || -error_ar > worst[r]) worst[r] = error_ar < 0 ? -error_ar : error_ar;
      $display("%s window %0d: requester %0d AR %0d, share %.4f of %.4f (%.2f%%), R %0d (%.2f%%)",
               label, w, r, design_share_ar_beats[r], share, ideal, error_ar,
               design_share_r_beats[r], error_r);
      $display(
          "%s window %0d: requester %0d offered aged %0d credit %0d positive %0d any %0d, charged %0d uncharged %0d",
          label, w, r, design_share_pick[r][0], design_share_pick[r][1], design_share_pick[r][2],
          design_share_pick[r][3], design_share_charged[r], design_share_free_beats[r]);
      $display(
          "%s window %0d: requester %0d tag wait %0d, slot wait %0d, mean tags %.1f, head cycles %0d, mean credit %.1f, refill lost %0d, unpaid %0d",
          label, w, r, design_share_tag_wait[r], design_share_slot_wait[r],
          real'(design_share_held_sum[r]) / cycles, design_share_head_cycles[r],
          real'(design_share_credit_sum[r]) / cycles - 1000.0, design_share_lost[r],
          design_share_unpaid[r]);
      tb_check(error_ar > -5.0 && error_ar < 5.0, $sformatf(
               "%s window %0d: requester %0d moved %0d of %0d AR beats, %.2f%% from its share",
               label, w, r, design_share_ar_beats[r], total_ar, error_ar));
      held[r] = axi_h[r].held_back - held[r];
      tb_check(held[r] > 9000, $sformatf(
               "%s window %0d: requester %0d did not saturate, %0d cycles held back", label, w, r,
               held[r]));
    end
  end
endtask

// the shares at the reset WEIGHTS (4:2:1) and QUANTUM after 1,500 cycles of traffic
task automatic test_share_design();
  int windows = 6;
  int weight[3] = '{4, 2, 1};
  real worst[3] = '{0.0, 0.0, 0.0};
  longint unsigned total[3] = '{0, 0, 0};
  void'($value$plusargs("windows=%d", windows));
  set_max_cycles(longint'(windows) * 10000 + 80000);
  reset_dut();
  wait_link_credits();
  design_share_start();
  repeat (1500) @(posedge clk);
  design_share_windows("share_design", weight, windows, worst, total);
  $display("share_design worst window: host %.2f%%, pe0 %.2f%%, pe1 %.2f%%", worst[0], worst[1],
           worst[2]);
  design_share_stop();
endtask

// The same load at other weights, set during the traffic. Every setting is followed by 10,000
// cycles to settle, longer than a round at 255:1:1 (4,112 beats, about 6,200 cycles), which also
// lets the tags split again by the new weights. +weights=HOST:PE0:PE1 with +quantum=N runs that
// setting alone.
typedef struct {
  int weight[3];
  int quantum;
} share_setting_t;

task automatic test_share_weights();
  int windows = 3;
  int mem_timeout;
  share_setting_t settings[$];
  real worst_all = 0.0;
  string worst_label = "";
  string text;
  if ($value$plusargs("weights=%s", text)) begin
    share_setting_t one = '{'{1, 1, 1}, 16};
    int count = $sscanf(text, "%d:%d:%d", one.weight[0], one.weight[1], one.weight[2]);
    void'($value$plusargs("quantum=%d", one.quantum));
    if (count != 3 || one.weight[0] > 255 || one.weight[1] > 255 || one.weight[2] > 255 ||
        one.weight[0] < 0 || one.weight[1] < 0 || one.weight[2] < 0 || one.quantum < 0 ||
        one.quantum > 255)
      tb_fail($sformatf("share_weights: +weights=%s +quantum=%0d do not fit the registers", text,
                        one.quantum));
    settings.push_back(one);
  end else begin
    settings.push_back('{'{1, 1, 1}, 16});
    settings.push_back('{'{8, 1, 1}, 16});
    settings.push_back('{'{1, 8, 1}, 16});
    settings.push_back('{'{1, 1, 8}, 16});
    settings.push_back('{'{16, 4, 1}, 16});
    settings.push_back('{'{16, 4, 1}, 4});
  end
  void'($value$plusargs("windows=%d", windows));
  set_max_cycles(longint'(settings.size()) * (longint'(windows) + 1) * 10000 + 80000);
  reset_dut();
  wait_link_credits();

  // A read of a low-weight requester can wait in its queue for longer than the reset MEM_TIMEOUT,
  // and its tag then times out and contains the memory port. +mem_timeout sets a longer limit so
  // that the shares can be measured.
  if ($value$plusargs("mem_timeout=%d", mem_timeout)) begin
    reg_write(ra(RegMemTimeout), 32'(mem_timeout));
    reg_expect(ra(RegMemTimeout), 32'(mem_timeout), "MEM_TIMEOUT");
  end
  design_share_start();
  repeat (1500) @(posedge clk);

  foreach (settings[i]) begin
    int weight[3] = settings[i].weight;
    logic [31:0] weights_value = {8'h00, 8'(weight[2]), 8'(weight[1]), 8'(weight[0])};
    real worst[3] = '{0.0, 0.0, 0.0};
    longint unsigned total[3] = '{0, 0, 0};
    longint unsigned total_sum;
    string label = $sformatf("share_weights %0d:%0d:%0d quantum %0d", weight[0], weight[1],
                             weight[2], settings[i].quantum);
    for (int r = 0; r < 3; r++) begin
      design_share_wait_max[r] = 0;
      design_share_tag_max[r] = 0;
    end
    design_share_unmatched = 0;
    reg_write(ra(RegWeights), weights_value);
    reg_write(32'(crn_setting_addr(0)), 32'(settings[i].quantum));
    reg_expect(ra(RegWeights), weights_value, "WEIGHTS");
    reg_expect(32'(crn_setting_addr(0)), 32'(settings[i].quantum), "QUANTUM");
    repeat (10000) @(posedge clk);
    design_share_windows(label, weight, windows, worst, total);

    // over all windows of the setting, printed only
    total_sum = total[0] + total[1] + total[2];
    for (int r = 0; r < 3; r++) if (weight[r] == 0) weight[r] = 1;
    for (int r = 0; r < 3; r++) begin
      real ideal = real'(weight[r]) / real'(weight[0] + weight[1] + weight[2]);
      real share = total_sum == 0 ? 0.0 : real'(total[r]) / real'(total_sum);
      $display("%s, %0d windows together: requester %0d AR %0d, share %.4f of %.4f (%.2f%%)",
               label, windows, r, total[r], share, ideal, 100.0 * (share - ideal) / ideal);
    end
    $display("%s worst window: host %.2f%%, pe0 %.2f%%, pe1 %.2f%%", label, worst[0], worst[1],
             worst[2]);
    $display(
        "%s longest wait from requester AR to memory AR: host %0d, pe0 %0d, pe1 %0d cycles (%0d bursts unmatched)",
        label, design_share_wait_max[0], design_share_wait_max[1], design_share_wait_max[2],
        design_share_unmatched);
    $display(
        "%s longest wait from tag grant to memory AR: host %0d, pe0 %0d, pe1 %0d cycles",
        label, design_share_tag_max[0], design_share_tag_max[1], design_share_tag_max[2]);
    for (int r = 0; r < 3; r++)
      if (worst[r] > worst_all) begin
        worst_all = worst[r];
        worst_label = label;
      end
  end
  $display("share_weights worst window of every setting: %.2f%% (%s)", worst_all, worst_label);
  design_share_stop();
endtask

task automatic run_share_design_test(string name, output bit found);
  found = 1;
  case (name)
`ifdef CRN_GATE
    "share_design", "share_weights":
    $fatal(1, "%s probes the design's internals and does not run on the netlist", name);
`else
    "share_design": test_share_design();
    "share_weights": test_share_weights();
`endif
    default: found = 0;
  endcase
endtask
