module crn_mem_br_ctx #(
    parameter crn_pkg::crn_cfg_t Cfg = crn_pkg::CrnCfgFull,
    parameter int unsigned Port = 0,
    localparam int unsigned LenBits = 5,
    localparam int unsigned BacklogBits = crn_pkg::crn_backlog_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input crn_pkg::crn_circ_ctx_t                                      ctx_i,
    input logic                   [Cfg.acq_ports-1:0]                  desc_valid_i,
    input crn_pkg::crn_desc_t     [Cfg.acq_ports-1:0]                  desc_i,
    input logic                   [Cfg.acq_ports-1:0][BacklogBits-1:0] backlog_i,

    input  logic                              hold_i,
    output logic                              ready_o,
    output logic [               LenBits-1:0] len_o,
    output logic [           BacklogBits-1:0] backlog_o,
    output logic                              gap_o,
    output logic [   crn_pkg::StreamBits-1:0] stream_o,
    output logic [      crn_pkg::SeqBits-1:0] seq_o,
    output logic [      crn_pkg::SeqBits-1:0] beats_o,
    output logic [crn_pkg::LocalAddrBits-1:0] addr_o,
    input  logic                              grant_i,

    input logic                           issue_i,
    input logic                           issue_gap_i,
    input logic [            LenBits-1:0] issue_len_i,
    input logic [crn_pkg::StreamBits-1:0] issue_stream_i,
    input logic [   crn_pkg::SeqBits-1:0] issue_seq_i,
    input logic                           sent_i,

    input  logic                           ack_valid_i,
    input  logic                           ack_error_i,
    input  logic [crn_pkg::StreamBits-1:0] ack_stream_i,
    output logic                           ack_match_o,
    input  logic                           ack_take_i,

    // containment
    input logic                     fence_i,
    input logic                     clear_i,
    input logic [Cfg.acq_ports-1:0] acq_fence_i,

    input  crn_pkg::crn_sw_cfg_t    sw_cfg_i,
    output crn_pkg::crn_ack_state_t ack_o
);

  import crn_pkg::*;

  // ages are counted one bit wider than the limit, so every limit is reached before a wrap
  localparam int unsigned TimeoutBits = $bits(sw_cfg_i.mem_timeout);
  localparam int unsigned AgeBits = TimeoutBits + 1;

  localparam int unsigned Streams = Cfg.acq_ports;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned OffsetBits = $clog2(SegmentBeats);
  localparam int unsigned FormBits = 8;
  localparam int unsigned OutDepth = 32;
  localparam int unsigned OutWidth = SeqBits + AgeBits;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned SettleBits = 2;

  // Formed beats not yet handed to W stay in the segment buffer, and a segment cut short must
  // hold none of them, so a stream may have at most the buffer less one segment formed and unsent.
  // Each port keeps a quarter of that. The stream's contexts on all ports then stay within it
  // together, whether they are the old and new port of a move or the rings of a ring set, where
  // each ring forms its own bursts from the same stored beats.
  localparam int unsigned UnsentLimit = (Cfg.seg_buf_beats - SegmentBeats) / Cfg.mem_ports;
  localparam int unsigned UnsentBits = FormBits;

  // input register
  logic in_valid_q;
  crn_desc_t in_desc_q;
  logic [BacklogBits-1:0] in_backlog_q;
  logic [StreamBits-1:0] in_stream_q;

  logic select_valid;
  crn_desc_t select_desc;
  logic [BacklogBits-1:0] select_backlog;

  always_comb begin
    select_valid = 1'b0;
    select_desc = '0;
    select_backlog = '0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      if (ctx_i.stream == StreamBits'(stream)) begin
        select_valid = desc_valid_i[stream];
        select_desc = desc_i[stream];
        select_backlog = backlog_i[stream];
      end
    end
  end

  // Each stream's head is checked against this port in parallel and the context's stream picks one
  // result, because the stream units' head descriptors come late in the cycle.
  logic [Streams-1:0] stream_hit;
  logic in_valid;

  for (genvar stream = 0; stream < Streams; stream++) begin : gen_hit
    assign stream_hit[stream] = desc_valid_i[stream] &&
        (desc_i[stream].port == MemPortBits'(Port)) && (ctx_i.stream == StreamBits'(stream));
  end

  assign in_valid = ctx_i.valid && (stream_hit != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      in_stream_q  <= '0;
      in_backlog_q <= '0;
    end else if (clear_i) begin
      in_valid_q   <= 1'b0;
      in_stream_q  <= '0;
      in_backlog_q <= '0;
    end else begin
      in_valid_q   <= in_valid;
      in_stream_q  <= ctx_i.stream;
      in_backlog_q <= select_backlog;
    end
  end

  always_ff @(posedge clk_i) begin
    in_desc_q <= select_desc;
  end

  logic unused_fields;
  assign unused_fields = ^{ctx_i.retiring, ctx_i.slots, in_desc_q.port, sw_cfg_i.weight,
                           sw_cfg_i.quota, sw_cfg_i.mod_timeout, sw_cfg_i.bucket_interval,
                           sw_cfg_i.bucket_depth, sw_cfg_i.mem_top_pages, sw_cfg_i.quantum,
                           sw_cfg_i.contain_reset_cycles};

  // cycle counter for the age
  logic [AgeBits-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Outstanding bursts, first sequence number and issue time. The oldest is held in a register
  // ahead of the queue, so the age and the acknowledge state start at a flop and not at the
  // queue's read select. A burst issued while the queue is empty goes straight to that register.
  localparam int unsigned QueueDepth = OutDepth - 1;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);

  logic out_valid;
  logic [SeqBits-1:0] out_seq;
  logic [AgeBits-1:0] out_time;
  logic out_pop;
  logic out_load;
  logic out_full;
  logic out_push_ready;
  logic queue_push;
  logic queue_push_ready;
  logic queue_valid;
  logic [SeqBits-1:0] queue_seq;
  logic [AgeBits-1:0] queue_time;
  logic [QueueCountBits-1:0] queue_count;

  assign out_pop = out_valid && ack_take_i;
  assign out_load = out_pop || !out_valid;
  assign queue_push = issue_i && !(out_load && !queue_valid);
  assign out_full = (queue_count == QueueCountBits'(QueueDepth));
  assign out_push_ready = !clear_i && !out_full;

  crn_fifo #(
      .Width(OutWidth),
      .Depth(QueueDepth),
      .Ram  (1'b0)
  ) u_outstanding (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(queue_push),
      .push_ready_o(queue_push_ready),
      .push_data_i ({issue_seq_i, now_q}),
      .pop_valid_o (queue_valid),
      .pop_ready_i (out_pop),
      .pop_data_o  ({queue_seq, queue_time}),
      .count_o     (queue_count)
  );

  // The first sequence number is zero while nothing is outstanding, as ack_o shows it, so the
  // port does not wait for a gate behind out_valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid <= 1'b0;
      out_seq   <= '0;
    end else if (clear_i) begin
      out_valid <= 1'b0;
      out_seq   <= '0;
    end else if (out_load) begin
      out_valid <= queue_valid || issue_i;
      if (queue_valid) begin
        out_seq <= queue_seq;
      end else if (issue_i) begin
        out_seq <= issue_seq_i;
      end else begin
        out_seq <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_time <= queue_valid ? queue_time : now_q;
    end
  end

  // beats formed and not yet sent
  logic [UnsentBits-1:0] unsent_q;
  logic [UnsentBits-1:0] unsent_add;

  assign unsent_add = (issue_i && !issue_gap_i) ? UnsentBits'(issue_len_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q <= '0;
    end else begin
      unsent_q <= unsent_q + unsent_add - UnsentBits'(sent_i);
    end
  end

  // burst formation
  logic [OffsetBits:0] remain;
  logic [FormBits-1:0] avail;
  logic [FormBits-1:0] left;
  logic [FormBits-1:0] room;
  logic [FormBits-1:0] form_len;
  logic form_ok;

  // a data descriptor never spans more than one segment
  assign remain = in_desc_q.end_seq[OffsetBits:0] - in_desc_q.seq[OffsetBits:0];
  assign avail = FormBits'(remain);
  assign left = FormBits'(SegmentBeats) -
      FormBits'(in_desc_q.addr[BeatShift+OffsetBits-1:BeatShift]);
  assign room = FormBits'(UnsentLimit) - unsent_q;

  always_comb begin
    form_len = FormBits'(MaxBurstBeats);
    if (avail < form_len) begin
      form_len = avail;
    end
    if (left < form_len) begin
      form_len = left;
    end
    if (room < form_len) begin
      form_len = room;
    end
    if (in_desc_q.gap) begin
      form_len = FormBits'(1);
    end
    form_ok = in_valid_q && !out_full && (in_desc_q.gap ? in_desc_q.closed : (form_len != '0));
  end

  // A granted context shows no burst until the descriptor update of its issue has come back
  // through the input register. The burst is held while the scheduler's offer waits.
  logic [SettleBits-1:0] settle_q;
  logic fresh_q;
  logic burst_ok_q;
  logic burst_gap_q;
  logic [LenBits-1:0] burst_len_q;
  logic [StreamBits-1:0] burst_stream_q;
  logic [SeqBits-1:0] burst_seq_q;

  // The 64-bit difference is taken in four parts, each above the lowest both without and with a
  // borrow, and the borrows pick the parts after the register. Synthesis builds each part as a
  // ripple chain, which over 64 or even 32 bits takes most of the cycle.
  localparam int unsigned Parts = 4;
  localparam int unsigned PartBits = SeqBits / Parts;

  logic [Parts-1:0][PartBits:0] part_diff;
  logic [Parts-1:0][PartBits:0] part_diff_borrow;
  logic [Parts-1:0][PartBits:0] burst_part_q;
  logic [Parts-1:0][PartBits:0] burst_part_borrow_q;
  logic [Parts-1:0] part_borrow;
  logic [SeqBits-1:0] beats;

  for (genvar part = 0; part < Parts; part++) begin : gen_part
    logic [PartBits-1:0] end_part;
    logic [PartBits-1:0] seq_part;

    assign end_part = in_desc_q.end_seq[part*PartBits+:PartBits];
    assign seq_part = in_desc_q.seq[part*PartBits+:PartBits];
    assign part_diff[part] = {1'b0, end_part} - {1'b0, seq_part};
    assign part_diff_borrow[part] = {1'b0, end_part} - {1'b0, seq_part} - 1'b1;
  end

  always_comb begin
    part_borrow = '0;
    beats = '0;
    for (int unsigned part = 0; part < Parts; part++) begin
      if ((part > 0) && part_borrow[part-1]) begin
        beats[part*PartBits+:PartBits] = burst_part_borrow_q[part][PartBits-1:0];
        part_borrow[part] = burst_part_borrow_q[part][PartBits];
      end else begin
        beats[part*PartBits+:PartBits] = burst_part_q[part][PartBits-1:0];
        part_borrow[part] = burst_part_q[part][PartBits];
      end
    end
  end

  // the lowest part has no borrow in, and the highest part's borrow out is dropped
  logic unused_part_bits;
  assign unused_part_bits = ^{burst_part_borrow_q[0], part_borrow[Parts-1]};

  logic [LocalAddrBits-1:0] burst_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      fresh_q <= 1'b0;
      burst_ok_q <= 1'b0;
      burst_gap_q <= 1'b0;
      burst_len_q <= '0;
      burst_stream_q <= '0;
    end else if (clear_i) begin
      settle_q <= '0;
      fresh_q <= 1'b0;
      burst_ok_q <= '0;
      burst_gap_q <= 1'b0;
      burst_len_q <= '0;
      burst_stream_q <= '0;
    end else begin
      if (grant_i) begin
        settle_q <= SettleBits'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      if (grant_i) begin
        fresh_q <= 1'b0;
      end else if (!hold_i) begin
        fresh_q <= (settle_q == '0);
      end

      if (!hold_i) begin
        burst_ok_q <= form_ok;
        burst_gap_q <= in_desc_q.gap;
        burst_len_q <= LenBits'(form_len);
        burst_stream_q <= in_stream_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_i) begin
      burst_seq_q         <= in_desc_q.seq;
      burst_part_q        <= part_diff;
      burst_part_borrow_q <= part_diff_borrow;
      burst_addr_q        <= in_desc_q.addr;
    end
  end

  assign ready_o = burst_ok_q && fresh_q && ctx_i.valid && (ctx_i.stream == burst_stream_q);
  assign len_o = burst_len_q;
  assign backlog_o = in_backlog_q;
  assign gap_o = burst_gap_q;
  assign stream_o = burst_stream_q;
  assign seq_o = burst_seq_q;
  assign beats_o = beats;
  assign addr_o = burst_addr_q;

  // owner of the outstanding bursts, for write responses
  logic [StreamBits-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else if (issue_i) begin
      owner_q <= issue_stream_i;
    end
  end

  assign ack_match_o = ack_valid_i && out_valid && (owner_q == ack_stream_i);

  // The containment of the owner's acquisition port waits for these bursts, so while it is fenced
  // the timer runs with the containment bound even when MEM_TIMEOUT is 0.
  localparam logic [AgeBits-1:0] ContainBound = AgeBits'(1) << (AgeBits - 1);

  logic contain_q;
  logic owner_fenced;
  logic [AgeBits-1:0] limit;

  always_comb begin
    owner_fenced = 1'b0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      if (owner_q == StreamBits'(stream)) begin
        owner_fenced = acq_fence_i[stream];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_q <= 1'b0;
    end else if (clear_i) begin
      contain_q <= 1'b0;
    end else begin
      contain_q <= owner_fenced;
    end
  end

  always_comb begin
    limit = AgeBits'(sw_cfg_i.mem_timeout);
    if ((sw_cfg_i.mem_timeout == '0) && contain_q) begin
      limit = ContainBound;
    end
  end

  // age of the oldest burst, modulo the width of the cycle counter
  logic [AgeBits-1:0] age_q;
  logic age_valid_q;
  logic timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      age_valid_q <= 1'b0;
      timeout_q <= 1'b0;
    end else if (clear_i) begin
      age_q <= '0;
      age_valid_q <= 1'b0;
      timeout_q <= 1'b0;
    end else begin
      // the timer stops while the port is fenced
      age_q <= now_q - out_time;
      age_valid_q <= out_valid && !ack_take_i && !fence_i;
      if (age_valid_q && !fence_i && (limit != '0) && (age_q > limit)) begin
        timeout_q <= 1'b1;
      end
    end
  end

  assign ack_o.pending = out_valid;
  assign ack_o.oldest  = out_seq;
  assign ack_o.timeout = timeout_q;

  // the oldest burst is shown with its error in the cycle its response is taken
  assign ack_o.error   = ack_take_i && ack_error_i;

`ifndef SYNTHESIS
  initial begin
    assert (UnsentLimit >= MaxBurstBeats)
    else $fatal(1, "segment buffer share below one burst");
  end

  outstanding_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> out_push_ready);
  queue_push_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> queue_push_ready);
  head_hit_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid == (ctx_i.valid && select_valid && (select_desc.port == MemPortBits'(Port))));
  oldest_zero_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid |-> out_seq == '0);
  queue_behind_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_valid |-> out_valid);
  ack_needs_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_take_i |-> ack_match_o);
  one_owner_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && out_valid |-> issue_stream_i == owner_q);
  unsent_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(unsent_q) <= UnsentLimit);
  sent_needs_unsent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_i |-> unsent_q != '0);
  issue_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |=> issue_i);
  grant_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> ready_o);
  burst_within_limits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o |-> (len_o != '0) && (32'(len_o) <= MaxBurstBeats) && (!gap_o || len_o == 1));
  held_while_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) hold_i |=> $stable(
      {burst_ok_q, burst_len_q, burst_gap_q, burst_seq_q}
  ));
  contain_bound_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (limit == '0) || ((limit <= ContainBound) && (limit >= AgeBits'(sw_cfg_i.mem_timeout))));
  no_timeout_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      !timeout_q && (limit == '0) |=> !timeout_q);
  known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hold_i, grant_i, issue_i, sent_i, ack_take_i, ready_o, ack_o.error}
  ));
`endif

endmodule
