module crn_tb_cover #(
    parameter int unsigned A = 8,
    parameter int unsigned M = 4,
    parameter int unsigned P = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [A-1:0] acq_valid_i,
    input logic [A-1:0][511:0] acq_data_i,
    input crn_pkg::crn_acq_side_t [A-1:0] acq_side_i,
    input logic [A-1:0] acq_ctl_valid_i,
    input crn_pkg::crn_acq_ctl_t [A-1:0] acq_ctl_i,
    input crn_pkg::crn_sub_req_t [P:0] sub_req_i,
    input crn_pkg::crn_sub_rsp_t [P:0] sub_rsp_i,
    input crn_pkg::crn_mem_req_t [M-1:0] mem_req_i,
    input crn_pkg::crn_mem_rsp_t [M-1:0] mem_rsp_i,
    input crn_pkg::crn_lite_req_t reg_req_i,
    input crn_pkg::crn_lite_rsp_t reg_rsp_i,
    input logic [13:0] port_rst_ni
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  // control flit position inside a bulk packet
  int position;
  int cls;
  bit before_last;
  bit stop_split;
  bit flush_split;
  bit pe_before_last;


  covergroup cg_ctl_position;
    cp_position: coverpoint position {
      bins between_packets = {-1};
      bins first_beats[] = {[1 : 4]};
      bins middle = {[5 : 59]};
      bins last_beats[] = {[60 : 63]};
    }
    cp_class: coverpoint cls {bins classes[] = {[0 : 4]};}
    cx_position_class: cross cp_position, cp_class;
  endgroup

  covergroup cg_preempt;
    cp_before_last: coverpoint before_last {bins hit = {1};}
    cp_stop_split: coverpoint stop_split {bins hit = {1};}
    cp_flush_split: coverpoint flush_split {bins hit = {1};}
    cp_pe_before_last: coverpoint pe_before_last {bins hit = {1};}
  endgroup

  // requester bursts by type, size and alignment
  int burst;
  int size;
  int aligned;
  int write;

  covergroup cg_axi;
    cp_burst: coverpoint burst {bins kinds[] = {[0 : 2]};}
    cp_size: coverpoint size {bins sizes[] = {[0 : 6]};}
    cp_aligned: coverpoint aligned {bins values[] = {0, 1};}
    cp_write: coverpoint write {bins values[] = {0, 1};}
    cx_burst_size: cross cp_burst, cp_size, cp_write;
  endgroup

  // memory responses out of request order and read data interleaved across IDs
  int b_reordered;
  int r_interleaved;

  covergroup cg_mem;
    cp_b_reordered: coverpoint b_reordered {bins hit = {1};}
    cp_r_interleaved: coverpoint r_interleaved {bins hit = {1};}
  endgroup

  // corner cases of the test plan
  bit reconfig_running;
  bit trigger_wrap;

  covergroup cg_corner;
    cp_reconfig_running: coverpoint reconfig_running {bins hit = {1};}
    cp_trigger_wrap: coverpoint trigger_wrap {bins hit = {1};}
  endgroup

  // containment by port kind, and reads outstanding on every memory port at the break
  int contain_kind;
  int reads_kind;

  covergroup cg_contain;
    cp_kind: coverpoint contain_kind {
      bins acquisition = {0};
      bins processing0 = {1};
      bins processing1 = {2};
      bins host = {3};
      bins memory = {4};
      bins disabled = {5};
    }
  endgroup

  covergroup cg_contain_reads;
    cp_kind: coverpoint reads_kind {bins requester = {0}; bins memory = {1};}
  endgroup

  // gap records by where their run began and ended
  int gap_start;
  int gap_end;
  bit gap_long;

  covergroup cg_gap;
    cp_start: coverpoint gap_start {bins segment = {0}; bins after_barrier = {1};}
    cp_end: coverpoint gap_end {
      bins segment = {0};
      bins barrier = {1};
      bins stop = {2};
      bins cut = {3};
    }
    cp_long: coverpoint gap_long {bins hit = {1};}
  endgroup

  // requester arbitration seen at the memory ports
  int requester;
  int outcome;

  covergroup cg_dwrr;
    cp_requester: coverpoint requester {bins host = {0}; bins pe0 = {1}; bins pe1 = {2};}
    cp_outcome: coverpoint outcome {bins won = {0}; bins waited = {1};}
    cx_requester_outcome: cross cp_requester, cp_outcome;
  endgroup

  // multicast: rings of a segment, ring changes while running, gap records of several rings, a
  // trigger beat on the last line of each ring and the order in which lagging rings are served
  int ring_count;
  int ring_change;
  int wrap_ring;
  int reader_order;

  covergroup cg_ring_count;
    cp_rings: coverpoint ring_count {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
  endgroup

  covergroup cg_ring_change;
    cp_change: coverpoint ring_change {
      bins added = {0};
      bins removed = {1};
      bins lost = {2};
      bins gap_multicast = {3};
    }
  endgroup

  covergroup cg_ring_wrap;
    cp_ring: coverpoint wrap_ring {bins rings[] = {[0 : 3]};}
  endgroup

  covergroup cg_ring_reader;
    cp_order: coverpoint reader_order {bins oldest_first = {0}; bins round_robin = {1};}
  endgroup

  cg_ctl_position ctl_position_cg = new();
  cg_preempt preempt_cg = new();
  cg_axi axi_cg = new();
  cg_mem mem_cg = new();
  cg_corner corner_cg = new();
  cg_contain contain_cg = new();
  cg_contain_reads contain_reads_cg = new();
  cg_gap gap_cg = new();
  cg_ring_count ring_count_cg = new();
  cg_ring_change ring_change_cg = new();
  cg_ring_wrap ring_wrap_cg = new();
  cg_ring_reader ring_reader_cg = new();
  cg_dwrr dwrr_cg = new();

  bit [A-1:0] open_packet;
  int beats[A];
  bit [A-1:0] ctl_inside;
  bit [A-1:0] stop_inside;
  bit [A-1:0] flush_inside;
  logic [7:0] first_aw_id[M][$];
  int r_open[M];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_packet <= '0;
      ctl_inside  <= '0;
      stop_inside <= '0;
      flush_inside <= '0;
      for (int p = 0; p < A; p++) beats[p] = 0;
      for (int m = 0; m < M; m++) begin
        first_aw_id[m].delete();
        r_open[m] = -1;
      end
    end else begin
      for (int p = 0; p < A; p++) begin
        if (!acq_valid_i[p]) continue;
        if (acq_side_i[p].ctl) begin
          position = open_packet[p] ? beats[p] : -1;
          cls = int'(acq_side_i[p].cls);
          ctl_position_cg.sample();
          if (open_packet[p]) begin
            crn_ctl_msg_t msg;
            msg = acq_data_i[p][MsgBits-1:0];
            ctl_inside[p] <= 1'b1;
            if (acq_side_i[p].cls == ClsBarrier && msg.opcode == OpStop) stop_inside[p] <= 1'b1;
            if (acq_side_i[p].cls == ClsBarrier && msg.opcode == OpFlush) flush_inside[p] <= 1'b1;
          end
        end else begin
          before_last = ctl_inside[p] && acq_side_i[p].last;
          stop_split  = stop_inside[p];
          flush_split = flush_inside[p];
          pe_before_last = 0;
          if (before_last || stop_split || flush_split) preempt_cg.sample();
          ctl_inside[p]   <= 1'b0;
          stop_inside[p]  <= 1'b0;
          flush_inside[p] <= 1'b0;
          open_packet[p] <= !acq_side_i[p].last;
          beats[p] = acq_side_i[p].last ? 0 : beats[p] + 1;
        end
      end
      for (int r = 0; r <= P; r++) begin
        if (sub_req_i[r].aw_valid && sub_rsp_i[r].aw_ready) begin
          burst = int'(sub_req_i[r].aw.burst);
          size = int'(sub_req_i[r].aw.size);
          aligned = sub_req_i[r].aw.addr[5:0] == 0;
          write = 1;
          axi_cg.sample();
        end
        if (sub_req_i[r].ar_valid && sub_rsp_i[r].ar_ready) begin
          burst = int'(sub_req_i[r].ar.burst);
          size = int'(sub_req_i[r].ar.size);
          aligned = sub_req_i[r].ar.addr[5:0] == 0;
          write = 0;
          axi_cg.sample();
        end
      end
      for (int m = 0; m < M; m++) begin
        if (mem_req_i[m].aw_valid && mem_rsp_i[m].aw_ready)
          first_aw_id[m].push_back(mem_req_i[m].aw.id);
        if (mem_rsp_i[m].b_valid && mem_req_i[m].b_ready) begin
          b_reordered   = first_aw_id[m].size() > 0 && first_aw_id[m][0] != mem_rsp_i[m].b.id;
          r_interleaved = 0;
          if (b_reordered) mem_cg.sample();
          for (int i = 0; i < first_aw_id[m].size(); i++)
          if (first_aw_id[m][i] == mem_rsp_i[m].b.id) begin
            first_aw_id[m].delete(i);
            break;
          end
        end
        if (mem_rsp_i[m].r_valid && mem_req_i[m].r_ready) begin
          r_interleaved = r_open[m] >= 0 && r_open[m] != int'(mem_rsp_i[m].r.id);
          b_reordered   = 0;
          if (r_interleaved) mem_cg.sample();
          r_open[m] = mem_rsp_i[m].r.last ? -1 : int'(mem_rsp_i[m].r.id);
        end
      end
    end
  end

  // memory bursts of a requester burst, as the requester bridge cuts it
  function automatic int memory_bursts(crn_sub_ax_t ax);
    longint unsigned bytes = 64'd1 << ax.size;
    longint unsigned addr = longint'(ax.addr);
    longint unsigned aligned = addr / bytes * bytes;
    longint unsigned total = bytes * (longint'(ax.len) + 1);
    longint unsigned lines;
    if (ax.size > 3'd6 || ax.burst == 2'b11) return 0;
    if (ax.burst == BurstWrap && (!(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15}) || addr % bytes != 0)) return 0;
    if (ax.burst == BurstIncr && (aligned + longint'(ax.len) * bytes) >> 12 != addr >> 12) return 0;
    if (ax.burst == BurstFixed) return 1;
    if (ax.burst == BurstWrap) return total <= 64 || addr % total == 0 ? 1 : 2;
    lines = (aligned + longint'(ax.len) * bytes + bytes - 1) / 64 - addr / 64 + 1;
    return int'((lines + 15) / 16);
  endfunction

  localparam int History = 8192;

  logic [LiteAddrBits-1:0] commit_addr[A];
  longint unsigned last_beat[A];
  bit [A-1:0] wrap_seen;
  int clears_seen;
  int reads_open[M];
  bit reads_everywhere[History];
  longint unsigned bursts_expected[P+1];
  longint unsigned bursts_issued[P+1];
  int bursts_open[P+1];
  longint gap_seen[2][4];
  longint gap_long_seen;
  longint ring_seen[10];
  bit ring_wrap_seen[A][M];
  int pe_last_seen[P];

  initial for (int s = 0; s < A; s++) commit_addr[s] = LiteAddrBits'(crn_reg_addr(int'(RegStrCommit), s));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_seen <= '0;
      for (int s = 0; s < A; s++) for (int m = 0; m < M; m++) ring_wrap_seen[s][m] <= 1'b0;
      clears_seen = 0;
      for (int s = 0; s < A; s++) last_beat[s] = 0;
      for (int m = 0; m < M; m++) reads_open[m] = 0;
      for (int r = 0; r <= P; r++) begin
        bursts_expected[r] = 0;
        bursts_issued[r] = 0;
        bursts_open[r] = 0;
      end
      // the engines keep their counts across a reset
      for (int e = 0; e < P; e++) if (pe_h[e] != null) pe_last_seen[e] = pe_h[e].preempt_last;
    end else begin
      // a control flit directly before the last beat of a processing packet, as the engine took it
      for (int e = 0; e < P; e++)
        if (pe_h[e].preempt_last > pe_last_seen[e]) begin
          pe_last_seen[e] = pe_h[e].preempt_last;
          before_last = 0;
          stop_split = 0;
          flush_split = 0;
          pe_before_last = 1;
          preempt_cg.sample();
        end

      // commit of a running stream while its link carries bulk
      for (int s = 0; s < A; s++) if (acq_valid_i[s] && !acq_side_i[s].ctl) last_beat[s] = cycle;
      if (reg_req_i.aw_valid && reg_rsp_i.aw_ready)
        for (int s = 0; s < A; s++)
          if (reg_req_i.aw_addr == commit_addr[s] && last_beat[s] != 0 && cycle - last_beat[s] < 32 &&
              crn_model_query(s, QState) inside {StArmed, StTriggered}) begin
            reconfig_running = 1;
            trigger_wrap = 0;
            corner_cg.sample();
          end

      // trigger beat on the ring's last line
      for (int s = 0; s < A; s++)
        if (!wrap_seen[s] && crn_model_trig_wrap(s) != 0) begin
          wrap_seen[s] <= 1'b1;
          reconfig_running = 0;
          trigger_wrap = 1;
          corner_cg.sample();
        end

      // reads outstanding at each memory port, forgotten by its reset
      for (int m = 0; m < M; m++) begin
        if (!port_rst_ni[10+m]) reads_open[m] = 0;
        else begin
          if (mem_req_i[m].ar_valid && mem_rsp_i[m].ar_ready) reads_open[m]++;
          if (mem_rsp_i[m].r_valid && mem_req_i[m].r_ready && mem_rsp_i[m].r.last && reads_open[m] > 0)
            reads_open[m]--;
        end
      end
      reads_everywhere[cycle%History] = 1;
      for (int m = 0; m < M; m++) if (reads_open[m] == 0) reads_everywhere[cycle%History] = 0;

      // each clear the containment model accepted
      if (crn_contain_clears() < clears_seen) clears_seen = crn_contain_clears();
      while (clears_seen < crn_contain_clears()) begin
        int port;
        longint fence;
        port  = crn_contain_clear_port(clears_seen);
        fence = crn_contain_clear_fence(clears_seen);
        if (crn_contain_clear_held(clears_seen) != 0) contain_kind = 5;
        else if (port < A) contain_kind = 0;
        else if (port < A + P) contain_kind = port - A + 1;
        else if (port == A + P) contain_kind = 3;
        else contain_kind = 4;
        contain_cg.sample();
        // the break is two cycles before the fence
        if (contain_kind != 0 && contain_kind != 5 && fence >= 2 && longint'(cycle) - fence + 2 < History &&
            reads_everywhere[(fence-2)%History]) begin
          reads_kind = contain_kind == 4 ? 1 : 0;
          contain_reads_cg.sample();
        end
        clears_seen++;
      end

      // gap records as the model placed them
      for (int b = 0; b < 2; b++)
        for (int e = 0; e < 4; e++) begin
          longint count;
          count = crn_model_gap_path(b, e);
          if (count < gap_seen[b][e]) gap_seen[b][e] = count;
          if (count > gap_seen[b][e]) begin
            gap_seen[b][e] = count;
            gap_start = b;
            gap_end = e;
            gap_long = 0;
            gap_cg.sample();
          end
        end
      if (crn_model_gap_runs_long() != gap_long_seen) begin
        gap_long_seen = crn_model_gap_runs_long();
        gap_long = 1;
        gap_cg.sample();
      end

      // multicast events as the model placed them
      for (int k = 0; k < 10; k++) begin
        longint count;
        count = crn_model_mc_cover(k);
        if (count < ring_seen[k]) ring_seen[k] = count;
        if (count > ring_seen[k]) begin
          ring_seen[k] = count;
          if (k < McAddedRunning) begin
            ring_count = k + 1;
            ring_count_cg.sample();
          end else if (k < McReaderOldest) begin
            ring_change = k - McAddedRunning;
            ring_change_cg.sample();
          end else begin
            reader_order = k - McReaderOldest;
            ring_reader_cg.sample();
          end
        end
      end
      for (int s = 0; s < A; s++)
        for (int m = 0; m < M; m++) begin
          int rings;
          rings = 0;
          for (int r = 0; r < M; r++) rings += int'(crn_model_query(s, QRingsTrig) >> r) & 1;
          if (!ring_wrap_seen[s][m] && rings > 1 && crn_model_ring_query(s, m, RqTrigWrap) != 0) begin
            ring_wrap_seen[s][m] <= 1'b1;
            wrap_ring = m;
            ring_wrap_cg.sample();
          end
        end

      // requester bursts accepted and not yet issued to memory
      for (int r = 0; r <= P; r++) begin
        if (sub_req_i[r].ar_valid && sub_rsp_i[r].ar_ready) begin
          bursts_expected[r] += longint'(memory_bursts(sub_req_i[r].ar));
          bursts_open[r]++;
        end
        if (sub_req_i[r].aw_valid && sub_rsp_i[r].aw_ready) begin
          bursts_expected[r] += longint'(memory_bursts(sub_req_i[r].aw));
          bursts_open[r]++;
        end
      end
      for (int m = 0; m < M; m++) begin
        int owners[2];
        owners[0] = -1;
        owners[1] = -1;
        if (mem_req_i[m].aw_valid && mem_rsp_i[m].aw_ready && !mem_req_i[m].aw.id[7])
          owners[0] = int'(mem_req_i[m].aw.addr[31:30]) - 1;
        if (mem_req_i[m].ar_valid && mem_rsp_i[m].ar_ready && !mem_req_i[m].ar.id[7])
          owners[1] = int'(mem_req_i[m].ar.addr[31:30]) - 1;
        for (int k = 0; k < 2; k++) begin
          int winner;
          bit contested;
          winner = owners[k];
          contested = 0;
          if (winner < 0 || winner > P) continue;
          for (int r = 0; r <= P; r++) begin
            if (r == winner || bursts_expected[r] <= bursts_issued[r]) continue;
            contested = 1;
            requester = r;
            outcome = 1;
            dwrr_cg.sample();
          end
          if (contested) begin
            requester = winner;
            outcome = 0;
            dwrr_cg.sample();
          end
          bursts_issued[winner]++;
        end
      end
      for (int r = 0; r <= P; r++) begin
        if (sub_rsp_i[r].r_valid && sub_req_i[r].r_ready && sub_rsp_i[r].r.last && bursts_open[r] > 0)
          bursts_open[r]--;
        if (sub_rsp_i[r].b_valid && sub_req_i[r].b_ready && bursts_open[r] > 0) bursts_open[r]--;
        // an idle requester has nothing left to issue, whatever the bridge answered itself
        if (bursts_open[r] == 0 || bursts_issued[r] > bursts_expected[r]) bursts_issued[r] = bursts_expected[r];
      end
    end
  end

endmodule
