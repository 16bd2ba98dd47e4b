module tb_crn_xbar_pe;
  import crn_pkg::*;

`ifdef CRN_TB_REDUCED
  localparam crn_cfg_t Cfg = CrnCfgReduced;
`else
  localparam crn_cfg_t Cfg = CrnCfgFull;
`endif
  localparam int Streams = Cfg.acq_ports;
  localparam int Pes = Cfg.pe_ports;
  localparam int Contexts = Cfg.port_max_circuits;
  localparam int Active = (Streams < 3) ? Streams : 3;
  localparam int PtrBits = $clog2(Cfg.seg_buf_beats) + 1;
  localparam int Slots = 27;
  localparam int PhaseCycles = 20000;
  localparam int MaxErrors = 20;
  localparam int WatchdogCycles = 400000;

  typedef struct {
    longint start;
    int len;
    bit copy;
    int port;
    bit dropped;
    bit complete;
  } segment_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int unsigned seed;

  // the last stream goes to link 1, the others to link 0
  function automatic int link_of(int s);
    return (s == Active - 1) ? 1 : 0;
  endfunction

  function automatic int ctx_of(int s);
    return (s == Active - 1) ? 0 : s;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("crn_xbar_pe cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) $fatal(1, "crn_xbar_pe: stopped after %0d errors", errors);
  endfunction

  function automatic logic [DataBits-1:0] beat_of(int s, longint seq);
    logic [DataBits-1:0] data;
    data = '0;
    data[63:0] = 64'(seq);
    data[71:64] = 8'(s);
    for (int k = 2; k < DataBits / 64; k++) data[k*64+:64] = 64'(seq) * 64'h9e37_79b9_7f4a_7c15 + 64'(k);
    return data;
  endfunction

  // stimulus settings
  int arrive_num = 5;
  int arrive_den = 12;
  int stop_permille = 0;
  int apply_permille = 0;
  int stall_permille = 0;
  int return_pct = 50;
  int withhold_permille = 0;
  int msg_pct = 2;
  bit writers_on = 0;
  bit stop_all = 0;
  bit copy_all = 1;
  bit align_issue = 0;
  bit moves_on = 0;
  bit msgs_on = 0;
  bit [Pes-1:0] fence;
  bit [Pes-1:0] clear;
  int port0_set = -1;
  bit stall_off = 0;
  bit [Pes-1:0] hold_bulk;
  bit [Pes-1:0] hold_ctl;
  bit [Active-1:0] writer_off;
  bit [Active-1:0] stop_one;
  bit [Active-1:0] acq_stop;

  // streams: writer, segment buffer, memory reader and processing reader
  logic [Streams-1:0] pkt_ready;
  logic [Streams-1:0] pkt_port;
  logic [Streams-1:0][4:0] pkt_len;
  logic [Streams-1:0][PtrBits-1:0] backlog;
  logic [Streams-1:0] beat_valid;
  logic [Streams-1:0][DataBits-1:0] beat_data;
  logic [Streams-1:0] abort;
  logic [Streams-1:0][Pes-1:0] gap_valid;
  logic [Streams-1:0][Pes-1:0][PayloadBits-1:0] gap_seq;
  logic [Pes-1:0][Streams-1:0] gap_valid_link;
  logic [Pes-1:0][Streams-1:0][PayloadBits-1:0] gap_seq_link;
  logic [Pes-1:0][Streams-1:0] grant;
  logic [Pes-1:0][Streams-1:0] pop;
  logic [Pes-1:0][Streams-1:0] gap_ready;
  logic [Streams-1:0][Pes-1:0] busy;

  // checker state of the writers
  segment_t segs[Active][$];
  int seg_of[Active][longint];
  longint accepted[Active];
  longint stored_beats[Active][$];
  bit copy_now[Active];
  int port_now[Active];
  longint mem_checked;
  longint pkts_seen;
  longint cuts_seen;
  longint drops_seen;

  for (genvar s = 0; s < Streams; s++) begin : gen_stream
    if (s < Active) begin : gen_on
      logic arrive_q;
      logic stop_q;
      logic apply_q;
      logic stall_q;
      logic [5:0] beat_q;
      logic [63:0] seq_q;
      logic storing_q;
      logic copy_q;
      logic port_q;
      logic space;
      logic first;
      logic wr;
      logic admit;
      logic seg_drop;
      logic cut;
      logic stop_now;
      logic apply_now;
      logic close;
      logic issue;
      logic [4:0] issue_beats;
      logic wdat_valid;
      logic [DataBits-1:0] wdat_data;
      logic wdat_last;
      logic wdat_ready;
      // the stream writes one ring, on memory port 0
      logic [Cfg.mem_ports-1:0][4:0] ring_beats;
      logic [Cfg.mem_ports-1:0][PtrBits-1:0] issue_ptrs;
      logic [Cfg.mem_ports-1:0] wdat_valids;
      logic [Cfg.mem_ports-1:0][DataBits-1:0] wdat_datas;
      logic [Cfg.mem_ports-1:0] wdat_lasts;
      logic [PtrBits-1:0] mem_backlog;
      logic pe_free;
      logic pe_read;
      logic [PtrBits-2:0] pe_addr;
      logic [DataBits-1:0] pe_data;
      logic [PtrBits-1:0] write_ptr;
      int mem_credit;
      int closed_beats;

      // the stream stage's decisions, as crn_acq_in_stream makes them
      assign first = (beat_q == '0);
      assign admit = arrive_q && first && space;
      assign seg_drop = arrive_q && first && !space;
      assign cut = arrive_q && !first && storing_q && !space;
      assign wr = arrive_q && space && (first || storing_q);
      assign stop_now = stop_q && !arrive_q && !first;
      assign apply_now = apply_q && !arrive_q && first;
      assign close = (wr && (beat_q == 6'd63)) || stop_now;

      always @(posedge clk) begin
        if (!rst_n) begin
          arrive_q <= 1'b0;
          stop_q <= 1'b0;
          apply_q <= 1'b0;
          stall_q <= 1'b0;
          beat_q <= '0;
          seq_q <= '0;
          storing_q <= 1'b0;
          copy_q <= 1'b1;
          port_q <= 1'(link_of(s));
          issue <= 1'b0;
          issue_beats <= '0;
          wdat_ready <= 1'b0;
          mem_credit = 0;
          closed_beats = 0;
        end else begin
          // checker view of the segments
          if (admit || seg_drop) begin
            segs[s].push_back('{start: accepted[s], len: admit, copy: copy_now[s],
                                port: port_now[s], dropped: seg_drop, complete: 1'b0});
            drops_seen += seg_drop;
          end else if (arrive_q && wr) begin
            segs[s][$].len++;
          end
          if (cut) begin
            segs[s][$].dropped = 1;
            repeat (segs[s][$].len) void'(stored_beats[s].pop_back());
            cuts_seen++;
          end
          if (arrive_q) begin
            seg_of[s][accepted[s]] = segs[s].size() - 1;
            if (wr) stored_beats[s].push_back(accepted[s]);
            accepted[s]++;
          end
          if (close && !segs[s][$].dropped) begin
            segs[s][$].complete = 1;
            closed_beats += segs[s][$].len;
          end
          if (apply_now) begin
            copy_now[s] = copy_q;
            port_now[s] = int'(port_q);
          end

          // memory side, paced like a circuit of 27 slots: bursts of up to 16 beats, issued
          // no further than a full buffer less one segment ahead of the reader, so a cut segment
          // never holds an issued beat
          if (stall_off) stall_q <= 1'b0;
          else if ($urandom_range(999) < stall_permille) stall_q <= !stall_q;
          if (mem_credit < 256 * 64) mem_credit += Slots;
          issue <= 1'b0;
          begin
            automatic int occupancy = int'(u_segbuf.occupancy);
            automatic int ahead = occupancy - int'(mem_backlog) + (issue ? int'(issue_beats) : 0);
            automatic int room = Cfg.seg_buf_beats - SegmentBeats - ahead;
            automatic int left = int'(mem_backlog) - (issue ? int'(issue_beats) : 0);
            automatic int n = (left < 16) ? left : 16;
            if (room < n) n = room;
            // whole segments only, so that a stall leaves the buffer full at a segment boundary
            if (align_issue && closed_beats < n) n = closed_beats;
            if (!stall_q && n > 0 && mem_credit >= n * 64) begin
              issue <= 1'b1;
              issue_beats <= 5'(n);
              mem_credit -= n * 64;
              closed_beats -= n;
            end
          end
          wdat_ready <= !stall_q && ($urandom_range(7) != 0);
          if (wdat_valid && wdat_ready) begin
            if (stored_beats[s].size() == 0 || wdat_data != beat_of(s, stored_beats[s][0])) begin
              fail($sformatf("stream %0d: memory beat %0d out of order, expected %0d", s, wdat_data[63:0], stored_beats[s].size() ? stored_beats[s][0] : -1));
            end
            if (stored_beats[s].size() != 0) void'(stored_beats[s].pop_front());
            mem_checked++;
          end

          // writer state
          if (arrive_q) begin
            seq_q <= seq_q + 1'b1;
            beat_q <= beat_q + 1'b1;
            storing_q <= first ? space : (storing_q && space);
          end
          if (stop_now) beat_q <= '0;
          arrive_q <= writers_on && !writer_off[s] && ($urandom_range(arrive_den - 1) < arrive_num);
          stop_q <= stop_all || stop_one[s] || (writers_on && ($urandom_range(999) < stop_permille));
          apply_q <= (apply_q && !apply_now) || ($urandom_range(999) < apply_permille);
          // stream 0 also holds a context on link 1, so its copy moves between the engines
          if (s == 0 && port0_set >= 0) port_q <= 1'(port0_set);
          else if (s == 0 && apply_now && moves_on) port_q <= 1'($urandom_range(1));
          else if (s == 0 && !moves_on) port_q <= 1'(link_of(s));
          if (copy_all) copy_q <= 1'b1;
          else if (apply_now && writers_on) copy_q <= $urandom_range(3) != 0;
        end
      end

      always_comb begin
        ring_beats = '0;
        ring_beats[0] = issue_beats;
      end

      assign mem_backlog = PtrBits'(write_ptr - issue_ptrs[0]);
      assign wdat_valid = wdat_valids[0];
      assign wdat_data = wdat_datas[0];
      assign wdat_last = wdat_lasts[0];

      crn_acq_in_segbuf #(
          .Cfg(Cfg)
      ) u_segbuf (
          .clk_i        (clk),
          .rst_ni       (rst_n),
          .wr_i         (wr),
          .wr_first_i   (admit),
          .wr_data_i    (beat_of(s, longint'(seq_q))),
          .rollback_i   (cut),
          .space_o      (space),
          .seg_room_o   (),
          .write_ptr_o  (write_ptr),
          .issue_i      ((Cfg.mem_ports)'(issue)),
          .issue_beats_i(ring_beats),
          .take_i       ('0),
          .take_ptr_i   ('0),
          .hold_i       ((Cfg.mem_ports)'(1)),
          .lost_i       ('0),
          .issue_ptr_o  (issue_ptrs),
          .unread_o     (),
          .busy_o       (),
          .wdat_valid_o (wdat_valids),
          .wdat_data_o  (wdat_datas),
          .wdat_last_o  (wdat_lasts),
          .wdat_ready_i ((Cfg.mem_ports)'(wdat_ready)),
          .pe_free_o    (pe_free),
          .pe_read_i    (pe_read),
          .pe_addr_i    (pe_addr),
          .pe_data_o    (pe_data)
      );

      crn_acq_in_pe #(
          .Cfg(Cfg)
      ) u_reader (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .copy_i      (copy_q),
          .copy_port_i (port_q),
          .apply_i     (apply_now),
          .admit_i     (admit),
          .drop_i      (seg_drop),
          .cut_i       (cut),
          .close_i     (close),
          .seq_i       (PayloadBits'(seq_q)),
          .free_i      (pe_free),
          .read_o      (pe_read),
          .addr_o      (pe_addr),
          .data_i      (pe_data),
          .write_ptr_i (write_ptr),
          .space_i     (space),
          .pkt_ready_o (pkt_ready[s]),
          .pkt_port_o  (pkt_port[s]),
          .pkt_len_o   (pkt_len[s]),
          .backlog_o   (backlog[s]),
          .pkt_grant_i (grant[0][s] || grant[1][s]),
          .beat_valid_o(beat_valid[s]),
          .beat_data_o (beat_data[s]),
          .beat_pop_i  (pop[0][s] || pop[1][s]),
          .abort_o     (abort[s]),
          .gap_valid_o (gap_valid[s]),
          .gap_seq_o   (gap_seq[s]),
          .gap_ready_i ({gap_ready[1][s], gap_ready[0][s]}),
          .stop_i      (acq_stop[s]),
          .fence_i     (fence),
          .busy_o      (busy[s])
      );

      logic unused;
      assign unused = ^{mem_backlog, wdat_last};
    end else begin : gen_off
      assign pkt_ready[s] = 1'b0;
      assign pkt_port[s] = 1'b0;
      assign pkt_len[s] = '0;
      assign backlog[s] = '0;
      assign beat_valid[s] = 1'b0;
      assign beat_data[s] = '0;
      assign abort[s] = 1'b0;
      assign gap_valid[s] = '0;
      assign gap_seq[s] = '0;
      assign busy[s] = '0;
    end
  end

  for (genvar q = 0; q < Pes; q++) begin : gen_gap_link
    for (genvar s = 0; s < Streams; s++) begin : gen_gap_stream
      assign gap_valid_link[q][s] = gap_valid[s][q];
      assign gap_seq_link[q][s] = gap_seq[s][q];
    end
  end

  // links: calendars, egress, engine and message source
  crn_circ_ctx_t [Pes-1:0][Contexts-1:0] ctx;
  logic [Pes-1:0] cal_valid;
  logic [Pes-1:0] cal_ctx;
  logic [Pes-1:0] cal_valid_q;
  logic [Pes-1:0] cal_ctx_q;
  logic [Pes-1:0] fence_q;
  logic [Pes-1:0] msg_valid;
  crn_ctl_msg_t [Pes-1:0] msg;
  logic [Pes-1:0] msg_ready;
  logic [Pes-1:0] link_valid;
  logic [Pes-1:0][DataBits-1:0] link_data;
  crn_pe_side_t [Pes-1:0] link_side;
  crn_pe_credit_t [Pes-1:0] link_credit;
  logic [Pes-1:0] quiet;
  int ctx_stream[Pes][Contexts];

  // link checker state
  int owed[Pes][2];
  int held[Pes][2];
  bit withhold[Pes];
  int open_stream[Pes];
  longint open_next[Pes];
  longint open_start[Pes];
  int open_count[Pes];
  longint open_beats[Pes][$];
  longint delivered_last[Active];
  bit delivered[Active][longint];
  bit gap_at[Active][longint];
  longint gap_last[Active][Pes];
  longint delivered_here[Active][Pes];
  longint msgs_sent[Pes];
  longint msgs_seen[Pes];
  longint aborts_seen;
  longint gaps_seen;
  longint ctl_preempts;
  longint moved_pkts;
  longint pkts_on[Active][Pes];
  longint ctl_before_last;
  longint flits_seen[Pes];

  for (genvar q = 0; q < Pes; q++) begin : gen_link
    logic [Contexts-1:0] ctx_valid;
    logic [Contexts-1:0][4:0] ctx_slots;

    for (genvar c = 0; c < Contexts; c++) begin : gen_ctx
      assign ctx_valid[c] = (ctx_stream[q][c] >= 0);
      assign ctx_slots[c] = ctx_valid[c] ? 5'(Slots) : '0;
      assign ctx[q][c].valid = ctx_valid[c];
      assign ctx[q][c].retiring = 1'b0;
      assign ctx[q][c].stream = StreamBits'((ctx_stream[q][c] < 0) ? 0 : ctx_stream[q][c]);
      assign ctx[q][c].slots = ctx_slots[c];
    end

    crn_circuit_cal #(
        .Cfg(Cfg)
    ) u_cal (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .ctx_valid_i(ctx_valid),
        .ctx_slots_i(ctx_slots),
        .cal_valid_o(cal_valid[q]),
        .cal_ctx_o  (cal_ctx[q])
    );

    crn_xbar_pe #(
        .Cfg (Cfg),
        .Port(q)
    ) dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .ctx_i        (ctx[q]),
        .cal_valid_i  (cal_valid[q]),
        .cal_ctx_i    (cal_ctx[q]),
        .pkt_ready_i  (pkt_ready),
        .pkt_port_i   (pkt_port),
        .pkt_len_i    (pkt_len),
        .backlog_i    (backlog),
        .pkt_grant_o  (grant[q]),
        .beat_valid_i (beat_valid),
        .beat_data_i  (beat_data),
        .beat_pop_o   (pop[q]),
        .abort_i      (abort),
        .gap_valid_i  (gap_valid_link[q]),
        .gap_seq_i    (gap_seq_link[q]),
        .gap_ready_o  (gap_ready[q]),
        .msg_valid_i  (msg_valid[q]),
        .msg_i        (msg[q]),
        .msg_ready_o  (msg_ready[q]),
        .link_valid_o (link_valid[q]),
        .link_data_o  (link_data[q]),
        .link_side_o  (link_side[q]),
        .link_credit_i(link_credit[q]),
        .fence_i      (fence[q]),
        .clear_i      (clear[q]),
        .quiet_o      (quiet[q])
    );

    // engine: advertises 16 credits per lane, then returns one per flit taken
    always @(posedge clk) begin
      if (!rst_n || clear[q]) begin
        link_credit[q] <= '0;
        owed[q][0] = 16;
        owed[q][1] = 16;
        held[q][0] = 0;
        held[q][1] = 0;
      end else begin
        // credits and flits of this cycle
        if (link_credit[q].bulk) held[q][0]++;
        if (link_credit[q].ctl) held[q][1]++;
        if (link_valid[q]) begin
          held[q][link_side[q].ctl]--;
          if (held[q][link_side[q].ctl] < 0) fail($sformatf("link %0d: flit without a credit", q));
          owed[q][link_side[q].ctl]++;
        end
        if ($urandom_range(999) < withhold_permille) withhold[q] = !withhold[q];
        for (int lane = 0; lane < 2; lane++) begin
          bit give;
          give = !fence[q] && !withhold[q] && owed[q][lane] > 0 && $urandom_range(99) < return_pct &&
              !((lane == 0) ? hold_bulk[q] : hold_ctl[q]);
          if (give) owed[q][lane]--;
          if (lane == 0) link_credit[q].bulk <= give;
          else link_credit[q].ctl <= give;
        end
      end
    end

    // The switch's credits and a flit on the link add up to the credits that the engine has
    // returned and not seen used. A pulse that meets the fence is lost until the clear.
    bulk_credits_conserved :
    assert property (@(posedge clk) disable iff (!rst_n || fence[q] || fence_q[q] || clear[q])
        held[q][0] == int'(dut.bulk_credit_q) + int'(link_valid[q] && !link_side[q].ctl));
    ctl_credits_conserved :
    assert property (@(posedge clk) disable iff (!rst_n || fence[q] || fence_q[q] || clear[q])
        held[q][1] == int'(dut.ctl_credit_q) + int'(link_valid[q] && link_side[q].ctl));

    // message source
    always @(posedge clk) begin
      if (!rst_n) begin
        msg_valid[q] <= 1'b0;
        msg[q] <= '0;
      end else if (!msg_valid[q] || msg_ready[q]) begin
        if (msg_valid[q]) msgs_sent[q]++;
        msg_valid[q] <= msgs_on && ($urandom_range(99) < msg_pct);
        msg[q] <= '{
            opcode: OpEvent,
            src: NodeOrder,
            dst: NodeBits'(NodePe0) + NodeBits'(q),
            tag: '0,
            payload: PayloadBits'(msgs_sent[q])
        };
      end
    end
  end

  // what the engines see
  task automatic check_flit(int q);
    crn_pe_side_t side;
    logic [DataBits-1:0] data;
    crn_ctl_msg_t m;
    int s;
    longint seq;
    int id;
    side = link_side[q];
    data = link_data[q];
    flits_seen[q]++;
    if (fence[q]) fail($sformatf("link %0d: flit in a fenced cycle", q));
    if (side.ctl) begin
      m = data[MsgBits-1:0];
      if (!side.first || !side.last || side.abort || side.stream != 0 || data[DataBits-1:MsgBits] != 0)
        fail($sformatf("link %0d: malformed control flit", q));
      if (open_stream[q] >= 0) begin
        ctl_preempts++;
        if (seq_in_last(open_stream[q], seg_of[open_stream[q]][open_next[q]], open_next[q],
                        open_start[q]))
          ctl_before_last++;
      end
      // a control flit never takes a slot of a circuit with a packet in progress
      if (cal_valid_q[q] && open_stream[q] >= 0 && ctx_stream[q][cal_ctx_q[q]] == open_stream[q])
        fail($sformatf("link %0d: control flit in a slot of a backlogged circuit", q));
      if (m.opcode == OpGapEvent) begin
        s = int'(m.src);
        seq = longint'(m.payload);
        gaps_seen++;
        if (s >= Active || m.dst != NodeBits'(NodePe0) + NodeBits'(q) || m.tag != 0) begin
          fail($sformatf("link %0d: gap event %h for the wrong stream or engine", q, m));
          return;
        end
        if (seq >= accepted[s] || !segs[s][seg_of[s][seq]].copy) fail($sformatf(
            "stream %0d: gap event at %0d, not a copied beat", s, seq));
        else if (segs[s][seg_of[s][seq]].port != q) fail($sformatf(
            "stream %0d: gap event at %0d on link %0d, its segment's is %0d", s, seq, q,
            segs[s][seg_of[s][seq]].port));
        else if (seq <= delivered_here[s][q] || seq <= gap_last[s][q] || open_stream[q] == s)
          fail($sformatf(
              "stream %0d: gap event at %0d on link %0d out of order (delivered to %0d, last gap %0d)",
              s, seq, q, delivered_here[s][q], gap_last[s][q]));
        gap_at[s][seq] = 1;
        gap_last[s][q] = seq;
      end else begin
        if (m.opcode != OpEvent || longint'(m.payload) != msgs_seen[q])
          fail($sformatf("link %0d: message %h, expected number %0d", q, m, msgs_seen[q]));
        msgs_seen[q]++;
      end
      return;
    end

    // bulk
    s = int'(side.stream);
    if (s >= Active) begin
      fail($sformatf("link %0d: packet of stream %0d", q, s));
      return;
    end
    if (side.abort) begin
      if (open_stream[q] != s || side.first || !side.last || data != '0)
        fail($sformatf("link %0d: abort flit outside a packet or malformed", q));
      aborts_seen++;
      open_stream[q] = -1;
      open_beats[q].delete();
      return;
    end
    seq = longint'(data[63:0]);
    if (data != beat_of(s, seq) || seq >= accepted[s]) begin
      fail($sformatf("link %0d: beat data of stream %0d does not decode", q, s));
      return;
    end
    id = seg_of[s][seq];
    if (segs[s][id].port != q) fail($sformatf("stream %0d: beat %0d on link %0d, its segment's is %0d",
                                              s, seq, q, segs[s][id].port));
    if (side.first) begin
      if (open_stream[q] >= 0) fail($sformatf("link %0d: packet begins inside another", q));
      if (!segs[s][id].copy || segs[s][id].dropped || !segs[s][id].complete)
        fail($sformatf("stream %0d: beat %0d sent from a segment not copied whole", s, seq));
      if ((seq - segs[s][id].start) % 16 != 0)
        fail($sformatf("stream %0d: packet starts at beat %0d of its segment", s,
                       seq - segs[s][id].start));
      if (q != link_of(s)) moved_pkts++;
      pkts_on[s][q]++;
      open_stream[q] = s;
      open_start[q] = seq;
      open_count[q] = 0;
    end else if (open_stream[q] != s || seq != open_next[q]) begin
      fail($sformatf("link %0d: beat %0d of stream %0d does not continue its packet", q, seq, s));
    end
    open_next[q] = seq + 1;
    open_count[q]++;
    open_beats[q].push_back(seq);
    if (seq_in_last(s, id, seq, open_start[q]) != side.last)
      fail($sformatf("stream %0d: last flag %0b on beat %0d", s, side.last, seq));
    if (side.last) begin
      for (int k = 0; k < open_beats[q].size(); k++) begin
        if (open_beats[q][k] <= delivered_last[s]) fail($sformatf("stream %0d: beat delivered twice", s));
        delivered[s][open_beats[q][k]] = 1;
        delivered_last[s] = open_beats[q][k];
        delivered_here[s][q] = open_beats[q][k];
      end
      pkts_seen++;
      open_beats[q].delete();
      open_stream[q] = -1;
    end
  endtask

  // the last beat of a packet: sixteen from its start or the end of its segment
  function automatic bit seq_in_last(int s, int id, longint seq, longint start);
    return (seq == start + 15) || (seq == segs[s][id].start + segs[s][id].len - 1);
  endfunction

  // every copied beat is delivered or covered by exactly one gap event to its own engine
  task automatic check_coverage();
    for (int s = 0; s < Active; s++) begin
      bit prev_delivered[Pes];
      longint undelivered;
      longint runs;
      int q;
      prev_delivered = '{default: 1};
      undelivered = 0;
      runs = 0;
      for (longint seq = 0; seq < accepted[s]; seq++) begin
        if (!segs[s][seg_of[s][seq]].copy) continue;
        q = int'(segs[s][seg_of[s][seq]].port);
        if (delivered[s].exists(seq)) begin
          if (gap_at[s].exists(seq)) fail($sformatf("stream %0d: gap event at delivered beat %0d", s, seq));
          prev_delivered[q] = 1;
        end else begin
          undelivered++;
          if (prev_delivered[q] && !gap_at[s].exists(seq))
            fail($sformatf("stream %0d: undelivered beat %0d without a gap event to link %0d", s, seq, q));
          if (gap_at[s].exists(seq)) runs++;
          prev_delivered[q] = 0;
        end
      end
      $display("stream %0d: %0d beats accepted, %0d copied beats undelivered in %0d gap events", s,
               accepted[s], undelivered, runs);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cal_valid_q <= '0;
      cal_ctx_q <= '0;
      fence_q <= '0;
    end else begin
      for (int q = 0; q < Pes; q++) begin
        if (link_valid[q]) check_flit(q);
        if (clear[q]) begin
          open_stream[q] = -1;
          open_beats[q].delete();
        end
      end
      cal_valid_q <= cal_valid;
      cal_ctx_q <= cal_ctx;
      fence_q <= fence;
    end
  end

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // bulk flits decided on link 1 since its packet began, a pop in a grant cycle ends the old one
  int pops_in_pkt;
  longint fences_on_flit;

  always @(posedge clk) begin
    if (!rst_n || clear[1] || grant[1] != '0) pops_in_pkt <= 0;
    else if (pop[1] != '0) pops_in_pkt <= pops_in_pkt + 1;
  end

  // link 1 is fenced in the cycle its output register holds the flit at this position of a
  // packet, then cleared and brought up
  task automatic fence_on_flit(int position);
    int waited = 0;
    bit found = 0;
    while (waited < 20000 && !found) begin
      @(posedge clk);
      waited++;
      found = (pop[1] != '0) && (pops_in_pkt == position);
    end
    if (!found) begin
      fail($sformatf("fence case: no bulk flit at position %0d of a packet on link 1", position));
      return;
    end
    fence[1] <= 1'b1;
    fences_on_flit++;
    repeat (2) @(posedge clk);
    for (int k = 0; k < 200 && !quiet[1]; k++) @(posedge clk);
    if (!quiet[1]) fail($sformatf("fence case %0d: link 1 not quiet while fenced", position));
    repeat (20) @(posedge clk);
    clear[1] <= 1'b1;
    repeat (8) @(posedge clk);
    clear[1] <= 1'b0;
    fence[1] <= 1'b0;
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic wait_idle(string what);
    int waited = 0;
    while (waited < 20000) begin
      @(posedge clk);
      waited++;
      if (busy == '0 && quiet == '1 && pkt_ready == '0 && msg_valid == '0) break;
    end
    if (waited >= 20000) fail($sformatf("%s: readers never went idle", what));
  endtask

  task automatic apply_port0(int port);
    port0_set = port;
    apply_permille = 1000;
    repeat (200) @(posedge clk);
    apply_permille = 0;
  endtask

  // pe0 owes stream 0 a gap event and returns no credit, while the copy has moved to pe1
  task automatic isolation_case();
    int held_for = 0;
    longint pkts_before;
    apply_port0(0);
    repeat (1000) @(posedge clk);
    hold_bulk[0] = 1;
    hold_ctl[0] = 1;
    for (int k = 0; k < 20000 && held_for < 300; k++) begin
      @(posedge clk);
      held_for = gap_valid[0][0] ? held_for + 1 : 0;
    end
    if (held_for < 300) fail("isolation case: no gap event of stream 0 held by pe0");
    apply_port0(1);
    pkts_before = pkts_on[0][1];
    repeat (4000) @(posedge clk);
    if (!gap_valid[0][0]) fail("isolation case: pe0 took its gap event without a control credit");
    if (pkts_on[0][1] - pkts_before < 20)
      fail($sformatf("isolation case: %0d packets of stream 0 on pe1 while pe0 withheld its credits",
                     pkts_on[0][1] - pkts_before));
    $display("isolation case: %0d packets of stream 0 on pe1 while pe0 withheld its credits",
             pkts_on[0][1] - pkts_before);
    hold_bulk[0] = 0;
    hold_ctl[0] = 0;
    repeat (2000) @(posedge clk);
  endtask

  // the acquisition port of stream 0 is fenced while pe0 holds back every credit
  task automatic teardown_case();
    int waited = 0;
    apply_port0(0);
    repeat (1000) @(posedge clk);
    hold_bulk[0] = 1;
    hold_ctl[0] = 1;
    repeat (600) @(posedge clk);
    writer_off[0] = 1;
    stop_one[0] = 1;
    repeat (100) @(posedge clk);
    stop_one[0] = 0;
    if (!busy[0][0]) fail("teardown case: stream 0 held nothing for pe0 before its stop");
    acq_stop[0] <= 1'b1;
    while (waited < 200 && busy[0][0]) begin
      @(posedge clk);
      waited++;
    end
    if (busy[0][0]) fail("teardown case: stopped stream 0 still holds work for pe0");
    else $display("teardown case: stream 0 released pe0 %0d cycles after its stop", waited);
    repeat (100) @(posedge clk);
    acq_stop[0] <= 1'b0;
    hold_bulk[0] = 0;
    hold_ctl[0] = 0;
    writer_off[0] = 0;
    repeat (2000) @(posedge clk);
  endtask

  task automatic phase(string name, longint cycles);
    longint aborts_before = aborts_seen;
    longint gaps_before = gaps_seen;
    longint pkts_before = pkts_seen;
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d packets, %0d aborts, %0d gap events, %0d cuts, %0d drops so far", name,
             pkts_seen - pkts_before, aborts_seen - aborts_before, gaps_seen - gaps_before,
             cuts_seen, drops_seen);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    fence = '0;
    clear = '0;
    for (int q = 0; q < Pes; q++) begin
      for (int c = 0; c < Contexts; c++) ctx_stream[q][c] = -1;
      withhold[q] = 0;
      hold_bulk[q] = 0;
      hold_ctl[q] = 0;
      open_stream[q] = -1;
      msgs_sent[q] = 0;
      msgs_seen[q] = 0;
      flits_seen[q] = 0;
    end
    ctx_stream[1][1] = 0;
    for (int s = 0; s < Active; s++) begin
      ctx_stream[link_of(s)][ctx_of(s)] = s;
      accepted[s] = 0;
      copy_now[s] = 1;
      port_now[s] = link_of(s);
      delivered_last[s] = -1;
      writer_off[s] = 0;
      stop_one[s] = 0;
      acq_stop[s] = 0;
      for (int q = 0; q < Pes; q++) begin
        pkts_on[s][q] = 0;
        gap_last[s][q] = -1;
        delivered_here[s][q] = -1;
      end
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);

    // the configuration in force copies every stream
    apply_permille = 1000;
    repeat (4) @(posedge clk);
    apply_permille = 0;
    repeat (4) @(posedge clk);

    // engines keep up: every copied beat is delivered, with control flits in the free slots
    writers_on = 1;
    msgs_on = 1;
    msg_pct = 5;
    return_pct = 100;
    phase("engines keep up", PhaseCycles);
    copy_all = 0;
    return_pct = 50;
    if (aborts_seen != 0 || gaps_seen != 0) fail("segments abandoned while the engines kept up");

    // engines withhold credits for a few hundred cycles at a time
    withhold_permille = 4;
    stop_permille = 1;
    apply_permille = 2;
    moves_on = 1;
    phase("engines withhold credits", PhaseCycles);
    withhold_permille = 0;
    for (int q = 0; q < Pes; q++) withhold[q] = 0;

    // memory stalls drop and cut segments
    stall_permille = 3;
    align_issue = 1;
    phase("memory stalls", PhaseCycles);
    align_issue = 0;

    // all of it, with control at a higher rate
    withhold_permille = 3;
    msg_pct = 40;
    return_pct = 30;
    phase("mixed", PhaseCycles);

    // directed cases from a quiet start
    withhold_permille = 0;
    stall_permille = 0;
    stop_permille = 0;
    return_pct = 100;
    msg_pct = 40;
    moves_on = 0;
    copy_all = 1;
    stall_off = 1;
    for (int q = 0; q < Pes; q++) withhold[q] = 0;
    repeat (2000) @(posedge clk);
    isolation_case();
    teardown_case();
    port0_set = -1;
    stall_off = 0;
    msg_pct = 40;
    return_pct = 30;
    moves_on = 1;

    // stop, drain and check
    writers_on = 0;
    withhold_permille = 0;
    stall_permille = 0;
    msgs_on = 0;
    return_pct = 100;
    for (int q = 0; q < Pes; q++) withhold[q] = 0;
    repeat (10) @(posedge clk);
    stop_all = 1;
    repeat (3) @(posedge clk);
    stop_all = 0;
    for (int s = 0; s < Active; s++) begin
      for (int k = 0; k < 1000 && segs[s].size() != 0 && !segs[s][$].complete &&
           !segs[s][$].dropped; k++)
        @(posedge clk);
    end
    wait_idle("drain");
    repeat (100) @(posedge clk);
    check_coverage();
    for (int q = 0; q < Pes; q++) begin
      if (msgs_seen[q] != msgs_sent[q])
        fail($sformatf("link %0d: %0d messages sent, %0d received", q, msgs_sent[q], msgs_seen[q]));
    end

    // link 1 fenced under traffic, cleared, and running again
    moves_on = 0;
    copy_all = 1;
    apply_permille = 1000;
    repeat (4) @(posedge clk);
    apply_permille = 0;
    writers_on = 1;
    return_pct = 50;
    repeat (3000) @(posedge clk);
    fence[1] <= 1'b1;
    repeat (2) @(posedge clk);
    for (int k = 0; k < 200 && !quiet[1]; k++) @(posedge clk);
    if (!quiet[1]) fail("link 1 not quiet while fenced");
    repeat (500) @(posedge clk);
    clear[1] <= 1'b1;
    repeat (20) @(posedge clk);
    clear[1] <= 1'b0;
    fence[1] <= 1'b0;
    begin
      automatic longint flits_before = flits_seen[1];
      repeat (4000) @(posedge clk);
      if (flits_seen[1] == flits_before) fail("link 1 sent nothing after its clear");
    end

    // fence rising with a flit of a packet in the output register, at every position
    return_pct = 100;
    msg_pct = 0;
    fences_on_flit = 0;
    for (int position = 0; position < MaxBurstBeats; position++) fence_on_flit(position);
    $display("fence case: link 1 fenced on a decided flit at %0d packet positions", fences_on_flit);
    return_pct = 50;
    repeat (2000) @(posedge clk);

    $display("%0d packets, %0d aborts, %0d gap events, %0d control flits inside packets, %0d memory beats",
             pkts_seen, aborts_seen, gaps_seen, ctl_preempts, mem_checked);
    $display("%0d packets of stream 0 on the other link after a move, %0d control flits directly before a last beat",
             moved_pkts, ctl_before_last);
    if (pkts_seen == 0 || aborts_seen == 0 || gaps_seen == 0 || ctl_preempts == 0 || cuts_seen == 0 ||
        drops_seen == 0 || moved_pkts == 0 || ctl_before_last == 0)
      fail("a case was never reached");
    if (errors != 0) $fatal(1, "crn_xbar_pe: %0d errors", errors);
    $display("TEST PASSED crn_xbar_pe seed=%0d", seed);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "crn_xbar_pe: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
