module tb_crn_mem_br;
  import crn_pkg::*;

`ifdef CRN_MEM_BR_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int Streams = int'(Cfg.acq_ports);
  localparam int BacklogBits = $clog2(Cfg.seg_buf_beats) + 1;
  localparam int Ctxs = int'(Cfg.port_max_circuits);
  localparam int Ports = int'(Cfg.mem_ports);
  localparam int Port = 1;
  localparam int OtherPort = 2;
  localparam int Tags = int'(Cfg.mem_tags);
  localparam int SegBeats = 64;
  localparam int BufBeats = int'(Cfg.seg_buf_beats);
  localparam int DescDepth = 16;
  // the share of a segment buffer that one port may hold formed and unsent
  localparam int UnsentLimit = (BufBeats - SegBeats) / Ports;
  localparam int StreamA = (Streams > 2) ? 2 : 0;
  localparam int StreamB = (Streams > 5) ? 5 : 1;
  localparam int StreamC = (Streams > 6) ? 6 : StreamB;
  localparam int StreamOff = (Streams > 3) ? 3 : -1;
  localparam longint unsigned CycleLimit = 400_000;
  localparam int StallLimit = 3_000;
  localparam longint ContainBound = 64'd1 << 20;

  // clock, reset, dut
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  crn_mem_req_t mem_req;
  crn_mem_rsp_t mem_rsp;
  logic [Streams-1:0] desc_valid;
  crn_desc_t [Streams-1:0] desc;
  logic [Streams-1:0][BacklogBits-1:0] backlog;
  logic [Streams-1:0] issue;
  logic [Streams-1:0][4:0] issue_beats;
  crn_circ_ctx_t [Ctxs-1:0] ctx;
  logic [Ctxs-1:0] circ_ready;
  logic [Ctxs-1:0][4:0] circ_len;
  logic [Ctxs-1:0][BacklogBits-1:0] circ_backlog;
  logic grant_valid;
  crn_grant_t grant;
  logic grant_ready;
  logic [Streams-1:0] cdat_valid;
  logic [Streams-1:0][DataBits-1:0] cdat_data;
  logic [Streams-1:0] cdat_last;
  logic [Streams-1:0] cdat_ready;
  logic wb_valid;
  crn_w_t wb;
  logic wb_ready;
  logic rd_valid;
  crn_mem_r_t rd;
  logic wr_rsp_valid;
  crn_mem_b_t wr_rsp;
  crn_ack_state_t [Ctxs-1:0] ack;
  crn_sw_cfg_t sw_cfg;
  logic tag_issue_valid;
  logic [TagBits-1:0] tag_issue;
  logic [BurstLenBits-1:0] tag_issue_len;
  logic tag_issue_drop;
  logic mem_fence;
  logic mem_clear;
  logic [Cfg.req_ports-1:0] req_fence;
  logic [Cfg.acq_ports-1:0] acq_fence;
  logic mem_quiet;


  crn_mem_br #(
      .Cfg (Cfg),
      .Port(Port)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp),
      .desc_valid_i  (desc_valid),
      .desc_i        (desc),
      .backlog_i     (backlog),
      .issue_o       (issue),
      .issue_beats_o (issue_beats),
      .ctx_i         (ctx),
      .circ_ready_o  (circ_ready),
      .circ_len_o    (circ_len),
      .circ_backlog_o(circ_backlog),
      .grant_valid_i (grant_valid),
      .grant_i       (grant),
      .grant_ready_o (grant_ready),
      .cdat_valid_i  (cdat_valid),
      .cdat_data_i   (cdat_data),
      .cdat_last_i   (cdat_last),
      .cdat_ready_o  (cdat_ready),
      .wb_valid_i    (wb_valid),
      .wb_i          (wb),
      .wb_ready_o    (wb_ready),
      .rd_valid_o    (rd_valid),
      .rd_o          (rd),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o      (wr_rsp),
      .ack_o         (ack),
      .tag_issue_valid_o(tag_issue_valid),
      .tag_issue_o   (tag_issue),
      .tag_issue_len_o(tag_issue_len),
      .tag_issue_drop_o(tag_issue_drop),
      .fence_i       (mem_fence),
      .clear_i       (mem_clear),
      .req_fence_i   (req_fence),
      .acq_fence_i   (acq_fence),
      .quiet_o       (mem_quiet),
      .sw_cfg_i      (sw_cfg)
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

  function automatic logic [DataBits-1:0] rnd_data();
    logic [DataBits-1:0] d;
    for (int w = 0; w < DataBits / 32; w++) d[w*32+:32] = rnd(32'hffff_ffff) ^ (rnd(2) << 31);
    return d;
  endfunction

  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int unsigned seed;
  int errors = 0;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  int cov[string];

  function automatic void tally(string name);
    if (cov.exists(name)) cov[name]++;
    else cov[name] = 1;
  endfunction

  // knobs of the current phase
  int unsigned p_aw = 80;
  int unsigned p_w = 80;
  int unsigned p_ar = 80;
  int unsigned p_b = 70;
  int unsigned p_r = 70;
  int unsigned p_berr = 0;
  int unsigned p_bogus = 0;
  int unsigned p_grant = 70;
  int unsigned p_req = 30;
  bit circuit_enable = 1'b1;
  int offer_only = -1;
  int unsigned p_wb = 80;
  int unsigned p_cdat = 80;
  int unsigned p_other = 50;
  int unsigned p_barrier = 0;
  int unsigned p_write = 50;
  bit full_bursts = 1'b0;
  bit cdat_jitter = 1'b1;
  int unsigned lat_min = 4;
  int unsigned lat_max = 60;
  int unsigned stall_every = 0;
  int unsigned stall_min = 0;
  int unsigned stall_max = 0;
  bit sched_wait = 1'b0;
  bit req_enable = 1'b1;
  longint unsigned stall_until = 0;
  longint unsigned next_stall = 0;
  bit never_answer[int];
  bit [Streams-1:0] next_acq_fence = '0;
  bit [Streams-1:0] acq_fence_prev = '0;
  longint unsigned cycle_limit = CycleLimit;

  // expected data of one stream beat, and the gap record after the specification's table
  function automatic logic [DataBits-1:0] beat_data(int s, longint unsigned seq);
    logic [DataBits-1:0] d;
    longint unsigned h;
    h = (longint'(s) << 56) ^ seq ^ 64'h1234_5678_9abc_def1;
    for (int w = 0; w < DataBits / 64; w++) begin
      h = h * 64'h9e37_79b9_7f4a_7c15 + 64'd1442695040888963407;
      d[w*64+:64] = h ^ (h >> 29);
    end
    return d;
  endfunction

  function automatic logic [DataBits-1:0] gap_record(int s, longint unsigned first,
                                                     longint unsigned beats, longint unsigned addr);
    logic [DataBits-1:0] d;
    d = '0;
    d[7:0] = 8'(s);
    d[63:32] = 32'h4352_4e47;
    d[127:64] = first;
    d[191:128] = beats;
    d[255:192] = addr;
    return d;
  endfunction

  // stream unit model: head descriptor, segment buffer and its write data stream
  class desc_c;
    bit gap;
    bit closed;
    longint unsigned start;
    longint unsigned addr;
    int port;
    int stored;
  endclass

  typedef struct {
    longint unsigned seq;
    int port;
    bit last;
    longint unsigned avail;
  } wbeat_t;

  class stream_c;
    int id;
    bit active;
    int rate;
    int port;
    longint unsigned base;
    longint unsigned size;
    longint unsigned arm_seq;
    longint unsigned accepted;
    longint unsigned issued;
    desc_c descs[$];
    bit seg_drop;
    bit merge_ok;
    int held;
    int unissued;
    wbeat_t wq[$];
    wbeat_t other_wq[$];
    int unsent[Ports];
    longint unsigned check_from;
    int seq_port[longint unsigned];
    int written[longint unsigned];
  endclass

  stream_c streams[Streams];

  function automatic longint unsigned ring_addr(stream_c st, longint unsigned seq);
    return st.base + (((seq - st.arm_seq) * 64) % st.size);
  endfunction

  function automatic longint unsigned end_of(stream_c st, int i);
    return (i == st.descs.size() - 1) ? st.accepted : st.descs[i+1].start;
  endfunction

  function automatic bit closed_at(stream_c st, int i);
    return (i != st.descs.size() - 1) || st.descs[i].closed;
  endfunction

  function automatic longint unsigned head_addr(stream_c st);
    desc_c d = st.descs[0];
    return d.gap ? d.addr : d.addr + (st.issued - d.start) * 64;
  endfunction

  function automatic void retire(stream_c st);
    while (st.descs.size() > 0 && !st.descs[0].gap && closed_at(
        st, 0
    ) && st.issued == end_of(
        st, 0
    )) begin
      void'(st.descs.pop_front());
      if (st.descs.size() < 2) st.merge_ok = 1'b0;
    end
  endfunction

  function automatic void reset_stream(stream_c st);
    st.active   = 1'b0;
    st.arm_seq  = 0;
    st.accepted = 0;
    st.issued   = 0;
    st.descs.delete();
    st.seg_drop = 1'b0;
    st.merge_ok = 1'b0;
    st.held = 0;
    st.unissued = 0;
    st.wq.delete();
    st.other_wq.delete();
    for (int p = 0; p < Ports; p++) st.unsent[p] = 0;
    st.check_from = 0;
    st.seq_port.delete();
    st.written.delete();
  endfunction

  function automatic desc_c new_desc(stream_c st, bit gap, longint unsigned seq);
    desc_c d = new;
    d.gap = gap;
    d.closed = 1'b0;
    d.start = seq;
    d.addr = ring_addr(st, seq);
    d.port = st.port;
    d.stored = 0;
    st.descs.push_back(d);
    return d;
  endfunction

  // one beat arrives; returns 0 when the descriptor queue has no room for it
  function automatic bit arrive(stream_c st);
    longint unsigned seq = st.accepted;
    longint unsigned offset = (seq - st.arm_seq) % 64'(SegBeats);
    desc_c tail = (st.descs.size() > 0) ? st.descs[$] : null;
    bit open_gap = (tail != null) && tail.gap && !tail.closed;
    bit open_data = (tail != null) && !tail.gap && !tail.closed;
    desc_c d;
    if (offset == 0) begin
      if (st.held < BufBeats) begin
        if (st.descs.size() == DescDepth) return 1'b0;
        if (open_gap) tail.closed = 1'b1;
        st.merge_ok = open_gap;
        d = new_desc(st, 1'b0, seq);
        d.stored = 1;
        st.held++;
        st.unissued++;
        st.seg_drop = 1'b0;
        tally("segment_admitted");
      end else begin
        if (!open_gap && st.descs.size() == DescDepth) return 1'b0;
        st.seg_drop = 1'b1;
        st.merge_ok = 1'b0;
        if (!open_gap) void'(new_desc(st, 1'b1, seq));
        tally("segment_dropped");
      end
    end else if (st.seg_drop) begin
      if (!open_gap) begin
        if (st.descs.size() == DescDepth) return 1'b0;
        void'(new_desc(st, 1'b1, seq));
      end
    end else begin
      if (!open_data) fail("stream model: a segment continues without its descriptor");
      if (st.held < BufBeats) begin
        tail.stored++;
        st.held++;
        st.unissued++;
        if (offset == 64'(SegBeats - 1)) begin
          tail.closed = 1'b1;
          st.merge_ok = 1'b0;
        end
      end else begin
        // buffer full part way through a segment: it is cut short
        if (st.issued > tail.start) begin
          fail($sformatf(
               "stream %0d: segment at %0d cut short after %0d of its beats were issued",
               st.id,
               tail.start,
               st.issued - tail.start
               ));
        end
        st.held -= tail.stored;
        st.unissued -= tail.stored;
        if (st.merge_ok && st.descs.size() >= 2) begin
          void'(st.descs.pop_back());
          st.descs[$].closed = 1'b0;
          tally("cut_merged");
        end else begin
          tail.gap = 1'b1;
          tail.stored = 0;
          tally("cut_short");
        end
        st.merge_ok = 1'b0;
        st.seg_drop = 1'b1;
      end
    end
    st.seq_port[seq] = st.descs[$].port;
    st.accepted++;
    return 1'b1;
  endfunction

  // a configuration change ends a run, and its port applies to the segments begun after it
  function automatic void move_port(stream_c st, int port);
    if (st.descs.size() > 0 && st.descs[$].gap) st.descs[$].closed = 1'b1;
    st.merge_ok = 1'b0;
    st.port = port;
  endfunction

  function automatic void close_tail(stream_c st);
    if (st.descs.size() > 0) st.descs[$].closed = 1'b1;
    st.merge_ok = 1'b0;
  endfunction

  function automatic void stop_stream(stream_c st);
    close_tail(st);
    st.active = 1'b0;
  endfunction

  function automatic void arm_stream(stream_c st, int rate);
    st.active = 1'b1;
    st.rate = rate;
    st.arm_seq = st.accepted;
    st.seg_drop = 1'b0;
  endfunction

  // context configuration
  crn_circ_ctx_t ctx_cfg[Ctxs];

  function automatic int ctx_of(int s);
    for (int c = 0; c < Ctxs; c++) if (ctx_cfg[c].valid && int'(ctx_cfg[c].stream) == s) return c;
    return -1;
  endfunction

  // acknowledge reference, per context: first sequence number and issue cycle of each burst
  typedef struct {
    longint unsigned seq;
    longint unsigned issued_at;
  } out_t;

  out_t ref_out[Ctxs][$];
  int ref_owner[Ctxs];
  bit exp_timeout[Ctxs];
  bit b_circuit_prev;
  int b_stream_prev;
  bit b_error_prev;

  // memory model
  class wr_c;
    int id;
    bit circuit;
    int stream;
    bit gap;
    longint unsigned seq;
    longint unsigned gap_beats;
    longint unsigned addr;
    int len;
    logic [DataBits-1:0] data[$];
    logic [StrbBits-1:0] strb[$];
    int got;
    bit aw_done;
    bit w_done;
    int tag;
  endclass

  class rd_op_c;
    int id;
    longint unsigned addr;
    int len;
    int next_beat;
    longint unsigned due;
  endclass

  typedef struct {
    int id;
    logic [1:0] resp;
    longint unsigned due;
  } b_t;

  typedef struct {
    longint unsigned at;
    crn_mem_r_t r;
  } exp_rd_t;

  typedef struct {
    longint unsigned at;
    crn_mem_b_t b;
  } exp_b_t;

  wr_c exp_aw[$];
  wr_c exp_w[$];
  rd_op_c exp_ar[$];
  rd_op_c reads[$];
  b_t b_by_id[int][$];
  exp_rd_t exp_rd[$];
  exp_b_t exp_wrsp[$];
  bit tag_busy[Tags];
  int tags_held = 0;
  int writes_open = 0;

  // write buffer model
  typedef struct {
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] strb;
    bit last;
    longint unsigned avail;
  } wb_beat_t;

  wb_beat_t wb_q[$];

  // scheduler model
  bit offer = 1'b0;
  crn_grant_t offer_grant;
  logic [4:0] offer_len;
  int sched_wait_left = 0;
  bit grant_prev = 1'b0;
  crn_grant_t grant_prev_g;
  logic [4:0] grant_prev_len;
  logic [Streams-1:0][BacklogBits-1:0] backlog_prev;
  crn_circ_ctx_t ctx_prev[Ctxs];

  // measurement
  bit measure = 1'b0;
  longint unsigned w_beats = 0;
  longint unsigned w_first = 0;
  longint unsigned w_last = 0;

  function automatic int latency();
    return int'(lat_min + rnd(lat_max - lat_min + 1));
  endfunction

  function automatic bit stalled();
    return cycle < stall_until;
  endfunction

  function automatic int free_tag();
    int free[$];
    for (int t = 0; t < Tags; t++) if (!tag_busy[t]) free.push_back(t);
    if (free.size() == 0) return -1;
    return free[rnd(free.size())];
  endfunction

  // ------------------------------------------------------------------------------------------
  // drive the inputs of this cycle

  function automatic void drive_streams();
    for (int s = 0; s < Streams; s++) begin
      stream_c st = streams[s];
      desc_valid[s] = 1'b0;
      desc[s] = '0;
      desc[s].seq = 64'(rnd(32'hffff_ffff));
      backlog[s] = BacklogBits'(st.unissued);
      cdat_valid[s] = 1'b0;
      cdat_data[s] = '0;
      cdat_last[s] = 1'b0;
      if (st.descs.size() > 0) begin
        desc_c d = st.descs[0];
        desc_valid[s] = 1'b1;
        desc[s].gap = d.gap;
        desc[s].closed = closed_at(st, 0);
        desc[s].port = MemPortBits'(d.port);
        desc[s].seq = st.issued;
        desc[s].end_seq = end_of(st, 0);
        desc[s].addr = LocalAddrBits'(head_addr(st));
      end
      if (st.wq.size() > 0 && st.wq[0].avail <= cycle) begin
        cdat_valid[s] = 1'b1;
        cdat_data[s]  = beat_data(s, st.wq[0].seq);
        cdat_last[s]  = st.wq[0].last;
      end
    end
  endfunction

  function automatic void drive_memory();
    bit stall = stalled();
    mem_rsp.aw_ready = !stall && chance(p_aw);
    mem_rsp.w_ready = !stall && chance(p_w);
    mem_rsp.ar_ready = !stall && chance(p_ar);
    mem_rsp.b_valid = 1'b0;
    mem_rsp.b = '0;
    mem_rsp.r_valid = 1'b0;
    mem_rsp.r = '0;
    if (stall) return;

    // write responses, in order per ID and in any order across IDs
    if (chance(p_b)) begin
      int ids[$];
      foreach (b_by_id[id]) begin
        if (b_by_id[id].size() > 0 && b_by_id[id][0].due <= cycle && !never_answer.exists(id)) begin
          ids.push_back(id);
        end
      end
      if (ids.size() > 0) begin
        int id = ids[rnd(ids.size())];
        mem_rsp.b_valid = 1'b1;
        mem_rsp.b.id = MemIdBits'(id);
        mem_rsp.b.resp = b_by_id[id][0].resp;
      end
    end
    if (!mem_rsp.b_valid && chance(p_bogus)) begin
      // a circuit ID with nothing outstanding, or an ID outside the circuit space
      int s = int'(rnd(8));
      if (chance(50)) begin
        mem_rsp.b_valid = 1'b1;
        mem_rsp.b.id = 8'h88 | MemIdBits'(rnd(8)) | (MemIdBits'(rnd(8)) << 4);
        mem_rsp.b.resp = 2'(rnd(4));
        tally("b_unknown_circuit_id");
      end else if (!owes(s) && !issue_pending(s)) begin
        if (!b_by_id.exists(128 + s) || b_by_id[128+s].size() == 0) begin
          mem_rsp.b_valid = 1'b1;
          mem_rsp.b.id = 8'h80 | MemIdBits'(s);
          mem_rsp.b.resp = 2'(rnd(4));
          tally("b_unexpected_circuit");
        end
      end
    end

    // read beats, interleaved across IDs
    if (chance(p_r)) begin
      int due[$];
      foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        int i = due[rnd(due.size())];
        rd_op_c op = reads[i];
        mem_rsp.r_valid = 1'b1;
        mem_rsp.r.id = MemIdBits'(op.id);
        mem_rsp.r.data = rnd_data();
        mem_rsp.r.resp = chance(5) ? RespSlverr : RespOkay;
        mem_rsp.r.last = (op.next_beat == op.len);
      end else if (chance(p_bogus)) begin
        mem_rsp.r_valid = 1'b1;
        mem_rsp.r.id = 8'h80 | MemIdBits'(rnd(128));
        mem_rsp.r.data = rnd_data();
        mem_rsp.r.last = 1'(rnd(2));
        tally("r_circuit_id");
      end
    end
  endfunction

  function automatic bit owes(int s);
    for (int c = 0; c < Ctxs; c++) if (ref_out[c].size() > 0 && ref_owner[c] == s) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit issue_pending(int s);
    int c = ctx_of(s);
    if (grant_prev && grant_prev_g.circuit && c >= 0 && int'(grant_prev_g.ctx) == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void drive_wb();
    wb_valid = 1'b0;
    wb = '0;
    wb.data = rnd_data();
    if (wb_q.size() > 0 && wb_q[0].avail <= cycle) begin
      wb_valid = 1'b1;
      wb.data  = wb_q[0].data;
      wb.strb  = wb_q[0].strb;
      wb.last  = wb_q[0].last;
    end
  endfunction

  function automatic void drive_ctx();
    for (int c = 0; c < Ctxs; c++) ctx[c] = ctx_cfg[c];
  endfunction

  function automatic crn_mem_cmd_t new_cmd();
    crn_mem_cmd_t cmd;
    int len = full_bursts ? 15 : int'(rnd(16));
    int offset = int'(rnd(32'(SegBeats - len)));
    cmd = '0;
    cmd.write = chance(p_write);
    cmd.requester = ReqBits'(rnd(3));
    cmd.tag = TagBits'(free_tag());
    cmd.addr = LocalAddrBits'(((64'(rnd(256)) + 64'd64) << 12) | (64'(offset) << 6));
    cmd.len = BurstLenBits'(len);
    return cmd;
  endfunction

  // the scheduler offers a burst and holds it until it is taken
  function automatic void drive_grant();
    if (offer && offer_grant.circuit) begin
      int c = int'(offer_grant.ctx);
      if (!circ_ready[c] || circ_len[c] != offer_len) begin
        fail($sformatf("context %0d withdrew or changed its burst while offered", c));
      end
      tally("offer_waited");
    end
    if (!offer && sched_wait_left == 0 && chance(p_grant)) begin
      int choice[$];
      for (int c = 0; c < Ctxs; c++) begin
        if (circuit_enable && ctx_cfg[c].valid && circ_ready[c] && (offer_only < 0 || offer_only == c))
          choice.push_back(c);
      end
      if (req_enable && tags_held < Tags - 2 && free_tag() >= 0 && chance(p_req)) begin
        choice.push_back(-1);
      end
      if (choice.size() > 0) begin
        int pick = choice[rnd(choice.size())];
        offer = 1'b1;
        offer_grant = '0;
        if (pick >= 0) begin
          offer_grant.circuit = 1'b1;
          offer_grant.ctx = 1'(pick);
          offer_grant.cmd = new_cmd();
          offer_len = circ_len[pick];
        end else begin
          offer_grant.cmd = new_cmd();
          offer_len = 5'(offer_grant.cmd.len) + 5'd1;
          tag_busy[offer_grant.cmd.tag] = 1'b1;
          tags_held++;
        end
      end
    end
    grant_valid = offer;
    grant = offer ? offer_grant : crn_grant_t'({$bits(crn_grant_t) {1'b0}});
  endfunction

  // ------------------------------------------------------------------------------------------
  // checks and model updates at the end of the cycle

  function automatic void check_ack();
    int taker = -1;
    // the burst a circuit response of the last cycle acknowledges shows its error now
    if (b_circuit_prev) begin
      for (int c = 0; c < Ctxs; c++) begin
        if (taker < 0 && ref_out[c].size() > 0 && ref_owner[c] == b_stream_prev) taker = c;
      end
    end
    for (int c = 0; c < Ctxs; c++) begin
      bit pending = ref_out[c].size() > 0;
      longint unsigned oldest = pending ? ref_out[c][0].seq : 0;
      bit error = (c == taker) && b_error_prev;
      if (error) tally("circuit_error_shown");
      if (ack[c].pending !== pending || ack[c].oldest !== oldest ||
          ack[c].timeout !== exp_timeout[c] || ack[c].error !== error) begin
        fail($sformatf(
             "context %0d: ack pending %0b oldest %0d timeout %0b error %0b, expected %0b %0d %0b %0b",
             c,
             ack[c].pending,
             ack[c].oldest,
             ack[c].timeout,
             ack[c].error,
             pending,
             oldest,
             exp_timeout[c],
             error
             ));
      end
    end
  endfunction

  function automatic void check_backlog();
    for (int c = 0; c < Ctxs; c++) begin
      if (ctx_prev[c].valid && int'(ctx_prev[c].stream) < Streams) begin
        if (circ_backlog[c] !== backlog_prev[ctx_prev[c].stream]) begin
          fail($sformatf(
               "context %0d backlog %0d, expected %0d",
               c,
               circ_backlog[c],
               backlog_prev[ctx_prev[c].stream]
               ));
        end
      end
    end
  endfunction

  function automatic void check_routing();
    if (exp_rd.size() > 0 && exp_rd[0].at == cycle) begin
      exp_rd_t e = exp_rd.pop_front();
      if (!rd_valid || rd !== e.r) fail($sformatf("read beat of ID %0d not passed on", e.r.id));
    end else if (rd_valid) begin
      fail($sformatf("unexpected read beat to the tracker, ID %0d", rd.id));
    end
    if (exp_wrsp.size() > 0 && exp_wrsp[0].at == cycle) begin
      exp_b_t e = exp_wrsp.pop_front();
      if (!wr_rsp_valid || wr_rsp !== e.b) begin
        fail($sformatf("write response of ID %0d not passed on", e.b.id));
      end
    end else if (wr_rsp_valid) begin
      fail($sformatf("unexpected write response to the tracker, ID %0d", wr_rsp.id));
    end
  endfunction

  function automatic void expect_write(wr_c w);
    exp_aw.push_back(w);
    exp_w.push_back(w);
    writes_open++;
  endfunction

  // the bridge issued a burst of stream s: check it against the head descriptor
  function automatic void dut_issue(int s, int beats);
    stream_c st = streams[s];
    desc_c d;
    wr_c w;
    int c = ctx_of(s);
    if (st.descs.size() == 0) begin
      fail($sformatf("issue for stream %0d without a descriptor", s));
      return;
    end
    d = st.descs[0];
    if (d.port != Port) fail($sformatf("issue for a descriptor of port %0d", d.port));
    if (c < 0) fail($sformatf("issue for stream %0d without a context", s));
    w = new;
    w.id = 128 + s;
    w.circuit = 1'b1;
    w.stream = s;
    w.gap = d.gap;
    w.seq = st.issued;
    w.got = 0;
    w.aw_done = 1'b0;
    w.w_done = 1'b0;
    if (d.gap) begin
      longint unsigned last = end_of(st, 0);
      if (!closed_at(st, 0)) fail("gap issued while open");
      if (beats != 1) fail($sformatf("gap issued with %0d beats", beats));
      w.addr = d.addr;
      w.len = 0;
      w.gap_beats = last - d.start;
      w.data.push_back(gap_record(s, d.start, last - d.start, d.addr));
      w.strb.push_back('1);
      st.issued = last;
      void'(st.descs.pop_front());
      st.merge_ok = 1'b0;
      tally("gap_issued");
    end else begin
      longint unsigned addr = head_addr(st);
      longint unsigned avail = end_of(st, 0) - st.issued;
      longint unsigned left = 64 - ((addr >> 6) % 64);
      longint unsigned n = longint'(beats);
      if (n == 0 || n > 16 || n > avail || n > left) begin
        fail($sformatf(
             "data burst of %0d beats with %0d available and %0d to 4 KiB", beats, avail, left));
      end
      w.addr = addr;
      w.len  = beats - 1;
      for (int i = 0; i < beats; i++) begin
        wbeat_t b;
        w.data.push_back(beat_data(s, st.issued + longint'(i)));
        w.strb.push_back('1);
        b.seq   = st.issued + longint'(i);
        b.port  = Port;
        b.last  = (i == beats - 1);
        b.avail = cycle + 64'd2 + (cdat_jitter ? 64'(rnd(3)) : 64'd0);
        if (st.wq.size() > 0 && st.wq[$].avail > b.avail) b.avail = st.wq[$].avail;
        if (cdat_jitter && chance(20)) b.avail += 64'(rnd(6));
        st.wq.push_back(b);
      end
      st.unsent[Port] += beats;
      if (st.unsent[Port] > UnsentLimit) begin
        fail($sformatf(
             "stream %0d: %0d beats formed and unsent, above %0d", s, st.unsent[Port], UnsentLimit
             ));
      end
      st.issued += n;
      st.unissued -= beats;
      if (n < 16 && n < left) tally("short_burst");
      if (n == left && n < 16) tally("burst_to_4k");
      tally("data_issued");
    end
    expect_write(w);
    if (c >= 0) begin
      if (ref_out[c].size() == 0) ref_owner[c] = s;
      ref_out[c].push_back('{seq: w.seq, issued_at: cycle});
    end
    retire(st);
  endfunction

  function automatic void check_issue();
    int want = -1;
    logic [4:0] want_len = '0;
    if (grant_prev && grant_prev_g.circuit) begin
      want = int'(ctx_cfg[grant_prev_g.ctx].stream);
      want_len = grant_prev_len;
    end
    for (int s = 0; s < Streams; s++) begin
      if (issue[s] !== (s == want)) begin
        fail($sformatf("issue of stream %0d is %0b, expected %0b", s, issue[s], s == want));
      end else if (issue[s]) begin
        if (issue_beats[s] !== want_len) begin
          fail($sformatf("issue of %0d beats for a grant of %0d", issue_beats[s], want_len));
        end
        dut_issue(s, int'(issue_beats[s]));
      end
    end
    if (grant_prev && !grant_prev_g.circuit) begin
      crn_mem_cmd_t cmd = grant_prev_g.cmd;
      if (cmd.write) begin
        wr_c w = new;
        w.id = int'(cmd.tag);
        w.circuit = 1'b0;
        w.addr = longint'(cmd.addr);
        w.len = int'(cmd.len);
        w.got = 0;
        w.aw_done = 1'b0;
        w.w_done = 1'b0;
        w.tag = int'(cmd.tag);
        for (int i = 0; i <= w.len; i++) begin
          wb_beat_t b;
          b.data  = rnd_data();
          b.strb  = chance(50) ? '1 : StrbBits'({rnd(32'hffff_ffff), rnd(32'hffff_ffff)});
          b.last  = (i == w.len);
          b.avail = (wb_q.size() > 0) ? wb_q[$].avail : cycle + 64'(rnd(3));
          if (chance(100 - p_wb)) b.avail += 64'(rnd(4));
          wb_q.push_back(b);
          w.data.push_back(b.data);
          w.strb.push_back(b.strb);
        end
        expect_write(w);
      end else begin
        rd_op_c op = new;
        op.id = int'(cmd.tag);
        op.addr = longint'(cmd.addr);
        op.len = int'(cmd.len);
        op.next_beat = 0;
        exp_ar.push_back(op);
      end
    end
  endfunction

  function automatic void stream_updates();
    for (int s = 0; s < Streams; s++) begin
      stream_c st = streams[s];

      // write data handshakes of this bridge; the ring of another port has a channel of its own
      if (cdat_valid[s] && cdat_ready[s]) begin
        wbeat_t b = st.wq.pop_front();
        if (st.other_wq.size() > 0 && st.other_wq[0].seq < b.seq) tally("taken_past_other_port");
        st.unsent[b.port]--;
        st.held--;
        last_progress = cycle;
      end
      if (st.other_wq.size() > 0 && st.other_wq[0].avail <= cycle && chance(p_other)) begin
        wbeat_t b = st.other_wq.pop_front();
        st.unsent[b.port]--;
        st.held--;
      end

      // the bridge of another port issues that port's descriptors
      if (st.descs.size() > 0 && st.descs[0].port != Port && chance(p_other)) begin
        desc_c d = st.descs[0];
        if (d.gap) begin
          if (closed_at(st, 0)) begin
            st.issued = end_of(st, 0);
            void'(st.descs.pop_front());
            st.merge_ok = 1'b0;
          end
        end else begin
          longint unsigned addr = head_addr(st);
          longint unsigned len = end_of(st, 0) - st.issued;
          longint unsigned left = 64 - ((addr >> 6) % 64);
          int free_beats = UnsentLimit - st.unsent[OtherPort];
          longint unsigned room = longint'(free_beats);
          if (len > 16) len = 16;
          if (left < len) len = left;
          if (room < len) len = room;
          for (longint unsigned i = 0; i < len; i++) begin
            wbeat_t b;
            b.seq   = st.issued + longint'(i);
            b.port  = d.port;
            b.last  = (i == len - 1);
            b.avail = (st.other_wq.size() > 0) ? st.other_wq[$].avail : cycle + 2;
            st.other_wq.push_back(b);
          end
          st.unsent[OtherPort] += int'(len);
          st.issued += len;
          st.unissued -= int'(len);
        end
        retire(st);
      end

      // arrivals and barriers
      if (st.active && chance(st.rate)) begin
        void'(arrive(st));
      end
      if (p_barrier != 0 && chance(
              p_barrier
          ) && st.descs.size() > 0 && st.descs[$].gap && !st.descs[$].closed) begin
        st.descs[$].closed = 1'b1;
        st.merge_ok = 1'b0;
        tally("barrier_closed_gap");
      end
      retire(st);
    end
  endfunction

  function automatic void finish_write(wr_c w);
    b_t b;
    if (w.circuit) begin
      stream_c st = streams[w.stream];
      if (w.gap) begin
        for (longint unsigned q = w.seq; q < w.seq + w.gap_beats; q++) begin
          st.written[q] = st.written.exists(q) ? st.written[q] + 1 : 1;
        end
      end else begin
        for (int i = 0; i <= w.len; i++) begin
          longint unsigned q = w.seq + longint'(i);
          st.written[q] = st.written.exists(q) ? st.written[q] + 1 : 1;
        end
      end
    end
    b.id   = w.id;
    b.due  = cycle + longint'(latency());
    b.resp = RespOkay;
    if (chance(p_berr)) begin
      b.resp = chance(50) ? RespSlverr : RespDecerr;
      tally(w.circuit ? "circuit_error_response" : "requester_error_response");
    end
    b_by_id[w.id].push_back(b);
  endfunction

  function automatic void memory_updates();
    // addresses in grant order
    if (mem_req.aw_valid && mem_rsp.aw_ready) begin
      last_progress = cycle;
      if (exp_aw.size() == 0) begin
        fail("AW without a grant");
      end else begin
        wr_c w = exp_aw.pop_front();
        if (int'(mem_req.aw.id) != w.id || longint'(mem_req.aw.addr) != w.addr ||
            int'(mem_req.aw.len) != w.len || mem_req.aw.size != 3'd6 ||
            mem_req.aw.burst != BurstIncr || mem_req.aw.lock != 1'b0) begin
          fail($sformatf(
               "AW id %0h addr %0h len %0d, expected id %0h addr %0h len %0d",
               mem_req.aw.id,
               mem_req.aw.addr,
               mem_req.aw.len,
               w.id,
               w.addr,
               w.len
               ));
        end
        w.aw_done = 1'b1;
        if (w.w_done) finish_write(w);
      end
    end
    if (mem_req.w_valid && mem_rsp.w_ready) begin
      last_progress = cycle;
      if (measure) begin
        if (w_beats == 0) w_first = cycle;
        w_beats++;
        w_last = cycle;
      end
      if (exp_w.size() == 0) begin
        fail("W beat without a burst");
      end else begin
        wr_c w = exp_w[0];
        if (mem_req.w.data !== w.data[w.got] || mem_req.w.strb !== w.strb[w.got] ||
            mem_req.w.last !== (w.got == w.len)) begin
          fail($sformatf(
               "W beat %0d of ID %0h (%s) wrong",
               w.got,
               w.id,
               w.circuit ? (w.gap ? "gap record" : "stream data") : "requester"
               ));
        end
        w.got++;
        if (w.got > w.len) begin
          void'(exp_w.pop_front());
          w.w_done = 1'b1;
          if (w.aw_done) finish_write(w);
        end
      end
    end
    if (mem_req.ar_valid && mem_rsp.ar_ready) begin
      last_progress = cycle;
      if (exp_ar.size() == 0) begin
        fail("AR without a grant");
      end else begin
        rd_op_c op = exp_ar.pop_front();
        if (int'(mem_req.ar.id) != op.id || longint'(mem_req.ar.addr) != op.addr ||
            int'(mem_req.ar.len) != op.len || mem_req.ar.size != 3'd6 ||
            mem_req.ar.burst != BurstIncr) begin
          fail($sformatf(
               "AR id %0h addr %0h len %0d, expected id %0h addr %0h len %0d",
               mem_req.ar.id,
               mem_req.ar.addr,
               mem_req.ar.len,
               op.id,
               op.addr,
               op.len
               ));
        end
        op.due = cycle + longint'(latency());
        reads.push_back(op);
      end
    end

    // responses, always taken outside reset
    if (mem_rsp.r_valid) begin
      if (!mem_req.r_ready) fail("RREADY low outside reset");
      last_progress = cycle;
      if (!mem_rsp.r.id[7]) begin
        exp_rd.push_back('{at: cycle + 1, r: mem_rsp.r});
        foreach (reads[i]) begin
          if (reads[i].id == int'(mem_rsp.r.id)) begin
            reads[i].next_beat++;
            if (mem_rsp.r.last) begin
              tag_busy[reads[i].id] = 1'b0;
              tags_held--;
              reads.delete(i);
              tally("read_done");
            end
            break;
          end
        end
      end
    end
    b_circuit_prev = 1'b0;
    if (mem_rsp.b_valid) begin
      int id = int'(mem_rsp.b.id);
      if (!mem_req.b_ready) fail("BREADY low outside reset");
      last_progress = cycle;
      if (b_by_id.exists(
              id
          ) && b_by_id[id].size() > 0 && b_by_id[id][0].due <= cycle &&
              b_by_id[id][0].resp == mem_rsp.b.resp && !never_answer.exists(
              id
          )) begin
        void'(b_by_id[id].pop_front());
        writes_open--;
        if (id < 128) begin
          tag_busy[id] = 1'b0;
          tags_held--;
        end
      end
      if (id < 128) begin
        exp_wrsp.push_back('{at: cycle + 1, b: mem_rsp.b});
      end else if ((id & 32'h78) == 0) begin
        b_circuit_prev = 1'b1;
        b_stream_prev  = id & 7;
        b_error_prev   = mem_rsp.b.resp inside {RespSlverr, RespDecerr};
      end
    end
  endfunction

  // acknowledge reference: responses of the last cycle leave, issues of this cycle join
  function automatic void ack_updates(bit [Streams-1:0] issued_now);
    for (int c = 0; c < Ctxs; c++) begin
      // with MEM_TIMEOUT at 0, the fence of the owner's acquisition port in the last cycle
      // applies the containment bound
      longint timeout = longint'(sw_cfg.mem_timeout);
      bit bound = timeout == 0 && ref_out[c].size() > 0 && acq_fence_prev[ref_owner[c]];
      if (bound) timeout = ContainBound;
      if (timeout != 0 && ref_out[c].size() > 0 &&
          ref_out[c][0].issued_at + timeout + 2 <= cycle) begin
        if (!exp_timeout[c]) tally(bound ? "contain_timeout" : "timeout");
        exp_timeout[c] = 1'b1;
      end
    end
    if (b_circuit_prev) begin
      for (int c = 0; c < Ctxs; c++) begin
        if (ref_out[c].size() > 0 && ref_owner[c] == b_stream_prev) begin
          void'(ref_out[c].pop_front());
          tally("circuit_ack");
          break;
        end
      end
    end
  endfunction

  function automatic void observe();
    check_ack();
    check_backlog();
    check_routing();
    ack_updates(issue);
    check_issue();

    // grant handshake, issued in the next cycle
    grant_prev = 1'b0;
    if (sched_wait_left > 0) sched_wait_left--;
    if (offer && grant_ready) begin
      grant_prev = 1'b1;
      grant_prev_g = offer_grant;
      grant_prev_len = offer_len;
      offer = 1'b0;
      if (sched_wait) sched_wait_left = int'(offer_len) - 1;
      if (offer_grant.circuit) tally("circuit_grant");
      else tally(offer_grant.cmd.write ? "write_grant" : "read_grant");
    end else if (offer) begin
      tally("grant_held");
    end

    // write buffer
    if (wb_valid && wb_ready) void'(wb_q.pop_front());
    else if (wb_ready && !wb_valid && exp_w.size() > 0 && !exp_w[0].circuit) tally("wb_wait");

    stream_updates();
    memory_updates();
    port_monitor();

    for (int s = 0; s < Streams; s++) backlog_prev[s] = backlog[s];
    for (int c = 0; c < Ctxs; c++) ctx_prev[c] = ctx_cfg[c];
    acq_fence_prev = acq_fence;
  endfunction

  function automatic void check_reset_outputs();
    if (grant_ready || circ_ready != '0 || issue != '0 || cdat_ready != '0 || wb_ready ||
        rd_valid || wr_rsp_valid || mem_req.aw_valid || mem_req.w_valid || mem_req.ar_valid ||
        mem_req.r_ready || mem_req.b_ready) begin
      fail("a ready or valid output is high in reset");
    end
    for (int c = 0; c < Ctxs; c++) begin
      if (ack[c].pending || ack[c].timeout) fail("acknowledge state set in reset");
    end
  endfunction

  function automatic void drive_idle();
    desc_valid = '0;
    desc = '0;
    backlog = '0;
    cdat_valid = '0;
    cdat_data = '0;
    cdat_last = '0;
    wb_valid = 1'b0;
    wb = '0;
    grant_valid = 1'b0;
    grant = '0;
    mem_rsp = '0;
    for (int c = 0; c < Ctxs; c++) ctx[c] = '0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // cycle and phases

  // every cycle runs in the one process below, so the cycle code is built once: Verilator copies
  // a task into each call, and a copy in every phase kept its build from finishing
  typedef struct packed {
    logic fence;
    logic port_fenced;
    logic check_circuits;
    logic check_frozen;
  } cycle_kind_t;

  cycle_kind_t cycle_kind;
  int cycle_requester;
  crn_ack_state_t [Ctxs-1:0] cycle_frozen;
  longint unsigned cycles_asked = 0;
  longint unsigned cycles_done = 0;

  task automatic next_cycle(cycle_kind_t kind, int requester, crn_ack_state_t [Ctxs-1:0] frozen);
    cycle_kind = kind;
    cycle_requester = requester;
    cycle_frozen = frozen;
    cycles_asked++;
    wait (cycles_done == cycles_asked);
  endtask

  task automatic step();
    next_cycle('0, 0, '0);
  endtask

  task automatic fence_cycle(bit port_fenced, int grant_requester, bit check_circuits,
                             crn_ack_state_t [Ctxs-1:0] frozen, bit check_frozen);
    next_cycle('{fence: 1'b1, port_fenced: port_fenced, check_circuits: check_circuits,
                 check_frozen: check_frozen}, grant_requester, frozen);
  endtask

  initial begin
    forever begin
      wait (cycles_asked != cycles_done);
      if (cycle_kind.fence) begin
        fence_cycle_body(cycle_kind.port_fenced, cycle_requester, cycle_kind.check_circuits,
                         cycle_frozen, cycle_kind.check_frozen);
      end else begin
        step_body();
      end
      cycles_done++;
    end
  end

  task automatic step_body();
    @(negedge clk);
    cycle++;
    if (cycle > cycle_limit) $fatal(1, "cycle limit reached");
    if (rst_n && work_left() && cycle - last_progress > longint'(StallLimit) && !stalled() &&
        never_answer.size() == 0) begin
      $fatal(1, "no progress for %0d cycles", StallLimit);
    end
    if (!rst_n) begin
      drive_idle();
      #1;
      check_reset_outputs();
      port_monitor_reset();
      backlog_prev = '0;
      for (int c = 0; c < Ctxs; c++) ctx_prev[c] = '0;
      return;
    end
    if (stall_every != 0 && cycle >= next_stall) begin
      stall_until = cycle + 64'(stall_min) + 64'(rnd(stall_max - stall_min + 1));
      next_stall  = stall_until + 64'(stall_every / 2) + 64'(rnd(stall_every));
      tally("memory_stall");
    end
    drive_ctx();
    drive_streams();
    drive_memory();
    drive_wb();
    acq_fence = next_acq_fence;
    #1;
    drive_grant();
    #1;
    observe();
  endtask

  function automatic bit work_left();
    if (exp_aw.size() > 0 || exp_w.size() > 0 || exp_ar.size() > 0 || reads.size() > 0) return 1;
    if (writes_open > 0) return 1;
    for (int s = 0; s < Streams; s++) begin
      if (streams[s].descs.size() > 0 || streams[s].wq.size() > 0 || streams[s].other_wq.size() > 0)
        return 1;
    end
    return 0;
  endfunction

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // stop the streams and the requesters, and wait until everything is written and answered
  task automatic drain();
    longint unsigned start = cycle;
    bit busy;
    req_enable  = 1'b0;
    stall_every = 0;
    for (int s = 0; s < Streams; s++) stop_stream(streams[s]);
    do begin
      step();
      busy = offer || grant_prev || work_left() || tags_held > 0;
      for (int c = 0; c < Ctxs; c++) if (ref_out[c].size() > 0) busy = 1'b1;
    end while (busy);
    repeat (4) step();
    check_written();
    $display("drained in %0d cycles at cycle %0d", cycle - start, cycle);
  endtask

  // every accepted beat of this port written exactly once, as data or inside a gap record
  function automatic void check_written();
    for (int s = 0; s < Streams; s++) begin
      stream_c st = streams[s];
      int checked = 0;
      for (longint unsigned q = st.check_from; q < st.accepted; q++) begin
        if (st.seq_port.exists(q) && st.seq_port[q] == Port) begin
          int n = st.written.exists(q) ? st.written[q] : 0;
          if (n != 1) begin
            fail($sformatf("stream %0d beat %0d written %0d times", s, q, n));
            break;
          end
          checked++;
        end
      end
      if (checked > 0)
        $display("stream %0d: %0d beats written or covered by gap records", s, checked);
      st.check_from = st.accepted;
      st.seq_port.delete();
      st.written.delete();
    end
  endfunction

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    forget_models();
    run(cycles);
    rst_n = 1'b1;
  endtask

  // what the environment knows of bursts the bridge no longer holds
  function automatic void forget_models();
    for (int s = 0; s < Streams; s++) reset_stream(streams[s]);
    exp_aw.delete();
    exp_w.delete();
    exp_ar.delete();
    reads.delete();
    b_by_id.delete();
    exp_rd.delete();
    exp_wrsp.delete();
    wb_q.delete();
    for (int t = 0; t < Tags; t++) tag_busy[t] = 1'b0;
    tags_held   = 0;
    writes_open = 0;
    for (int c = 0; c < Ctxs; c++) begin
      ref_out[c].delete();
      exp_timeout[c] = 1'b0;
    end
    b_circuit_prev = 1'b0;
    offer = 1'b0;
    grant_prev = 1'b0;
    sched_wait_left = 0;
    never_answer.delete();
    stall_until = 0;
    next_acq_fence = '0;
    acq_fence_prev = '0;
  endfunction

  function automatic void set_ctx(int c, bit valid, int s);
    ctx_cfg[c] = '0;
    ctx_cfg[c].valid = valid;
    ctx_cfg[c].stream = StreamBits'(s);
    ctx_cfg[c].slots = 5'd27;
  endfunction

  function automatic void setup_streams();
    for (int s = 0; s < Streams; s++) begin
      stream_c st = streams[s];
      st.port = Port;
      st.base = (64'(s) + 64'd1) << 20;
      st.size = 64'd4096 * (64'd2 + 64'(s % 3));
    end
  endfunction

  // first cycle after reset: a grant and a read beat are taken at once
  task automatic first_cycle_access();
    @(negedge clk);
    cycle++;
    drive_ctx();
    drive_streams();
    drive_memory();
    drive_wb();
    mem_rsp.r_valid = 1'b1;
    mem_rsp.r.id = 8'h05;
    mem_rsp.r.data = rnd_data();
    mem_rsp.r.last = 1'b1;
    offer = 1'b1;
    offer_grant = '0;
    offer_grant.cmd = new_cmd();
    offer_grant.cmd.write = 1'b0;
    offer_len = 5'(offer_grant.cmd.len) + 5'd1;
    tag_busy[offer_grant.cmd.tag] = 1'b1;
    tags_held++;
    #1;
    drive_grant();
    #1;
    if (!grant_ready || !mem_req.r_ready || !mem_req.b_ready) fail("not ready after reset");
    else tally("first_cycle_access");
    observe();
  endtask

  // ------------------------------------------------------------------------------------------
  // containment

  // Every requester grant is reported to the tracker in its cycle, and dropped while the port or
  // its requester is fenced.
  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit fire = grant_valid && grant_ready && !grant.circuit;
      if (tag_issue_valid !== fire) fail("tag_issue_valid_o does not follow the requester grants");
      if (fire && (tag_issue !== grant.cmd.tag || tag_issue_len !== grant.cmd.len ||
                   tag_issue_drop !== (mem_fence || req_fence[grant.cmd.requester]))) begin
        fail("grant reported with the wrong tag, length or drop");
      end
    end
  end

  // Manager port rules that hold in every cycle, the fence included: a request or W beat shown
  // and not taken stays shown with its payload until the clear, the fence starts no AW or AR, a
  // fenced W beat belongs to a burst the memory has begun or whose AW it has taken, every such
  // burst is whole when the clear begins, and the cleared port shows no valid and no ready.
  bit mon_aw_wait = 1'b0;
  bit mon_w_wait = 1'b0;
  bit mon_ar_wait = 1'b0;
  crn_mem_ax_t mon_aw_prev;
  crn_w_t mon_w_prev;
  crn_mem_ax_t mon_ar_prev;
  bit mon_cleared = 1'b0;
  int mon_aw_lens[$];
  int mon_w_lens[$];
  int mon_w_beats = 0;
  int mon_fence_data_beats = 0;

  function automatic void port_monitor_reset();
    mon_aw_wait = 1'b0;
    mon_w_wait = 1'b0;
    mon_ar_wait = 1'b0;
    mon_aw_lens.delete();
    mon_w_lens.delete();
    mon_w_beats = 0;
    mon_fence_data_beats = 0;
  endfunction

  function automatic void port_monitor();
    bit owed;
    if (mem_clear) begin
      if (mem_req.aw_valid || mem_req.w_valid || mem_req.ar_valid) fail("valid on the memory port while cleared");
      if (mem_req.b_ready || mem_req.r_ready) fail("ready on the memory port while cleared");
      if (!mon_cleared) begin
        if (mon_w_beats != 0 || mon_aw_lens.size() != 0) fail("W burst left unfinished at the clear");
        tally("clear_quiet");
      end
      mon_cleared = 1'b1;
      port_monitor_reset();
      return;
    end
    mon_cleared = 1'b0;

    // held until taken
    if (mon_aw_wait && (!mem_req.aw_valid || mem_req.aw !== mon_aw_prev)) fail("AW withdrawn or changed before ready");
    if (mon_w_wait && (!mem_req.w_valid || mem_req.w !== mon_w_prev)) fail("W withdrawn or changed before ready");
    if (mon_ar_wait && (!mem_req.ar_valid || mem_req.ar !== mon_ar_prev)) fail("AR withdrawn or changed before ready");

    // nothing new while fenced
    owed = (mon_w_beats != 0) || (mon_aw_lens.size() != 0) || (mem_req.aw_valid && mon_w_lens.size() == 0);
    if (mem_fence) begin
      if (mem_req.aw_valid && !mon_aw_wait) fail("AW started while fenced");
      if (mem_req.ar_valid && !mon_ar_wait) fail("AR started while fenced");
      if (mem_req.w_valid && !mon_w_wait && !owed) fail("W beat of a burst the memory was not owed while fenced");
      if (mem_req.aw_valid && mem_rsp.aw_ready) tally("fence_held_aw");
      if (mem_req.ar_valid && mem_rsp.ar_ready) tally("fence_held_ar");
      if (mem_req.w_valid && mem_rsp.w_ready) begin
        if (mem_req.w.strb == '0) begin
          if (mem_req.w.data != '0) fail("filler beat carries data");
          tally("fence_fill_beat");
        end else begin
          // only beats queued toward the memory before the fence carry data
          if (++mon_fence_data_beats > 2) fail("more than two data beats sent while fenced");
          tally("fence_data_beat");
        end
      end
    end else begin
      mon_fence_data_beats = 0;
    end

    // AW and W bursts paired in order
    if (mem_req.aw_valid && mem_rsp.aw_ready) begin
      if (mon_w_lens.size() > 0) begin
        if (mon_w_lens.pop_front() != int'(mem_req.aw.len) + 1) fail("W burst length differs from its AW");
      end else begin
        mon_aw_lens.push_back(int'(mem_req.aw.len) + 1);
      end
    end
    if (mem_req.w_valid && mem_rsp.w_ready) begin
      mon_w_beats++;
      if (mem_req.w.last) begin
        if (mon_aw_lens.size() > 0) begin
          if (mon_aw_lens.pop_front() != mon_w_beats) fail("W burst length differs from its AW");
        end else begin
          mon_w_lens.push_back(mon_w_beats);
        end
        mon_w_beats = 0;
      end
    end

    mon_aw_wait = mem_req.aw_valid && !mem_rsp.aw_ready;
    mon_w_wait = mem_req.w_valid && !mem_rsp.w_ready;
    mon_ar_wait = mem_req.ar_valid && !mem_rsp.ar_ready;
    mon_aw_prev = mem_req.aw;
    mon_w_prev = mem_req.w;
    mon_ar_prev = mem_req.ar;
  endfunction

  // the same rules at the port, sampled by the clock
  tb_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req.aw_valid && !mem_rsp.aw_ready |=> mem_clear || (mem_req.aw_valid && $stable(mem_req.aw)));
  tb_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req.w_valid && !mem_rsp.w_ready |=> mem_clear || (mem_req.w_valid && $stable(mem_req.w)));
  tb_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req.ar_valid && !mem_rsp.ar_ready |=> mem_clear || (mem_req.ar_valid && $stable(mem_req.ar)));
  tb_quiet_while_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) mem_clear |->
      !mem_req.aw_valid && !mem_req.w_valid && !mem_req.ar_valid && !mem_req.b_ready && !mem_req.r_ready);

  int unsigned n_fence_grants = 0;
  int unsigned n_fence_responses = 0;
  int unsigned n_fence_wb = 0;
  int unsigned n_fence_cdat = 0;
  int unsigned n_fence_pending = 0;
  int unsigned n_req_fence_grants = 0;
  // applied at the start of the next cycle
  bit next_fence = 1'b0;
  bit fence_past_first = 1'b0;
  // fenced cycles before the current one, 0 in the first fence cycle
  int fence_age = 0;
  bit next_clear = 1'b0;
  logic [Cfg.req_ports-1:0] next_req_fence = '0;

  // One cycle of a fenced port, driven by hand: the stream units present the beats they were
  // issued, the write buffer the data of granted writes, the memory answers at random, and the
  // scheduler offers requester bursts, all of which must be dropped.
  task automatic fence_cycle_body(bit port_fenced, int grant_requester, bit check_circuits,
                                  crn_ack_state_t [Ctxs-1:0] frozen, bit check_frozen);
    logic [Ctxs-1:0] offered;
    bit fence_was;
    bit dropped;
    @(negedge clk);
    cycle++;
    fence_was = mem_fence;
    mem_fence = next_fence;
    mem_clear = next_clear;
    req_fence = next_req_fence;
    fence_age = (mem_fence && fence_was) ? fence_age + 1 : 0;
    // The streams lose their rings on the port in the second fence cycle and withdraw their
    // descriptors from the third, so a burst still on offer then has no descriptor behind it.
    drive_streams();
    if (fence_age >= 2) desc_valid = '0;
    cdat_valid = '0;
    for (int s = 0; s < Streams; s++) begin
      stream_c st = streams[s];
      // the other port's bridge takes its own beats
      st.other_wq.delete();
      if (st.wq.size() > 0 && st.wq[0].avail <= cycle) begin
        cdat_valid[s] = 1'b1;
        cdat_data[s]  = beat_data(s, st.wq[0].seq);
        cdat_last[s]  = st.wq[0].last;
      end
    end
    drive_wb();
    mem_rsp = '0;
    mem_rsp.aw_ready = chance(50);
    mem_rsp.w_ready = chance(50);
    mem_rsp.ar_ready = chance(50);
    // the memory controller is in reset while the port is cleared
    if (port_fenced && !mem_clear && chance(40)) begin
      mem_rsp.r_valid = 1'b1;
      mem_rsp.r.id = chance(50) ? MemIdBits'(rnd(Tags)) : (8'h80 | MemIdBits'(rnd(Streams)));
      mem_rsp.r.data = rnd_data();
      mem_rsp.r.last = 1'(rnd(2));
    end
    if (port_fenced && !mem_clear && chance(40)) begin
      mem_rsp.b_valid = 1'b1;
      mem_rsp.b.id = chance(50) ? MemIdBits'(rnd(Tags)) :
          (8'h80 | MemIdBits'(ctx_cfg[rnd(Ctxs)].stream));
    end
    // offers paced as the scheduler paces them, and none at all for grant_requester -2
    if (!offer && grant_requester != -2 && wb_q.size() < 24 && chance(20)) begin
      offer = 1'b1;
      offer_grant = '0;
      offer_grant.cmd = new_cmd();
      if (grant_requester >= 0) offer_grant.cmd.requester = ReqBits'(grant_requester);
      offer_len = 5'(offer_grant.cmd.len) + 5'd1;
    end
    grant_valid = offer;
    grant = offer ? offer_grant : crn_grant_t'({$bits(crn_grant_t) {1'b0}});
    #1;
    port_monitor();
    // A circuit burst on offer stays shown. Its grant is issued to the stream only in the first
    // fence cycle, and dropped from the second on.
    offered = '0;
    if (offer && offer_grant.circuit) begin
      offered[offer_grant.ctx] = 1'b1;
      if (fence_past_first) tally("fence_circuit_offer_held");
      if (!circ_ready[offer_grant.ctx] || circ_len[offer_grant.ctx] != offer_len) begin
        fail("circuit burst withdrawn or changed while offered in the fence");
      end
    end
    begin
      int want = -1;
      if (grant_prev && grant_prev_g.circuit) want = int'(ctx_cfg[grant_prev_g.ctx].stream);
      for (int s = 0; s < Streams; s++) begin
        if (issue[s] !== (s == want)) begin
          fail($sformatf("issue of stream %0d is %0b while fenced, expected %0b", s, issue[s], s == want));
        end else if (issue[s]) begin
          if (issue_beats[s] !== grant_prev_len) fail("fenced issue with the wrong length");
          dut_issue(s, int'(issue_beats[s]));
          tally("fence_circuit_issue");
        end
      end
    end
    dropped = offer && grant_ready && offer_grant.circuit && fence_was;
    grant_prev = offer && grant_ready && !dropped;
    grant_prev_g = offer_grant;
    grant_prev_len = offer_len;
    if (port_fenced && !mem_clear && (!mem_req.r_ready || !mem_req.b_ready)) fail("response not taken while fenced");
    if (rd_valid || wr_rsp_valid) fail("response passed on while fenced");
    if (check_circuits && (circ_ready & ~offered) != '0) fail("circuit burst shown while fenced");
    if (check_frozen) begin
      for (int c = 0; c < Ctxs; c++) begin
        if (ack[c] !== frozen[c]) fail($sformatf("acknowledge state of context %0d moved while fenced", c));
      end
    end
    if (mem_rsp.r_valid || mem_rsp.b_valid) n_fence_responses++;
    if (offer && grant_ready) begin
      if (port_fenced) n_fence_grants++;
      else n_req_fence_grants++;
      if (dropped) begin
        tally("fence_circuit_offer_dropped");
      end else if (offer_grant.circuit) begin
        tally("fence_circuit_offer_taken");
      end else if (offer_grant.cmd.write) begin
        for (int k = 0; k < int'(offer_len); k++) begin
          wb_beat_t b;
          b.data = rnd_data();
          b.strb = '1;
          b.last = (k == int'(offer_len) - 1);
          b.avail = cycle + 1;
          wb_q.push_back(b);
        end
      end
      offer = 1'b0;
    end
    if (wb_valid && wb_ready) begin
      void'(wb_q.pop_front());
      n_fence_wb++;
    end
    for (int s = 0; s < Streams; s++) begin
      if (cdat_valid[s] && cdat_ready[s]) begin
        void'(streams[s].wq.pop_front());
        n_fence_cdat++;
      end
    end
  endtask

  // Memory port fenced in mid-traffic with circuit and requester bursts outstanding, then cleared.
  // With stall_first the memory holds off every channel before the fence, so that requests and
  // W beats are on show when it rises.
  task automatic fence_phase(int cycles, bit stall_first);
    crn_ack_state_t [Ctxs-1:0] frozen;
    int waited;
    bit owed;
    int unsigned p_req_saved;
    int unsigned p_write_saved;
    $display("phase: fence and clear of the memory port, cycle %0d", cycle);
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b1, StreamB);
    arm_stream(streams[StreamA], 42);
    arm_stream(streams[StreamB], 42);
    req_enable = 1'b1;
    p_aw = 50;
    p_w = 60;
    p_ar = 50;
    p_b = 15;
    run(200 + int'(rnd(cycles)));
    if (stall_first) begin
      p_aw = 0;
      p_w = 60;
      p_ar = 0;
      p_req_saved = p_req;
      p_write_saved = p_write;
      p_req = 100;
      p_write = 0;
      circuit_enable = 1'b0;
      run(30);
      circuit_enable = 1'b1;
      p_req = p_req_saved;
      p_write = p_write_saved;
      p_aw = 5;
      p_w  = 5;
      p_ar = 5;
    end
    // no grant in flight, so every queued burst is one the model knows
    req_enable = 1'b0;
    while (offer || grant_prev) step();
    // the queues fill behind the stall, so a circuit burst offered now is still on offer when
    // the fence rises
    if (stall_first) begin
      p_aw = 0;
      p_w = 0;
      p_ar = 0;
      run(15 + int'(rnd(10)));
      // A few W beats let the W queue move, a full AR queue gives up a request so that grants go
      // on, and requester writes fill the W queue but for its last place, which a circuit burst
      // then takes. The next circuit burst offered waits for the W queue, and the requests left
      // in the AR queue stay on show.
      p_req_saved = p_req;
      p_write_saved = p_write;
      p_req = 100;
      p_write = 100;
      for (int k = 0; k < 2000; k++) begin
        if (offer && offer_grant.circuit && int'(u_dut.wq_count) == 8 && !grant_prev) break;
        req_enable = (int'(u_dut.wq_count) < 7);
        p_w = 5;
        p_ar = (int'(u_dut.ar_count) == 8) ? 5 : 0;
        step();
        p_w = 0;
        p_ar = 0;
      end
      req_enable = 1'b0;
      p_req = p_req_saved;
      p_write = p_write_saved;
      // The beats behind those on show come late, so the full W queue moves at most once in the
      // first fence cycles and the circuit burst stays on offer into the second one.
      for (int s = 0; s < Streams; s++) begin
        for (int i = 1; i < streams[s].wq.size(); i++) begin
          if (streams[s].wq[i].avail < cycle + 6) streams[s].wq[i].avail = cycle + 6;
        end
      end
      for (int i = 1; i < wb_q.size(); i++) begin
        if (wb_q[i].avail < cycle + 6) wb_q[i].avail = cycle + 6;
      end
    end
    for (int c = 0; c < Ctxs; c++) if (ack[c].pending) n_fence_pending++;

    $display("fence: queues at the fence aw %0d ar %0d w %0d, tags held %0d", u_dut.aw_count,
             u_dut.ar_count, u_dut.wq_count, tags_held);
    next_fence = 1'b1;
    frozen = ack;
    fence_past_first = 1'b0;
    fence_cycle(1'b1, -1, 1'b0, frozen, 1'b0);
    fence_past_first = 1'b1;
    if (mem_quiet) fail("quiet in the first fence cycle");
    // the state of the first fence cycle holds from then on, and timers that ran on would fire
    frozen = ack;
    sw_cfg.mem_timeout = 20'd1;
    waited = 0;
    do begin
      fence_cycle(1'b1, (waited < 300) ? -1 : -2, 1'b1, frozen, 1'b1);
      owed = wb_q.size() > 0;
      for (int s = 0; s < Streams; s++) if (streams[s].wq.size() > 0) owed = 1'b1;
      if (++waited > 4000) begin
        $display("quiet %b wb_q %0d wq %0d %0d offer %b wb_valid %b wb_ready %b cdat_valid %b cdat_ready %b owed %0d wqc %0d head %p",
                 mem_quiet, wb_q.size(), streams[StreamA].wq.size(), streams[StreamB].wq.size(), offer, wb_valid, wb_ready, cdat_valid, cdat_ready, u_dut.owed_q, u_dut.wq_count, u_dut.wq_head);
        $fatal(1, "the fenced port never became quiet");
      end
    end while (!mem_quiet || owed);
    // the bursts the memory was owed are finished before the clear, which would drop them
    waited = 0;
    while (mon_w_beats != 0 || mon_aw_lens.size() != 0) begin
      fence_cycle(1'b1, -1, 1'b1, frozen, 1'b1);
      if (++waited > 2000) begin
        $display("w beats %0d aw lens %0d w lens %0d lead %0d wlen %0d w_out %b owed %b",
                 mon_w_beats, mon_aw_lens.size(), mon_w_lens.size(), u_dut.aw_lead_q,
                 u_dut.wlen_count, u_dut.w_out_valid, u_dut.w_owed);
        $fatal(1, "the fenced port never finished the W bursts it owed");
      end
    end
    repeat (20 + rnd(40)) begin
      fence_cycle(1'b1, -1, 1'b1, frozen, 1'b1);
      if (!mem_quiet) fail("quiet fell while fenced");
    end

    // the clear returns the contexts to their reset state
    next_clear = 1'b1;
    fence_cycle(1'b1, -1, 1'b1, frozen, 1'b0);
    repeat (1 + rnd(4)) begin
      fence_cycle(1'b1, -1, 1'b1, frozen, 1'b0);
      for (int c = 0; c < Ctxs; c++) begin
        if (ack[c].pending || ack[c].timeout || ack[c].oldest != '0) fail("acknowledge state kept through the clear");
      end
    end
    // the grants dropped during the fence have their data still coming
    while (offer || wb_q.size() > 0) fence_cycle(1'b1, -2, 1'b1, frozen, 1'b0);
    @(negedge clk);
    next_clear = 1'b0;
    next_fence = 1'b0;
    mem_clear = 1'b0;
    mem_fence = 1'b0;
    sw_cfg.mem_timeout = 20'd0;
    forget_models();
    drive_idle();
    backlog_prev = '0;
    for (int c = 0; c < Ctxs; c++) ctx_prev[c] = '0;
    tally("fence_and_clear");
    p_aw = 90;
    p_w = 90;
    p_ar = 90;
    p_b = 70;
    basic_phase(cycles);

    // requester 2 fenced on a working port: its grants are dropped and their data taken
    set_ctx(0, 1'b0, StreamA);
    set_ctx(1, 1'b0, StreamB);
    next_req_fence[Cfg.req_ports-1] = 1'b1;
    repeat (300) fence_cycle(1'b0, Cfg.req_ports - 1, 1'b1, frozen, 1'b0);
    while (offer || wb_q.size() > 0) fence_cycle(1'b0, -2, 1'b1, frozen, 1'b0);
    @(negedge clk);
    next_req_fence = '0;
    req_fence = '0;
    forget_models();
    drive_idle();
    backlog_prev = '0;
    for (int c = 0; c < Ctxs; c++) ctx_prev[c] = '0;
    tally("requester_fence");
    $display("fence: %0d dropped grants, %0d responses dropped, %0d write buffer beats and %0d stream beats taken, %0d contexts pending",
             n_fence_grants, n_fence_responses, n_fence_wb, n_fence_cdat, n_fence_pending);
    $display("fence: %0d grants of a fenced requester dropped", n_req_fence_grants);
    if (n_fence_grants == 0 || n_fence_responses == 0 || n_fence_wb == 0 || n_fence_pending == 0 ||
        n_req_fence_grants == 0) begin
      fail("a fence case was not reached");
    end
  endtask

  // A circuit burst granted in the cycle before the fence, in its first cycle or offered in the
  // cycle after. The burst's beats must all be taken before quiet_o rises, quiet_o must not rise
  // while it is granted or queued, and after the clear no issued beat may be left with the stream.
  task automatic first_fence_grant_phase(int offset);
    crn_ack_state_t [Ctxs-1:0] frozen;
    int c;
    int waited;
    bit granted;
    bit quiet_seen;
    $display("phase: circuit grant %0d cycles from the first fence cycle, cycle %0d", offset, cycle);
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b1, StreamB);
    arm_stream(streams[StreamA], 42);
    arm_stream(streams[StreamB], 42);
    req_enable = 1'b0;
    circuit_enable = 1'b0;
    p_aw = 90;
    p_w = 90;
    p_ar = 90;
    p_b = 70;
    c = -1;
    waited = 0;
    while (c < 0) begin
      step();
      if (!offer && !grant_prev && u_dut.wq_count == 0) begin
        for (int k = 0; k < Ctxs; k++) if (c < 0 && ctx_cfg[k].valid && circ_ready[k]) c = k;
      end
      if (++waited > 2000) $fatal(1, "no circuit burst shown for the first fence cycle case");
    end
    circuit_enable = 1'b1;
    for (int s = 0; s < Streams; s++) stop_stream(streams[s]);
    // the shown burst settles while the descriptors stand still
    repeat (4) fence_cycle(1'b0, -2, 1'b0, frozen, 1'b0);
    if (!circ_ready[c]) fail("context stopped showing its burst before the fence");

    granted = 1'b0;
    for (int k = -1; k <= 1; k++) begin
      next_fence = (k >= 0);
      if (k == 0) frozen = ack;
      if (k == offset && k <= 0) begin
        offer = 1'b1;
        offer_grant = '0;
        offer_grant.circuit = 1'b1;
        offer_grant.ctx = 1'(c);
        offer_grant.cmd = new_cmd();
        offer_len = circ_len[c];
      end
      fence_past_first = (k > 0);
      fence_cycle(k >= 0, -2, k > 0, frozen, 1'b0);
      if (k == offset && k <= 0) begin
        if (!grant_prev) fail("directed circuit grant not taken");
        granted = grant_prev;
        tally($sformatf("fence_first_grant_%0d", offset + 1));
      end
      if (k == 1 && offset == 1) begin
        if (circ_ready[c]) fail("circuit burst shown in the second fence cycle without an offer");
        tally("fence_first_grant_2");
      end
      if (k >= 0 && mem_quiet && (granted || k == 0)) begin
        fail($sformatf("quiet in fence cycle %0d with a circuit burst granted", k));
      end
    end
    // A burst issued in the second fence cycle with none outstanding raises pending a cycle later,
    // at its own first sequence number, so the state is taken once that has settled.
    fence_cycle(1'b1, -2, 1'b1, frozen, 1'b0);
    if (mem_quiet && granted) fail("quiet in the third fence cycle with a circuit burst granted");
    frozen = ack;

    // every beat issued for the burst is taken before quiet_o rises
    waited = 0;
    quiet_seen = 1'b0;
    while (!quiet_seen) begin
      fence_cycle(1'b1, -2, 1'b1, frozen, 1'b1);
      if (mem_quiet) begin
        quiet_seen = 1'b1;
        if (grant_prev || issue != '0) fail("quiet with a circuit burst granted and not yet issued");
        for (int s = 0; s < Streams; s++) begin
          if (cdat_valid[s] && cdat_ready[s]) begin
            fail($sformatf("stream %0d beat taken in the cycle quiet rose", s));
          end
          if (streams[s].wq.size() > 0) begin
            fail($sformatf("quiet with %0d issued beats of stream %0d not taken", streams[s].wq.size(), s));
          end
        end
        if (u_dut.wq_count != 0) fail("quiet with a burst in the W queue");
      end
      if (++waited > 2000) $fatal(1, "the fenced port never became quiet in the first fence cycle case");
    end
    repeat (10 + rnd(20)) begin
      fence_cycle(1'b1, -2, 1'b1, frozen, 1'b1);
      if (!mem_quiet) fail("quiet fell while fenced");
      if (cdat_ready != '0) fail("stream beat taken while quiet");
    end
    // the contexts are closed, so that nothing is shown for descriptors the model forgets
    set_ctx(0, 1'b0, StreamA);
    set_ctx(1, 1'b0, StreamB);
    drive_ctx();
    next_clear = 1'b1;
    repeat (2 + rnd(4)) fence_cycle(1'b1, -2, 1'b1, frozen, 1'b0);
    @(negedge clk);
    next_clear = 1'b0;
    next_fence = 1'b0;
    mem_clear = 1'b0;
    mem_fence = 1'b0;
    fence_past_first = 1'b0;

    // nothing issued to the streams is left for the port after the clear
    repeat (20) fence_cycle(1'b0, -2, 1'b0, frozen, 1'b0);
    for (int s = 0; s < Streams; s++) begin
      if (streams[s].wq.size() > 0) fail($sformatf("stream %0d left holding %0d beats after the clear", s, streams[s].wq.size()));
    end
    if (u_dut.wq_count != 0 || cdat_ready != '0) fail("W queue still waiting for stream beats after the clear");
    forget_models();
    drive_idle();
    backlog_prev = '0;
    for (int k = 0; k < Ctxs; k++) ctx_prev[k] = '0;
    basic_phase(500);
  endtask

  task automatic basic_phase(int cycles);
    $display("phase: circuits and requesters, cycle %0d", cycle);
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b1, StreamB);
    arm_stream(streams[StreamA], 42);
    arm_stream(streams[StreamB], 42);
    req_enable = 1'b1;
    run(cycles);
    drain();
  endtask

  task automatic stall_phase(int cycles);
    $display("phase: memory stalls and dropped segments, cycle %0d", cycle);
    p_aw = 90;
    p_w = 90;
    p_b = 90;
    stall_every = 1500;
    stall_min = 200;
    stall_max = 1200;
    next_stall = cycle + 200;
    p_barrier = 1;
    arm_stream(streams[StreamA], 60);
    arm_stream(streams[StreamB], 45);
    req_enable = 1'b1;
    run(cycles);
    p_barrier = 0;
    drain();
    p_aw = 80;
    p_w  = 80;
    p_b  = 70;
  endtask

  // A context that is not on offer keeps forming its burst while full queues hold the grants
  // back, so that it can go as soon as the port takes a grant again.
  task automatic backpressure_phase();
    int unsigned p_req_saved = p_req;
    int unsigned p_write_saved = p_write;
    int waited = 0;
    bit shown = 1'b0;
    $display("phase: held grants with one context off offer, cycle %0d", cycle);
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b1, StreamB);
    offer_only = 0;
    p_req = 100;
    p_write = 100;
    arm_stream(streams[StreamA], 60);
    req_enable  = 1'b1;
    stall_until = cycle + 600;
    while (grant_ready && stalled()) step();
    if (grant_ready) fail("grants not held back by full queues in a stall");
    arm_stream(streams[StreamB], 60);
    while (!grant_ready && !shown && waited < 200) begin
      step();
      waited++;
      if (circ_ready[1]) shown = 1'b1;
    end
    if (shown) tally("formed_while_held");
    else begin
      fail($sformatf(
           "context 1 showed no burst in %0d cycles of held grants while stream %0d arrived",
           waited,
           StreamB
           ));
    end
    offer_only = -1;
    p_req = p_req_saved;
    p_write = p_write_saved;
    drain();
  endtask

  task automatic move_phase(int cycles);
    $display("phase: stream moved to another port and back, cycle %0d", cycle);
    arm_stream(streams[StreamA], 45);
    arm_stream(streams[StreamB], 40);
    for (int k = 0; k < cycles / 200; k++) begin
      move_port(streams[StreamA], (k % 2 == 0) ? OtherPort : Port);
      run(200);
    end
    move_port(streams[StreamA], Port);
    drain();
  endtask

  task automatic error_phase(int cycles);
    $display("phase: error responses and stray IDs, cycle %0d", cycle);
    p_berr  = 20;
    p_bogus = 5;
    arm_stream(streams[StreamA], 40);
    arm_stream(streams[StreamB], 40);
    req_enable = 1'b1;
    run(cycles);
    drain();
    p_berr  = 0;
    p_bogus = 0;
  endtask

  task automatic reassign_phase(int cycles);
    $display("phase: context handed to another stream, cycle %0d", cycle);
    set_ctx(1, 1'b0, StreamB);
    run(10);
    set_ctx(1, 1'b1, StreamC);
    arm_stream(streams[StreamA], 40);
    arm_stream(streams[StreamC], 40);
    if (StreamOff >= 0) begin
      // a stream without a context here, writing through another port only
      move_port(streams[StreamOff], OtherPort);
      arm_stream(streams[StreamOff], 30);
    end
    req_enable = 1'b1;
    sched_wait = 1'b1;
    run(cycles);
    sched_wait = 1'b0;
    drain();
    if (StreamOff >= 0) streams[StreamOff].port = Port;
    set_ctx(1, 1'b1, StreamB);
  endtask

  // each context takes the stream that the other one had, so a stale owner meets a live one
  task automatic swap_phase(int cycles);
    $display("phase: contexts swap streams, cycle %0d", cycle);
    set_ctx(0, 1'b0, StreamA);
    set_ctx(1, 1'b0, StreamB);
    run(10);
    set_ctx(0, 1'b1, StreamB);
    set_ctx(1, 1'b1, StreamA);
    arm_stream(streams[StreamA], 40);
    req_enable = 1'b1;
    run(cycles / 4);
    arm_stream(streams[StreamB], 40);
    run(cycles);
    drain();
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b1, StreamB);
  endtask

  // responses that arrive just before, at and after the timeout, one limit after another
  task automatic timeout_edge_phase();
    int rose = 0;
    $display("phase: timeout limit swept across the response time, cycle %0d", cycle);
    p_aw = 100;
    p_w = 100;
    p_b = 100;
    lat_min = 10;
    lat_max = 10;
    cdat_jitter = 1'b0;
    req_enable = 1'b0;
    sched_wait = 1'b1;
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b0, StreamB);
    for (int limit = 12; limit <= 32; limit++) begin
      sw_cfg.mem_timeout = 20'(limit);
      p_grant = 5 + rnd(40);
      arm_stream(streams[StreamA], 30 + int'(rnd(30)));
      run(400);
      if (exp_timeout[0]) rose++;
      apply_reset(2);
      setup_streams();
    end
    $display("timeout rose in %0d of 21 limits", rose);
    if (rose == 0 || rose == 21) fail("timeout sweep did not reach the response time");
    else tally("timeout_edge");
    p_aw = 80;
    p_w = 80;
    p_b = 70;
    p_grant = 70;
    lat_min = 4;
    lat_max = 60;
    cdat_jitter = 1'b1;
    sched_wait = 1'b0;
    sw_cfg.mem_timeout = 20'd0;
  endtask

  // With MEM_TIMEOUT at 0 the memory withholds one stream's write responses, and the stream's
  // acquisition port is then fenced. The containment bound must time the context out.
  task automatic contain_bound_phase();
    int victim;
    $display("phase: containment bound with the timer disabled, cycle %0d", cycle);
    sw_cfg.mem_timeout = 20'd0;
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b1, StreamB);
    victim = ctx_of(StreamA);
    arm_stream(streams[StreamA], 40);
    arm_stream(streams[StreamB], 40);
    req_enable = 1'b1;
    run(300);
    never_answer[128+StreamA] = 1'b1;
    run(3000);
    req_enable = 1'b0;
    if (ref_out[victim].size() == 0) fail("no withheld circuit write before the fence");
    if (exp_timeout[victim]) fail("timeout with the timer disabled and no fence");
    // the fence of another stream leaves the timer off, the stream's own fence starts it at once
    next_acq_fence[StreamB] = 1'b1;
    cycle_limit += longint'(ContainBound) + 10_000;
    run(int'(ContainBound) + 200);
    if (exp_timeout[victim]) fail("containment timeout from the fence of another stream");
    next_acq_fence[StreamA] = 1'b1;
    run(100);
    if (!exp_timeout[victim]) fail("no containment timeout after a withheld response");
    if (exp_timeout[ctx_of(StreamB)]) fail("containment timeout of a context that was answered");
    apply_reset(3);
    setup_streams();
    first_cycle_access();
  endtask

  // a memory that never answers one circuit, then a reset in mid-traffic
  task automatic timeout_phase(int cycles);
    $display("phase: circuit write timeout and reset, cycle %0d", cycle);
    sw_cfg.mem_timeout = 20'(150 + rnd(200));
    arm_stream(streams[StreamA], 40);
    arm_stream(streams[StreamB], 40);
    req_enable = 1'b1;
    run(cycles / 4);
    never_answer[128+StreamA] = 1'b1;
    run(cycles);
    if (!exp_timeout[ctx_of(StreamA)]) fail("no timeout expected after a withheld response");
    if (exp_timeout[ctx_of(StreamB)]) fail("timeout of a context that was answered");
    apply_reset(3 + int'(rnd(4)));
    tally("reset_in_traffic");
    setup_streams();
    first_cycle_access();
  endtask

  task automatic throughput_phase();
    longint unsigned beats = 0;
    $display("phase: write stream at full rate, cycle %0d", cycle);
    p_aw = 100;
    p_w = 100;
    p_ar = 100;
    p_b = 100;
    p_wb = 100;
    p_grant = 100;
    p_req = 100;
    p_write = 100;
    full_bursts = 1'b1;
    lat_min = 30;
    lat_max = 30;
    set_ctx(0, 1'b0, StreamA);
    set_ctx(1, 1'b0, StreamB);
    measure = 1'b1;
    w_beats = 0;
    req_enable = 1'b1;
    run(1500);
    measure = 1'b0;
    drain();
    begin
      real rate = real'(w_beats) / real'(w_last - w_first + 1);
      $display("write stream: %0d W beats, %0.4f beats per cycle (make test)", w_beats, rate);
      if (rate < 0.99) fail("W channel below one beat per cycle");
    end
  endtask

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = $get_initial_random_seed();
    rng_q = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9);
    if (rng_q == 0) rng_q = 1;
    for (int s = 0; s < Streams; s++) begin
      streams[s] = new;
      streams[s].id = s;
      streams[s].rate = 40;
    end
    for (int c = 0; c < Ctxs; c++) set_ctx(c, 1'b0, 0);
    sw_cfg = '0;
    sw_cfg.mem_timeout = 20'd0;
    mem_fence = 1'b0;
    mem_clear = 1'b0;
    req_fence = '0;
    acq_fence = '0;
    drive_idle();
    apply_reset(4);
    setup_streams();
    first_cycle_access();

    basic_phase(3000);
    stall_phase(9000);
    backpressure_phase();
    move_phase(3000);
    error_phase(3000);
    reassign_phase(3000);
    swap_phase(2000);
    timeout_edge_phase();
    timeout_phase(1200);
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b1, StreamB);
    sw_cfg.mem_timeout = 20'd0;
    basic_phase(2000);
    fence_phase(2000, 1'b1);
    fence_phase(1000, 1'b0);
    fence_phase(1000, 1'b1);
    for (int offset = -1; offset <= 1; offset++) first_fence_grant_phase(offset);
    set_ctx(0, 1'b1, StreamA);
    set_ctx(1, 1'b1, StreamB);
    basic_phase(1000);
    throughput_phase();
    contain_bound_phase();

    foreach (cov[k]) $display("covered %s: %0d", k, cov[k]);
    begin
      string need[$];
      need = '{
          "segment_admitted",
          "segment_dropped",
          "cut_short",
          "cut_merged",
          "barrier_closed_gap",
          "gap_issued",
          "data_issued",
          "short_burst",
          "burst_to_4k",
          "circuit_grant",
          "write_grant",
          "read_grant",
          "grant_held",
          "offer_waited",
          "formed_while_held",
          "taken_past_other_port",
          "circuit_ack",
          "circuit_error_response",
          "circuit_error_shown",
          "requester_error_response",
          "b_unexpected_circuit",
          "b_unknown_circuit_id",
          "r_circuit_id",
          "read_done",
          "timeout",
          "contain_timeout",
          "timeout_edge",
          "memory_stall",
          "reset_in_traffic",
          "first_cycle_access",
          "fence_and_clear",
          "fence_held_aw",
          "fence_held_ar",
          "fence_data_beat",
          "fence_fill_beat",
          "fence_circuit_offer_held",
          "fence_circuit_offer_dropped",
          "fence_circuit_issue",
          "fence_first_grant_0",
          "fence_first_grant_1",
          "fence_first_grant_2",
          "clear_quiet",
          "requester_fence"
      };
      foreach (need[i]) if (!cov.exists(need[i])) fail({"never exercised: ", need[i]});
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED crn_mem_br seed=%0d", seed);
    $finish;
  end

endmodule
