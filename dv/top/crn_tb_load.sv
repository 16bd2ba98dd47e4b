module crn_tb_load #(
    parameter int unsigned M = 4,
    parameter int unsigned R = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input crn_pkg::crn_sub_req_t [R-1:0] sub_req_i,
    input crn_pkg::crn_sub_rsp_t [R-1:0] sub_rsp_i,
    input crn_pkg::crn_mem_req_t [M-1:0] mem_req_i,
    input crn_pkg::crn_mem_rsp_t [M-1:0] mem_rsp_i,
    input logic [M-1:0] mem_rst_ni
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  localparam int Ids = 256;
  // W bursts owed after their AW, close to the bridge's W queue of eight
  localparam int WOwedFull = 7;

  // where a requester burst is, from its address handshake at a subordinate to its response there
  localparam int InSwitch = 0;
  localparam int AtMemory = 1;
  localparam int Answered = 2;

  typedef struct {
    int port;
    int where;
  } burst_t;

  bit enabled = 0;

  // per memory port, over the unstalled cycles of the window
  longint unsigned open_cycles[M];
  longint unsigned aw_moved[M];
  longint unsigned w_moved[M];
  longint unsigned w_circuit[M];
  longint unsigned ar_moved[M];
  longint unsigned r_moved[M];
  longint unsigned w_held[M];
  longint unsigned w_gap_circuit[M];
  longint unsigned w_gap_stream[M][8];
  longint unsigned w_gap_requester[M];
  longint unsigned w_first_circuit[M];
  longint unsigned w_first_requester[M];
  longint unsigned w_empty[M];
  longint unsigned r_latency[M];
  longint unsigned r_empty[M];
  longint unsigned idle[M];
  longint unsigned idle_w_circuit[M];
  longint unsigned idle_w_first[M];
  longint unsigned idle_w_owed[M];
  longint unsigned w_owed_full[M];
  longint unsigned idle_memory[M];
  longint unsigned idle_latency[M];
  longint unsigned idle_in_switch[M];
  longint unsigned idle_offered[M];
  longint unsigned idle_nothing[M];
  longint unsigned idle_reset[M];
  longint unsigned switch_sum[M];
  longint unsigned memory_sum[M];

  // per requester, over every cycle of the window
  longint unsigned window_cycles;
  longint unsigned ar_refused[R];
  longint unsigned aw_refused[R];
  longint unsigned rd_at_limit[R];
  longint unsigned wr_at_limit[R];
  longint unsigned outstanding_sum[R];
  longint unsigned tag_sum;
  longint unsigned tag_full;

  // burst tracking
  burst_t bursts[longint unsigned];
  longint unsigned sub_rd_keys[R][Ids][$];
  longint unsigned sub_wr_keys[R][Ids][$];
  longint unsigned mem_rd_keys[M][Ids][$];
  longint unsigned mem_wr_keys[M][Ids][$];
  int in_switch[M];
  int at_memory[M];

  // write data position per memory port
  bit aw_circuit[M][$];
  int w_ahead[M];
  bit w_inside[M];
  bit w_is_circuit[M];
  int w_stream[M];
  int aw_stream[M][$];
  bit was_stalled[M];

  function automatic int port_of(logic [AddrBits-1:0] addr);
    return int'(addr[13:12]);
  endfunction

  function automatic longint unsigned key_of(bit write, logic [AddrBits-1:0] addr);
    logic [AddrBits-1:0] local_addr = {2'b00, addr[AddrBits-1:14], addr[11:0]};
    return {write, 1'b0, 2'(port_of(addr)), 60'(local_addr >> 6)};
  endfunction

  function automatic longint unsigned mem_key(bit write, int m, logic [AddrBits-1:0] addr);
    return {write, 1'b0, 2'(m), 60'(addr >> 6)};
  endfunction

  function automatic void clear();
    for (int m = 0; m < M; m++) begin
      open_cycles[m] = 0;
      aw_moved[m] = 0;
      w_moved[m] = 0;
      w_circuit[m] = 0;
      ar_moved[m] = 0;
      r_moved[m] = 0;
      w_held[m] = 0;
      w_gap_circuit[m] = 0;
      for (int s = 0; s < 8; s++) w_gap_stream[m][s] = 0;
      w_gap_requester[m] = 0;
      w_first_circuit[m] = 0;
      w_first_requester[m] = 0;
      w_empty[m] = 0;
      r_latency[m] = 0;
      r_empty[m] = 0;
      idle[m] = 0;
      idle_w_circuit[m] = 0;
      idle_w_first[m] = 0;
      idle_w_owed[m] = 0;
      w_owed_full[m] = 0;
      idle_memory[m] = 0;
      idle_latency[m] = 0;
      idle_in_switch[m] = 0;
      idle_offered[m] = 0;
      idle_nothing[m] = 0;
      idle_reset[m] = 0;
      switch_sum[m] = 0;
      memory_sum[m] = 0;
    end
    window_cycles = 0;
    for (int r = 0; r < R; r++) begin
      ar_refused[r] = 0;
      aw_refused[r] = 0;
      rd_at_limit[r] = 0;
      wr_at_limit[r] = 0;
      outstanding_sum[r] = 0;
    end
    tag_sum = 0;
    tag_full = 0;
  endfunction

  function automatic void start();
    clear();
    enabled = 1;
  endfunction

  function automatic void stop();
    enabled = 0;
  endfunction

  // a requester holds a burst for port m that it offers and the switch does not take, or that it
  // keeps back at its outstanding limit
  function automatic bit offered_for(int m);
    for (int r = 0; r < R; r++) begin
      if (sub_req_i[r].ar_valid && !sub_rsp_i[r].ar_ready && port_of(sub_req_i[r].ar.addr) == m)
        return 1;
      if (sub_req_i[r].aw_valid && !sub_rsp_i[r].aw_ready && port_of(sub_req_i[r].aw.addr) == m)
        return 1;
      if (axi_h[r].ar_pend.size() > 0 && axi_h[r].rd_outstanding >= axi_h[r].max_rd &&
          port_of(AddrBits'(axi_h[r].ar_pend[0].addr)) == m)
        return 1;
      if (axi_h[r].aw_pend.size() > 0 && axi_h[r].wr_outstanding >= axi_h[r].max_wr &&
          port_of(AddrBits'(axi_h[r].aw_pend[0].addr)) == m)
        return 1;
    end
    return 0;
  endfunction

  function automatic void move(longint unsigned key, int where);
    if (!bursts.exists(key)) return;
    if (bursts[key].where == InSwitch) in_switch[bursts[key].port]--;
    if (bursts[key].where == AtMemory) at_memory[bursts[key].port]--;
    if (where == InSwitch) in_switch[bursts[key].port]++;
    if (where == AtMemory) at_memory[bursts[key].port]++;
    bursts[key].where = where;
  endfunction

  function automatic void accept(bit write, logic [AddrBits-1:0] addr, int r, int id);
    longint unsigned key = key_of(write, addr);
    burst_t b;
    b.port = port_of(addr);
    b.where = Answered;
    bursts[key] = b;
    move(key, InSwitch);
    if (write) sub_wr_keys[r][id].push_back(key);
    else sub_rd_keys[r][id].push_back(key);
  endfunction

  function automatic void answer(longint unsigned key);
    move(key, Answered);
    bursts.delete(key);
  endfunction

  // bursts, handshakes and write data position, in every cycle
  function automatic void follow();
    for (int r = 0; r < R; r++) begin
      if (sub_req_i[r].ar_valid && sub_rsp_i[r].ar_ready)
        accept(0, sub_req_i[r].ar.addr, r, int'(sub_req_i[r].ar.id));
      if (sub_req_i[r].aw_valid && sub_rsp_i[r].aw_ready)
        accept(1, sub_req_i[r].aw.addr, r, int'(sub_req_i[r].aw.id));
      if (sub_rsp_i[r].r_valid && sub_req_i[r].r_ready && sub_rsp_i[r].r.last &&
          sub_rd_keys[r][int'(sub_rsp_i[r].r.id)].size() > 0)
        answer(sub_rd_keys[r][int'(sub_rsp_i[r].r.id)].pop_front());
      if (sub_rsp_i[r].b_valid && sub_req_i[r].b_ready &&
          sub_wr_keys[r][int'(sub_rsp_i[r].b.id)].size() > 0)
        answer(sub_wr_keys[r][int'(sub_rsp_i[r].b.id)].pop_front());
    end
    for (int m = 0; m < M; m++) begin
      if (!mem_rst_ni[m]) begin
        aw_circuit[m].delete();
        aw_stream[m].delete();
        w_ahead[m] = 0;
        w_inside[m] = 0;
        for (int id = 0; id < Ids; id++) begin
          mem_rd_keys[m][id].delete();
          mem_wr_keys[m][id].delete();
        end
        continue;
      end
      if (mem_req_i[m].ar_valid && mem_rsp_i[m].ar_ready && !mem_req_i[m].ar.id[7]) begin
        longint unsigned key = mem_key(0, m, mem_req_i[m].ar.addr);
        move(key, AtMemory);
        mem_rd_keys[m][int'(mem_req_i[m].ar.id)].push_back(key);
      end
      if (mem_req_i[m].aw_valid && mem_rsp_i[m].aw_ready) begin
        if (!mem_req_i[m].aw.id[7]) begin
          longint unsigned key = mem_key(1, m, mem_req_i[m].aw.addr);
          move(key, AtMemory);
          mem_wr_keys[m][int'(mem_req_i[m].aw.id)].push_back(key);
        end
        if (w_ahead[m] > 0) begin
          w_ahead[m]--;
        end else begin
          aw_circuit[m].push_back(mem_req_i[m].aw.id[7]);
          aw_stream[m].push_back(int'(mem_req_i[m].aw.id[2:0]));
        end
      end
      if (mem_rsp_i[m].r_valid && mem_req_i[m].r_ready && mem_rsp_i[m].r.last &&
          mem_rd_keys[m][int'(mem_rsp_i[m].r.id)].size() > 0) begin
        longint unsigned key = mem_rd_keys[m][int'(mem_rsp_i[m].r.id)].pop_front();
        move(key, Answered);
      end
      if (mem_rsp_i[m].b_valid && mem_req_i[m].b_ready &&
          mem_wr_keys[m][int'(mem_rsp_i[m].b.id)].size() > 0) begin
        longint unsigned key = mem_wr_keys[m][int'(mem_rsp_i[m].b.id)].pop_front();
        move(key, Answered);
      end
      if (mem_req_i[m].w_valid && mem_rsp_i[m].w_ready) begin
        if (!w_inside[m]) begin
          if (aw_circuit[m].size() > 0) begin
            w_is_circuit[m] = aw_circuit[m].pop_front();
            w_stream[m] = aw_stream[m].pop_front();
          end else begin
            w_is_circuit[m] = mem_req_i[m].aw_valid && mem_req_i[m].aw.id[7];
            w_stream[m] = int'(mem_req_i[m].aw.id[2:0]);
            w_ahead[m]++;
          end
        end
        w_inside[m] = !mem_req_i[m].w.last;
      end
    end
  endfunction

  // the counts of one cycle, before its handshakes move the bursts
  function automatic void count();
    int tags = 0;
    window_cycles++;
    for (int r = 0; r < R; r++) begin
      if (sub_req_i[r].ar_valid && !sub_rsp_i[r].ar_ready) ar_refused[r]++;
      if (sub_req_i[r].aw_valid && !sub_rsp_i[r].aw_ready) aw_refused[r]++;
      if (axi_h[r].ar_pend.size() > 0 && axi_h[r].rd_outstanding >= axi_h[r].max_rd)
        rd_at_limit[r]++;
      if (axi_h[r].aw_pend.size() > 0 && axi_h[r].wr_outstanding >= axi_h[r].max_wr)
        wr_at_limit[r]++;
      outstanding_sum[r] += longint'(axi_h[r].rd_outstanding + axi_h[r].wr_outstanding);
    end
    for (int m = 0; m < M; m++) tags += at_memory[m];
    tag_sum += longint'(tags);
    if (tags >= 64) tag_full++;
    for (int m = 0; m < M; m++) begin
      bit w_beat = mem_req_i[m].w_valid && mem_rsp_i[m].w_ready;
      bit r_beat = mem_rsp_i[m].r_valid && mem_req_i[m].r_ready;
      bit circuit_gap = !mem_req_i[m].w_valid && w_inside[m] && w_is_circuit[m];
      bit circuit_first = !mem_req_i[m].w_valid && !w_inside[m] && aw_circuit[m].size() > 0 &&
          aw_circuit[m][0];
      int owed = aw_circuit[m].size() + int'(w_inside[m]);
      bit stalled = was_stalled[m];
      was_stalled[m] = mem_h[m].stalled();
      if (stalled) continue;
      open_cycles[m]++;
      if (!mem_rst_ni[m]) begin
        idle[m]++;
        idle_reset[m]++;
        continue;
      end
      switch_sum[m] += longint'(in_switch[m]);
      memory_sum[m] += longint'(at_memory[m]);
      if (owed >= WOwedFull) w_owed_full[m]++;
      if (mem_req_i[m].aw_valid && mem_rsp_i[m].aw_ready) aw_moved[m]++;
      if (mem_req_i[m].ar_valid && mem_rsp_i[m].ar_ready) ar_moved[m]++;
      if (w_beat) begin
        w_moved[m]++;
        if (w_inside[m] ? w_is_circuit[m] :
            aw_circuit[m].size() > 0 ? aw_circuit[m][0] : mem_req_i[m].aw.id[7])
          w_circuit[m]++;
      end else if (mem_req_i[m].w_valid) w_held[m]++;
      else if (circuit_gap) begin
        w_gap_circuit[m]++;
        w_gap_stream[m][w_stream[m]]++;
      end else if (w_inside[m]) w_gap_requester[m]++;
      else if (aw_circuit[m].size() > 0 && aw_circuit[m][0]) w_first_circuit[m]++;
      else if (aw_circuit[m].size() > 0) w_first_requester[m]++;
      else w_empty[m]++;
      if (r_beat) r_moved[m]++;
      else if (mem_h[m].reads_outstanding > 0) r_latency[m]++;
      else r_empty[m]++;
      if (!w_beat && !r_beat) begin
        idle[m]++;
        if (owed >= WOwedFull) idle_w_owed[m]++;
        if (circuit_gap) idle_w_circuit[m]++;
        else if (circuit_first) idle_w_first[m]++;
        else if ((mem_req_i[m].w_valid && !mem_rsp_i[m].w_ready) ||
                 (mem_req_i[m].aw_valid && !mem_rsp_i[m].aw_ready) ||
                 (mem_req_i[m].ar_valid && !mem_rsp_i[m].ar_ready))
          idle_memory[m]++;
        else if (mem_h[m].reads_outstanding > 0) idle_latency[m]++;
        else if (in_switch[m] > 0) idle_in_switch[m]++;
        else if (offered_for(m)) idle_offered[m]++;
        else idle_nothing[m]++;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts.delete();
      for (int m = 0; m < M; m++) begin
        in_switch[m] = 0;
        at_memory[m] = 0;
        aw_circuit[m].delete();
        aw_stream[m].delete();
        w_ahead[m] = 0;
        w_inside[m] = 0;
        w_is_circuit[m] = 0;
        was_stalled[m] = 0;
        for (int id = 0; id < Ids; id++) begin
          mem_rd_keys[m][id].delete();
          mem_wr_keys[m][id].delete();
        end
      end
      for (int r = 0; r < R; r++)
      for (int id = 0; id < Ids; id++) begin
        sub_rd_keys[r][id].delete();
        sub_wr_keys[r][id].delete();
      end
    end else begin
      if (enabled) count();
      else for (int m = 0; m < M; m++) was_stalled[m] = mem_h[m].stalled();
      follow();
    end
  end

  function automatic real share(longint unsigned part, longint unsigned whole);
    return whole == 0 ? 0.0 : real'(part) / real'(whole);
  endfunction

  function automatic string stream_gaps(int m);
    string text = "";
    for (int s = 0; s < 8; s++)
    if (w_gap_stream[m][s] > 0)
      text = {
        text, $sformatf("%s%0d of stream %0d", text == "" ? "" : ", ", w_gap_stream[m][s], s)
      };
    return text == "" ? "none" : text;
  endfunction

  // the figures of the window, per memory port and per requester
  function automatic void report(string test);
    for (int m = 0; m < M; m++) begin
      $display(
          "%s: memory port %0d in %0d unstalled cycles: AW %0d, W %0d (%0d of circuits), AR %0d, R %0d (make test)",
          test, m, open_cycles[m], aw_moved[m], w_moved[m], w_circuit[m], ar_moved[m], r_moved[m]);
      $display(
          "%s: memory port %0d W idle in %0d cycles: %0d held by the memory, %0d with valid low inside circuit bursts (%s), %0d inside requester bursts, %0d before the first beat of a circuit burst and %0d of a requester burst whose AW was taken, %0d with no burst (make test)",
          test, m, open_cycles[m] - w_moved[m], w_held[m], w_gap_circuit[m], stream_gaps(m),
          w_gap_requester[m], w_first_circuit[m], w_first_requester[m], w_empty[m]);
      $display(
          "%s: memory port %0d R idle in %0d cycles: %0d with reads at the memory, %0d with none (make test)",
          test, m, open_cycles[m] - r_moved[m], r_latency[m], r_empty[m]);
      $display(
          "%s: memory port %0d moved no beat in %0d cycles: %0d with W valid low inside a circuit burst, %0d before the first beat of a circuit burst, %0d with a request or beat not taken by the memory, %0d with reads at the memory and nothing else shown, %0d with requester bursts in the switch, %0d with requester bursts offered or held back for it, %0d with none, %0d in the port's reset (make test)",
          test, m, idle[m], idle_w_circuit[m], idle_w_first[m], idle_memory[m], idle_latency[m],
          idle_in_switch[m], idle_offered[m], idle_nothing[m], idle_reset[m]);
      $display(
          "%s: memory port %0d mean requester bursts %.1f in the switch and %.1f at the memory, %0d W bursts or more owed after their AW in %0d cycles, %0d of them with no beat moved (make test)",
          test, m, share(switch_sum[m], open_cycles[m]), share(memory_sum[m], open_cycles[m]),
          WOwedFull, w_owed_full[m], idle_w_owed[m]);
    end
    for (int r = 0; r < R; r++)
    $display(
        "%s: requester %0d in %0d cycles: AR refused %0d, AW refused %0d, reads held at the limit of %0d in %0d, writes held at the limit of %0d in %0d, mean bursts outstanding %.1f (make test)",
        test, r, window_cycles, ar_refused[r], aw_refused[r], axi_h[r].max_rd, rd_at_limit[r],
        axi_h[r].max_wr, wr_at_limit[r], share(outstanding_sum[r], window_cycles));
    $display(
        "%s: mean requester bursts at the memory ports %.1f, 64 or more in %0d cycles (make test)",
        test, share(tag_sum, window_cycles), tag_full);
  endfunction

endmodule
