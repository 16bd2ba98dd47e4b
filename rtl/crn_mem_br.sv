module crn_mem_br #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Port = 0,
    parameter type mem_req_t = crn_pkg::crn_mem_req_t,
    parameter type mem_rsp_t = crn_pkg::crn_mem_rsp_t,
    localparam int unsigned Ctxs = Cfg.port_max_circuits,
    localparam int unsigned LenBits = 5,
    localparam int unsigned BacklogBits = crn_pkg::crn_backlog_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    output mem_req_t mem_req_o,
    input  mem_rsp_t mem_rsp_i,

    input logic               [Cfg.acq_ports-1:0]                  desc_valid_i,
    input crn_pkg::crn_desc_t [Cfg.acq_ports-1:0]                  desc_i,
    input logic               [Cfg.acq_ports-1:0][BacklogBits-1:0] backlog_i,

    output logic [Cfg.acq_ports-1:0]              issue_o,
    output logic [Cfg.acq_ports-1:0][LenBits-1:0] issue_beats_o,

    input crn_pkg::crn_circ_ctx_t [Ctxs-1:0] ctx_i,

    output logic [Ctxs-1:0]                  circ_ready_o,
    output logic [Ctxs-1:0][    LenBits-1:0] circ_len_o,
    output logic [Ctxs-1:0][BacklogBits-1:0] circ_backlog_o,

    input  logic                grant_valid_i,
    input  crn_pkg::crn_grant_t grant_i,
    output logic                grant_ready_o,

    input  logic [Cfg.acq_ports-1:0]                           cdat_valid_i,
    input  logic [Cfg.acq_ports-1:0][   crn_pkg::DataBits-1:0] cdat_data_i,
    input  logic [Cfg.acq_ports-1:0]                           cdat_last_i,
    output logic [Cfg.acq_ports-1:0]                           cdat_ready_o,

    input  logic            wb_valid_i,
    input  crn_pkg::crn_w_t wb_i,
    output logic            wb_ready_o,

    output logic                rd_valid_o,
    output crn_pkg::crn_mem_r_t rd_o,
    output logic                wr_rsp_valid_o,
    output crn_pkg::crn_mem_b_t wr_rsp_o,

    output crn_pkg::crn_ack_state_t [Ctxs-1:0] ack_o,

    // requester grants, reported to the tracker
    output logic                              tag_issue_valid_o,
    output logic [     crn_pkg::TagBits-1:0] tag_issue_o,
    output logic [crn_pkg::BurstLenBits-1:0] tag_issue_len_o,
    output logic                              tag_issue_drop_o,

    // containment
    input  logic                     fence_i,
    input  logic                     clear_i,
    input  logic [Cfg.req_ports-1:0] req_fence_i,
    input  logic [Cfg.acq_ports-1:0] acq_fence_i,
    output logic                     quiet_o,

    input crn_pkg::crn_sw_cfg_t sw_cfg_i
);

  import crn_pkg::*;

  localparam int unsigned Streams = Cfg.acq_ports;
  localparam int unsigned CtxBits = (Ctxs > 1) ? $clog2(Ctxs) : 1;
  localparam int unsigned AxDepth = 8;
  localparam int unsigned WDepth = 8;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned WLenDepth = 16;
  localparam int unsigned WLenCountBits = $clog2(WLenDepth + 1);
  localparam int unsigned LeadBits = 6;
  localparam int unsigned AxCountBits = $clog2(AxDepth + 1);
  localparam int unsigned WCountBits = $clog2(WDepth + 1);
  localparam int unsigned CircuitBit = MemIdBits - 1;
  localparam logic [2:0] SizeBeat = 3'($clog2(BeatBytes));
  localparam logic [3:0] CacheNormal = 4'b0010;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageBits = 12;

  typedef enum logic [1:0] {
    WData = 2'd0,
    WGap  = 2'd1,
    WReq  = 2'd2
  } w_kind_e;

  typedef struct packed {
    logic [MemIdBits-1:0] id;
    logic [LocalAddrBits-1:0] addr;
    logic [BurstLenBits-1:0] len;
  } ax_entry_t;

  typedef struct packed {
    w_kind_e kind;
    logic drop;
    logic owed;
    logic [CtxBits-1:0] ctx;
    logic [StreamBits-1:0] stream;
    logic [LenBits-1:0] len;
    logic [SeqBits-1:0] seq;
    logic [SeqBits-1:0] beats;
    logic [LocalAddrBits-1:0] addr;
  } w_entry_t;

  // ready outside reset
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // a fence drops every response and every burst not yet sent
  logic fence_q;
  logic rsp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= fence_i;
    end
  end

  // the port is quiet while cleared, because the memory controller is then in reset
  assign rsp_ready = ready_q && !clear_i;

  // write responses, registered
  logic b_valid_q;
  crn_mem_b_t b_q;
  logic ack_valid;
  logic [StreamBits-1:0] ack_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q <= '0;
    end else begin
      b_valid_q <= mem_rsp_i.b_valid && rsp_ready;
      if (mem_rsp_i.b_valid && rsp_ready) begin
        b_q.id   <= mem_rsp_i.b.id;
        b_q.resp <= mem_rsp_i.b.resp;
      end
    end
  end

  assign wr_rsp_valid_o = b_valid_q && !b_q.id[CircuitBit] && !fence_i;
  assign wr_rsp_o = b_q;
  assign ack_valid = b_valid_q && b_q.id[CircuitBit] && (b_q.id[CircuitBit-1:StreamBits] == '0) &&
      !fence_i;
  assign ack_stream = b_q.id[StreamBits-1:0];

  // read beats, registered; circuit IDs never read
  logic r_valid_q;
  crn_mem_r_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= mem_rsp_i.r_valid && rsp_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rsp_i.r_valid && rsp_ready) begin
      r_q.id   <= mem_rsp_i.r.id;
      r_q.data <= mem_rsp_i.r.data;
      r_q.resp <= mem_rsp_i.r.resp;
      r_q.last <= mem_rsp_i.r.last;
    end
  end

  assign rd_valid_o = r_valid_q && !r_q.id[CircuitBit] && !fence_i;
  assign rd_o = r_q;

  // queues toward the memory
  logic issue_valid_q;
  logic issue_circuit_q;
  logic [CtxBits-1:0] issue_ctx_q;
  logic issue_write_q;
  logic issue_drop_q;
  logic issue_gap_q;
  logic [LenBits-1:0] issue_len_q;
  logic [StreamBits-1:0] issue_stream_q;
  logic [TagBits-1:0] issue_tag_q;
  logic [SeqBits-1:0] issue_seq_q;
  logic [SeqBits-1:0] issue_beats_q;
  logic [LocalAddrBits-1:0] issue_addr_q;

  logic aw_show;
  logic ar_show;
  logic w_show;
  logic aw_push;
  logic aw_push_ready;
  ax_entry_t aw_push_entry;
  logic aw_valid;
  ax_entry_t aw_entry;
  logic [AxCountBits-1:0] aw_count;
  logic ar_push;
  logic ar_push_ready;
  ax_entry_t ar_push_entry;
  logic ar_valid;
  ax_entry_t ar_entry;
  logic [AxCountBits-1:0] ar_count;
  logic wq_push;
  logic wq_push_ready;
  w_entry_t wq_push_entry;
  logic wq_valid;
  logic wq_pop;
  w_entry_t wq_head;
  logic [WCountBits-1:0] wq_count;
  logic [Streams-1:0] wq_head_data;

  // A grant waits for room in every queue, counting the one in the issue stage. The fence pushes
  // no request, so grants then wait only for the W queue.
  logic grant_fire;

  assign grant_ready_o = ready_q &&
      (fence_i || (((32'(aw_count) + 32'(issue_valid_q)) < AxDepth) &&
                   ((32'(ar_count) + 32'(issue_valid_q)) < AxDepth))) &&
      ((32'(wq_count) + 32'(issue_valid_q)) < WDepth);
  assign grant_fire = grant_valid_i && grant_ready_o;

  // A requester burst of a fenced port or requester is dropped here, and every requester grant is
  // reported so that the tracker knows which tags reached the memory.
  logic grant_drop;
  logic [2**ReqBits-1:0] req_fence_pad;

  // requester ids above the last requester never occur; the pad keeps the select in range
  assign req_fence_pad = (2**ReqBits)'(req_fence_i);
  assign grant_drop = fence_i || req_fence_pad[grant_i.cmd.requester];
  assign tag_issue_valid_o = grant_fire && !grant_i.circuit;
  assign tag_issue_o = grant_i.cmd.tag;
  assign tag_issue_len_o = grant_i.cmd.len;
  assign tag_issue_drop_o = grant_drop;

  // A circuit grant taken after the first fence cycle is dropped: it is not issued to the stream
  // and queues no W burst. The stream withdraws the ring the cycle after its loss pulse, which
  // comes in the second fence cycle, so it honours only the issue of a first-cycle grant.
  logic circ_drop;
  logic grant_take;

  assign circ_drop = grant_fire && grant_i.circuit && fence_q;
  assign grant_take = grant_fire && !circ_drop;

  // circuit contexts
  logic [CtxBits-1:0] grant_ctx;
  logic [Ctxs-1:0] circ_offer_q;
  logic [Ctxs-1:0] ctx_ready;
  logic [Ctxs-1:0] ctx_grant;
  logic [Ctxs-1:0] ctx_issue;
  logic [Ctxs-1:0] ctx_sent;
  logic [Ctxs-1:0] ctx_match;
  logic [Ctxs-1:0] ctx_take;
  logic [Ctxs-1:0] ctx_gap;
  logic [Ctxs-1:0][StreamBits-1:0] ctx_stream;
  logic [Ctxs-1:0][SeqBits-1:0] ctx_seq;
  logic [Ctxs-1:0][SeqBits-1:0] ctx_beats;
  logic [Ctxs-1:0][LocalAddrBits-1:0] ctx_addr;
  logic [Ctxs-1:0] ctx_hold;

  for (genvar c = 0; c < Ctxs; c++) begin : gen_ctx
    assign ctx_grant[c] = grant_take && grant_i.circuit && (grant_i.ctx == 1'(c));
    assign ctx_issue[c] = issue_valid_q && issue_circuit_q && (issue_ctx_q == CtxBits'(c));

    // Only the burst on offer is held. The other context goes on forming while the grants are
    // held back, so that it is ready the moment the port is free again.
    assign ctx_hold[c] = !grant_ready_o && grant_valid_i && grant_i.circuit &&
        (grant_ctx == CtxBits'(c));

    crn_mem_br_ctx #(
        .Cfg (Cfg),
        .Port(Port)
    ) u_ctx (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .ctx_i         (ctx_i[c]),
        .desc_valid_i  (desc_valid_i),
        .desc_i        (desc_i),
        .backlog_i     (backlog_i),
        .hold_i        (ctx_hold[c]),
        .ready_o       (ctx_ready[c]),
        .len_o         (circ_len_o[c]),
        .backlog_o     (circ_backlog_o[c]),
        .gap_o         (ctx_gap[c]),
        .stream_o      (ctx_stream[c]),
        .seq_o         (ctx_seq[c]),
        .beats_o       (ctx_beats[c]),
        .addr_o        (ctx_addr[c]),
        .grant_i       (ctx_grant[c]),
        .issue_i       (ctx_issue[c]),
        .issue_gap_i   (issue_gap_q),
        .issue_len_i   (issue_len_q),
        .issue_stream_i(issue_stream_q),
        .issue_seq_i   (issue_seq_q),
        .sent_i        (ctx_sent[c]),
        .ack_valid_i   (ack_valid),
        .ack_error_i   ((b_q.resp == RespSlverr) || (b_q.resp == RespDecerr)),
        .ack_stream_i  (ack_stream),
        .ack_match_o   (ctx_match[c]),
        .ack_take_i    (ctx_take[c]),
        .fence_i       (fence_i),
        .clear_i       (clear_i),
        .acq_fence_i   (acq_fence_i),
        .sw_cfg_i      (sw_cfg_i),
        .ack_o         (ack_o[c])
    );

    assign circ_ready_o[c] = ctx_ready[c] && (!fence_q || circ_offer_q[c]);
  end

  // a circuit burst on offer stays shown through the fence until its grant is taken and dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      circ_offer_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Ctxs; c++) begin
        circ_offer_q[c] <= grant_valid_i && !grant_ready_o && grant_i.circuit &&
            (grant_ctx == CtxBits'(c));
      end
    end
  end

  // one context per stream, so a response matches at most one
  always_comb begin
    ctx_take = '0;
    for (int unsigned c = 0; c < Ctxs; c++) begin
      if (ctx_match[c] && (ctx_take == '0)) begin
        ctx_take[c] = 1'b1;
      end
    end
  end

  // issue stage
  assign grant_ctx = CtxBits'(grant_i.ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_circuit_q <= 1'b0;
      issue_ctx_q <= '0;
      issue_write_q <= 1'b0;
      issue_drop_q <= 1'b0;
      issue_gap_q <= 1'b0;
      issue_len_q <= '0;
      issue_stream_q <= '0;
      issue_tag_q <= '0;
    end else begin
      issue_valid_q <= grant_take;
      if (grant_take) begin
        issue_circuit_q <= grant_i.circuit;
        issue_ctx_q <= grant_ctx;
        if (grant_i.circuit) begin
          issue_write_q <= 1'b1;
          issue_drop_q <= 1'b0;
          issue_gap_q <= ctx_gap[grant_ctx];
          issue_len_q <= circ_len_o[grant_ctx];
          issue_stream_q <= ctx_stream[grant_ctx];
          issue_tag_q <= '0;
        end else begin
          issue_write_q <= grant_i.cmd.write;
          issue_drop_q <= grant_drop;
          issue_gap_q <= 1'b0;
          issue_len_q <= LenBits'(grant_i.cmd.len) + 1'b1;
          issue_stream_q <= '0;
          issue_tag_q <= grant_i.cmd.tag;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_take) begin
      if (grant_i.circuit) begin
        issue_seq_q  <= ctx_seq[grant_ctx];
        issue_addr_q <= ctx_addr[grant_ctx];
      end else begin
        issue_seq_q  <= '0;
        issue_addr_q <= grant_i.cmd.addr;
      end
    end
  end

  // Only a gap record reads the beat count, so it is loaded in every cycle and not behind the late
  // grant. In the cycle after a circuit grant it holds the granted context's count.
  always_ff @(posedge clk_i) begin
    issue_beats_q <= ctx_beats[grant_ctx];
  end

  // the issue of each stream leaves from flops of its own
  logic [Streams-1:0] issue_hot_q;
  logic [Streams-1:0][LenBits-1:0] issue_hot_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_hot_q <= '0;
      issue_hot_beats_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Streams; s++) begin
        if (grant_take && grant_i.circuit && (ctx_stream[grant_ctx] == StreamBits'(s))) begin
          issue_hot_q[s] <= 1'b1;
          issue_hot_beats_q[s] <= circ_len_o[grant_ctx];
        end else begin
          issue_hot_q[s] <= 1'b0;
          issue_hot_beats_q[s] <= '0;
        end
      end
    end
  end

  assign issue_o = issue_hot_q;
  assign issue_beats_o = issue_hot_beats_q;

  // queue entries
  logic [MemIdBits-1:0] issue_id;

  assign issue_id = issue_circuit_q ?
      ((MemIdBits'(1) << CircuitBit) | MemIdBits'(issue_stream_q)) : MemIdBits'(issue_tag_q);

  always_comb begin
    aw_push_entry = '{id: issue_id, addr: issue_addr_q, len: BurstLenBits'(issue_len_q - 1'b1)};
    ar_push_entry = aw_push_entry;
    wq_push_entry = '{
        kind: issue_circuit_q ? (issue_gap_q ? WGap : WData) : WReq,
        drop: issue_drop_q || fence_i,
        owed: !fence_q || issue_circuit_q,
        ctx: issue_ctx_q,
        stream: issue_stream_q,
        len: issue_len_q,
        seq: issue_seq_q,
        beats: issue_beats_q,
        addr: issue_addr_q
    };
  end

  assign aw_push = issue_valid_q && issue_write_q && !issue_drop_q && !fence_i;
  assign ar_push = issue_valid_q && !issue_write_q && !issue_drop_q && !fence_i;
  assign wq_push = issue_valid_q && issue_write_q;

  crn_fifo #(
      .Width($bits(ax_entry_t)),
      .Depth(AxDepth),
      .Ram  (1'b0)
  ) u_aw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(aw_push),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_push_entry),
      .pop_valid_o (aw_valid),
      .pop_ready_i (mem_rsp_i.aw_ready && aw_show),
      .pop_data_o  (aw_entry),
      .count_o     (aw_count)
  );

  crn_fifo #(
      .Width($bits(ax_entry_t)),
      .Depth(AxDepth),
      .Ram  (1'b0)
  ) u_ar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push_entry),
      .pop_valid_o (ar_valid),
      .pop_ready_i (mem_rsp_i.ar_ready && ar_show),
      .pop_data_o  (ar_entry),
      .count_o     (ar_count)
  );

  // The burst at the head of the W queue is held in a register ahead of the other seven, with its
  // stream decoded, so that cdat_ready_o starts at flops. The stream units' read arbitration
  // depends on that ready in the same cycle. A burst queued while the rest is empty goes straight
  // to the head register.
  localparam int unsigned WBehindDepth = WDepth - 1;

  logic wq_load;
  logic wq_behind_push;
  logic wq_behind_ready;
  logic wq_behind_valid;
  w_entry_t wq_behind_head;
  w_entry_t wq_next;
  logic [Streams-1:0] wq_next_data;
  logic [$clog2(WBehindDepth+1)-1:0] wq_behind_count;

  assign wq_load = wq_pop || !wq_valid;
  assign wq_behind_push = wq_push && !(wq_load && !wq_behind_valid);
  assign wq_push_ready = (wq_count != WCountBits'(WDepth));
  assign wq_next = wq_behind_valid ? wq_behind_head : wq_push_entry;

  for (genvar s = 0; s < Streams; s++) begin : gen_wq_decode
    assign wq_next_data[s] = (wq_next.kind == WData) && (wq_next.stream == StreamBits'(s));
  end

  crn_fifo #(
      .Width($bits(w_entry_t)),
      .Depth(WBehindDepth),
      .Ram  (1'b0)
  ) u_wq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(wq_behind_push),
      .push_ready_o(wq_behind_ready),
      .push_data_i (wq_push_entry),
      .pop_valid_o (wq_behind_valid),
      .pop_ready_i (wq_pop),
      .pop_data_o  (wq_behind_head),
      .count_o     (wq_behind_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid <= 1'b0;
      wq_head_data <= '0;
      wq_count <= '0;
    end else begin
      if (wq_load) begin
        wq_valid <= wq_behind_valid || wq_push;
        wq_head_data <= (wq_behind_valid || wq_push) ? wq_next_data : '0;
      end
      wq_count <= wq_count + WCountBits'(wq_push) - WCountBits'(wq_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_load) begin
      wq_head <= wq_next;
    end
  end

  // write data source of the burst at the head, one beat per cycle
  logic [LenBits-1:0] w_beat_q;
  logic w_last;
  logic w_source_valid;
  logic w_push;
  logic w_take;
  logic w_discard;
  logic w_space;
  logic w_out_room;
  logic w_out_ready;
  crn_w_t w_push_beat;
  crn_gap_record_t record;
  logic [$bits(crn_w_t)-1:0] w_out_data;
  logic w_out_valid;
  logic [$clog2(OutDepth+1)-1:0] w_out_count;

  assign w_last = (w_beat_q == (wq_head.len - 1'b1));

  always_comb begin
    record = '0;
    record.stream = 8'(wq_head.stream);
    record.magic = GapMagic;
    record.first_seq = wq_head.seq;
    record.beats = wq_head.beats;
    record.addr = 64'(wq_head.addr);
  end

  // beats of a dropped burst, or of any burst while fenced, are taken and thrown away
  assign w_discard = wq_head.drop || fence_i;

  // A stream's ready does not wait for its valid, so it depends on flops and the fence alone. The
  // clear comes only during the fence, which discards every beat, so the room of the beat queue is
  // taken from its count without the clear.
  assign w_out_room = (32'(w_out_count) < OutDepth);
  assign w_space = wq_valid && (w_out_room || w_discard);

  // The readies without the fence are registered ahead, from the next head of the W queue and the
  // next count of the beat queue, because the stream units' read choice follows them.
  logic w_out_push;
  logic w_out_pop;
  logic [$clog2(OutDepth+1)-1:0] w_out_count_next;
  logic [Streams-1:0] wq_head_data_next;
  logic wq_head_drop_next;
  logic [Streams-1:0] cdat_ready_q;

  assign w_out_push = w_push && w_out_ready;
  assign w_out_pop = w_out_valid && mem_rsp_i.w_ready && w_show;
  assign w_out_count_next = clear_i ? '0 :
      w_out_count + ($clog2(OutDepth+1))'(w_out_push) - ($clog2(OutDepth+1))'(w_out_pop);
  assign wq_head_data_next = !wq_load ? wq_head_data :
      ((wq_behind_valid || wq_push) ? wq_next_data : '0);
  assign wq_head_drop_next = wq_load ? wq_next.drop : wq_head.drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cdat_ready_q <= '0;
    end else begin
      cdat_ready_q <= ((32'(w_out_count_next) < OutDepth) || wq_head_drop_next) ?
          wq_head_data_next : '0;
    end
  end

  assign cdat_ready_o = cdat_ready_q | (fence_i ? wq_head_data : '0);

  always_comb begin
    w_source_valid = 1'b0;
    w_push_beat = '{data: '0, strb: '1, last: w_last};
    wb_ready_o = 1'b0;
    unique case (wq_head.kind)
      WData: begin
        w_source_valid = (cdat_valid_i & wq_head_data) != '0;
        for (int unsigned s = 0; s < Streams; s++) begin
          w_push_beat.data |= cdat_data_i[s] & {DataBits{wq_head_data[s]}};
        end
      end
      WGap: begin
        w_source_valid   = 1'b1;
        w_push_beat.data = record;
      end
      default: begin
        w_source_valid = wb_valid_i;
        w_push_beat.data = wb_i.data;
        w_push_beat.strb = wb_i.strb;
        wb_ready_o = w_space;
      end
    endcase
  end

  assign w_take = w_source_valid && w_space;
  assign w_push = w_take && !w_discard;
  assign wq_pop = w_take && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  for (genvar c = 0; c < Ctxs; c++) begin : gen_sent
    assign ctx_sent[c] = w_take && (wq_head.kind == WData) && (wq_head.ctx == CtxBits'(c));
  end

  crn_fifo #(
      .Width($bits(crn_w_t)),
      .Depth(OutDepth),
      .Ram  (1'b0)
  ) u_w_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(w_push),
      .push_ready_o(w_out_ready),
      .push_data_i (w_push_beat),
      .pop_valid_o (w_out_valid),
      .pop_ready_i (mem_rsp_i.w_ready && w_show),
      .pop_data_o  (w_out_data),
      .count_o     (w_out_count)
  );

  // The fence starts no AW, AR or W transfer, but one already shown is held until it is taken.
  // Every W burst that the memory has begun or whose AW it has taken is completed with beats
  // that write no byte, so the memory sees whole bursts until the clear resets it.
  logic aw_shown_q;
  logic ar_shown_q;
  logic w_shown_q;
  logic w_owed;
  logic w_fill;
  logic w_fire;
  logic [BurstLenBits-1:0] w_position_q;
  logic signed [LeadBits-1:0] aw_lead_q;
  logic wlen_valid;
  logic wlen_push_ready;
  logic [BurstLenBits-1:0] wlen_head;
  logic [WLenCountBits-1:0] wlen_count;

  crn_fifo #(
      .Width(BurstLenBits),
      .Depth(WLenDepth),
      .Ram  (1'b0)
  ) u_wlen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(aw_push),
      .push_ready_o(wlen_push_ready),
      .push_data_i (aw_push_entry.len),
      .pop_valid_o (wlen_valid),
      .pop_ready_i (w_fire && mem_req_o.w.last),
      .pop_data_o  (wlen_head),
      .count_o     (wlen_count)
  );

  assign w_fire = mem_req_o.w_valid && mem_rsp_i.w_ready;
  assign w_owed = wlen_valid && ((aw_lead_q > 0) || (w_position_q != '0) ||
      ((aw_lead_q == 0) && mem_req_o.aw_valid));
  assign w_fill = fence_i && !w_out_valid && w_owed;
  assign aw_show = !clear_i && (!fence_i || aw_shown_q);
  assign ar_show = !clear_i && (!fence_i || ar_shown_q);
  assign w_show = !clear_i && (!fence_i || w_shown_q || w_owed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_shown_q <= 1'b0;
      ar_shown_q <= 1'b0;
      w_shown_q <= 1'b0;
      w_position_q <= '0;
      aw_lead_q <= '0;
    end else if (clear_i) begin
      aw_shown_q <= 1'b0;
      ar_shown_q <= 1'b0;
      w_shown_q <= 1'b0;
      w_position_q <= '0;
      aw_lead_q <= '0;
    end else begin
      aw_shown_q <= mem_req_o.aw_valid && !mem_rsp_i.aw_ready;
      ar_shown_q <= mem_req_o.ar_valid && !mem_rsp_i.ar_ready;
      w_shown_q <= mem_req_o.w_valid && !mem_rsp_i.w_ready;
      if (w_fire) begin
        w_position_q <= mem_req_o.w.last ? '0 : w_position_q + 1'b1;
      end
      aw_lead_q <= aw_lead_q + LeadBits'(mem_req_o.aw_valid && mem_rsp_i.aw_ready) -
          LeadBits'(w_fire && mem_req_o.w.last);
    end
  end

  // memory manager
  always_comb begin
    mem_req_o = '0;
    mem_req_o.aw.id = aw_entry.id;
    mem_req_o.aw.addr = AddrBits'(aw_entry.addr);
    mem_req_o.aw.len = 8'(aw_entry.len);
    mem_req_o.aw.size = SizeBeat;
    mem_req_o.aw.burst = BurstIncr;
    mem_req_o.aw.cache = CacheNormal;
    mem_req_o.aw_valid = aw_valid && aw_show;
    mem_req_o.w = w_out_valid ? w_out_data : '{data: '0, strb: '0, last: w_position_q == wlen_head};
    mem_req_o.w_valid = (w_out_valid || w_fill) && w_show;
    mem_req_o.b_ready = rsp_ready;
    mem_req_o.ar.id = ar_entry.id;
    mem_req_o.ar.addr = AddrBits'(ar_entry.addr);
    mem_req_o.ar.len = 8'(ar_entry.len);
    mem_req_o.ar.size = SizeBeat;
    mem_req_o.ar.burst = BurstIncr;
    mem_req_o.ar.cache = CacheNormal;
    mem_req_o.ar_valid = ar_valid && ar_show;
    mem_req_o.r_ready = rsp_ready;
  end

  // Every W burst queued before the fence, and every circuit burst, still owes its beats. A
  // circuit burst granted in the first fence cycle is counted as it is queued, so that the streams
  // are not left with issued beats after the clear.
  logic [WCountBits-1:0] owed_q;
  logic owed_push;
  logic owed_pop;

  assign owed_push = wq_push && wq_push_entry.owed;
  assign owed_pop = wq_pop && wq_head.owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + WCountBits'(owed_push) - WCountBits'(owed_pop);
    end
  end

  assign quiet_o = fence_i && fence_q && (owed_q == '0) && (circ_offer_q == '0) &&
      !(issue_valid_q && issue_circuit_q);

  logic unused_inputs;
  assign unused_inputs = ^{cdat_last_i, wb_i.last, w_out_ready, wlen_count, wq_behind_count};

`ifndef SYNTHESIS
  initial begin
    assert (Port < Cfg.mem_ports)
    else $fatal(1, "memory port out of range");
    assert (Ctxs == 2)
    else $fatal(1, "two circuit contexts per memory port expected");
    assert (Streams <= (1 << StreamBits))
    else $fatal(1, "stream number too narrow");
  end

  // handshakes on the five channels
  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_o.aw_valid && !mem_rsp_i.aw_ready |=> clear_i || (mem_req_o.aw_valid && $stable(
      mem_req_o.aw
  )));
  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_o.w_valid && !mem_rsp_i.w_ready |=> clear_i || (mem_req_o.w_valid && $stable(
      mem_req_o.w
  )));
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_o.ar_valid && !mem_rsp_i.ar_ready |=> clear_i || (mem_req_o.ar_valid && $stable(
      mem_req_o.ar
  )));
  r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      mem_rsp_i.r_valid && !mem_req_o.r_ready |=> mem_rsp_i.r_valid && $stable(
      mem_rsp_i.r
  ));
  b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      mem_rsp_i.b_valid && !mem_req_o.b_ready |=> mem_rsp_i.b_valid && $stable(
      mem_rsp_i.b
  ));
  grant_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_i && !grant_ready_o |=> grant_valid_i && $stable(
      grant_i
  ));
  wb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_i && !wb_ready_o |=> wb_valid_i && $stable(
      wb_i
  ));

  // queues never overflow
  aw_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_push |-> aw_push_ready);
  ar_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_push |-> ar_push_ready);
  wq_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_push |-> wq_push_ready);
  cdat_ready_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cdat_ready_o == (w_space ? wq_head_data : '0));
  w_out_count_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=>
      w_out_count == $past(w_out_count_next));
  w_out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> w_out_ready);
  wq_behind_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_behind_push |-> wq_behind_ready);
  wq_behind_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_behind_valid |-> wq_valid);
  wq_count_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(wq_count) == 32'(wq_behind_count) + 32'(wq_valid));
  wq_head_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_valid |->
      wq_head_data == ((wq_head.kind == WData) ? (Streams'(1) << wq_head.stream) : '0));

  // a circuit grant takes the burst on show, and the issue matches the head descriptor
  grant_needs_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_fire && grant_i.circuit |-> circ_ready_o[grant_ctx]);
  one_context_per_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_i[0].valid && ctx_i[1].valid |-> ctx_i[0].stream != ctx_i[1].stream);
  one_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ctx_match));
  wb_last_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_i && wb_ready_o |-> wb_i.last == w_last);
  cdat_last_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_take && (wq_head.kind == WData) |-> cdat_last_i[wq_head.stream] == w_last);

  for (genvar s = 0; s < Streams; s++) begin : gen_issue_sva
    issue_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (issue_o[s] == (issue_valid_q && issue_circuit_q && (issue_stream_q == StreamBits'(s)))) &&
        (issue_beats_o[s] == (issue_o[s] ? issue_len_q : '0)));
    issue_for_this_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_o[s] |-> desc_valid_i[s] && (desc_i[s].port == MemPortBits'(Port)) &&
        (desc_i[s].seq == issue_seq_q) && (desc_i[s].gap == issue_gap_q));
    issue_gap_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_o[s] && issue_gap_q |-> desc_i[s].closed && (issue_len_q == 1) &&
        (desc_i[s].end_seq - desc_i[s].seq == issue_beats_q) && (desc_i[s].addr == issue_addr_q));
    issue_data_within :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_o[s] && !issue_gap_q |-> (issue_len_q != '0) &&
        (64'(issue_len_q) <= desc_i[s].end_seq - desc_i[s].seq) &&
        (desc_i[s].addr == issue_addr_q) &&
        (32'(issue_addr_q[PageBits-1:BeatShift]) + 32'(issue_len_q) <= SegmentBeats));
  end

  // every W burst carries AW len + 1 beats, in AW order
  localparam int unsigned CheckDepth = 64;
  logic [CheckDepth-1:0][8:0] aw_len_log;
  logic [CheckDepth-1:0][8:0] w_len_log;
  int unsigned aw_log_head;
  int unsigned aw_log_tail;
  int unsigned w_log_head;
  int unsigned w_log_tail;
  int unsigned w_count_now;
  logic log_pair;

  assign log_pair = (aw_log_head != aw_log_tail) && (w_log_head != w_log_tail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_log_head <= 0;
      aw_log_tail <= 0;
      w_log_head  <= 0;
      w_log_tail  <= 0;
      w_count_now <= 0;
    end else if (clear_i) begin
      aw_log_head <= 0;
      aw_log_tail <= 0;
      w_log_head  <= 0;
      w_log_tail  <= 0;
      w_count_now <= 0;
    end else begin
      if (mem_req_o.aw_valid && mem_rsp_i.aw_ready) begin
        aw_len_log[aw_log_tail%CheckDepth] <= 9'(mem_req_o.aw.len) + 1'b1;
        aw_log_tail <= aw_log_tail + 1;
      end
      if (mem_req_o.w_valid && mem_rsp_i.w_ready) begin
        if (mem_req_o.w.last) begin
          w_len_log[w_log_tail%CheckDepth] <= 9'(w_count_now + 1);
          w_log_tail <= w_log_tail + 1;
          w_count_now <= 0;
        end else begin
          w_count_now <= w_count_now + 1;
        end
      end
      if (log_pair) begin
        aw_log_head <= aw_log_head + 1;
        w_log_head  <= w_log_head + 1;
      end
    end
  end

  w_beats_match_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_pair |-> aw_len_log[aw_log_head%CheckDepth] == w_len_log[w_log_head%CheckDepth]);
  w_burst_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_count_now < MaxBurstBeats);
  // containment
  fence_holds_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i && mem_req_o.aw_valid |->
      $past(mem_req_o.aw_valid && !mem_rsp_i.aw_ready));
  fence_holds_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i && mem_req_o.ar_valid |->
      $past(mem_req_o.ar_valid && !mem_rsp_i.ar_ready));
  fence_fills_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i && mem_req_o.w_valid &&
      !$past(mem_req_o.w_valid && !mem_rsp_i.w_ready) |-> w_owed);
  fill_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fill |-> mem_req_o.w.strb == '0);
  port_quiet_while_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |->
      !mem_req_o.aw_valid && !mem_req_o.w_valid && !mem_req_o.ar_valid &&
      !mem_req_o.b_ready && !mem_req_o.r_ready);
  no_request_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i ##1 !clear_i |->
      !mem_req_o.aw_valid && !mem_req_o.w_valid && !mem_req_o.ar_valid);
  wlen_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_push |-> wlen_push_ready);
  circuit_offer_taken_before_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> circ_offer_q == '0);
  no_response_while_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i |->
      !rd_valid_o && !wr_rsp_valid_o && !ack_valid);
  no_circuit_burst_while_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_q |-> (circ_ready_o & ~circ_offer_q) == '0);
  no_circuit_issue_after_first_fence_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_o != '0) |-> !$past(fence_q));
  quiet_only_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_o |-> fence_i);
  clear_only_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> fence_i);
  dropped_write_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_q && issue_drop_q |-> !aw_push && !ar_push);

  // circuit bursts queued, counted apart from the owed count
  logic [WCountBits-1:0] circuit_queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      circuit_queued_q <= '0;
    end else begin
      circuit_queued_q <= circuit_queued_q + WCountBits'(wq_push && issue_circuit_q) -
          WCountBits'(wq_pop && (wq_head.kind != WReq));
    end
  end

  quiet_without_circuit_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_o |->
      (circuit_queued_q == '0) && !(issue_valid_q && issue_circuit_q) && (circ_offer_q == '0) &&
      !(grant_fire && grant_i.circuit));
  owed_within_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= wq_count);

  check_log_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (aw_log_tail - aw_log_head < CheckDepth) && (w_log_tail - w_log_head < CheckDepth));
`endif

endmodule
