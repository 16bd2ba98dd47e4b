module crn_xbar_pe
  import crn_pkg::*;
#(
    parameter crn_cfg_t Cfg = CrnCfgFull,
    parameter int unsigned Port = 0,
    localparam int unsigned Streams = Cfg.acq_ports,
    localparam int unsigned Contexts = Cfg.port_max_circuits,
    localparam int unsigned LenBits = 5,
    localparam int unsigned BacklogBits = crn_backlog_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // circuits of this link
    input crn_circ_ctx_t [Contexts-1:0] ctx_i,
    input logic                         cal_valid_i,
    input logic                         cal_ctx_i,

    // packets of the processing readers
    input  logic [Streams-1:0]                  pkt_ready_i,
    input  logic [Streams-1:0]                  pkt_port_i,
    input  logic [Streams-1:0][    LenBits-1:0] pkt_len_i,
    input  logic [Streams-1:0][BacklogBits-1:0] backlog_i,
    output logic [Streams-1:0]                  pkt_grant_o,
    input  logic [Streams-1:0]                  beat_valid_i,
    input  logic [Streams-1:0][   DataBits-1:0] beat_data_i,
    output logic [Streams-1:0]                  beat_pop_o,
    input  logic [Streams-1:0]                  abort_i,

    // gap events of the readers and messages of the control network
    input  logic         [Streams-1:0]                  gap_valid_i,
    input  logic         [Streams-1:0][PayloadBits-1:0] gap_seq_i,
    output logic         [Streams-1:0]                  gap_ready_o,
    input  logic                                        msg_valid_i,
    input  crn_ctl_msg_t                                msg_i,
    output logic                                        msg_ready_o,

    // processing link
    output logic                          link_valid_o,
    output logic           [DataBits-1:0] link_data_o,
    output crn_pe_side_t                  link_side_o,
    input  crn_pe_credit_t                link_credit_i,

    // containment
    input  logic fence_i,
    input  logic clear_i,
    output logic quiet_o
);

  // An engine advertises at most this many credits per lane. A pulse above it is not counted,
  // as the link checker counts it.
  localparam int unsigned LinkCredits = 16;
  localparam int unsigned CreditBits = $clog2(LinkCredits + 1);
  localparam logic [CreditBits-1:0] CreditMax = CreditBits'(LinkCredits);
  localparam int unsigned CreditMargin = 4;
  localparam int unsigned BucketBits = $clog2(Cfg.bucket_beats + CreditMargin + 1);
  localparam logic [BucketBits-1:0] BucketZero = BucketBits'(CreditMargin);
  localparam logic [BucketBits-1:0] BucketMax = BucketBits'(Cfg.bucket_beats + CreditMargin);
  localparam int unsigned Requests = Streams + 1;
  localparam logic [NodeBits-1:0] Node = NodeBits'(NodePe0) + NodeBits'(Port);

  logic run;

  assign run = !fence_i && !clear_i;

  // link credits
  logic [CreditBits-1:0] bulk_credit_q;
  logic [CreditBits-1:0] ctl_credit_q;
  logic send_bulk;
  logic send_ctl;

  // packet in progress
  logic pkt_active_q;
  logic [StreamBits-1:0] pkt_stream_q;
  logic [LenBits-1:0] pkt_len_q;
  logic [LenBits-1:0] pkt_sent_q;
  logic pkt_abort_q;
  logic tie_q;

  // the link is free for a new packet from the cycle its last flit goes
  logic pkt_end;

  // contexts that may start a packet, larger backlog first, ties alternate
  logic [Contexts-1:0] want;
  logic [Contexts-1:0] eligible;
  logic [Contexts-1:0] backlogged;
  logic [Contexts-1:0][BucketBits-1:0] bucket_q;
  logic [Contexts-1:0][LenBits-1:0] ctx_len;
  logic [Contexts-1:0][BacklogBits-1:0] ctx_backlog;
  logic pick;
  logic pick_tie;
  logic start;
  logic [StreamBits-1:0] start_stream;
  logic [LenBits-1:0] start_len;

  for (genvar c = 0; c < Contexts; c++) begin : gen_ctx
    logic [StreamBits-1:0] stream;

    assign stream = ctx_i[c].stream;
    assign ctx_len[c] = pkt_len_i[stream];
    assign ctx_backlog[c] = backlog_i[stream];
    assign want[c] = ctx_i[c].valid && pkt_ready_i[stream] && (pkt_port_i[stream] == 1'(Port));
    assign backlogged[c] = want[c] || (ctx_i[c].valid && pkt_active_q && (pkt_stream_q == stream));
    assign eligible[c] = want[c] && run && (!pkt_active_q || pkt_end) &&
        (bucket_q[c] >= BucketBits'(ctx_len[c])) && (bulk_credit_q != '0);
  end

  always_comb begin
    pick_tie = 1'b0;
    pick = eligible[1];
    if (eligible[0] && eligible[1]) begin
      if (ctx_backlog[0] > ctx_backlog[1]) begin
        pick = 1'b0;
      end else if (ctx_backlog[1] > ctx_backlog[0]) begin
        pick = 1'b1;
      end else begin
        pick_tie = 1'b1;
        pick = tie_q;
      end
    end
  end

  assign start = (eligible != '0);
  assign start_stream = ctx_i[pick].stream;
  assign start_len = ctx_len[pick];

  for (genvar s = 0; s < Streams; s++) begin : gen_grant
    assign pkt_grant_o[s] = start && (start_stream == StreamBits'(s));
  end

  // credit buckets
  for (genvar c = 0; c < Contexts; c++) begin : gen_bucket
    logic slot;
    logic [BucketBits:0] filled;
    logic [BucketBits-1:0] capped;
    logic [BucketBits-1:0] spent;

    assign slot   = cal_valid_i && (cal_ctx_i == 1'(c));
    assign filled = {1'b0, bucket_q[c]} + (BucketBits + 1)'(slot);
    assign capped = (filled > {1'b0, BucketMax}) ? BucketMax : filled[BucketBits-1:0];
    assign spent  = (start && (pick == 1'(c))) ? BucketBits'(ctx_len[c]) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bucket_q[c] <= BucketZero;
      end else if (!ctx_i[c].valid || clear_i) begin
        bucket_q[c] <= BucketZero;
      end else begin
        bucket_q[c] <= (capped > spent) ? capped - spent : '0;
      end
    end
  end

  // control candidates: gap events of the streams and the network's message
  logic [Requests-1:0] ctl_request;
  logic [Requests-1:0] ctl_grant;
  logic ctl_open;
  logic msg_space;
  crn_ctl_msg_t ctl_msg;

  assign ctl_open = run && (ctl_credit_q != '0) && !(cal_valid_i && backlogged[cal_ctx_i]);

  for (genvar s = 0; s < Streams; s++) begin : gen_gap
    assign ctl_request[s] = ctl_open && gap_valid_i[s] &&
        !(pkt_active_q && (pkt_stream_q == StreamBits'(s)));
    assign gap_ready_o[s] = ctl_grant[s];
  end
  // messages wait in a small fifo, so the control network's ready does not depend on this
  // cycle's link decision
  localparam int unsigned MsgDepth = 2;
  localparam int unsigned MsgWidth = $bits(crn_ctl_msg_t);

  logic msg_here;
  crn_ctl_msg_t msg_head;
  logic [$clog2(MsgDepth+1)-1:0] msg_count;

  crn_fifo #(
      .Width(MsgWidth),
      .Depth(MsgDepth),
      .Ram  (1'b0)
  ) u_msg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (!run),
      .push_valid_i(msg_valid_i && run),
      .push_ready_o(msg_space),
      .push_data_i (msg_i),
      .pop_valid_o (msg_here),
      .pop_ready_i (ctl_grant[Streams]),
      .pop_data_o  (msg_head),
      .count_o     (msg_count)
  );

  assign ctl_request[Streams] = ctl_open && msg_here;
  assign msg_ready_o = msg_space || !run;

  crn_ctl_net_arb #(
      .Count(Requests)
  ) u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (ctl_request),
      .take_i(1'b1),
      .gnt_o (ctl_grant)
  );

  always_comb begin
    ctl_msg = ctl_grant[Streams] ? msg_head : '0;
    for (int unsigned s = 0; s < Streams; s++) begin
      if (ctl_grant[s]) begin
        ctl_msg.opcode = OpGapEvent;
        ctl_msg.src = NodeBits'(s);
        ctl_msg.dst = Node;
        ctl_msg.tag = '0;
        ctl_msg.payload = gap_seq_i[s];
      end
    end
  end

  // the arbiter grants whenever one asks, so the link decision skips its pick
  assign send_ctl = (ctl_request != '0);

  // bulk flits of the packet in progress, a control flit goes first
  logic beat_here;
  logic abort_flit;
  logic bulk_open;
  logic [DataBits-1:0] beat_data;

  assign beat_here = beat_valid_i[pkt_stream_q];
  assign bulk_open = run && !send_ctl && (bulk_credit_q != '0);
  assign abort_flit = pkt_active_q && pkt_abort_q && (pkt_sent_q != '0) && bulk_open;
  assign send_bulk = (pkt_active_q && !pkt_abort_q && beat_here && bulk_open) || abort_flit;
  assign pkt_end = pkt_active_q && (!run || (pkt_abort_q && (pkt_sent_q == '0)) || abort_flit ||
      (send_bulk && (pkt_sent_q + 1'b1 == pkt_len_q)));

  for (genvar s = 0; s < Streams; s++) begin : gen_pop
    assign beat_pop_o[s] = send_bulk && !abort_flit && (pkt_stream_q == StreamBits'(s));
  end

  always_comb begin
    beat_data = '0;
    for (int unsigned s = 0; s < Streams; s++) begin
      beat_data |= (pkt_stream_q == StreamBits'(s)) ? beat_data_i[s] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_active_q <= 1'b0;
      pkt_stream_q <= '0;
      pkt_len_q <= '0;
      pkt_sent_q <= '0;
      pkt_abort_q <= 1'b0;
      tie_q <= 1'b0;
    end else if (clear_i) begin
      pkt_active_q <= 1'b0;
      pkt_abort_q <= 1'b0;
      tie_q <= 1'b0;
    end else begin
      if (start) begin
        pkt_active_q <= 1'b1;
        pkt_stream_q <= start_stream;
        pkt_len_q <= start_len;
        pkt_sent_q <= '0;
        pkt_abort_q <= 1'b0;
      end else if (pkt_end) begin
        pkt_active_q <= 1'b0;
        pkt_abort_q  <= 1'b0;
      end else begin
        if (send_bulk) begin
          pkt_sent_q <= pkt_sent_q + 1'b1;
        end
        if (pkt_active_q && abort_i[pkt_stream_q]) begin
          pkt_abort_q <= 1'b1;
        end
      end
      if (start && pick_tie) begin
        tie_q <= !pick;
      end
    end
  end

  // credit counts, nothing counted while fenced or cleared
  logic bulk_pulse;
  logic ctl_pulse;

  assign bulk_pulse = link_credit_i.bulk && run && !((bulk_credit_q == CreditMax) && !send_bulk);
  assign ctl_pulse  = link_credit_i.ctl && run && !((ctl_credit_q == CreditMax) && !send_ctl);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bulk_credit_q <= '0;
      ctl_credit_q  <= '0;
    end else if (clear_i) begin
      bulk_credit_q <= '0;
      ctl_credit_q  <= '0;
    end else begin
      bulk_credit_q <= bulk_credit_q + CreditBits'(bulk_pulse) - CreditBits'(send_bulk);
      ctl_credit_q  <= ctl_credit_q + CreditBits'(ctl_pulse) - CreditBits'(send_ctl);
    end
  end

  // output register
  logic valid_q;
  crn_pe_side_t side_q;
  logic [DataBits-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      side_q  <= '0;
    end else begin
      valid_q <= send_ctl || send_bulk;
      if (send_ctl) begin
        side_q <= '{ctl: 1'b1, first: 1'b1, last: 1'b1, abort: 1'b0, stream: '0};
      end else if (send_bulk) begin
        side_q <= '{
            ctl: 1'b0,
            first: (pkt_sent_q == '0),
            last: abort_flit || (pkt_sent_q + 1'b1 == pkt_len_q),
            abort: abort_flit,
            stream: pkt_stream_q
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_ctl) begin
      data_q <= {{(DataBits - MsgBits) {1'b0}}, ctl_msg};
    end else if (send_bulk) begin
      data_q <= abort_flit ? '0 : beat_data;
    end
  end

  // The flit in the register was decided a cycle before the fence rose, so it is dropped here.
  // The fence comes straight from a flop of the containment unit.
  assign link_valid_o = valid_q && !fence_i;
  assign link_side_o  = side_q;
  assign link_data_o  = data_q;

  logic [Streams-1:0] gap_here;
  for (genvar s = 0; s < Streams; s++) begin : gen_quiet
    assign gap_here[s] = gap_valid_i[s];
  end
  assign quiet_o = !pkt_active_q && !valid_q && (gap_here == '0) && !msg_here;

`ifndef SYNTHESIS
  logic fenced_since_bulk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fenced_since_bulk_q <= 1'b0;
    end else if (fence_i) begin
      fenced_since_bulk_q <= 1'b1;
    end else if (link_valid_o && !link_side_o.ctl) begin
      fenced_since_bulk_q <= 1'b0;
    end
  end

  initial begin
    assert (Contexts == 2)
    else $fatal(1, "two circuit contexts per processing port expected");
    assert (Streams <= (1 << StreamBits))
    else $fatal(1, "stream number too narrow");
  end

  bulk_on_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_bulk |-> bulk_credit_q != '0);
  ctl_on_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_ctl |-> ctl_credit_q != '0);
  credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bulk_credit_q <= CreditMax && ctl_credit_q <= CreditMax);
  ctl_sent_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_ctl == (ctl_grant != '0));
  one_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(send_bulk && send_ctl));
  nothing_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run |-> !send_bulk && !send_ctl && !start);
  packet_in_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_active_q |-> pkt_sent_q < pkt_len_q && pkt_len_q != '0 &&
      32'(pkt_len_q) <= MaxBurstBeats);
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !pkt_active_q || pkt_end);
  start_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> start_len != '0 && bucket_q[pick] >= BucketBits'(start_len));
  ctl_held_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_ctl |-> !(cal_valid_i && backlogged[cal_ctx_i]));
  msg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_i && !msg_ready_o |=> msg_valid_i && $stable(
      msg_i
  ));
  msg_fifo_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(msg_count) <= MsgDepth);
  for (genvar c = 0; c < Contexts; c++) begin : gen_bucket_sva
    bucket_capped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bucket_q[c] <= BucketMax);
  end
  // a packet cut by the fence never resumes, so the first bulk flit after a fence starts a packet
  packet_ends_at_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_valid_o && !link_side_o.ctl && fenced_since_bulk_q |-> link_side_o.first);
  quiet_when_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !link_valid_o);
`endif

endmodule
