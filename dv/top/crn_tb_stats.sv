module crn_tb_stats #(
    parameter int unsigned A = 8,
    parameter int unsigned M = 4,
    parameter int unsigned P = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [A-1:0] acq_valid_i,
    input logic [A-1:0][511:0] acq_data_i,
    input crn_pkg::crn_acq_side_t [A-1:0] acq_side_i,
    input crn_pkg::crn_acq_credit_t [A-1:0] acq_credit_i,
    input logic [A-1:0] acq_ctl_valid_i,
    input crn_pkg::crn_acq_ctl_t [A-1:0] acq_ctl_i,
    input logic [P-1:0] pe_valid_i,
    input logic [P-1:0][511:0] pe_data_i,
    input crn_pkg::crn_pe_side_t [P-1:0] pe_side_i,
    input crn_pkg::crn_sub_req_t [P:0] sub_req_i,
    input crn_pkg::crn_sub_rsp_t [P:0] sub_rsp_i,
    input crn_pkg::crn_lite_req_t reg_req_i,
    input crn_pkg::crn_lite_rsp_t reg_rsp_i,
    input crn_pkg::crn_mem_req_t [M-1:0] mem_req_i,
    input crn_pkg::crn_mem_rsp_t [M-1:0] mem_rsp_i,
    input logic [13:0] port_rst_ni
);
  import crn_pkg::*;
  import crn_tb_pkg::*;

  // register layout of the statistics block, one flat index per register
  localparam int NumRegs = 205;
  localparam int AcqBase = 0;
  localparam int MemBase = 96;
  localparam int ReqBase = 140;
  localparam int PeBase = 158;
  localparam int CtlBase = 168;
  localparam int ContainBase = 190;
  localparam int AcqWords = 12;
  localparam int MemWords = 11;
  localparam int ReqWords = 6;
  localparam int PeWords = 5;
  localparam int CtlWords = 2;
  localparam int Sources = 11;
  localparam int SourceHost = 8;
  localparam int SourceOrder = 9;
  localparam int SourceContain = 10;

  localparam int AcqBulkBeats = 0;
  localparam int AcqPackets = 1;
  localparam int AcqCtlResp = 2;
  localparam int AcqPreemptions = 7;
  localparam int AcqNoCredit = 8;
  localparam int AcqSegDrops = 9;
  localparam int AcqGapRecords = 10;
  localparam int AcqGapBeats = 11;
  localparam int MemStall = 8;
  localparam int MemWriteErrors = 9;
  localparam int MemReadErrors = 10;
  localparam int ReqTagWait = 4;
  localparam int ReqErrors = 5;

  localparam int KindCount = 0;
  localparam int KindCycles = 1;
  localparam int KindErrors = 2;

  // how a register is checked: predicted event by event, as a set of cycles between two bounds,
  // or as a count between two bounds at every snapshot
  localparam int CheckExact = 0;
  localparam int CheckCycles = 1;
  localparam int CheckCumulative = 2;

  localparam int MaxSnaps = 96;
  localparam int History = 128;
  // cycles within which a freed host event entry leaves its class FIFO while the store has room
  localparam int EventMargin = 40;
  // cycles from an accepted burst to its tag request
  localparam int TagMargin = 16;
  localparam int PacedInit = 14;

  bit enabled = 0;

  // containment: fence and clear of the acquisition ports, and the cycles of breaks and resets
  bit fence_pending[A];
  longint unsigned fence_start[A];
  bit clearing[A];
  bit hold_lower_off[A];
  longint unsigned break_cycles[15][$];
  longint unsigned clear_cycles[15][$];
  longint unsigned clear_end_cycles[A][$];
  logic [13:0] port_rst_q = '1;
  bit verbose = 0;
  int tag_probe = -1;
  longint unsigned mem_top_pages = 64'h1000_0000;
  longint unsigned next_cycle = 0;

  // counters as the switch must keep them
  longint unsigned run[NumRegs];
  longint unsigned total[NumRegs];
  longint unsigned model_reg[NumRegs];
  longint unsigned prev_reg[NumRegs];
  longint unsigned cap_cycle = 0;
  longint unsigned cap_wr_done = 0;
  int index_of[longint unsigned];
  longint unsigned overlapped_reads = 0;
  longint unsigned last_read[NumRegs];

  // snapshots: capture cycle, groups, period start and the bounds at the capture
  int snaps = 0;
  longint unsigned snap_cycle[MaxSnaps];
  int snap_groups[MaxSnaps];
  bit snap_clear[MaxSnaps];
  int snap_base[MaxSnaps][6];
  longint snap_lo[MaxSnaps][NumRegs];
  longint snap_hi[MaxSnaps][NumRegs];
  longint unsigned snap_total[MaxSnaps][NumRegs];
  longint unsigned snap_value[MaxSnaps][NumRegs];
  bit snap_read[MaxSnaps][NumRegs];
  longint unsigned snap_accepted[MaxSnaps][A];
  int last_clear[6];

  // acquisition links
  int acq_pending[4][A][9];
  int held[A][5];
  int pulses[A][5];
  bit open_packet[A];
  int packet_beats[A];
  longint unsigned paced_used[A];
  longint unsigned paced_returned[A];
  longint unsigned malformed_paced[A];
  longint unsigned paced_history[A][History];
  longint unsigned host_used[A];
  longint unsigned host_returned[A];
  longint unsigned host_history[A][History];
  longint unsigned pe_events_counted[A][P];
  longint unsigned host_event_flits = 0;
  longint unsigned event_reads = 0;
  longint unsigned event_reads_late = 0;
  longint unsigned store_full_cycle = 0;
  bit store_full_seen = 0;
  longint unsigned hold_possible[A];
  longint unsigned hold_certain[A];
  longint unsigned accepted_now[A];

  // control links
  longint unsigned host_words = 0;
  longint unsigned completion_words = 0;
  longint unsigned notice_words = 0;
  longint unsigned pe_events_delivered[A][P];

  // register port
  bit wr_addr_done = 0;
  bit wr_data_done = 0;
  bit wr_rise_seen = 0;
  logic [31:0] wr_addr;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  longint unsigned wr_done_cycle;
  bit rd_active = 0;
  bit rd_rise_seen = 0;
  logic [31:0] rd_addr;
  longint unsigned rd_cycle;
  longint unsigned window_accesses = 0;
  longint unsigned window_responses[A];
  longint unsigned register_barriers = 0;
  bit [31:0] snapshot_addr = 0;
  bit [31:0] event_hi_addr = 0;
  int host_open_port[$];
  longint unsigned host_open_cycle[$];
  longint unsigned host_lo_start[$];
  longint unsigned host_lo_end[$];
  longint unsigned host_hi_start[$];
  longint unsigned host_hi_end[$];
  longint unsigned latency_checks = 0;

  // memory ports
  int aw_id[M][$];
  int aw_len[M][$];
  int aw_beat[M];
  logic [255:0] w_head[M][$];
  int id_owner[M][2][64];
  int busy_owner[4];
  int busy_release[4][4];
  longint unsigned gap_first[A][$];
  longint unsigned gap_beats[A][$];
  longint unsigned gap_written_records[A];
  longint unsigned gap_written_beats[A];
  longint unsigned gap_written_segments[A];
  bit gap_segment[A][longint unsigned];
  longint unsigned gap_segment_list[A][$];
  longint unsigned arm_seq[A];

  // requesters
  longint unsigned bursts_expected[3];
  longint unsigned bursts_seen[4];
  longint unsigned tag_possible[3];
  longint unsigned tag_certain[3];
  longint unsigned probe_accepted[$];

  function automatic int group_of(int index);
    if (index < MemBase) return 0;
    if (index < ReqBase) return 1;
    if (index < PeBase) return 2;
    if (index < CtlBase) return 3;
    if (index < ContainBase) return 4;
    return 5;
  endfunction

  function automatic int instance_of(int index);
    case (group_of(index))
      0: return (index - AcqBase) / AcqWords;
      1: return (index - MemBase) / MemWords;
      2: return (index - ReqBase) / ReqWords;
      3: return (index - PeBase) / PeWords;
      4: return (index - CtlBase) / CtlWords;
      default: return index - ContainBase;
    endcase
  endfunction

  function automatic int word_of(int index);
    case (group_of(index))
      0: return (index - AcqBase) % AcqWords;
      1: return (index - MemBase) % MemWords;
      2: return (index - ReqBase) % ReqWords;
      3: return (index - PeBase) % PeWords;
      4: return (index - CtlBase) % CtlWords;
      default: return 0;
    endcase
  endfunction

  function automatic string name_of(int index);
    string acq_names[12] = '{
        "BULK_BEATS",
        "PACKETS",
        "CTL_RESP",
        "CTL_BARRIER",
        "CTL_EVENT_HOST",
        "CTL_EVENT_PE0",
        "CTL_EVENT_PE1",
        "PREEMPTIONS",
        "NO_CREDIT",
        "SEG_DROPS",
        "GAP_RECORDS",
        "GAP_BEATS"
    };
    string mem_names[11] = '{
        "BURSTS_CIRCUIT",
        "BURSTS_HOST",
        "BURSTS_PE0",
        "BURSTS_PE1",
        "BEATS_CIRCUIT",
        "BEATS_HOST",
        "BEATS_PE0",
        "BEATS_PE1",
        "STALL_CYCLES",
        "WRITE_ERRORS",
        "READ_ERRORS"
    };
    string req_names[6] = '{
        "READ_BURSTS", "READ_BEATS", "WRITE_BURSTS", "WRITE_BEATS", "TAG_WAIT", "ERRORS"
    };
    string pe_names[5] = '{"BEATS", "PACKETS", "EVENTS", "ABORTS", "GAP_EVENTS"};
    int i = instance_of(index);
    int k = word_of(index);
    case (group_of(index))
      0: return $sformatf("acquisition %0d %s", i, acq_names[k]);
      1: return $sformatf("memory %0d %s", i, mem_names[k]);
      2: return $sformatf("requester %0d %s", i, req_names[k]);
      3: return $sformatf("processing %0d %s", i, pe_names[k]);
      4: return $sformatf("control source %0d %s", i, k == 0 ? "MESSAGES" : "HOLD");
      default: return $sformatf("containment port %0d CONTAINED", i);
    endcase
  endfunction

  function automatic int kind_of(int index);
    int k = word_of(index);
    case (group_of(index))
      0: return k == AcqNoCredit ? KindCycles : KindCount;
      1: return k == MemStall ? KindCycles : (k >= MemWriteErrors ? KindErrors : KindCount);
      2: return k == ReqTagWait ? KindCycles : (k == ReqErrors ? KindErrors : KindCount);
      4: return k == 1 ? KindCycles : KindCount;
      5: return KindErrors;
      default: return KindCount;
    endcase
  endfunction

  function automatic int check_of(int index);
    int i = instance_of(index);
    int k = word_of(index);
    case (group_of(index))
      0: return k >= AcqSegDrops ? CheckCumulative : CheckExact;
      2: return k == ReqTagWait ? CheckCycles : CheckExact;
      4: begin
        if (k == 0) return CheckCumulative;
        return i <= SourceHost ? CheckCycles : CheckExact;
      end
      5: return CheckCumulative;
      default: return CheckExact;
    endcase
  endfunction

  function automatic int address_of(int index);
    return crn_stats_addr(group_of(index), instance_of(index), word_of(index));
  endfunction

  function automatic longint unsigned saturate(int index, longint unsigned value);
    case (kind_of(index))
      KindCycles: return value > 64'hffff_ffff ? 64'hffff_ffff : value;
      KindErrors: return value > 64'hffff ? 64'hffff : value;
      default: return value & 64'hffff_ffff;
    endcase
  endfunction

  function automatic void bump(int index, longint unsigned amount);
    run[index] += amount;
    total[index] += amount;
  endfunction

  function automatic void clear_all();
    for (int r = 0; r < NumRegs; r++) begin
      run[r] = 0;
      total[r] = 0;
      model_reg[r] = 0;
      prev_reg[r] = 0;
      last_read[r] = 0;
    end
    snaps = 0;
    for (int g = 0; g < 6; g++) last_clear[g] = -1;
    for (int p = 0; p < 15; p++) begin
      break_cycles[p].delete();
      clear_cycles[p].delete();
    end
    for (int p = 0; p < A; p++) clear_end_cycles[p].delete();
    port_rst_q = '1;
    for (int i = 0; i < A; i++) begin
      for (int k = 0; k < 5; k++) begin
        held[i][k] = 0;
        pulses[i][k] = 0;
      end
      for (int s = 0; s < 4; s++) for (int k = 0; k < 9; k++) acq_pending[s][i][k] = 0;
      for (int h = 0; h < History; h++) begin
        paced_history[i][h] = 0;
        host_history[i][h]  = 0;
      end
      host_used[i] = 0;
      host_returned[i] = 0;
      fence_pending[i] = 0;
      clearing[i] = 0;
      hold_lower_off[i] = 0;
      open_packet[i] = 0;
      packet_beats[i] = 0;
      paced_used[i] = 0;
      paced_returned[i] = 0;
      malformed_paced[i] = 0;
      for (int q = 0; q < P; q++) begin
        pe_events_counted[i][q]   = 0;
        pe_events_delivered[i][q] = 0;
      end
      hold_possible[i] = 0;
      hold_certain[i] = 0;
      window_responses[i] = 0;
      gap_first[i].delete();
      gap_beats[i].delete();
      gap_written_records[i] = 0;
      gap_written_beats[i] = 0;
      gap_written_segments[i] = 0;
      gap_segment[i].delete();
      gap_segment_list[i].delete();
      arm_seq[i] = 0;
      accepted_now[i] = 0;
    end
    host_event_flits = 0;
    event_reads = 0;
    event_reads_late = 0;
    store_full_seen = 0;
    host_words = 0;
    completion_words = 0;
    notice_words = 0;
    wr_addr_done = 0;
    wr_data_done = 0;
    wr_rise_seen = 0;
    rd_active = 0;
    window_accesses = 0;
    register_barriers = 0;
    host_open_port.delete();
    host_open_cycle.delete();
    host_lo_start.delete();
    host_lo_end.delete();
    host_hi_start.delete();
    host_hi_end.delete();
    for (int m = 0; m < M; m++) begin
      aw_id[m].delete();
      aw_len[m].delete();
      aw_beat[m] = 0;
      w_head[m].delete();
      for (int k = 0; k < 2; k++) for (int t = 0; t < 64; t++) id_owner[m][k][t] = 0;
    end
    for (int o = 0; o < 4; o++) begin
      busy_owner[o] = 0;
      for (int s = 0; s < 4; s++) busy_release[s][o] = 0;
    end
    for (int r = 0; r < 3; r++) begin
      bursts_expected[r] = 0;
      tag_possible[r] = 0;
      tag_certain[r] = 0;
    end
    probe_accepted.delete();
    for (int o = 0; o < 4; o++) bursts_seen[o] = 0;
    next_cycle = 0;
  endfunction

  // bounds at the capture for the counters that are not predicted event by event
  function automatic longint bound_now(int index, bit upper);
    int i = instance_of(index);
    int k = word_of(index);
    longint value = 0;
    case (group_of(index))
      0: begin
        if (upper) return 0;
        if (k == AcqSegDrops) return longint'(gap_written_segments[i]);
        if (k == AcqGapRecords) return longint'(gap_written_records[i]);
        if (k == AcqGapBeats) return longint'(gap_written_beats[i]);
      end
      2: if (k == ReqTagWait) return longint'(upper ? tag_possible[i] : tag_certain[i]);
      4: begin
        if (k == 1) begin
          if (i < A) return longint'(upper ? hold_possible[i] : hold_certain[i]);
          return 0;
        end
        if (i < A) begin
          if (upper) begin
            for (int c = AcqCtlResp; c <= AcqCtlResp + 4; c++) value += longint'(total[AcqBase + AcqWords * i + c]);
            return value;
          end
          return longint'(paced_returned[i]) - longint'(malformed_paced[i]) + longint'(window_responses[i]);
        end
        if (i == SourceHost) return longint'(upper ? window_accesses : host_words);
        if (i == SourceOrder)
          return longint'(upper ? total[AcqBase+3] + total[AcqBase+AcqWords+3] + total[AcqBase+2*AcqWords+3] +
              total[AcqBase+3*AcqWords+3] + total[AcqBase+4*AcqWords+3] + total[AcqBase+5*AcqWords+3] +
              total[AcqBase+6*AcqWords+3] + total[AcqBase+7*AcqWords+3] + register_barriers :
              completion_words);
        return longint'(notice_words);
      end
      default: ;
    endcase
    return 0;
  endfunction

  function automatic void capture(longint unsigned s, int groups, bit clear);
    int k = snaps;
    if (k >= MaxSnaps) begin
      tb_fail("statistics monitor: too many snapshots");
      return;
    end
    snaps++;
    cap_cycle = s;
    cap_wr_done = wr_done_cycle;
    for (int r = 0; r < NumRegs; r++) prev_reg[r] = model_reg[r];
    snap_cycle[k] = s;
    snap_groups[k] = groups;
    snap_clear[k] = clear;
    for (int g = 0; g < 6; g++) snap_base[k][g] = last_clear[g];
    for (int i = 0; i < A; i++) snap_accepted[k][i] = accepted_now[i];
    for (int r = 0; r < NumRegs; r++) begin
      snap_read[k][r] = 0;
      snap_total[k][r] = total[r];
      snap_lo[k][r] = 0;
      snap_hi[k][r] = 0;
      if (check_of(r) != CheckExact) begin
        snap_lo[k][r] = bound_now(r, 0);
        snap_hi[k][r] = bound_now(r, 1);
      end
      if (groups[group_of(r)]) begin
        model_reg[r] = saturate(r, run[r]);
        if (clear) run[r] = 0;
      end
    end
    for (int g = 0; g < 6; g++) if (groups[g] && clear) last_clear[g] = k;
  endfunction

  function automatic bit window_address(logic [31:0] addr);
    return addr >= 32'h0001_0000 && addr < 32'h0001_0000 + 32'h1000 * A;
  endfunction

  function automatic bit stats_address(logic [31:0] addr);
    return addr >= 32'h0000_2000 && addr < 32'h0000_3000;
  endfunction

  function automatic bit switch_address(logic [31:0] addr);
    return addr < 32'h0000_2000;
  endfunction

  // register port: snapshot captures, module window accesses, host event reads and answer times
  function automatic void lite(longint unsigned c);
    crn_lite_req_t req = reg_req_i;
    crn_lite_rsp_t rsp = reg_rsp_i;
    if (wr_addr_done && wr_data_done && !wr_rise_seen && rsp.b_valid) begin
      wr_rise_seen = 1;
      if (wr_addr[31:2] == snapshot_addr[31:2]) begin
        int groups = wr_strb[0] ? int'(wr_data[5:0]) : 0;
        bit clear = wr_strb[1] && wr_data[8];
        if (groups != 0) capture(c, groups, clear);
      end
      if (window_address(wr_addr) && rsp.b_resp == RespOkay)
        window_responses[(wr_addr-32'h0001_0000)>>12]++;
    end
    if (rd_active && !rd_rise_seen && rsp.r_valid) begin
      rd_rise_seen = 1;
      if (window_address(rd_addr) && rsp.r_resp == RespOkay)
        window_responses[(rd_addr-32'h0001_0000)>>12]++;
      if (rsp.r_resp == RespOkay) begin
        if (stats_address(rd_addr)) begin
          stats_answer(c, rsp.r_data);
        end else if (switch_address(rd_addr)) begin
          latency_checks++;
          tb_check(c - rd_cycle == 2, $sformatf(
                   "register %h answered %0d cycles after its address, expected 2", rd_addr, c - rd_cycle
                   ));
        end
      end
    end
    if (rd_active && req.r_ready && rsp.r_valid) begin
      rd_active = 0;
      if (rd_addr[31:2] == event_hi_addr[31:2] && rsp.r_data != 0) event_reads++;
    end
    if (wr_addr_done && wr_data_done && req.b_ready && rsp.b_valid) begin
      wr_addr_done = 0;
      wr_data_done = 0;
      wr_rise_seen = 0;
    end
    if (req.aw_valid && rsp.aw_ready) begin
      wr_addr_done = 1;
      wr_addr = req.aw_addr;
    end
    if (req.w_valid && rsp.w_ready) begin
      wr_data_done = 1;
      wr_data = req.w_data;
      wr_strb = req.w_strb;
    end
    if (wr_addr_done && wr_data_done && ((req.aw_valid && rsp.aw_ready) || (req.w_valid && rsp.w_ready))) begin
      wr_done_cycle = c;
      if (window_address(wr_addr) && wr_strb == 4'hf) begin
        window_accesses++;
        host_open_port.push_back(int'((wr_addr - 32'h0001_0000) >> 12));
        host_open_cycle.push_back(c);
      end
      if (wr_addr >= 32'h0000_1000 && wr_addr < 32'h0000_1000 + 32'h100 * A && wr_addr[7:0] == 8'h20 && wr_strb[0])
        register_barriers += longint'(wr_data[1]) + longint'(wr_data[2]);
    end
    if (req.ar_valid && rsp.ar_ready) begin
      rd_active = 1;
      rd_rise_seen = 0;
      rd_addr = req.ar_addr;
      rd_cycle = c;
      if (window_address(req.ar_addr)) begin
        window_accesses++;
        host_open_port.push_back(int'((req.ar_addr - 32'h0001_0000) >> 12));
        host_open_cycle.push_back(c);
      end
    end
  endfunction

  // a statistics read: its answer time, and the capture it shows when it follows a snapshot write
  function automatic void stats_answer(longint unsigned c, logic [31:0] data);
    int index;
    bit follows = snaps > 0 && rd_cycle > cap_wr_done;
    bit pending = wr_addr_done && wr_data_done && !wr_rise_seen &&
        wr_addr[31:2] == snapshot_addr[31:2] && wr_done_cycle < rd_cycle;
    latency_checks++;
    tb_check(!pending, $sformatf(
             "statistics register %h answered in cycle %0d before the snapshot written ahead of it was captured",
             rd_addr, c));
    // a read taken in the same cycle as the snapshot write may be served after it
    if (snaps > 0 && rd_cycle == cap_wr_done && c >= cap_cycle + 4) follows = 1;
    if (follows && rd_cycle <= cap_cycle) begin
      overlapped_reads++;
      tb_check(c >= cap_cycle + 4 && c >= rd_cycle + 3, $sformatf(
               "statistics register %h answered in cycle %0d, its address in %0d, a snapshot captured in %0d",
               rd_addr, c, rd_cycle, cap_cycle));
    end else begin
      tb_check(c - rd_cycle == 3, $sformatf(
               "statistics register %h answered %0d cycles after its address in cycle %0d, expected 3 (last snapshot write: data and address taken by cycle %0d, captured in %0d)",
               rd_addr, c - rd_cycle, rd_cycle, cap_wr_done, cap_cycle));
    end
    if (index_of.size() == 0) for (int r = 0; r < NumRegs; r++) index_of[longint'(address_of(r))] = r;
    if (!index_of.exists(longint'(rd_addr))) return;
    index = index_of[longint'(rd_addr)];
    if (check_of(index) != CheckExact) return;
    if (follows || snaps == 0)
      tb_check(longint'(data) == model_reg[index], $sformatf(
               "%s reads %0d in cycle %0d after the capture of cycle %0d, expected %0d",
               name_of(index), data, c, cap_cycle, model_reg[index]));
    else
      tb_check(longint'(data) == model_reg[index] || longint'(data) == prev_reg[index], $sformatf(
               "%s reads %0d in cycle %0d, read ahead of the capture of cycle %0d, expected %0d or %0d",
               name_of(index), data, c, cap_cycle, prev_reg[index], model_reg[index]));
  endfunction

  // hold cycles of cycle c-1, which need the credit pulses of cycle c
  function automatic void hold_cycles(longint unsigned c);
    if (c == 0) return;
    for (int i = 0; i < A; i++) begin
      crn_acq_credit_t cr = acq_credit_i[i];
      bit pulse_next = cr.barrier || cr.event_host || cr.event_pe0 || cr.event_pe1;
      longint unsigned x = c - 1;
      longint unsigned used_before = x >= 1 ? paced_history[i][(x-1)%History] : 0;
      if (!pulse_next && used_before > paced_returned[i]) hold_possible[i]++;
      // a host event credit owed and no grant: the bucket is empty
      if (!pulse_next && !hold_lower_off[i] && x >= 2 + EventMargin + 1 &&
          (!store_full_seen || store_full_cycle + 2 + EventMargin < x) &&
          host_history[i][(x-2-EventMargin)%History] > host_returned[i])
        hold_certain[i]++;
    end
  endfunction

  function automatic void acq_apply(longint unsigned c);
    int slot = int'(c % 4);
    for (int i = 0; i < A; i++)
    for (int k = 0; k < 9; k++) begin
      if (acq_pending[slot][i][k] != 0) bump(AcqBase + AcqWords * i + k, longint'(acq_pending[slot][i][k]));
      acq_pending[slot][i][k] = 0;
    end
  endfunction

  // acquisition link of cycle c, counted in cycle c+2
  function automatic void acq_link(longint unsigned c);
    int slot = int'((c + 2) % 4);
    for (int i = 0; i < A; i++) begin
      crn_acq_credit_t cr = acq_credit_i[i];
      bit pulse[5];
      int avail[5];
      int used[5];
      bit in_clear = !port_rst_ni[i];
      bit in_fence = fence_pending[i] && c >= fence_start[i];
      bit broken = 0;
      // the clear returns the receiver to its reset state, and the fence ends with it
      if (in_clear) begin
        if (!clearing[i]) clear_cycles[i].push_back(c);
        clearing[i] = 1;
        open_packet[i] = 0;
        packet_beats[i] = 0;
        for (int k = 0; k < 5; k++) begin
          held[i][k]   = 0;
          pulses[i][k] = 0;
        end
      end else if (clearing[i]) begin
        clear_end_cycles[i].push_back(c);
        clearing[i] = 0;
        fence_pending[i] = 0;
        in_fence = 0;
      end
      pulse = '{cr.bulk, cr.barrier, cr.event_host, cr.event_pe0, cr.event_pe1};
      if ((in_fence || in_clear) && cr != '0)
        tb_fail($sformatf("acq %0d: credit returned during its fence or clear in cycle %0d", i, c));
      for (int k = 0; k < 5; k++) begin
        avail[k] = held[i][k] + int'(pulse[k]);
        used[k]  = 0;
        if (pulse[k]) begin
          if (k > 0 && pulses[i][k] >= (k == 1 ? 2 : 4)) paced_returned[i]++;
          if (k == 2 && pulses[i][k] >= 4) host_returned[i]++;
          pulses[i][k]++;
        end
      end
      // flits of the fence and the clear are dropped without changing any state of the port
      if (acq_valid_i[i] && !in_fence && !in_clear) begin
        crn_acq_side_t side = acq_side_i[i];
        logic [5:0] op = acq_data_i[i][63:58];
        if (side.ctl) begin
          int cls = int'(side.cls);
          bit framing_bad = !side.first || !side.last || side.mark;
          bit counted = 0;
          if (cls > 4) begin
            broken = 1;
          end else if (cls == 0) begin
            counted = !framing_bad && (op == OpRegReadResp || op == OpRegWriteResp);
            broken  = !counted;
          end else if (avail[cls] > 0) begin
            used[cls] = 1;
            paced_used[i]++;
            if (cls == 2) host_used[i]++;
            counted = !framing_bad && (cls == 1 ? (op == OpStop || op == OpFlush) : op == OpEvent);
            broken  = !counted;
            if (!counted) malformed_paced[i]++;
            if (counted && cls == 2) host_event_flits++;
            if (counted && cls >= 3) pe_events_counted[i][cls-3]++;
          end else begin
            broken = 1;
          end
          if (counted) begin
            acq_pending[slot][i][AcqCtlResp+cls]++;
            if (open_packet[i]) acq_pending[slot][i][AcqPreemptions]++;
          end
        end else if (avail[0] > 0) begin
          used[0] = 1;
          broken = side.cls != 0 || (side.first && open_packet[i]) || (!side.first && !open_packet[i]) ||
              (!side.first && open_packet[i] && packet_beats[i] >= 64);
          if (!broken) begin
            acq_pending[slot][i][AcqBulkBeats]++;
            if (side.last) acq_pending[slot][i][AcqPackets]++;
            packet_beats[i] = side.first ? 1 : packet_beats[i] + 1;
            open_packet[i]  = !side.last;
          end
        end else begin
          broken = 1;
        end
      end
      // a protocol break in cycle t fences the port from cycle t+2
      if (broken && !fence_pending[i]) begin
        fence_pending[i] = 1;
        fence_start[i] = c + 2;
        break_cycles[i].push_back(c);
        hold_lower_off[i] = 1;
      end
      if (avail[0] == 0) acq_pending[slot][i][AcqNoCredit]++;
      for (int k = 0; k < 5; k++) held[i][k] = avail[k] - used[k];
      paced_history[i][c%History] = paced_used[i];
      host_history[i][c%History] = host_used[i];
    end
    if (host_event_flits >= event_reads_late + 15) begin
      store_full_seen  = 1;
      store_full_cycle = c;
    end
  endfunction

  function automatic int owner_of(logic [AddrBits-1:0] addr);
    return int'(addr[31:30]);
  endfunction

  // memory ports, counted in the cycle of the handshake
  function automatic void memory(longint unsigned c);
    int slot = int'(c % 4);
    for (int o = 0; o < 4; o++) begin
      busy_owner[o] -= busy_release[slot][o];
      busy_release[slot][o] = 0;
    end
    for (int m = 0; m < M; m++) begin
      crn_mem_req_t req = mem_req_i[m];
      crn_mem_rsp_t rsp = mem_rsp_i[m];
      int base = MemBase + MemWords * m;
      if ((req.aw_valid && !rsp.aw_ready) || (req.w_valid && !rsp.w_ready) ||
          (req.ar_valid && !rsp.ar_ready))
        bump(base + MemStall, 1);
      if (req.aw_valid && rsp.aw_ready) begin
        if (req.aw.id[7]) begin
          bump(base + 0, 1);
          bump(base + 4, longint'(req.aw.len) + 1);
        end else begin
          int owner = owner_of(req.aw.addr);
          if (owner == 0 && enabled)
            tb_fail($sformatf("mem %0d write burst at %h outside every requester region", m, req.aw.addr));
          bump(base + owner, 1);
          bump(base + 4 + owner, longint'(req.aw.len) + 1);
          bursts_seen[owner]++;
          id_owner[m][1][req.aw.id[5:0]] = owner;
          busy_owner[owner]++;
        end
        aw_id[m].push_back(int'(req.aw.id));
        aw_len[m].push_back(int'(req.aw.len));
      end
      if (req.ar_valid && rsp.ar_ready) begin
        int owner = owner_of(req.ar.addr);
        if (owner == 0 && enabled)
          tb_fail($sformatf("mem %0d read burst at %h outside every requester region", m, req.ar.addr));
        bump(base + owner, 1);
        bump(base + 4 + owner, longint'(req.ar.len) + 1);
        bursts_seen[owner]++;
        id_owner[m][0][req.ar.id[5:0]] = owner;
        busy_owner[owner]++;
        if (tag_probe >= 0 && owner == tag_probe + 1 && probe_accepted.size() > 0)
          void'(probe_accepted.pop_front());
      end
      if (rsp.b_valid && req.b_ready) begin
        if (rsp.b.resp[1]) bump(base + MemWriteErrors, 1);
        if (!rsp.b.id[7] && !rsp.b.id[6]) busy_release[(c+2)%4][id_owner[m][1][rsp.b.id[5:0]]]++;
      end
      if (rsp.r_valid && req.r_ready) begin
        if (rsp.r.resp[1]) bump(base + MemReadErrors, 1);
        if (rsp.r.last && !rsp.r.id[7] && !rsp.r.id[6])
          busy_release[(c+2)%4][id_owner[m][0][rsp.r.id[5:0]]]++;
      end

      // gap records, pairing write data with the write addresses in order
      if (req.w_valid && rsp.w_ready) w_head[m].push_back(req.w.data[255:0]);
      while (aw_id[m].size() > 0 && w_head[m].size() > 0) begin
        logic [255:0] beat = w_head[m].pop_front();
        int id = aw_id[m][0];
        if (id >= 128 && aw_len[m][0] == 0 && beat[63:32] == GapMagic && beat[7:0] == 8'(id & 7))
          gap_record(id & 7, beat[127:64], beat[191:128]);
        aw_beat[m]++;
        if (aw_beat[m] > aw_len[m][0]) begin
          aw_beat[m] = 0;
          void'(aw_id[m].pop_front());
          void'(aw_len[m].pop_front());
        end
      end
    end
  endfunction

  function automatic void gap_record(int s, longint unsigned first, longint unsigned beats);
    gap_first[s].push_back(first);
    gap_beats[s].push_back(beats);
    gap_written_records[s]++;
    gap_written_beats[s] += beats;
    if (beats == 0) return;
    for (longint unsigned q = (first - arm_seq[s]) / 64; q <= (first + beats - 1 - arm_seq[s]) / 64; q++)
    if (!gap_segment[s].exists(q)) begin
      gap_segment[s][q] = 1;
      gap_segment_list[s].push_back(q);
      gap_written_segments[s]++;
    end
  endfunction

  // memory bursts of a legal burst, as the requester bridge cuts it; none above MEM_TOP
  function automatic longint unsigned memory_bursts(crn_sub_ax_t ax);
    longint unsigned nb = 64'd1 << ax.size;
    longint unsigned addr = longint'(ax.addr);
    longint unsigned aligned = addr / nb * nb;
    longint unsigned total = nb * (longint'(ax.len) + 1);
    // bursts that the bridge answers itself
    if (ax.size > 3'd6 || ax.burst == 2'b11) return 0;
    if (ax.burst == BurstWrap && (!(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15}) || addr % nb != 0)) return 0;
    if (ax.burst == BurstIncr && (aligned + longint'(ax.len) * nb) >> 12 != addr >> 12) return 0;
    if ((addr >> 12) >= mem_top_pages) return 0;
    case (ax.burst)
      BurstFixed: return 1;
      BurstWrap: begin
        if (total <= 64) return 1;
        return addr == addr / total * total ? 1 : 2;
      end
      default: begin
        longint unsigned beats = (aligned + longint'(ax.len) * nb + nb - 1) / 64 - addr / 64 + 1;
        return (beats + 15) / 16;
      end
    endcase
  endfunction

  // requester subordinates, counted in the cycle of the handshake
  function automatic void requesters(longint unsigned c);
    for (int r = 0; r <= P; r++) begin
      crn_sub_req_t req = sub_req_i[r];
      crn_sub_rsp_t rsp = sub_rsp_i[r];
      int base = ReqBase + ReqWords * r;
      // a tag is asked for only while a memory burst of an accepted burst has not been issued
      if (bursts_expected[r] > bursts_seen[r+1]) tag_possible[r]++;
      if (req.ar_valid && rsp.ar_ready) begin
        bump(base + 0, 1);
        bump(base + 1, longint'(req.ar.len) + 1);
        bursts_expected[r] += memory_bursts(req.ar);
        if (r == tag_probe) probe_accepted.push_back(c);
      end
      if (req.aw_valid && rsp.aw_ready) begin
        bump(base + 2, 1);
        bump(base + 3, longint'(req.aw.len) + 1);
        bursts_expected[r] += memory_bursts(req.aw);
      end
      if (rsp.b_valid && req.b_ready && rsp.b.resp[1]) bump(base + ReqErrors, 1);
      if (rsp.r_valid && req.r_ready && rsp.r.resp[1]) bump(base + ReqErrors, 1);
    end
    // every tag is held by bursts in flight at the memory, none of them the probed requester's
    if (tag_probe >= 0 && busy_owner[1] + busy_owner[2] + busy_owner[3] >= 64 &&
        busy_owner[tag_probe+1] == 0 && probe_accepted.size() > 0 &&
        probe_accepted[0] + TagMargin <= c)
      tag_certain[tag_probe]++;
  endfunction

  // processing links, counted in the cycle of the flit
  function automatic void processing(longint unsigned c);
    for (int q = 0; q < P; q++) begin
      if (!pe_valid_i[q]) continue;
      begin
        crn_pe_side_t side = pe_side_i[q];
        crn_ctl_msg_t msg = pe_data_i[q][63:0];
        int base = PeBase + PeWords * q;
        if (!side.ctl) begin
          bump(base + 0, 1);
          if (side.last) bump(base + 1, 1);
          if (side.abort) bump(base + 3, 1);
        end else begin
          if (msg.opcode == OpEvent) begin
            bump(base + 2, 1);
            if (msg.src < A) pe_events_delivered[msg.src][q]++;
          end
          if (msg.opcode == OpGapEvent) bump(base + 4, 1);
          if (msg.src == NodeContain && msg.opcode == OpPortUp) notice_words++;
        end
      end
    end
  endfunction

  // messages on the acquisition control links
  function automatic void control_links(longint unsigned c);
    for (int p = 0; p < A; p++) begin
      crn_ctl_msg_t msg;
      if (!acq_ctl_valid_i[p] || acq_ctl_i[p].trig) continue;
      msg = acq_ctl_i[p].data;
      if (msg.src == NodeHost && (msg.opcode == OpRegRead || msg.opcode == OpRegWrite)) begin
        host_words++;
        if (host_open_port.size() == 0) begin
          if (enabled) tb_fail($sformatf("module request on link %0d with no window access open", p));
        end else begin
          longint unsigned h = host_open_cycle.pop_front();
          int target = host_open_port.pop_front();
          if (target != p && enabled)
            tb_fail($sformatf("module request on link %0d for a window access to module %0d", p, target));
          host_hi_start.push_back(h);
          host_hi_end.push_back(c - 3);
          host_lo_start.push_back(h + 3);
          host_lo_end.push_back(c - 8);
        end
      end
      if (msg.src == NodeOrder && (msg.opcode == OpStopDone || msg.opcode == OpFlushDone))
        completion_words++;
      if (msg.src == NodeContain && msg.opcode == OpPortUp) notice_words++;
    end
  endfunction

  always @(negedge clk_i) begin
    if (enabled && rst_ni) for (int s = 0; s < A; s++) accepted_now[s] = crn_model_query(s, QAccepted);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (enabled) clear_all();
    end else if (enabled) begin
      longint unsigned c;
      c = next_cycle;
      next_cycle++;
      if (snapshot_addr == 0) begin
        snapshot_addr = crn_setting_addr(3);
        event_hi_addr = crn_reg_addr(RegEventHi, 0);
      end
      hold_cycles(c);
      for (int r = A; r < 14; r++)
      if (port_rst_q[r] && !port_rst_ni[r]) clear_cycles[r < 10 ? r : r+1].push_back(c);
      port_rst_q = port_rst_ni;
      event_reads_late = event_reads;
      lite(c);
      acq_apply(c);
      memory(c);
      requesters(c);
      processing(c);
      control_links(c);
      acq_link(c);
    end
  end

  // cycles of a union of intervals before a cycle, the intervals in increasing order
  function automatic longint interval_cycles(ref longint unsigned starts[$], ref longint unsigned ends[$],
                                             input longint unsigned limit);
    longint sum = 0;
    longint unsigned covered = 0;
    for (int n = 0; n < starts.size(); n++) begin
      longint unsigned from = starts[n] > covered ? starts[n] : covered;
      longint unsigned upto = ends[n] + 1 < limit ? ends[n] + 1 : limit;
      if (ends[n] + 1 <= starts[n]) continue;
      if (upto > from) begin
        sum += longint'(upto - from);
        covered = upto;
      end
    end
    return sum;
  endfunction

  // upper bounds that need the whole run, then every read of a bounded counter against its bounds
  function automatic void finalize(output int bounded_checks);
    bounded_checks = 0;
    verbose = $test$plusargs("stats_verbose");
    for (int k = 0; k < snaps; k++) begin
      longint unsigned s = snap_cycle[k];
      for (int i = 0; i < A; i++) begin
        longint unsigned accepted = snap_accepted[k][i];
        longint records = 0;
        longint beats = 0;
        longint segments = 0;
        for (int n = 0; n < gap_first[i].size(); n++) begin
          longint unsigned first = gap_first[i][n];
          if (first < accepted) begin
            records++;
            beats += longint'(accepted - first < gap_beats[i][n] ? accepted - first : gap_beats[i][n]);
          end
        end
        for (int n = 0; n < gap_segment_list[i].size(); n++)
        if (arm_seq[i] + 64 * gap_segment_list[i][n] < accepted) segments++;
        snap_hi[k][AcqBase+AcqWords*i+AcqSegDrops] = segments;
        snap_hi[k][AcqBase+AcqWords*i+AcqGapRecords] = records;
        snap_hi[k][AcqBase+AcqWords*i+AcqGapBeats] = beats;
      end
      snap_lo[k][CtlBase+CtlWords*SourceHost+1] = interval_cycles(host_lo_start, host_lo_end, s);
      snap_hi[k][CtlBase+CtlWords*SourceHost+1] = interval_cycles(host_hi_start, host_hi_end, s);
      snap_hi[k][CtlBase+CtlWords*SourceContain] = longint'(notice_words);
      for (int p = 0; p < 15; p++) begin
        longint lo = 0;
        longint hi = 0;
        // a sequence is counted when it raises its fence, in cycle t+2 for a break in cycle t
        for (int n = 0; n < clear_cycles[p].size(); n++) if (clear_cycles[p][n] < s) lo++;
        for (int n = 0; n < break_cycles[p].size(); n++) if (break_cycles[p][n] + 2 < s) hi++;
        if (p < A) lo = hi;
        // the breaks of the other ports are not followed, only their resets
        if (p >= A) hi = p == 10 ? 0 : longint'(clear_cycles[p].size());
        snap_lo[k][ContainBase+p] = lo;
        snap_hi[k][ContainBase+p] = hi;
      end
    end
    for (int k = 0; k < snaps; k++) begin
      for (int r = 0; r < NumRegs; r++) begin
        int b;
        longint lo;
        longint hi;
        longint base_lo;
        longint base_hi;
        if (!snap_read[k][r] || check_of(r) == CheckExact) continue;
        b = snap_base[k][group_of(r)];
        base_lo = b < 0 ? 0 : snap_lo[b][r];
        base_hi = b < 0 ? 0 : snap_hi[b][r];
        if (check_of(r) == CheckCycles) begin
          lo = snap_lo[k][r] - base_lo;
          hi = snap_hi[k][r] - base_hi;
        end else begin
          lo = snap_lo[k][r] - base_hi;
          hi = snap_hi[k][r] - base_lo;
        end
        bounded_checks++;
        if (verbose)
          $display("snapshot %0d at cycle %0d: %s reads %0d, bounds %0d to %0d", k, snap_cycle[k], name_of(r),
                   snap_value[k][r], lo, hi);
        tb_check(longint'(snap_value[k][r]) >= lo && longint'(snap_value[k][r]) <= hi, $sformatf(
                 "snapshot %0d at cycle %0d: %s reads %0d, expected %0d to %0d",
                 k,
                 snap_cycle[k],
                 name_of(r),
                 snap_value[k][r],
                 lo,
                 hi
                 ));
      end
    end
  endfunction

  // a register read by the test: exact counters against the prediction, the rest kept for finalize
  function automatic void note_read(int index, logic [31:0] value, string label);
    int k = snaps - 1;
    bit selected = k >= 0 && snap_groups[k][group_of(index)];
    bit first_read = selected && !snap_read[k][index];
    if (first_read) begin
      snap_value[k][index] = value;
      snap_read[k][index]  = 1;
    end
    if (check_of(index) == CheckExact) begin
      tb_check(longint'(value) == model_reg[index], $sformatf(
               "%s: %s reads %0d, expected %0d", label, name_of(index), value, model_reg[index]));
    end else if (!first_read) begin
      tb_check(value == 32'(last_read[index]), $sformatf(
               "%s: %s reads %0d, but its group was not captured since it read %0d",
               label,
               name_of(index),
               value,
               last_read[index]
               ));
    end
    last_read[index] = value;
  endfunction

  // sum of the values read at the snapshots that cleared the group of a register
  function automatic longint unsigned period_sum(int index);
    longint unsigned sum = 0;
    for (int k = 0; k < snaps; k++)
    if (snap_clear[k] && snap_groups[k][group_of(index)] && snap_read[k][index]) sum += snap_value[k][index];
    return sum;
  endfunction

  // the periods of every predicted counter add up to its count since reset
  function automatic void check_period_sums();
    int k = snaps - 1;
    if (k < 0 || snap_groups[k] != 6'h3f || !snap_clear[k]) begin
      tb_fail("statistics monitor: the last snapshot must capture and clear every group");
      return;
    end
    for (int r = 0; r < NumRegs; r++) begin
      longint unsigned expected = 0;
      longint unsigned previous = 0;
      if (check_of(r) != CheckExact) continue;
      for (int n = 0; n <= k; n++)
      if (snap_clear[n] && snap_groups[n][group_of(r)]) begin
        expected += saturate(r, snap_total[n][r] - previous);
        previous = snap_total[n][r];
      end
      if ($test$plusargs("stats_verbose")) $display("%s: %0d since reset", name_of(r), snap_total[k][r]);
      tb_check(period_sum(r) == expected, $sformatf(
               "%s: periods add up to %0d, expected %0d from %0d counted since reset",
               name_of(r),
               period_sum(r),
               expected,
               snap_total[k][r]
               ));
    end
  endfunction

endmodule
