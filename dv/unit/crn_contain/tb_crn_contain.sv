module tb_crn_contain;
  import crn_pkg::*;

`ifdef CRN_CONTAIN_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int A = int'(Cfg.acq_ports);
  localparam int P = int'(Cfg.pe_ports);
  localparam int M = int'(Cfg.mem_ports);
  localparam int C = int'(Cfg.port_max_circuits);
  localparam int Tags = int'(Cfg.mem_tags);
  localparam int Depth = int'(Cfg.errlog_depth);
  localparam int Subs = P + 1;
  localparam int Sources = A + 2 * P + 3 * Subs + 2 * M + 2 + M * C;
  localparam int Lanes = 6;
  localparam int PeCredits = 16;
  localparam int LogLatency = 3;
  localparam int AddrAheadLimit = 6;
  localparam int DataAheadLimit = 2;
  localparam longint unsigned CycleLimit = 300_000;

  // error causes and ports of the specification, as plain numbers
  localparam int CauseCredit = 1;
  localparam int CauseMalformed = 2;
  localparam int CauseModTimeout = 3;
  localparam int CauseMemTimeout = 4;
  localparam int CauseUnknownId = 5;
  localparam int CauseRlast = 6;
  localparam int CauseUnexpectedB = 7;
  localparam int CauseAxi = 8;
  localparam int PortPe = 8;
  localparam int PortHostNumber = 10;
  localparam int PortMem = 11;

  // clock, reset, dut
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic [A-1:0] acq_valid;
  crn_acq_side_t [A-1:0] acq_side;
  logic [A-1:0][MsgBits-1:0] acq_data;
  crn_acq_credit_t [A-1:0] acq_credit;
  logic [A-1:0] acq_ctl_valid;
  crn_acq_ctl_t [A-1:0] acq_ctl;
  crn_pe_credit_t [P-1:0] pe_credit;
  logic [P-1:0] pe_valid;
  crn_pe_side_t [P-1:0] pe_side;
  crn_sub_req_t [Subs-1:0] sub_req;
  crn_sub_rsp_t [Subs-1:0] sub_rsp;
  crn_mem_req_t [M-1:0] mem_req;
  crn_mem_rsp_t [M-1:0] mem_rsp;
  logic [1:0] err_valid;
  crn_err_t [1:0] err;
  crn_circ_ctx_t [M-1:0][C-1:0] ctx;
  crn_ack_state_t [M-1:0][C-1:0] ack;
  logic errlog_valid;
  logic [63:0] errlog;
  logic errlog_pop;
  logic err_irq;
  logic [14:0] port_clear;
  logic [13:0] port_rst_n;
  crn_sw_cfg_t sw_cfg;
  logic [14:0] fence;
  logic [14:0] port_quiet = '0;
  logic [14:0] port_enable = '1;
  logic contain_valid;
  crn_ctl_msg_t contain_msg;
  logic contain_ready = 1'b0;

  crn_contain #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .acq_valid_i    (acq_valid),
      .acq_side_i     (acq_side),
      .acq_data_i     (acq_data),
      .acq_credit_i   (acq_credit),
      .acq_ctl_valid_i(acq_ctl_valid),
      .acq_ctl_i      (acq_ctl),
      .pe_credit_i    (pe_credit),
      .pe_valid_i     (pe_valid),
      .pe_side_i      (pe_side),
      .host_req_i     (sub_req[0]),
      .host_rsp_i     (sub_rsp[0]),
      .pe_req_i       (sub_req[Subs-1:1]),
      .pe_rsp_i       (sub_rsp[Subs-1:1]),
      .mem_req_i      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .err_valid_i    (err_valid),
      .err_i          (err),
      .ctx_i          (ctx),
      .ack_i          (ack),
      .errlog_valid_o (errlog_valid),
      .errlog_o       (errlog),
      .errlog_pop_i   (errlog_pop),
      .err_irq_o      (err_irq),
      .port_clear_o   (port_clear),
      .port_rst_no    (port_rst_n),
      .sw_cfg_i       (sw_cfg),
      .fence_o        (fence),
      .port_quiet_i   (port_quiet),
      .port_enable_i  (port_enable),
      .contain_valid_o(contain_valid),
      .contain_msg_o  (contain_msg),
      .contain_ready_i(contain_ready)
  );

  // random numbers, the same sequence in every simulator
  longint unsigned rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q ^= rng_q << 13;
    rng_q ^= rng_q >> 7;
    rng_q ^= rng_q << 17;
    return (n == 0) ? 0 : 32'(rng_q % 64'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(32'hffff_ffff), rnd(32'hffff_ffff)} ^ (64'(rnd(2)) << 63);
  endfunction

  longint unsigned cycle = 0;
  int unsigned seed;
  bit verbose = 1'b0;
  int errors = 0;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // reference model of the containment sequencer, from the specification
  typedef enum {
    SqFree,
    SqQuiet,
    SqClear,
    SqUp
  } sq_phase_e;

  bit sq_break[15];
  bit sq_break_q[15];
  bit sq_wait[15];
  bit sq_held[15];
  sq_phase_e sq_phase;
  int sq_port;
  int sq_last;
  int sq_count;
  int sq_ended[15];
  int sq_notices[15];
  int sq_held_count;
  int sq_expired[15];
  localparam int SqQuietLimit = 4096;

  function automatic void sq_reset();
    foreach (sq_wait[p]) begin
      sq_break[p] = 1'b0;
      sq_break_q[p] = 1'b0;
      sq_wait[p] = 1'b0;
      sq_held[p] = 1'b0;
    end
    sq_phase = SqFree;
    sq_port  = 0;
    sq_last  = 14;
    sq_count = 0;
  endfunction

  function automatic bit sq_fence(int p);
    return sq_wait[p] || sq_held[p] ||
        ((sq_phase == SqQuiet || sq_phase == SqClear) && sq_port == p);
  endfunction

  function automatic bit sq_clear(int p);
    return sq_held[p] || (sq_phase == SqClear && sq_port == p);
  endfunction

  function automatic int sq_reset_bit(int p);
    return (p < 10) ? p : (p == 10) ? -1 : p - 1;
  endfunction

  function automatic void sq_step();
    bit start[15];
    bit resume[15];
    int length;
    // outputs of this cycle
    for (int p = 0; p < 15; p++) begin
      if (fence[p] !== sq_fence(p))
        fail($sformatf("fence[%0d] is %b, the sequencer model says %b", p, fence[p], sq_fence(p)));
      if (port_clear[p] !== sq_clear(p))
        fail($sformatf("port_clear[%0d] is %b, the model says %b", p, port_clear[p], sq_clear(p)));
      if (sq_reset_bit(p) >= 0 && port_rst_n[sq_reset_bit(p)] !== !sq_clear(p))
        fail($sformatf("port_rst_no[%0d] is %b with port %0d %s", sq_reset_bit(p),
                       port_rst_n[sq_reset_bit(p)], p, sq_clear(p) ? "cleared" : "not cleared"));
    end
    if (contain_valid !== (sq_phase == SqUp && sq_port < 10))
      fail($sformatf("OpPortUp valid is %b, the model says %b", contain_valid,
                     sq_phase == SqUp && sq_port < 10));
    if (contain_valid === 1'b1 &&
        (contain_msg.opcode != OpPortUp || contain_msg.src != 4'd12 || contain_msg.dst != 4'(sq_port) ||
         contain_msg.tag != '0 || contain_msg.payload != '0))
      fail($sformatf("port up notice %016h, expected OpPortUp from 12 to %0d", contain_msg, sq_port));

    // next state
    length = (sw_cfg.contain_reset_cycles == 0) ? 1 : int'(sw_cfg.contain_reset_cycles);
    for (int p = 0; p < 15; p++) begin
      start[p]  = (sq_break_q[p] || !port_enable[p]) && !sq_fence(p);
      resume[p] = sq_held[p] && port_enable[p] && !sq_wait[p] &&
          !((sq_phase == SqQuiet || sq_phase == SqClear) && sq_port == p);
    end
    case (sq_phase)
      SqFree: begin
        for (int step = 1; step <= 15; step++) begin
          int cand = (sq_last + step) % 15;
          if (sq_phase == SqFree && sq_wait[cand]) begin
            sq_phase = SqQuiet;
            sq_port = cand;
            sq_last = cand;
            sq_wait[cand] = 1'b0;
            sq_count = SqQuietLimit;
          end
        end
      end
      SqQuiet: begin
        if (port_quiet[sq_port]) begin
          sq_phase = SqClear;
          sq_count = length;
          sq_held[sq_port] = 1'b0;
        end else if (sq_count == 1) begin
          // quiet limit reached: the port waits again and the sequencer is free
          sq_phase = SqFree;
          sq_wait[sq_port] = 1'b1;
          sq_expired[sq_port]++;
        end else begin
          sq_count--;
        end
      end
      SqClear: begin
        sq_count--;
        if (sq_count == 0) begin
          if (port_enable[sq_port]) begin
            sq_phase = SqUp;
          end else begin
            sq_phase = SqFree;
            sq_held[sq_port] = 1'b1;
            sq_held_count++;
          end
        end
      end
      SqUp: begin
        if (sq_port >= 10 || contain_ready) begin
          sq_phase = SqFree;
          sq_ended[sq_port]++;
          if (sq_port < 10) sq_notices[sq_port]++;
        end
      end
      default: ;
    endcase
    for (int p = 0; p < 15; p++) begin
      if (start[p] || resume[p]) sq_wait[p] = 1'b1;
      sq_break_q[p] = sq_break[p];
      sq_break[p] = 1'b0;
    end
  endfunction

  // reference model of the error log, from the specification

  typedef struct {
    int cause;
    int port;
    int detail;
    longint unsigned stamp;
  } entry_t;

  entry_t expected[$];
  entry_t step_seen[$];
  int seen_kind[string];

  function automatic string entry_text(entry_t e);
    return
        $sformatf("cause %0d port %0d detail 0x%0h time %0d", e.cause, e.port, e.detail, e.stamp);
  endfunction

  function automatic void expect_error(int cause, int port, int detail);
    entry_t e;
    e = '{cause: cause, port: port, detail: detail, stamp: cycle};
    expected.push_back(e);
    step_seen.push_back(e);
    if (port >= 0 && port < 15) sq_break[port] = 1'b1;
  endfunction

  // acquisition links
  int m_held [A] [Lanes];
  bit m_open [A];
  int m_beats[A];

  function automatic int acq_rule(crn_acq_side_t side, logic [63:0] data, bit open, int beats);
    int opcode;
    opcode = int'(data[63:58]);
    if (!side.ctl) begin
      if (side.cls != 0) return 1;
      if (side.first && open) return 6;
      if (!side.first && !open) return 7;
      if (!side.first && beats == 64) return 8;
      return 0;
    end
    if (int'(side.cls) > 4) return 2;
    if (!side.first) return 3;
    if (!side.last) return 4;
    if (side.mark) return 5;
    case (int'(side.cls))
      0: if (opcode != 'h03 && opcode != 'h04) return 9;
      1: if (opcode != 'h10 && opcode != 'h11) return 9;
      default: if (opcode != 'h08) return 9;
    endcase
    return 0;
  endfunction

  function automatic void model_acq(int p);
    bit returned[Lanes];
    bit used[Lanes];
    int lane;
    int rule;
    int opcode;
    returned[0] = acq_credit[p].bulk;
    returned[1] = acq_credit[p].barrier;
    returned[2] = acq_credit[p].event_host;
    returned[3] = acq_credit[p].event_pe0;
    returned[4] = acq_credit[p].event_pe1;
    opcode = int'(acq_ctl[p].data[63:58]);
    returned[5] = acq_ctl_valid[p] && !acq_ctl[p].trig && (opcode == 'h01 || opcode == 'h02);
    foreach (used[l]) used[l] = 1'b0;
    if (acq_valid[p]) begin
      if (acq_side[p].ctl && int'(acq_side[p].cls) > 4) begin
        expect_error(CauseMalformed, p, 2);
      end else begin
        lane = !acq_side[p].ctl ? 0 : (acq_side[p].cls == 0) ? 5 : int'(acq_side[p].cls);
        if (m_held[p][lane] == 0 && !returned[lane]) begin
          expect_error(CauseCredit, p, lane);
        end else begin
          used[lane] = 1'b1;
          rule = acq_rule(acq_side[p], acq_data[p], m_open[p], m_beats[p]);
          if (rule != 0) begin
            expect_error(CauseMalformed, p, rule);
          end else if (!acq_side[p].ctl) begin
            m_beats[p] = acq_side[p].first ? 1 : m_beats[p] + 1;
            m_open[p]  = !acq_side[p].last;
          end
        end
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      m_held[p][l] += int'(returned[l]) - int'(used[l]);
      if (m_held[p][l] > 255) m_held[p][l] = 255;
    end
  endfunction

  // processing links
  int m_pe_held[P][2];

  function automatic void model_pe(int q);
    bit returned;
    bit sent;
    for (int l = 0; l < 2; l++) begin
      returned = (l == 0) ? pe_credit[q].bulk : pe_credit[q].ctl;
      sent = pe_valid[q] && (pe_side[q].ctl == l[0]);
      if (returned && !sent && m_pe_held[q][l] == PeCredits) begin
        expect_error(CauseCredit, PortPe + q, (l == 0) ? 0 : 6);
      end else begin
        m_pe_held[q][l] += int'(returned) - int'(sent);
        if (m_pe_held[q][l] < 0) fail("the switch sent a processing flit without a credit");
      end
    end
  endfunction

  // axi4 subordinates
  typedef struct {
    bit no_last;
    int beats;
  } ahead_t;

  bit pv_aw_valid[Subs];
  bit pv_aw_ready[Subs];
  bit pv_w_valid[Subs];
  bit pv_w_ready[Subs];
  bit pv_ar_valid[Subs];
  bit pv_ar_ready[Subs];
  crn_sub_ax_t pv_aw[Subs];
  crn_sub_ax_t pv_ar[Subs];
  crn_w_t pv_w[Subs];
  int m_awq[Subs][$];
  ahead_t m_ahead[Subs][$];
  int m_wbeats[Subs];

  function automatic int sub_port(int s);
    return (s == 0) ? PortHostNumber : PortPe + s - 1;
  endfunction

  function automatic int ax_rule(crn_sub_ax_t ax);
    longint unsigned bytes;
    longint unsigned start;
    longint unsigned beat_bytes;
    int len;
    len = int'(ax.len);
    beat_bytes = 64'd1 << ax.size;
    bytes = 64'(len + 1) * beat_bytes;
    start = (64'(ax.addr) / beat_bytes) * beat_bytes;
    if (ax.burst == BurstIncr && (start >> 12) != ((start + bytes - 1) >> 12)) return 1;
    if (ax.burst == BurstWrap && !(len == 1 || len == 3 || len == 7 || len == 15)) return 2;
    if (ax.burst == BurstWrap && (64'(ax.addr) % beat_bytes) != 0) return 3;
    if (ax.size > 6) return 4;
    if (ax.burst == 2'b11) return 5;
    if (ax.burst == BurstFixed && len > 15) return 6;
    if (ax.lock && (!(len == 0 || len == 1 || len == 3 || len == 7 || len == 15) || bytes > 128 ||
                    (64'(ax.addr) % bytes) != 0))
      return 7;
    if (!ax.cache[1] && ax.cache[3:2] != 0) return 8;
    return 0;
  endfunction

  function automatic int lower(int a, int b);
    if (a == 0) return b;
    if (b == 0) return a;
    return (a < b) ? a : b;
  endfunction

  function automatic void model_axi(int s);
    int aw_r;
    int w_r;
    int ar_r;
    int len1;
    int now;
    ahead_t e;
    crn_sub_req_t rq;
    crn_sub_rsp_t rs;
    rq   = sub_req[s];
    rs   = sub_rsp[s];
    aw_r = 0;
    w_r  = 0;
    ar_r = 0;

    // valid and payload held while waiting
    if (pv_aw_valid[s] && !pv_aw_ready[s]) begin
      if (!rq.aw_valid) aw_r = 11;
      else if (rq.aw != pv_aw[s]) aw_r = 12;
    end
    if (pv_w_valid[s] && !pv_w_ready[s]) begin
      if (!rq.w_valid) w_r = 11;
      else if (rq.w != pv_w[s]) w_r = 12;
    end
    if (pv_ar_valid[s] && !pv_ar_ready[s]) begin
      if (!rq.ar_valid) ar_r = 11;
      else if (rq.ar != pv_ar[s]) ar_r = 12;
    end

    // addresses, and write data that ran ahead of its address
    if (rq.aw_valid && rs.aw_ready) begin
      aw_r = lower(aw_r, ax_rule(rq.aw));
      if (m_ahead[s].size() > 0) begin
        e = m_ahead[s].pop_front();
        len1 = int'(rq.aw.len) + 1;
        seen_kind[(e.beats == len1 && !e.no_last) ? "data ahead, length kept" :
                  "data ahead, length broken"] = 1;
        if (e.no_last || e.beats > len1) w_r = lower(w_r, 10);
        else if (e.beats < len1) w_r = lower(w_r, 9);
      end else begin
        m_awq[s].push_back(int'(rq.aw.len));
      end
    end
    if (rq.ar_valid && rs.ar_ready) ar_r = lower(ar_r, ax_rule(rq.ar));

    // write data beats in address order
    if (rq.w_valid && rs.w_ready) begin
      now = m_wbeats[s] + 1;
      if (m_awq[s].size() > 0 && m_ahead[s].size() == 0) begin
        len1 = m_awq[s][0] + 1;
        if (rq.w.last && now < len1) w_r = lower(w_r, 9);
        else if (!rq.w.last && now >= len1) w_r = lower(w_r, 10);
        if (rq.w.last || now >= len1) begin
          void'(m_awq[s].pop_front());
          m_wbeats[s] = 0;
        end else begin
          m_wbeats[s] = now;
        end
      end else if (rq.w.last || now == 256) begin
        m_ahead[s].push_back('{no_last: !rq.w.last, beats: now});
        m_wbeats[s] = 0;
      end else begin
        m_wbeats[s] = now;
      end
    end

    if (aw_r != 0) expect_error(CauseAxi, sub_port(s), aw_r);
    if (w_r != 0) expect_error(CauseAxi, sub_port(s), 'h100 | w_r);
    if (ar_r != 0) expect_error(CauseAxi, sub_port(s), 'h200 | ar_r);

    pv_aw_valid[s] = rq.aw_valid;
    pv_aw_ready[s] = rs.aw_ready;
    pv_w_valid[s]  = rq.w_valid;
    pv_w_ready[s]  = rs.w_ready;
    pv_ar_valid[s] = rq.ar_valid;
    pv_ar_ready[s] = rs.ar_ready;
    pv_aw[s]       = rq.aw;
    pv_w[s]        = rq.w;
    pv_ar[s]       = rq.ar;
  endfunction

  // memory managers
  bit m_rd_open[M][Tags];
  int m_rd_len[M][Tags];
  int m_rd_beat[M][Tags];
  bit m_wr_open[M][Tags];
  int m_circ_pend[M][A];

  function automatic void model_mem(int m);
    int id;
    bit expect_last;
    if (mem_rsp[m].r_valid && mem_req[m].r_ready) begin
      id = int'(mem_rsp[m].r.id);
      if (id >= Tags || !m_rd_open[m][id]) begin
        expect_error(CauseUnknownId, PortMem + m, id);
      end else begin
        expect_last = (m_rd_beat[m][id] == m_rd_len[m][id]);
        if (mem_rsp[m].r.last != expect_last)
          expect_error(CauseRlast, PortMem + m, id | (mem_rsp[m].r.last ? 'h100 : 0));
        if (mem_rsp[m].r.last || expect_last) m_rd_open[m][id] = 1'b0;
        else m_rd_beat[m][id]++;
      end
    end
    if (mem_req[m].ar_valid && mem_rsp[m].ar_ready) begin
      id = int'(mem_req[m].ar.id);
      if (id >= Tags) begin
        fail("the switch read with an ID that is not a tag");
      end else begin
        m_rd_open[m][id] = 1'b1;
        m_rd_len[m][id]  = int'(mem_req[m].ar.len);
        m_rd_beat[m][id] = 0;
      end
    end
    if (mem_rsp[m].b_valid && mem_req[m].b_ready) begin
      id = int'(mem_rsp[m].b.id);
      if (id < Tags) begin
        if (!m_wr_open[m][id]) expect_error(CauseUnexpectedB, PortMem + m, id);
        else m_wr_open[m][id] = 1'b0;
      end else if (id >= 'h80 && id - 'h80 < A) begin
        if (m_circ_pend[m][id-'h80] == 0) expect_error(CauseUnexpectedB, PortMem + m, id);
        else m_circ_pend[m][id-'h80]--;
      end else begin
        expect_error(CauseUnknownId, PortMem + m, 'h100 | id);
      end
    end
    if (mem_req[m].aw_valid && mem_rsp[m].aw_ready) begin
      id = int'(mem_req[m].aw.id);
      if (id < Tags) m_wr_open[m][id] = 1'b1;
      else if (id >= 'h80 && id - 'h80 < A) m_circ_pend[m][id-'h80]++;
      else fail("the switch wrote with an ID outside its ID space");
    end
  endfunction

  // timeouts of other units
  bit m_timeout_seen[M][C];

  function automatic void model_reported();
    for (int k = 0; k < 2; k++) begin
      if (err_valid[k]) expect_error(int'(err[k].cause), int'(err[k].port), int'(err[k].info));
    end
    for (int m = 0; m < M; m++) begin
      for (int c = 0; c < C; c++) begin
        if (ack[m][c].timeout && !m_timeout_seen[m][c])
          expect_error(CauseMemTimeout, PortMem + m, 'h80 | int'(ctx[m][c].stream));
        m_timeout_seen[m][c] = ack[m][c].timeout;
      end
    end
  endfunction

  // the clear of a port resets its checker, which ignores the inputs of every cleared cycle
  function automatic void model_clear_acq(int p);
    for (int l = 0; l < Lanes; l++) m_held[p][l] = 0;
    m_open[p]  = 1'b0;
    m_beats[p] = 0;
  endfunction

  function automatic void model_clear_pe(int q);
    m_pe_held[q][0] = 0;
    m_pe_held[q][1] = 0;
  endfunction

  function automatic void model_clear_axi(int s);
    pv_aw_valid[s] = 1'b0;
    pv_aw_ready[s] = 1'b0;
    pv_w_valid[s]  = 1'b0;
    pv_w_ready[s]  = 1'b0;
    pv_ar_valid[s] = 1'b0;
    pv_ar_ready[s] = 1'b0;
    m_awq[s].delete();
    m_ahead[s].delete();
    m_wbeats[s] = 0;
  endfunction

  function automatic void model_clear_mem(int m);
    for (int t = 0; t < Tags; t++) begin
      m_rd_open[m][t] = 1'b0;
      m_wr_open[m][t] = 1'b0;
    end
    for (int s = 0; s < A; s++) m_circ_pend[m][s] = 0;
  endfunction

  function automatic void model_reset();
    foreach (m_held[p, l]) m_held[p][l] = 0;
    foreach (m_open[p]) begin
      m_open[p]  = 1'b0;
      m_beats[p] = 0;
    end
    foreach (m_pe_held[q, l]) m_pe_held[q][l] = 0;
    for (int s = 0; s < Subs; s++) begin
      pv_aw_valid[s] = 1'b0;
      pv_aw_ready[s] = 1'b0;
      pv_w_valid[s]  = 1'b0;
      pv_w_ready[s]  = 1'b0;
      pv_ar_valid[s] = 1'b0;
      pv_ar_ready[s] = 1'b0;
      m_awq[s].delete();
      m_ahead[s].delete();
      m_wbeats[s] = 0;
    end
    foreach (m_rd_open[m, t]) begin
      m_rd_open[m][t] = 1'b0;
      m_wr_open[m][t] = 1'b0;
    end
    foreach (m_circ_pend[m, s]) m_circ_pend[m][s] = 0;
    foreach (m_timeout_seen[m, c]) m_timeout_seen[m][c] = 1'b0;
  endfunction

  // scoreboard of the log read out of the design

  int occupancy = 0;
  longint unsigned dropped_sum = 0;
  bit dropped_saturated = 1'b0;
  longint unsigned logged = 0;
  longint unsigned last_stamp[string];
  bit timely = 1'b0;
  entry_t popped[$];
  longint unsigned popped_at[$];

  function automatic string source_key(entry_t e);
    if (e.cause == CauseCredit && e.port >= PortPe) return $sformatf("pe%0d.%0d", e.port, e.detail);
    if (e.cause == CauseCredit || e.cause == CauseMalformed) return $sformatf("acq%0d", e.port);
    if (e.cause == CauseAxi) return $sformatf("axi%0d.%0d", e.port, e.detail >> 8);
    if (e.cause == CauseRlast || (e.cause == CauseUnknownId && e.detail < 'h100))
      return $sformatf("r%0d", e.port);
    if (e.cause == CauseUnknownId || e.cause == CauseUnexpectedB) return $sformatf("b%0d", e.port);
    // circuit contexts of one port can carry the same stream, so the entry names no source
    if (e.cause == CauseMemTimeout && e.detail >= 'h80) return "";
    return $sformatf("reported%0d", e.cause);
  endfunction

  function automatic void take_entry(logic [63:0] raw);
    entry_t e;
    int dropped;
    int found;
    string key;
    e.stamp  = 64'(raw[63:32]);
    e.cause  = int'(raw[31:28]);
    e.port   = int'(raw[27:24]);
    dropped  = int'(raw[23:16]);
    e.detail = int'(raw[15:0]);
    if (verbose) $display("cycle %0d: read %s dropped %0d", cycle, entry_text(e), dropped);
    found = -1;
    foreach (expected[i]) begin
      if (found < 0 && expected[i].cause == e.cause && expected[i].port == e.port &&
          expected[i].detail == e.detail && 32'(expected[i].stamp) == 32'(e.stamp))
        found = i;
    end
    if (found < 0) begin
      fail({"logged but not expected: ", entry_text(e), $sformatf(" dropped %0d", dropped)});
      return;
    end
    e.stamp = expected[found].stamp;
    expected.delete(found);
    if (e.stamp + LogLatency > cycle) fail({"logged too early: ", entry_text(e)});
    key = source_key(e);
    if (key != "" && last_stamp.exists(key) && last_stamp[key] > e.stamp)
      fail({"logged out of order within its source: ", entry_text(e)});
    last_stamp[key] = e.stamp;
    dropped_sum += longint'(dropped);
    if (dropped == 255) dropped_saturated = 1'b1;
    logged++;
    popped.push_back(e);
    popped_at.push_back(cycle);
    seen_kind[$sformatf("cause%0d", e.cause)] = 1;
    seen_kind[$sformatf("c%0d.%0d", e.cause, (e.cause==CauseAxi)?(e.detail&'hff) : e.detail)] = 1;
  endfunction

  function automatic void scoreboard();
    if (errlog_valid !== (occupancy > 0))
      fail($sformatf(
           "errlog_valid_o is %b with %0d entries written and not read", errlog_valid, occupancy));
    if (errlog_pop) begin
      if (!errlog_valid) fail("test popped an empty log");
      else take_entry(errlog);
    end
    occupancy += int'(err_irq) - int'(errlog_pop && errlog_valid);
    if (occupancy > Depth) fail("more entries written than the log holds");
    if (timely && expected.size() > 0 && expected[0].stamp + Sources + 2 * LogLatency < cycle)
      fail({"not logged in time: ", entry_text(expected[0])});
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      sq_reset();
      cycle = 0;
      occupancy = 0;
    end else begin
      for (int p = 0; p < A; p++) begin
        if (sq_clear(p)) model_clear_acq(p);
        else model_acq(p);
      end
      for (int q = 0; q < P; q++) begin
        if (sq_clear(PortPe + q)) model_clear_pe(q);
        else model_pe(q);
      end
      for (int s = 0; s < Subs; s++) begin
        if (sq_clear(sub_port(s))) model_clear_axi(s);
        else model_axi(s);
      end
      for (int m = 0; m < M; m++) begin
        if (sq_clear(PortMem + m)) model_clear_mem(m);
        else model_mem(m);
      end
      model_reported();
      sq_step();
      scoreboard();
      cycle++;
      if (cycle > CycleLimit) $fatal(1, "cycle limit reached");
    end
  end

  // stimulus: devices and the switch side of every port

  // knobs of the current phase
  bit random_on = 1'b0;
  int unsigned p_flit = 30;
  int unsigned p_fault = 3;
  int unsigned p_credit = 40;
  int unsigned p_ctl = 10;
  int unsigned p_axi = 20;
  int unsigned p_ready = 60;
  int unsigned p_mem = 30;
  int unsigned p_report = 1;
  int unsigned p_pop = 100;

  function automatic int lane_max(int lane);
    case (lane)
      0: return int'(Cfg.bulk_credits);
      1: return int'(Cfg.barrier_credits);
      default: return int'(Cfg.event_credits);
    endcase
  endfunction

  function automatic void drive_idle();
    acq_valid = '0;
    acq_side = '0;
    acq_credit = '0;
    acq_ctl_valid = '0;
    pe_credit = '0;
    pe_valid = '0;
    pe_side = '0;
    for (int s = 0; s < Subs; s++) begin
      sub_req[s].aw_valid = 1'b0;
      sub_req[s].w_valid  = 1'b0;
      sub_req[s].ar_valid = 1'b0;
      sub_rsp[s].aw_ready = 1'b0;
      sub_rsp[s].w_ready  = 1'b0;
      sub_rsp[s].ar_ready = 1'b0;
    end
    for (int m = 0; m < M; m++) begin
      mem_req[m].ar_valid = 1'b0;
      mem_req[m].aw_valid = 1'b0;
      mem_req[m].r_ready  = 1'b0;
      mem_req[m].b_ready  = 1'b0;
      mem_rsp[m].ar_ready = 1'b0;
      mem_rsp[m].aw_ready = 1'b0;
      mem_rsp[m].r_valid  = 1'b0;
      mem_rsp[m].b_valid  = 1'b0;
    end
    err_valid = '0;
  endfunction

  // acquisition module and the switch's credit returns
  bit acq_long[A];

  function automatic crn_acq_side_t ctl_side(int lane);
    crn_acq_side_t side;
    side = '0;
    side.ctl = 1'b1;
    side.cls = (lane == 5) ? ClsResp : crn_ctl_class_e'(lane);
    side.first = 1'b1;
    side.last = 1'b1;
    return side;
  endfunction

  function automatic logic [63:0] ctl_word(int lane);
    logic [63:0] word;
    int pick;
    word = rnd64();
    pick = rnd(2);
    case (lane)
      5: word[63:58] = pick ? 6'h03 : 6'h04;
      1: word[63:58] = pick ? 6'h10 : 6'h11;
      default: word[63:58] = 6'h08;
    endcase
    return word;
  endfunction

  function automatic crn_acq_side_t bulk_side(int p, bit allow_long);
    crn_acq_side_t side;
    int next;
    side = '0;
    side.first = !m_open[p];
    next = m_open[p] ? m_beats[p] + 1 : 1;
    side.last = chance(20);
    if (allow_long) side.last = 1'b0;
    else if (next == 64) side.last = 1'b1;
    side.mark = chance(10);
    side.trig_id = 4'(rnd(16));
    return side;
  endfunction

  function automatic void drive_acq(int p);
    int lane;
    int rule;
    int pick[$];
    crn_acq_side_t side;
    logic [63:0] word;

    // the switch returns credits, never more than a lane or class has
    acq_credit[p] = '0;
    if (chance(p_credit) && m_held[p][0] < lane_max(0)) acq_credit[p].bulk = 1'b1;
    if (chance(p_credit) && m_held[p][1] < lane_max(1)) acq_credit[p].barrier = 1'b1;
    if (chance(p_credit) && m_held[p][2] < lane_max(2)) acq_credit[p].event_host = 1'b1;
    if (chance(p_credit) && m_held[p][3] < lane_max(3)) acq_credit[p].event_pe0 = 1'b1;
    if (chance(p_credit) && m_held[p][4] < lane_max(4)) acq_credit[p].event_pe1 = 1'b1;

    // words on the control link: triggers, requests and completions
    acq_ctl_valid[p] = 1'b0;
    acq_ctl[p] = '0;
    if (chance(p_ctl)) begin
      acq_ctl_valid[p] = 1'b1;
      acq_ctl[p].data  = rnd64();
      case (rnd(
          3
      ))
        0: acq_ctl[p].trig = 1'b1;
        1: acq_ctl[p].data[63:58] = (m_held[p][5] < 6) ? (chance(50) ? 6'h01 : 6'h02) : 6'h12;
        default: acq_ctl[p].data[63:58] = 6'h12;
      endcase
    end

    acq_valid[p] = 1'b0;
    acq_side[p]  = '0;
    acq_data[p]  = rnd64();
    if (!chance(p_flit)) return;

    if (!chance(p_fault)) begin
      // a flit the protocol allows
      if (chance(60)) begin
        if (m_held[p][0] == 0 || (m_open[p] && m_beats[p] == 64)) return;
        acq_valid[p] = 1'b1;
        acq_side[p]  = bulk_side(p, acq_long[p]);
      end else begin
        for (int l = 1; l < Lanes; l++) if (m_held[p][l] > 0) pick.push_back(l);
        if (pick.size() == 0) return;
        lane = pick[rnd(pick.size())];
        acq_valid[p] = 1'b1;
        acq_side[p] = ctl_side(lane);
        acq_data[p] = ctl_word(lane);
      end
      return;
    end

    // a flit that breaks one rule
    rule = int'(rnd(10));
    if (rule == 0) begin
      for (int l = 0; l < Lanes; l++) if (m_held[p][l] == 0) pick.push_back(l);
      if (pick.size() == 0) return;
      lane = pick[rnd(pick.size())];
      case (lane)
        0: acq_credit[p].bulk = 1'b0;
        1: acq_credit[p].barrier = 1'b0;
        2: acq_credit[p].event_host = 1'b0;
        3: acq_credit[p].event_pe0 = 1'b0;
        4: acq_credit[p].event_pe1 = 1'b0;
        default: acq_ctl_valid[p] = 1'b0;
      endcase
      acq_valid[p] = 1'b1;
      if (lane == 0) begin
        acq_side[p] = bulk_side(p, 1'b0);
      end else begin
        acq_side[p] = ctl_side(lane);
        acq_data[p] = ctl_word(lane);
      end
      return;
    end
    if (rule == 2) begin
      side = ctl_side(1);
      side.cls = crn_ctl_class_e'(5 + rnd(3));
      acq_valid[p] = 1'b1;
      acq_side[p] = side;
      return;
    end
    if (rule == 1 || rule >= 6 && rule <= 8) begin
      if (m_held[p][0] == 0) return;
      side = bulk_side(p, 1'b0);
      case (rule)
        1: side.cls = crn_ctl_class_e'(1 + rnd(7));
        6: begin
          if (!m_open[p]) return;
          side.first = 1'b1;
        end
        7: begin
          if (m_open[p]) return;
          side.first = 1'b0;
        end
        default: begin
          if (!(m_open[p] && m_beats[p] == 64)) begin
            if (chance(20)) acq_long[p] = 1'b1;
            return;
          end
          side.first  = 1'b0;
          acq_long[p] = 1'b0;
        end
      endcase
      acq_valid[p] = 1'b1;
      acq_side[p]  = side;
      return;
    end
    for (int l = 1; l < Lanes; l++) if (m_held[p][l] > 0) pick.push_back(l);
    if (pick.size() == 0) return;
    lane = pick[rnd(pick.size())];
    side = ctl_side(lane);
    word = ctl_word(lane);
    case (rule)
      3: side.first = 1'b0;
      4: side.last = 1'b0;
      5: side.mark = 1'b1;
      default: word[63:58] = (lane == 1) ? 6'h08 : (lane == 5) ? 6'h10 : 6'h03;
    endcase
    acq_valid[p] = 1'b1;
    acq_side[p]  = side;
    acq_data[p]  = word;
  endfunction

  // processing engine credits and the switch's flits
  function automatic void drive_pe(int q);
    bit fault_lane[2];
    pe_credit[q] = '0;
    pe_valid[q]  = 1'b0;
    pe_side[q]   = crn_pe_side_t'(rnd(256));
    for (int l = 0; l < 2; l++) begin
      fault_lane[l] = 1'b0;
      if (m_pe_held[q][l] == PeCredits && chance(p_fault)) fault_lane[l] = 1'b1;
      if (fault_lane[l] || (m_pe_held[q][l] < PeCredits && chance(p_credit))) begin
        if (l == 0) pe_credit[q].bulk = 1'b1;
        else pe_credit[q].ctl = 1'b1;
      end
    end
    if (chance(p_flit / 3)) begin
      pe_side[q].ctl = 1'(rnd(2));
      if (m_pe_held[q][pe_side[q].ctl] > 0 && !fault_lane[pe_side[q].ctl]) pe_valid[q] = 1'b1;
    end
  endfunction

  // axi4 managers of the host and the engines
  typedef struct {
    crn_sub_ax_t aw;
    int beats;
    bit missing;
    int aw_hold;
    bit aw_done;
    bit w_done;
  } burst_t;

  burst_t bq[Subs][$];
  int aw_next[Subs];
  int w_next[Subs];
  int w_beat[Subs];
  bit aw_on[Subs];
  bit w_on[Subs];
  bit ar_on[Subs];
  crn_sub_ax_t ar_pay[Subs];
  crn_w_t w_pay[Subs];
  bit aw_shown[Subs];
  bit w_shown[Subs];
  bit ar_shown[Subs];

  function automatic crn_sub_ax_t make_ax(bit fault);
    crn_sub_ax_t ax;
    int kind;
    int size;
    int bytes;
    int room;
    int limit;
    int lens[4] = '{1, 3, 7, 15};
    ax = '0;
    ax.id = SubIdBits'(rnd(64));
    ax.prot = 3'(rnd(8));
    ax.qos = 4'(rnd(16));
    ax.cache = chance(50) ? 4'(rnd(16)) | 4'b0010 : 4'(rnd(2));
    ax.addr = AddrBits'(rnd64());
    size = int'(rnd(7));
    ax.size = 3'(size);
    kind = int'(rnd(10));
    if (chance(10)) begin
      // exclusive access
      ax.lock  = 1'b1;
      ax.burst = chance(50) ? BurstIncr : BurstFixed;
      ax.len   = 8'(lens[rnd(4)] * int'(rnd(2)));
      if (ax.len == 0 && chance(50)) ax.len = 8'd1;
      while (((int'(ax.len) + 1) << size) > 128) size--;
      ax.size = 3'(size);
      bytes   = (int'(ax.len) + 1) << size;
      ax.addr = ax.addr & ~AddrBits'(bytes - 1);
    end else if (kind < 6) begin
      ax.burst = BurstIncr;
      ax.addr[11:0] = 12'(rnd(4096));
      room = (4096 - (int'(ax.addr[11:0]) & ~((1 << size) - 1))) >> size;
      limit = chance(85) ? 16 : 256;
      if (limit > room) limit = room;
      ax.len = 8'(rnd(limit));
    end else if (kind < 8) begin
      ax.burst = BurstWrap;
      ax.len   = 8'(lens[rnd(4)]);
      ax.addr  = ax.addr & ~AddrBits'((1 << size) - 1);
    end else begin
      ax.burst = BurstFixed;
      ax.len   = 8'(rnd(16));
    end
    if (!fault) return ax;

    case (rnd(
        8
    ))
      0: begin
        ax.burst = BurstIncr;
        ax.lock = 1'b0;
        ax.addr[11:0] = 12'(4096 - (1 << size));
        ax.len = 8'(1 + rnd(15));
      end
      1: begin
        ax.burst = BurstWrap;
        ax.len   = 8'(chance(50) ? rnd(1) * 2 : 2 + rnd(200));
        if (ax.len == 3 || ax.len == 7 || ax.len == 15) ax.len = 8'd4;
      end
      2: begin
        ax.burst = BurstWrap;
        ax.size = 3'(1 + rnd(6));
        ax.len = 8'(lens[rnd(4)]);
        ax.addr[0] = 1'b1;
      end
      3: ax.size = 3'd7;
      4: ax.burst = 2'b11;
      5: begin
        ax.burst = BurstFixed;
        ax.len   = 8'(16 + rnd(240));
      end
      6: begin
        ax.lock = 1'b1;
        ax.len  = 8'(chance(50) ? 2 : 15);
        ax.size = 3'(3 + rnd(4));
      end
      default: ax.cache = {2'(1 + rnd(3)), 1'b0, 1'(rnd(2))};
    endcase
    return ax;
  endfunction

  function automatic crn_w_t make_w(bit last);
    crn_w_t w;
    for (int i = 0; i < DataBits / 64; i++) w.data[i*64+:64] = rnd64();
    w.strb = rnd64();
    w.last = last;
    return w;
  endfunction

  function automatic void drive_axi(int s);
    int waiting_data;
    int data_ahead;
    bit fire;
    int total;
    int bit_index;
    burst_t b;

    // an engine is reset with its port, and the host is taken to restart its bursts too, so that
    // no data arrives for addresses that the cleared checker no longer knows
    if (port_clear[sub_port(s)]) begin
      bq[s].delete();
      aw_on[s] = 1'b0;
      w_on[s] = 1'b0;
      ar_on[s] = 1'b0;
      aw_next[s] = 0;
      w_next[s] = 0;
      w_beat[s] = 0;
      aw_shown[s] = 1'b0;
      w_shown[s] = 1'b0;
      ar_shown[s] = 1'b0;
      sub_req[s].aw_valid = 1'b0;
      sub_req[s].w_valid = 1'b0;
      sub_req[s].ar_valid = 1'b0;
      return;
    end

    sub_rsp[s].aw_ready = chance(p_ready);
    sub_rsp[s].w_ready  = chance(p_ready);
    sub_rsp[s].ar_ready = chance(p_ready);
    sub_rsp[s].b_valid  = 1'b0;
    sub_rsp[s].r_valid  = 1'b0;
    sub_req[s].b_ready  = 1'(rnd(2));
    sub_req[s].r_ready  = 1'(rnd(2));

    // new bursts
    if (bq[s].size() < 6 && chance(p_axi)) begin
      b.aw = make_ax(chance(p_fault));
      b.beats = int'(b.aw.len) + 1;
      b.missing = 1'b0;
      if (chance(p_fault)) begin
        if (chance(50) && b.beats > 1) b.beats = 1 + int'(rnd(b.beats - 1));
        else b.missing = 1'b1;
      end
      // some addresses come well after their data
      b.aw_hold = chance(30) ? 1 + int'(rnd(24)) : 0;
      b.aw_done = 1'b0;
      b.w_done  = 1'b0;
      bq[s].push_back(b);
    end

    waiting_data = 0;
    data_ahead   = 0;
    for (int i = 0; i < bq[s].size(); i++) begin
      if (bq[s][i].aw_done && !bq[s][i].w_done) waiting_data++;
      if (!bq[s][i].aw_done && bq[s][i].w_done) data_ahead++;
    end

    // write address
    for (int i = 0; i < bq[s].size(); i++) begin
      if (bq[s][i].aw_hold > 0) bq[s][i].aw_hold--;
    end
    if (!aw_on[s] && aw_next[s] < bq[s].size() && waiting_data < AddrAheadLimit &&
        bq[s][aw_next[s]].aw_hold == 0)
      aw_on[s] = 1'b1;
    sub_req[s].aw_valid = aw_on[s];
    if (aw_on[s]) begin
      sub_req[s].aw = bq[s][aw_next[s]].aw;
      if (aw_shown[s] && chance(p_fault)) begin
        if (chance(50)) begin
          sub_req[s].aw_valid = 1'b0;
        end else begin
          bq[s][aw_next[s]].aw.qos ^= 4'(1 + rnd(15));
          sub_req[s].aw = bq[s][aw_next[s]].aw;
        end
      end
    end
    fire = sub_req[s].aw_valid && sub_rsp[s].aw_ready;
    aw_shown[s] = sub_req[s].aw_valid && !fire;
    if (fire) begin
      bq[s][aw_next[s]].aw_done = 1'b1;
      aw_next[s]++;
      aw_on[s] = 1'b0;
    end

    // write data, which may run ahead of its address
    if (!w_on[s] && w_next[s] < bq[s].size()) begin
      b = bq[s][w_next[s]];
      if (w_beat[s] == 0 && !b.aw_done) begin
        if (data_ahead < DataAheadLimit) begin
          bq[s][w_next[s]].beats = int'(b.aw.len) + 1;
          bq[s][w_next[s]].missing = 1'b0;
          w_on[s] = 1'b1;
        end
      end else begin
        w_on[s] = 1'b1;
      end
      if (w_on[s]) begin
        b = bq[s][w_next[s]];
        w_pay[s] = make_w((w_beat[s] == b.beats - 1) && !b.missing);
      end
    end
    sub_req[s].w_valid = w_on[s];
    sub_req[s].w = w_pay[s];
    if (w_on[s] && w_shown[s] && chance(p_fault)) begin
      if (chance(50)) begin
        sub_req[s].w_valid = 1'b0;
      end else begin
        bit_index = int'(rnd(DataBits));
        w_pay[s].data[bit_index] ^= 1'b1;
        sub_req[s].w = w_pay[s];
      end
    end
    fire = sub_req[s].w_valid && sub_rsp[s].w_ready;
    w_shown[s] = sub_req[s].w_valid && !fire;
    if (fire) begin
      w_on[s] = 1'b0;
      w_beat[s]++;
      total = bq[s][w_next[s]].beats;
      if (w_beat[s] == total) begin
        bq[s][w_next[s]].w_done = 1'b1;
        w_next[s]++;
        w_beat[s] = 0;
      end
    end

    // retire bursts done on both channels
    while (bq[s].size() > 0 && bq[s][0].aw_done && bq[s][0].w_done) begin
      void'(bq[s].pop_front());
      aw_next[s]--;
      w_next[s]--;
    end

    // read address
    if (!ar_on[s] && chance(p_axi)) begin
      ar_on[s]  = 1'b1;
      ar_pay[s] = make_ax(chance(p_fault));
    end
    sub_req[s].ar_valid = ar_on[s];
    sub_req[s].ar = ar_pay[s];
    if (ar_on[s] && ar_shown[s] && chance(p_fault)) begin
      if (chance(50)) begin
        sub_req[s].ar_valid = 1'b0;
      end else begin
        ar_pay[s].prot ^= 3'(1 + rnd(7));
        sub_req[s].ar = ar_pay[s];
      end
    end
    fire = sub_req[s].ar_valid && sub_rsp[s].ar_ready;
    ar_shown[s] = sub_req[s].ar_valid && !fire;
    if (fire) ar_on[s] = 1'b0;
  endfunction

  // memory side: the switch's requests and the memory's responses
  typedef struct {
    int id;
    int len;
    int beat;
  } read_t;

  int tag_state[M][Tags];
  int circ_out[M][A];
  bit circ_hold[M][A];
  read_t reads[M][$];
  int writes[M][$];
  bit mar_on[M];
  bit maw_on[M];
  bit r_on[M];
  bit b_on[M];
  int r_pick[M];
  int r_kind[M];
  int b_pick[M];
  int b_kind[M];

  localparam int TagFree = 0;
  localparam int TagRead = 1;
  localparam int TagWrite = 2;
  localparam int TagHeld = 3;

  function automatic int free_tag(int m);
    int pick[$];
    for (int t = 0; t < Tags; t++) if (tag_state[m][t] == TagFree) pick.push_back(t);
    return (pick.size() == 0) ? -1 : pick[rnd(pick.size())];
  endfunction

  function automatic void drive_mem(int m);
    int t;
    int id;
    int n;
    bit fire;

    mem_rsp[m].ar_ready = chance(p_ready);
    mem_rsp[m].aw_ready = chance(p_ready);
    mem_rsp[m].w_ready  = 1'(rnd(2));
    mem_req[m].r_ready  = chance(p_ready);
    mem_req[m].b_ready  = chance(p_ready);
    mem_req[m].w_valid  = 1'b0;

    // read data, beats of different reads interleaved
    if (!r_on[m] && chance(p_mem)) begin
      r_kind[m] = chance(p_fault) ? 1 + int'(rnd(3)) : 0;
      if (r_kind[m] == 1) begin
        t  = free_tag(m);
        id = (t >= 0 && chance(50)) ? t : Tags + int'(rnd(256 - Tags));
        if (id < Tags) tag_state[m][id] = TagHeld;
        r_pick[m] = -1 - id;
        r_on[m]   = 1'b1;
      end else if (reads[m].size() > 0) begin
        r_pick[m] = int'(rnd(reads[m].size()));
        n = reads[m][r_pick[m]].len - reads[m][r_pick[m]].beat;
        if (r_kind[m] == 2 && n == 0) r_kind[m] = 0;
        if (r_kind[m] == 3 && n != 0) r_kind[m] = 0;
        r_on[m] = 1'b1;
      end
      if (r_on[m]) begin
        mem_rsp[m].r.data = {DataBits / 64{rnd64()}};
        mem_rsp[m].r.resp = 2'(rnd(4));
        if (r_pick[m] < 0) begin
          mem_rsp[m].r.id   = MemIdBits'(-1 - r_pick[m]);
          mem_rsp[m].r.last = 1'(rnd(2));
        end else begin
          mem_rsp[m].r.id = MemIdBits'(reads[m][r_pick[m]].id);
          n = reads[m][r_pick[m]].len - reads[m][r_pick[m]].beat;
          mem_rsp[m].r.last = (r_kind[m] == 2) ? 1'b1 : (r_kind[m] == 3) ? 1'b0 : (n == 0);
        end
      end
    end
    mem_rsp[m].r_valid = r_on[m];
    fire = r_on[m] && mem_req[m].r_ready;
    if (fire) begin
      r_on[m] = 1'b0;
      if (r_pick[m] < 0) begin
        id = -1 - r_pick[m];
        if (id < Tags) tag_state[m][id] = TagFree;
      end else begin
        n = reads[m][r_pick[m]].len - reads[m][r_pick[m]].beat;
        if (mem_rsp[m].r.last || n == 0) begin
          tag_state[m][reads[m][r_pick[m]].id] = TagFree;
          reads[m].delete(r_pick[m]);
        end else begin
          reads[m][r_pick[m]].beat++;
        end
      end
    end

    // write responses
    if (!b_on[m] && chance(p_mem)) begin
      b_kind[m] = chance(p_fault) ? 1 + int'(rnd(2)) : 0;
      if (b_kind[m] == 1) begin
        // an ID of the switch's space with nothing outstanding
        if (chance(50)) begin
          t = free_tag(m);
          if (t >= 0) begin
            tag_state[m][t] = TagHeld;
            b_pick[m] = -1 - t;
            b_on[m] = 1'b1;
          end
        end else begin
          t = int'(rnd(A));
          if (circ_out[m][t] == 0) begin
            circ_hold[m][t] = 1'b1;
            b_pick[m] = -1 - ('h80 + t);
            b_on[m] = 1'b1;
          end
        end
      end else if (b_kind[m] == 2) begin
        id = chance(50) ? Tags + int'(rnd(128 - Tags)) : 'h80 + A + int'(rnd(128 - A));
        b_pick[m] = -1 - id;
        b_on[m] = 1'b1;
      end else if (writes[m].size() > 0) begin
        b_pick[m] = int'(rnd(writes[m].size()));
        b_on[m]   = 1'b1;
      end
      if (b_on[m]) begin
        mem_rsp[m].b.id   = MemIdBits'((b_pick[m] < 0) ? -1 - b_pick[m] : writes[m][b_pick[m]]);
        mem_rsp[m].b.resp = 2'(rnd(4));
      end
    end
    mem_rsp[m].b_valid = b_on[m];
    fire = b_on[m] && mem_req[m].b_ready;
    if (fire) begin
      b_on[m] = 1'b0;
      if (b_pick[m] < 0) begin
        id = -1 - b_pick[m];
        if (id < Tags) tag_state[m][id] = TagFree;
        else if (id >= 'h80 && id - 'h80 < A) circ_hold[m][id-'h80] = 1'b0;
      end else begin
        id = writes[m][b_pick[m]];
        if (id < Tags) tag_state[m][id] = TagFree;
        else circ_out[m][id-'h80]--;
        writes[m].delete(b_pick[m]);
      end
    end

    // switch reads, one burst per tag
    if (!mar_on[m] && chance(p_mem)) begin
      t = free_tag(m);
      if (t >= 0) begin
        tag_state[m][t] = TagRead;
        mar_on[m] = 1'b1;
        mem_req[m].ar = '0;
        mem_req[m].ar.id = MemIdBits'(t);
        mem_req[m].ar.len = 8'(rnd(16));
        mem_req[m].ar.addr = AddrBits'(rnd64());
        mem_req[m].ar.size = 3'd6;
        mem_req[m].ar.burst = BurstIncr;
      end
    end
    mem_req[m].ar_valid = mar_on[m];
    fire = mar_on[m] && mem_rsp[m].ar_ready;
    if (fire) begin
      mar_on[m] = 1'b0;
      reads[m].push_back('{id: int'(mem_req[m].ar.id), len: int'(mem_req[m].ar.len), beat: 0});
    end

    // switch writes, tags and circuits
    if (!maw_on[m] && chance(p_mem)) begin
      mem_req[m].aw = '0;
      mem_req[m].aw.addr = AddrBits'(rnd64());
      mem_req[m].aw.len = 8'(rnd(16));
      mem_req[m].aw.size = 3'd6;
      mem_req[m].aw.burst = BurstIncr;
      if (chance(50)) begin
        t = free_tag(m);
        if (t >= 0) begin
          tag_state[m][t] = TagWrite;
          mem_req[m].aw.id = MemIdBits'(t);
          maw_on[m] = 1'b1;
        end
      end else begin
        t = int'(rnd(A));
        if (!circ_hold[m][t] && circ_out[m][t] < 200) begin
          circ_out[m][t]++;
          mem_req[m].aw.id = MemIdBits'('h80 + t);
          maw_on[m] = 1'b1;
        end
      end
    end
    mem_req[m].aw_valid = maw_on[m];
    fire = maw_on[m] && mem_rsp[m].aw_ready;
    if (fire) begin
      maw_on[m] = 1'b0;
      writes[m].push_back(int'(mem_req[m].aw.id));
    end
  endfunction

  // timeouts of other units
  function automatic void drive_reported();
    err_valid = '0;
    if (chance(p_report)) begin
      err_valid[0] = 1'b1;
      err[0] = '{
          cause: ErrMemTimeout,
          port: PortIdBits'(PortMem + int'(rnd(M))),
          info: ErrInfoBits'(rnd(Tags))
      };
    end
    if (chance(p_report)) begin
      err_valid[1] = 1'b1;
      err[1] = '{
          cause: ErrModuleTimeout,
          port: PortIdBits'(rnd(A)),
          info: ErrInfoBits'(rnd(1024))
      };
    end
    for (int m = 0; m < M; m++) begin
      for (int c = 0; c < C; c++) begin
        if (ack[m][c].timeout) begin
          if (chance(20)) ack[m][c].timeout = 1'b0;
        end else if (chance(p_report)) begin
          ack[m][c].timeout = 1'b1;
        end
        if (chance(5)) ctx[m][c].stream = StreamBits'(rnd(A));
        ack[m][c].oldest  = rnd64();
        ack[m][c].pending = 1'(rnd(2));
      end
    end
  endfunction

  function automatic void reset_devices();
    foreach (acq_long[p]) acq_long[p] = 1'b0;
    for (int s = 0; s < Subs; s++) begin
      bq[s].delete();
      aw_next[s] = 0;
      w_next[s] = 0;
      w_beat[s] = 0;
      aw_on[s] = 1'b0;
      w_on[s] = 1'b0;
      ar_on[s] = 1'b0;
      aw_shown[s] = 1'b0;
      w_shown[s] = 1'b0;
      ar_shown[s] = 1'b0;
    end
    for (int m = 0; m < M; m++) begin
      for (int t = 0; t < Tags; t++) tag_state[m][t] = TagFree;
      for (int s = 0; s < A; s++) begin
        circ_out[m][s]  = 0;
        circ_hold[m][s] = 1'b0;
      end
      reads[m].delete();
      writes[m].delete();
      mar_on[m] = 1'b0;
      maw_on[m] = 1'b0;
      r_on[m]   = 1'b0;
      b_on[m]   = 1'b0;
    end
  endfunction

  function automatic void drive_random();
    for (int p = 0; p < A; p++) drive_acq(p);
    for (int q = 0; q < P; q++) drive_pe(q);
    for (int s = 0; s < Subs; s++) drive_axi(s);
    for (int m = 0; m < M; m++) drive_mem(m);
    drive_reported();
  endfunction

  // every cycle, once the model has taken the last one, the inputs of the next one are set
  event driven;

  always @(posedge clk) begin
    #1;
    drive_idle();
    if (random_on) drive_random();
    errlog_pop = errlog_valid && chance(p_pop);
    ->driven;
  end

  // directed steps set their inputs on top of that
  task automatic next_cycle();
    @(driven);
  endtask

  task automatic run(int cycles);
    repeat (cycles) next_cycle();
  endtask

  task automatic pulse_reset();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    drive_idle();
    errlog_pop = 1'b0;
    reset_devices();
    expected.delete();
    step_seen.delete();
    last_stamp.delete();
    dropped_sum = 0;
    dropped_saturated = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // directed steps, each checked against its own list and against the model

  entry_t want[$];

  function automatic void want_error(int cause, int port, int detail, longint unsigned stamp);
    want.push_back('{cause: cause, port: port, detail: detail, stamp: stamp});
  endfunction

  function automatic bit same_entry(entry_t a, entry_t b);
    return a.cause == b.cause && a.port == b.port && a.detail == b.detail && a.stamp == b.stamp;
  endfunction

  task automatic finish_step(string name);
    entry_t left[$];
    int found;
    run(Sources + Depth + 4 * LogLatency);
    left = want;
    foreach (step_seen[i]) begin
      found = -1;
      foreach (left[j]) if (found < 0 && same_entry(left[j], step_seen[i])) found = j;
      if (found < 0) fail({name, ": model predicted ", entry_text(step_seen[i])});
      else left.delete(found);
    end
    foreach (left[j]) fail({name, ": model missed ", entry_text(left[j])});
    if (expected.size() != 0)
      fail($sformatf(
           "%s: %0d errors not logged, first %s", name, expected.size(), entry_text(expected[0])));
    want.delete();
    step_seen.delete();
  endtask

  // a flit on acquisition port p in the current cycle
  function automatic void acq_flit(int p, bit ctl, int cls, bit first, bit last, bit mark,
                                   int opcode);
    acq_valid[p] = 1'b1;
    acq_side[p] = '0;
    acq_side[p].ctl = ctl;
    acq_side[p].cls = crn_ctl_class_e'(cls);
    acq_side[p].first = first;
    acq_side[p].last = last;
    acq_side[p].mark = mark;
    acq_data[p] = rnd64();
    acq_data[p][63:58] = 6'(opcode);
  endfunction

  function automatic void acq_return(int p, int lane);
    case (lane)
      0: acq_credit[p].bulk = 1'b1;
      1: acq_credit[p].barrier = 1'b1;
      2: acq_credit[p].event_host = 1'b1;
      3: acq_credit[p].event_pe0 = 1'b1;
      4: acq_credit[p].event_pe1 = 1'b1;
      default: begin
        acq_ctl_valid[p] = 1'b1;
        acq_ctl[p] = '{trig: 1'b0, data: {6'h01, 58'(rnd64())}};
      end
    endcase
  endfunction

  task automatic directed_first_cycle();
    // the reset has just ended: this is cycle 0
    drive_idle();
    acq_flit(0, 1'b0, 0, 1'b1, 1'b1, 1'b0, 0);
    want_error(CauseCredit, 0, 0, cycle);
    mem_rsp[M-1].r_valid = 1'b1;
    mem_rsp[M-1].r.id = 8'd5;
    mem_rsp[M-1].r.last = 1'b1;
    mem_req[M-1].r_ready = 1'b1;
    want_error(CauseUnknownId, PortMem + M - 1, 5, cycle);
    sub_req[Subs-1].ar_valid = 1'b1;
    sub_req[Subs-1].ar = '0;
    sub_req[Subs-1].ar.size = 3'd7;
    sub_req[Subs-1].ar.burst = BurstIncr;
    sub_req[Subs-1].ar.cache = 4'b0010;
    sub_rsp[Subs-1].ar_ready = 1'b1;
    want_error(CauseAxi, sub_port(Subs - 1), 'h204, cycle);
    if (cycle != 0) fail("first-cycle step did not start in cycle 0");
    seen_kind["first cycle after reset"] = 1;
    finish_step("first cycle after reset");
  endtask

  task automatic directed_acq();
    int p;
    int opcodes[Lanes] = '{0, 'h10, 'h08, 'h08, 'h08, 'h03};
    p = int'(rnd(A));

    // a flit of every lane and class without a credit
    for (int l = 0; l < Lanes; l++) begin
      next_cycle();
      if (l == 0) acq_flit(p, 1'b0, 0, 1'b1, 1'b1, 1'b0, 0);
      else acq_flit(p, 1'b1, (l == 5) ? 0 : l, 1'b1, 1'b1, 1'b0, opcodes[l]);
      want_error(CauseCredit, p, l, cycle);
    end
    finish_step("acquisition credit overflow");

    // a credit returned in the flit's own cycle may be spent, the next flit has none
    for (int l = 0; l < Lanes; l++) begin
      next_cycle();
      acq_return(p, l);
      if (l == 0) acq_flit(p, 1'b0, 0, 1'b1, 1'b1, 1'b0, 0);
      else acq_flit(p, 1'b1, (l == 5) ? 0 : l, 1'b1, 1'b1, 1'b0, opcodes[l]);
      next_cycle();
      if (l == 0) acq_flit(p, 1'b0, 0, 1'b1, 1'b1, 1'b0, 0);
      else acq_flit(p, 1'b1, (l == 5) ? 0 : l, 1'b1, 1'b1, 1'b0, opcodes[l]);
      want_error(CauseCredit, p, l, cycle);
    end
    finish_step("credit spent in its own cycle");

    // give every lane credits, then one flit per malformed rule
    for (int k = 0; k < 2; k++) begin
      next_cycle();
      for (int l = 0; l < Lanes; l++) acq_return(p, l);
    end
    next_cycle();
    acq_flit(p, 1'b0, 2, 1'b1, 1'b1, 1'b0, 0);
    want_error(CauseMalformed, p, 1, cycle);
    next_cycle();
    acq_flit(p, 1'b1, 6, 1'b1, 1'b1, 1'b0, 'h08);
    want_error(CauseMalformed, p, 2, cycle);
    next_cycle();
    acq_flit(p, 1'b1, 1, 1'b0, 1'b1, 1'b0, 'h10);
    want_error(CauseMalformed, p, 3, cycle);
    next_cycle();
    acq_flit(p, 1'b1, 2, 1'b1, 1'b0, 1'b0, 'h08);
    want_error(CauseMalformed, p, 4, cycle);
    next_cycle();
    acq_flit(p, 1'b1, 3, 1'b1, 1'b1, 1'b1, 'h08);
    want_error(CauseMalformed, p, 5, cycle);
    next_cycle();
    acq_flit(p, 1'b1, 0, 1'b1, 1'b1, 1'b0, 'h01);
    want_error(CauseMalformed, p, 9, cycle);
    next_cycle();
    acq_flit(p, 1'b0, 0, 1'b0, 1'b0, 1'b0, 0);
    want_error(CauseMalformed, p, 7, cycle);
    finish_step("malformed flits");

    // a packet of 64 beats without last, then a first inside it and a 65th beat
    for (int b = 0; b < 66; b++) begin
      next_cycle();
      acq_return(p, 0);
      acq_flit(p, 1'b0, 0, b == 0 || b == 64, 1'b0, 1'b0, 0);
      if (b == 64) want_error(CauseMalformed, p, 6, cycle);
      if (b == 65) want_error(CauseMalformed, p, 8, cycle);
      if (b == 30) begin
        // a control flit inside the packet leaves it open
        acq_return(p, 1);
        next_cycle();
        acq_flit(p, 1'b1, 1, 1'b1, 1'b1, 1'b0, 'h11);
      end
    end
    next_cycle();
    acq_return(p, 0);
    acq_flit(p, 1'b0, 0, 1'b1, 1'b1, 1'b0, 0);
    want_error(CauseMalformed, p, 6, cycle);
    finish_step("packet framing");
  endtask

  task automatic directed_pe();
    for (int q = 0; q < P; q++) begin
      for (int l = 0; l < 2; l++) begin
        for (int k = 0; k < PeCredits + 2; k++) begin
          next_cycle();
          if (l == 0) pe_credit[q].bulk = 1'b1;
          else pe_credit[q].ctl = 1'b1;
          if (k >= PeCredits) want_error(CauseCredit, PortPe + q, (l == 0) ? 0 : 6, cycle);
        end
        // a pulse with a flit in the same cycle fits
        next_cycle();
        if (l == 0) pe_credit[q].bulk = 1'b1;
        else pe_credit[q].ctl = 1'b1;
        pe_valid[q] = 1'b1;
        pe_side[q].ctl = l[0];
      end
    end
    finish_step("processing credit overflow");
  endtask

  function automatic crn_sub_ax_t legal_ax();
    crn_sub_ax_t ax;
    ax = '0;
    ax.addr = 40'h12_3456_7000;
    ax.len = 8'd3;
    ax.size = 3'd6;
    ax.burst = BurstIncr;
    ax.cache = 4'b0011;
    return ax;
  endfunction

  task automatic directed_axi();
    int s;
    crn_sub_ax_t ax;
    s = int'(rnd(Subs));

    // one address per rule, on AW and on AR
    for (int r = 1; r <= 8; r++) begin
      ax = legal_ax();
      case (r)
        1: ax.addr[11:0] = 12'hfc0;
        2: begin
          ax.burst = BurstWrap;
          ax.len   = 8'd2;
        end
        3: begin
          ax.burst = BurstWrap;
          ax.size = 3'd2;
          ax.addr[1:0] = 2'b10;
        end
        4: ax.size = 3'd7;
        5: ax.burst = 2'b11;
        6: begin
          ax.burst = BurstFixed;
          ax.len   = 8'd16;
        end
        7: begin
          ax.lock = 1'b1;
          ax.len  = 8'd2;
          ax.size = 3'd0;
        end
        default: ax.cache = 4'b0100;
      endcase
      next_cycle();
      sub_req[s].ar_valid = 1'b1;
      sub_req[s].ar = ax;
      sub_rsp[s].ar_ready = 1'b1;
      want_error(CauseAxi, sub_port(s), 'h200 | r, cycle);
      next_cycle();
      sub_req[s].aw_valid = 1'b1;
      sub_req[s].aw = ax;
      sub_rsp[s].aw_ready = 1'b1;
      want_error(CauseAxi, sub_port(s), r, cycle);
      // its data, as long as the address says
      for (int b = 0; b <= int'(ax.len); b++) begin
        next_cycle();
        sub_req[s].w_valid = 1'b1;
        sub_req[s].w = make_w(b == int'(ax.len));
        sub_rsp[s].w_ready = 1'b1;
      end
    end
    finish_step("address rules");

    // legal addresses of the boundary cases raise nothing
    ax = legal_ax();
    ax.addr[11:0] = 12'hf00;
    next_cycle();
    sub_req[s].ar_valid = 1'b1;
    sub_req[s].ar = ax;
    sub_rsp[s].ar_ready = 1'b1;
    ax = legal_ax();
    ax.lock = 1'b1;
    ax.size = 3'd3;
    ax.len = 8'd15;
    ax.addr[6:0] = 7'h00;
    next_cycle();
    sub_req[s].ar_valid = 1'b1;
    sub_req[s].ar = ax;
    sub_rsp[s].ar_ready = 1'b1;
    finish_step("legal boundary addresses");

    // wlast early and missing, and data ahead of its address
    ax = legal_ax();
    next_cycle();
    sub_req[s].aw_valid = 1'b1;
    sub_req[s].aw = ax;
    sub_rsp[s].aw_ready = 1'b1;
    for (int b = 0; b < 2; b++) begin
      next_cycle();
      sub_req[s].w_valid = 1'b1;
      sub_req[s].w = make_w(b == 1);
      sub_rsp[s].w_ready = 1'b1;
      if (b == 1) want_error(CauseAxi, sub_port(s), 'h109, cycle);
    end
    next_cycle();
    sub_req[s].aw_valid = 1'b1;
    sub_req[s].aw = ax;
    sub_rsp[s].aw_ready = 1'b1;
    for (int b = 0; b < 4; b++) begin
      next_cycle();
      sub_req[s].w_valid = 1'b1;
      sub_req[s].w = make_w(1'b0);
      sub_rsp[s].w_ready = 1'b1;
      if (b == 3) want_error(CauseAxi, sub_port(s), 'h10a, cycle);
    end
    // three beats ahead, then an address of four beats
    for (int b = 0; b < 3; b++) begin
      next_cycle();
      sub_req[s].w_valid = 1'b1;
      sub_req[s].w = make_w(b == 2);
      sub_rsp[s].w_ready = 1'b1;
    end
    run(2);
    next_cycle();
    sub_req[s].aw_valid = 1'b1;
    sub_req[s].aw = ax;
    sub_rsp[s].aw_ready = 1'b1;
    want_error(CauseAxi, sub_port(s), 'h109, cycle);
    // two beats ahead, the address arrives with the third, which is the last
    for (int b = 0; b < 3; b++) begin
      next_cycle();
      sub_req[s].w_valid = 1'b1;
      sub_req[s].w = make_w(b == 2);
      sub_rsp[s].w_ready = 1'b1;
      if (b == 2) begin
        ax.len = 8'd2;
        sub_req[s].aw_valid = 1'b1;
        sub_req[s].aw = ax;
        sub_rsp[s].aw_ready = 1'b1;
      end
    end
    // a burst of 256 beats without WLAST ends on its own, ahead of its address
    for (int b = 0; b < 256; b++) begin
      next_cycle();
      sub_req[s].w_valid = 1'b1;
      sub_req[s].w = make_w(1'b0);
      sub_rsp[s].w_ready = 1'b1;
    end
    next_cycle();
    ax = legal_ax();
    ax.size = 3'd0;
    ax.len = 8'd255;
    ax.addr[11:0] = 12'h000;
    sub_req[s].aw_valid = 1'b1;
    sub_req[s].aw = ax;
    sub_rsp[s].aw_ready = 1'b1;
    want_error(CauseAxi, sub_port(s), 'h10a, cycle);
    // and the next burst is whole again
    for (int b = 0; b < 2; b++) begin
      next_cycle();
      sub_req[s].w_valid = 1'b1;
      sub_req[s].w = make_w(b == 1);
      sub_rsp[s].w_ready = 1'b1;
    end
    next_cycle();
    ax.len = 8'd1;
    sub_req[s].aw_valid = 1'b1;
    sub_req[s].aw = ax;
    sub_rsp[s].aw_ready = 1'b1;
    finish_step("write data against its address");

    // valid dropped and payload changed while waiting, on every channel
    next_cycle();
    sub_req[s].aw_valid = 1'b1;
    sub_req[s].aw = legal_ax();
    sub_req[s].ar_valid = 1'b1;
    sub_req[s].ar = legal_ax();
    sub_req[s].w_valid = 1'b1;
    sub_req[s].w = make_w(1'b0);
    next_cycle();
    want_error(CauseAxi, sub_port(s), 'h00b, cycle);
    want_error(CauseAxi, sub_port(s), 'h10b, cycle);
    want_error(CauseAxi, sub_port(s), 'h20b, cycle);
    // three errors in one cycle take three cycles to log
    run(4);
    next_cycle();
    sub_req[s].aw_valid = 1'b1;
    sub_req[s].aw = legal_ax();
    sub_req[s].ar_valid = 1'b1;
    sub_req[s].ar = legal_ax();
    sub_req[s].w_valid = 1'b1;
    sub_req[s].w = make_w(1'b0);
    next_cycle();
    sub_req[s].aw_valid = 1'b1;
    sub_req[s].aw = legal_ax();
    sub_req[s].aw.id ^= 6'h01;
    sub_req[s].ar_valid = 1'b1;
    sub_req[s].ar = legal_ax();
    sub_req[s].ar.addr[39] = 1'b1;
    sub_req[s].w_valid = 1'b1;
    sub_req[s].w = make_w(1'b0);
    want_error(CauseAxi, sub_port(s), 'h00c, cycle);
    want_error(CauseAxi, sub_port(s), 'h10c, cycle);
    want_error(CauseAxi, sub_port(s), 'h20c, cycle);
    // accepted unchanged in the next cycle
    begin
      crn_sub_req_t held;
      held = sub_req[s];
      next_cycle();
      sub_req[s] = held;
      sub_rsp[s].aw_ready = 1'b1;
      sub_rsp[s].ar_ready = 1'b1;
      sub_rsp[s].w_ready = 1'b1;
    end
    // the rest of the burst of four
    for (int b = 1; b < 4; b++) begin
      next_cycle();
      sub_req[s].w_valid = 1'b1;
      sub_req[s].w = make_w(b == 3);
      sub_rsp[s].w_ready = 1'b1;
    end
    finish_step("handshake rules");
  endtask

  task automatic directed_mem();
    int m;
    m = int'(rnd(M));

    // a read of four beats with RLAST on the second, then beats of nothing
    next_cycle();
    mem_req[m].ar_valid = 1'b1;
    mem_req[m].ar = '0;
    mem_req[m].ar.id = 8'd7;
    mem_req[m].ar.len = 8'd3;
    mem_rsp[m].ar_ready = 1'b1;
    for (int b = 0; b < 3; b++) begin
      next_cycle();
      mem_rsp[m].r_valid = 1'b1;
      mem_rsp[m].r.id = 8'd7;
      mem_rsp[m].r.last = (b == 1);
      mem_req[m].r_ready = 1'b1;
      if (b == 1) want_error(CauseRlast, PortMem + m, 'h107, cycle);
      if (b == 2) want_error(CauseUnknownId, PortMem + m, 7, cycle);
    end
    // a read of two beats without RLAST
    next_cycle();
    mem_req[m].ar_valid = 1'b1;
    mem_req[m].ar = '0;
    mem_req[m].ar.id = 8'd9;
    mem_req[m].ar.len = 8'd1;
    mem_rsp[m].ar_ready = 1'b1;
    for (int b = 0; b < 2; b++) begin
      next_cycle();
      mem_rsp[m].r_valid = 1'b1;
      mem_rsp[m].r.id = 8'd9;
      mem_rsp[m].r.last = 1'b0;
      mem_req[m].r_ready = 1'b1;
      if (b == 1) want_error(CauseRlast, PortMem + m, 9, cycle);
    end
    next_cycle();
    mem_rsp[m].r_valid = 1'b1;
    mem_rsp[m].r.id = 8'd9;
    mem_rsp[m].r.last = 1'b1;
    mem_req[m].r_ready = 1'b1;
    want_error(CauseUnknownId, PortMem + m, 9, cycle);
    // a read id outside the tags
    next_cycle();
    mem_rsp[m].r_valid = 1'b1;
    mem_rsp[m].r.id = 8'h83;
    mem_rsp[m].r.last = 1'b1;
    mem_req[m].r_ready = 1'b1;
    want_error(CauseUnknownId, PortMem + m, 'h83, cycle);
    finish_step("read responses");

    // write responses: a tag, a circuit, twice each, and ids outside the space
    next_cycle();
    mem_req[m].aw_valid = 1'b1;
    mem_req[m].aw = '0;
    mem_req[m].aw.id = 8'd3;
    mem_rsp[m].aw_ready = 1'b1;
    next_cycle();
    mem_req[m].aw_valid = 1'b1;
    mem_req[m].aw = '0;
    mem_req[m].aw.id = 8'h81;
    mem_rsp[m].aw_ready = 1'b1;
    next_cycle();
    mem_req[m].aw_valid = 1'b1;
    mem_req[m].aw = '0;
    mem_req[m].aw.id = 8'h81;
    mem_rsp[m].aw_ready = 1'b1;
    begin
      logic [7:0] ids[7] = '{8'd3, 8'd3, 8'h81, 8'h81, 8'h81, 8'(Tags), 8'(8'h80 + A)};
      for (int k = 0; k < 7; k++) begin
        next_cycle();
        mem_rsp[m].b_valid = 1'b1;
        mem_rsp[m].b.id = ids[k];
        mem_req[m].b_ready = 1'b1;
        if (k == 1 || k == 4) want_error(CauseUnexpectedB, PortMem + m, int'(ids[k]), cycle);
        if (k >= 5) want_error(CauseUnknownId, PortMem + m, 'h100 | int'(ids[k]), cycle);
      end
    end
    finish_step("write responses");
  endtask

  task automatic directed_reported();
    int m;
    int c;
    next_cycle();
    err_valid = 2'b11;
    err[0] = '{cause: ErrMemTimeout, port: PortIdBits'(PortMem + 1), info: ErrInfoBits'(17)};
    err[1] = '{cause: ErrModuleTimeout, port: PortIdBits'(A - 1), info: ErrInfoBits'(1000)};
    want_error(CauseMemTimeout, PortMem + 1, 17, cycle);
    want_error(CauseModTimeout, A - 1, 1000, cycle);
    m = int'(rnd(M));
    c = int'(rnd(C));
    next_cycle();
    ctx[m][c].stream  = 3'd5;
    ack[m][c].timeout = 1'b1;
    want_error(CauseMemTimeout, PortMem + m, 'h85, cycle);
    run(5);
    ack[m][c].timeout = 1'b0;
    run(2);
    ack[m][c].timeout = 1'b1;
    ctx[m][c].stream  = 3'd2;
    want_error(CauseMemTimeout, PortMem + m, 'h82, cycle);
    run(3);
    ack[m][c].timeout = 1'b0;
    finish_step("reported timeouts");
  endtask

  task automatic directed_full_log();
    int extra;
    int first;
    longint unsigned start;
    entry_t e;
    extra  = 5 + int'(rnd(20));
    p_pop  = 0;
    timely = 1'b0;
    // one error a cycle from one source fills the log, its own register, then drops
    start  = cycle + 1;
    for (int k = 0; k < Depth + 1 + extra; k++) begin
      next_cycle();
      acq_flit(0, 1'b1, 7, 1'b1, 1'b1, 1'b0, 'h08);
      want_error(CauseMalformed, 0, 2, cycle);
    end
    // another source still has its register
    next_cycle();
    err_valid[1] = 1'b1;
    err[1] = '{cause: ErrModuleTimeout, port: PortIdBits'(1), info: ErrInfoBits'(5)};
    want_error(CauseModTimeout, 1, 5, cycle);
    run(4);
    if (occupancy != Depth) fail($sformatf("log holds %0d entries, not %0d", occupancy, Depth));
    first = popped.size();
    p_pop = 100;
    run(Depth + 8);
    // the first entry written after the drops carries their count
    if (popped.size() - first != Depth + 2) begin
      fail($sformatf("%0d entries read after the log was full", popped.size() - first));
    end else begin
      for (int k = 0; k < Depth; k++) begin
        e = popped[first+k];
        if (e.stamp != start + longint'(k))
          fail({"full log kept the wrong entry: ", entry_text(e)});
      end
    end
    if (dropped_sum != longint'(extra))
      fail($sformatf("full log counted %0d dropped errors, %0d were dropped", dropped_sum, extra));
    // the model still holds the dropped ones
    if (expected.size() != extra)
      fail($sformatf("%0d errors left unlogged, %0d dropped", expected.size(), extra));
    expected.delete();
    dropped_sum = 0;
    seen_kind["dropped"] = 1;
    finish_step("full log");
    timely = 1'b1;
  endtask

  task automatic directed_fairness();
    int singles[4];
    int first;
    int found;
    longint unsigned stamps[4];
    timely  = 1'b0;
    // one source breaks the protocol every cycle, four others once each
    singles = '{7, 19, 33, 48};
    first   = popped.size();
    for (int k = 0; k < 64; k++) begin
      next_cycle();
      acq_flit(0, 1'b1, 6, 1'b1, 1'b1, 1'b0, 'h08);
      for (int i = 0; i < 4; i++) begin
        if (k == singles[i]) begin
          stamps[i] = cycle;
          case (i)
            0: acq_flit(A - 1, 1'b1, 7, 1'b1, 1'b1, 1'b0, 'h08);
            1: begin
              err_valid[0] = 1'b1;
              err[0] = '{
                  cause: ErrMemTimeout,
                  port: PortIdBits'(PortMem),
                  info: ErrInfoBits'(2)
              };
            end
            2: begin
              err_valid[1] = 1'b1;
              err[1] = '{cause: ErrModuleTimeout, port: PortIdBits'(0), info: ErrInfoBits'(9)};
            end
            default: pe_credit[P-1] = '{bulk: 1'b1, ctl: 1'b0};
          endcase
        end
      end
    end
    run(Sources + Depth + 4 * LogLatency);
    // each single error waits at most one turn of the busy source
    for (int i = 0; i < 4; i++) begin
      found = -1;
      for (int k = first; k < popped.size(); k++) begin
        if (found < 0 && popped[k].stamp == stamps[i] && !(popped[k].port == 0 &&
                                                          popped[k].cause == CauseMalformed))
          found = k;
      end
      if (found < 0) fail($sformatf("error %0d of a quiet source was not logged", i));
      else if (popped_at[found] > stamps[i] + LogLatency + 1)
        fail($sformatf(
             "error %0d of a quiet source waited %0d cycles", i, popped_at[found] - stamps[i]));
    end
    if (expected.size() != dropped_sum)
      fail($sformatf("%0d errors not logged, %0d counted as dropped", expected.size(), dropped_sum
           ));
    expected.delete();
    step_seen.delete();
    dropped_sum = 0;
    seen_kind["busy source"] = 1;
    timely = 1'b1;
  endtask

  task automatic directed_saturation();
    p_pop  = 0;
    timely = 1'b0;
    for (int k = 0; k < Depth + 1 + 300; k++) begin
      next_cycle();
      acq_flit(1 % A, 1'b1, 5, 1'b1, 1'b1, 1'b0, 'h08);
    end
    p_pop = 100;
    run(Depth + 8);
    if (!dropped_saturated) fail("300 dropped errors did not saturate the dropped field");
    if (dropped_sum != 255) fail($sformatf("dropped field summed to %0d, not 255", dropped_sum));
    expected.delete();
    step_seen.delete();
    dropped_sum = 0;
    dropped_saturated = 1'b0;
    timely = 1'b1;
    seen_kind["dropped saturated"] = 1;
  endtask

  // containment sequencer

  function automatic bit port_exists(int p);
    if (p < 8) return p < A;
    if (p < 10) return (p - 8) < P;
    if (p == 10) return 1'b1;
    return (p - 11) < M;
  endfunction

  // a protocol break of port p in the current cycle, from a source that no clear can hide
  function automatic void seq_break(int p);
    int sub;
    if (!port_exists(p)) return;
    if (p < 8) begin
      err_valid[1] = 1'b1;
      err[1] = '{cause: ErrModuleTimeout, port: PortIdBits'(p), info: ErrInfoBits'(p + 1)};
    end else if (p <= 10) begin
      sub = (p == 10) ? 0 : p - 7;
      sub_req[sub].ar_valid = 1'b1;
      sub_req[sub].ar = '0;
      sub_req[sub].ar.size = 3'd7;
      sub_req[sub].ar.burst = BurstIncr;
      sub_req[sub].ar.cache = 4'b0010;
      sub_rsp[sub].ar_ready = 1'b1;
    end else begin
      err_valid[0] = 1'b1;
      err[0] = '{cause: ErrMemTimeout, port: PortIdBits'(p), info: ErrInfoBits'(p)};
    end
  endfunction

  // an axi break hides behind a clear, so it is only made on a port outside its clear
  function automatic bit seq_can_break(int p);
    return port_exists(p) && !((p >= 8 && p <= 10) && sq_clear(p));
  endfunction

  task automatic seq_wait_free(int limit = 2000);
    int k;
    k = 0;
    while (sq_phase != SqFree || sq_wait.or() != 0) begin
      next_cycle();
      k++;
      if (k > limit) begin
        fail("sequencer did not finish its waiting ports");
        return;
      end
    end
  endtask

  task automatic seq_basic();
    int low;
    int ended;
    pulse_reset();
    sw_cfg.contain_reset_cycles = 16'd5;
    port_quiet = '1;
    contain_ready = 1'b1;
    next_cycle();
    ended = sq_ended[0];
    seq_break(0);
    low = 0;
    for (int k = 0; k < 40; k++) begin
      next_cycle();
      if (k == 1 && !fence[0]) fail("fence[0] low two cycles after a break");
      if (!port_rst_n[0]) low++;
    end
    if (low != 5) fail($sformatf("port_rst_no[0] low for %0d cycles, reset length 5", low));
    if (sq_ended[0] != ended + 1) fail("acquisition port 0 not brought up once");
    seen_kind["seq basic"] = 1;
    drain("sequencer, one port");
  endtask

  task automatic seq_quiet_and_second_break();
    int p;
    int q;
    pulse_reset();
    sw_cfg.contain_reset_cycles = 16'd3;
    contain_ready = 1'b1;
    port_quiet = '1;
    p = (A > 1) ? 1 : 0;
    q = PortMem + M - 1;
    next_cycle();
    port_quiet[p] = 1'b0;
    seq_break(p);
    run(4);
    // a second break of the same port starts nothing, one of another port waits
    seq_break(p);
    next_cycle();
    seq_break(q);
    run(30);
    if (port_clear[p] || port_clear[q]) fail("a port cleared while the one served was not quiet");
    if (!fence[q]) fail("a waiting port is not fenced");
    seen_kind["seq waits for quiet"] = 1;
    port_quiet[p] = 1'b1;
    run(40);
    if (sq_ended[q] == 0) fail("the waiting memory port was never served");
    seen_kind["seq second break waits"] = 1;
    drain("sequencer, quiet and a second break");
  endtask

  task automatic seq_order();
    int order[$];
    int served_before[15];
    pulse_reset();
    sw_cfg.contain_reset_cycles = 16'd2;
    contain_ready = 1'b1;
    port_quiet = '1;
    next_cycle();
    // breaks of a memory port and an acquisition port in one cycle: served from port 0 on
    seq_break(PortMem);
    seq_break(A - 1);
    next_cycle();
    seq_break(PortHostNumber);
    run(60);
    if (sq_ended[A-1] == 0 || sq_ended[PortMem] == 0 || sq_ended[PortHostNumber] == 0)
      fail("ports broken together not all served");
    seen_kind["seq round robin"] = 1;
    // notice held while the network refuses it
    contain_ready = 1'b0;
    seq_break(0);
    run(20);
    if (!contain_valid) fail("no port up notice offered");
    contain_ready = 1'b1;
    run(5);
    seen_kind["seq notice held"] = 1;
    // reset length 0 acts as 1
    sw_cfg.contain_reset_cycles = 16'd0;
    seq_break(PortMem);
    run(20);
    seen_kind["seq length 0"] = 1;
    drain("sequencer, order and notice");
  endtask

  task automatic seq_enable();
    int p;
    pulse_reset();
    sw_cfg.contain_reset_cycles = 16'd4;
    contain_ready = 1'b1;
    port_quiet = '1;
    p = (P > 1) ? PortPe + 1 : PortHostNumber;
    next_cycle();
    port_enable[p] = 1'b0;
    run(100);
    if (!sq_held[p] || !port_clear[p] || !fence[p]) fail("disabled port not held cleared");
    // other ports are still served while it is held
    seq_break(0);
    run(30);
    if (sq_ended[0] == 0) fail("a break not served while a port is held");
    port_enable[p] = 1'b1;
    run(30);
    if (port_clear[p] || fence[p]) fail("enabled port not brought up");
    seen_kind["seq enable"] = 1;
    // enable dropped while the port is in its clear
    sw_cfg.contain_reset_cycles = 16'd20;
    seq_break(0);
    run(8);
    port_enable[0] = 1'b0;
    run(60);
    if (!sq_held[0]) fail("port disabled during its clear is not held");
    port_enable[0] = 1'b1;
    run(60);
    seen_kind["seq disable in clear"] = 1;
    drain("sequencer, port enable");
  endtask

  // a port whose quiet never comes: after the quiet limit the next waiting port is served
  task automatic seq_quiet_limit();
    int p;
    int q;
    int rst_bit;
    int low;
    int served;
    int limit;
    bit cleared_silent;
    bit fence_dropped;
    pulse_reset();
    sw_cfg.contain_reset_cycles = 16'd6;
    contain_ready = 1'b1;
    port_quiet = '1;
    p = PortMem;
    q = (A > 3) ? 3 : 0;
    rst_bit = sq_reset_bit(p);
    next_cycle();
    port_quiet[p] = 1'b0;
    seq_break(p);
    run(8);
    // the other port breaks while the silent one is served, and again after each bring-up
    served = 0;
    cleared_silent = 1'b0;
    fence_dropped = 1'b0;
    low = 0;
    limit = 3 * SqQuietLimit + 400;
    seq_break(q);
    for (int k = 0; k < limit; k++) begin
      next_cycle();
      if (port_clear[p] || !port_rst_n[rst_bit]) cleared_silent = 1'b1;
      if (!fence[p]) fence_dropped = 1'b1;
      if (!fence[q] && sq_ended[q] > served) begin
        served = sq_ended[q];
        seq_break(q);
      end
      if (k == SqQuietLimit + 60 && served == 0)
        fail("the next waiting port was not served once the quiet limit was reached");
    end
    if (cleared_silent) fail("a port was cleared or reset before its quiet");
    if (fence_dropped) fail("the fence of a port waiting for its quiet fell");
    if (served < 3) fail($sformatf("the waiting port was served %0d times behind a silent one", served));
    seen_kind["seq quiet limit"] = 1;
    // quiet at last: cleared once for the reset length, then brought up
    port_quiet[p] = 1'b1;
    for (int k = 0; k < SqQuietLimit + 200; k++) begin
      next_cycle();
      if (!port_rst_n[rst_bit]) low++;
    end
    if (low != 6) fail($sformatf("reset of port %0d low for %0d cycles, reset length 6", p, low));
    if (fence[p]) fail("the port was not brought up after its quiet");
    drain("sequencer, quiet limit");

    // a held port whose quiet never comes stays held when its wait ends
    pulse_reset();
    sw_cfg.contain_reset_cycles = 16'd4;
    contain_ready = 1'b1;
    port_quiet = '1;
    p = (P > 1) ? PortPe + 1 : PortPe;
    rst_bit = sq_reset_bit(p);
    next_cycle();
    port_enable[p] = 1'b0;
    run(40);
    if (!sq_held[p] || !port_clear[p]) fail("disabled port not held cleared");
    port_quiet[p] = 1'b0;
    port_enable[p] = 1'b1;
    cleared_silent = 1'b1;
    for (int k = 0; k < SqQuietLimit + 100; k++) begin
      next_cycle();
      if (!port_clear[p] || port_rst_n[rst_bit] || !fence[p]) cleared_silent = 1'b0;
    end
    if (!cleared_silent) fail("a held port left its clear while its quiet wait ran out");
    if (sq_expired[p] == 0) fail("the held port's quiet wait did not run out");
    port_quiet[p] = 1'b1;
    run(SqQuietLimit + 100);
    if (fence[p] || port_clear[p] || !port_rst_n[rst_bit]) fail("held port not brought up");
    seen_kind["seq quiet limit held"] = 1;
    drain("sequencer, quiet limit of a held port");
  endtask

  // quiet that changes seldom, so waits run out among breaks, enables and refused notices
  task automatic seq_random_slow(int cycles);
    int expired;
    pulse_reset();
    port_quiet = '1;
    contain_ready = 1'b1;
    foreach (sq_expired[p]) sq_expired[p] = 0;
    for (int k = 0; k < cycles; k++) begin
      if (k % 5000 == 0) sw_cfg.contain_reset_cycles = 16'(rnd(8));
      for (int p = 0; p < 15; p++) begin
        if (rnd(2500) == 0) port_quiet[p] = !port_quiet[p];
        if (rnd(8000) == 0) port_enable[p] = !port_enable[p];
      end
      contain_ready = chance(70);
      if (chance(1)) begin
        int p;
        p = int'(rnd(15));
        if (seq_can_break(p)) seq_break(p);
      end
      next_cycle();
    end
    port_enable = '1;
    port_quiet = '1;
    contain_ready = 1'b1;
    seq_wait_free(3 * SqQuietLimit);
    expired = 0;
    foreach (sq_expired[p]) expired += sq_expired[p];
    $display("sequencer random, slow quiet: %0d quiet waits ran out", expired);
    if (expired == 0) fail("no quiet wait ran out in the slow random phase");
    seen_kind["seq quiet limit random"] = 1;
    drain("sequencer, random slow quiet");
  endtask

  task automatic seq_random(int cycles);
    int notices;
    pulse_reset();
    port_quiet = '1;
    contain_ready = 1'b1;
    for (int k = 0; k < cycles; k++) begin
      if (k % 2000 == 0) sw_cfg.contain_reset_cycles = 16'(rnd(8));
      for (int p = 0; p < 15; p++) begin
        if (chance(3)) port_quiet[p] = !port_quiet[p];
        if (rnd(3000) == 0) port_enable[p] = !port_enable[p];
      end
      contain_ready = chance(70);
      if (chance(2)) begin
        int p;
        p = int'(rnd(15));
        if (seq_can_break(p)) seq_break(p);
      end
      next_cycle();
    end
    port_enable = '1;
    port_quiet = '1;
    contain_ready = 1'b1;
    seq_wait_free(5000);
    notices = 0;
    foreach (sq_notices[p]) notices += sq_notices[p];
    $display("sequencer random: %0d sequences ended with a notice, %0d holds", notices,
             sq_held_count);
    if (notices < 20) fail("random sequencer phase ended too few sequences");
    drain("sequencer, random");
  endtask

  // random phases

  longint unsigned phase_dropped = 0;
  longint unsigned phase_logged = 0;

  task automatic drain(string name);
    random_on = 1'b0;
    p_pop = 100;
    run(Sources + Depth + 20);
    // a last entry carries the count of any drop still unreported
    next_cycle();
    err_valid[1] = 1'b1;
    err[1] = '{cause: ErrModuleTimeout, port: PortIdBits'(0), info: ErrInfoBits'(1023)};
    run(Sources + Depth + 20);
    if (dropped_saturated ? expected.size() < dropped_sum : expected.size() != dropped_sum)
      fail($sformatf(
           "%s: %0d errors not logged, %0d counted as dropped", name, expected.size(), dropped_sum
           ));
    $display("%s: %0d entries logged, %0d dropped", name, logged - phase_logged, dropped_sum);
    phase_logged = logged;
    if (dropped_sum != 0) seen_kind["dropped in random traffic"] = 1;
    phase_dropped += dropped_sum;
    expected.delete();
    step_seen.delete();
    dropped_sum = 0;
    dropped_saturated = 1'b0;
  endtask

  task automatic random_phase(string name, int cycles, int unsigned fault, int unsigned pop,
                              bit reset_inside);
    int reset_at;
    p_fault = fault;
    p_pop = pop;
    timely = 1'b0;
    random_on = 1'b1;
    phase_logged = logged;
    reset_at = reset_inside ? int'(rnd(cycles / 2)) + cycles / 4 : -1;
    for (int k = 0; k < cycles; k++) begin
      if (k == reset_at) begin
        // reset in mid-traffic, then a fault in the first cycle after it
        random_on = 1'b0;
        pulse_reset();
        drive_idle();
        acq_flit(A - 1, 1'b1, 1, 1'b1, 1'b1, 1'b0, 'h10);
        if (cycle != 0) fail("reset step did not start in cycle 0");
        seen_kind["fault after reset in traffic"] = 1;
        random_on = 1'b1;
      end
      next_cycle();
    end
    drain(name);
  endtask

  // random traffic with faults on every checker while ports are contained and cleared: the
  // checker of a cleared port starts again from its reset state
  task automatic random_contained(string name, int cycles);
    int clears;
    p_fault = 3;
    p_pop = 100;
    timely = 1'b0;
    random_on = 1'b1;
    phase_logged = logged;
    port_quiet = '1;
    contain_ready = 1'b1;
    clears = 0;
    for (int k = 0; k < cycles; k++) begin
      if (k % 1000 == 0) sw_cfg.contain_reset_cycles = 16'(rnd(6));
      for (int p = 0; p < 15; p++) begin
        if (chance(2)) port_quiet[p] = !port_quiet[p];
        if (rnd(5000) == 0) port_enable[p] = !port_enable[p];
        if (port_clear[p]) clears++;
      end
      contain_ready = chance(80);
      next_cycle();
    end
    port_enable = '1;
    port_quiet = '1;
    contain_ready = 1'b1;
    drain(name);
    $display("%s: %0d port cycles under clear", name, clears);
    if (clears == 0) fail({name, ": no port was cleared"});
    else seen_kind["clear in random traffic"] = 1;
  endtask

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = $get_initial_random_seed();
    verbose = $test$plusargs("verbose");
    rng_q   = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9);
    if (rng_q == 0) rng_q = 1;
    sw_cfg = '0;
    sub_req = '0;
    sub_rsp = '0;
    mem_req = '0;
    mem_rsp = '0;
    acq_data = '0;
    acq_ctl = '0;
    err = '0;
    ctx = '0;
    ack = '0;
    errlog_pop = 1'b0;
    drive_idle();
    reset_devices();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // directed steps
    timely = 1'b1;
    p_pop  = 100;
    directed_first_cycle();
    directed_acq();
    directed_pe();
    directed_axi();
    directed_mem();
    directed_reported();
    directed_full_log();
    directed_fairness();
    directed_saturation();

    // containment sequencer
    seq_basic();
    seq_quiet_and_second_break();
    seq_order();
    seq_enable();
    seq_random(20000);
    seq_quiet_limit();
    seq_random_slow(60000);
    pulse_reset();
    random_contained("random with containment", 8000);
    seq_wait_free(5000);
    port_quiet = '0;
    port_enable = '1;
    sw_cfg.contain_reset_cycles = '0;

    // random traffic from a fresh reset, with faults on every checker
    pulse_reset();
    random_phase("random", 6000, 3, 100, 1'b0);
    pulse_reset();
    random_phase("random with reset", 6000, 5, 80, 1'b1);
    pulse_reset();
    random_phase("random, slow reader", 3000, 3, 5, 1'b0);

    // every cause and rule seen in the log
    begin
      string need[$];
      need = '{
          "seq basic",
          "seq waits for quiet",
          "seq second break waits",
          "seq round robin",
          "seq notice held",
          "seq length 0",
          "seq enable",
          "seq disable in clear",
          "seq quiet limit",
          "seq quiet limit held",
          "seq quiet limit random",
          "clear in random traffic",
          "data ahead, length kept",
          "data ahead, length broken",
          "c1.0",
          "c1.1",
          "c1.2",
          "c1.3",
          "c1.4",
          "c1.5",
          "c1.6",
          "c3.1000",
          "c4.17"
      };
      for (int r = 1; r <= 9; r++) need.push_back($sformatf("c2.%0d", r));
      for (int r = 1; r <= 12; r++) need.push_back($sformatf("c8.%0d", r));
      for (int c = 1; c <= 8; c++) need.push_back($sformatf("cause%0d", c));
      foreach (need[i]) if (!seen_kind.exists(need[i])) fail({"never logged: ", need[i]});
    end
    begin
      int random_kinds;
      random_kinds = 0;
      foreach (seen_kind[k]) random_kinds++;
      $display("logged %0d entries of %0d kinds, %0d dropped in random traffic", logged,
               random_kinds, phase_dropped);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED crn_contain seed=%0d", seed);
    $finish;
  end

endmodule
